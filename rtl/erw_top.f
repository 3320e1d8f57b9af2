+incdir+rtl
rtl/erw_pkg.sv
rtl/erw_rst_sync.sv
rtl/erw_sram_sp_model.sv
rtl/erw_regfile_model.sv
rtl/erw_ram_sp.sv
rtl/erw_rf_1r1w.sv
rtl/erw_app_array.sv
rtl/erw_csr.sv
rtl/erw_codetab.sv
rtl/erw_jobq_fetch.sv
rtl/erw_jobq_ready.sv
rtl/erw_jobq_ctx.sv
rtl/erw_jobq_enc.sv
rtl/erw_jobq_table.sv
rtl/erw_jobq_cpl.sv
rtl/erw_jobq.sv
rtl/erw_llrin_walk.sv
rtl/erw_llrin_upd.sv
rtl/erw_llrin_upd32.sv
rtl/erw_llrin_harq.sv
rtl/erw_llrin.sv
rtl/erw_harq_comb.sv
rtl/erw_harq_region.sv
rtl/erw_harq_skid.sv
rtl/erw_harq.sv
rtl/erw_qmem_bank.sv
rtl/erw_qmem_rdsel.sv
rtl/erw_qmem_hdsel.sv
rtl/erw_qmem.sv
rtl/erw_c2v_lane.sv
rtl/erw_c2v.sv
rtl/erw_cnu.sv
rtl/erw_cnu32_v2c.sv
rtl/erw_cnu32_cfg.sv
rtl/erw_cnu32_upd.sv
rtl/erw_cnu32.sv
rtl/erw_sched_cnu.sv
rtl/erw_sched_term.sv
rtl/erw_sched.sv
rtl/erw_out.sv
rtl/erw_enc_pack.sv
rtl/erw_enc.sv
rtl/erw_top.sv
