+define+ERW_MIN_BUILD
-f rtl/erw_top.f
