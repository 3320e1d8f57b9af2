+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_rst_sync.sv
rtl/erw_sched_cnu.sv
rtl/erw_sched_term.sv
rtl/erw_sched.sv
dv/unit/sched/tb_sched.sv
