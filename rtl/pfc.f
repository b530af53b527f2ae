rtl/pfc_pkg.sv
rtl/pfc_dec_pkg.sv
rtl/pfc_gng_table.sv
rtl/pfc_ram_sp.sv
rtl/pfc_ram_1r1w.sv
rtl/pfc_bank.sv
rtl/pfc_fifo.sv
rtl/pfc_len_mod.sv
rtl/pfc_desc_q.sv
rtl/pfc_cmpl_q.sv
rtl/pfc_step_ctx.sv
rtl/pfc_sched_enc.sv
rtl/pfc_sched_dec.sv
rtl/pfc_sched.sv
rtl/pfc_enc.sv
rtl/pfc_rmtx.sv
rtl/pfc_dline.sv
rtl/pfc_pre_store.sv
rtl/pfc_post_store.sv
rtl/pfc_cnu.sv
rtl/pfc_vnu.sv
rtl/pfc_dproc.sv
rtl/pfc_dctl.sv
rtl/pfc_dec_head.sv
rtl/pfc_dec_core.sv
rtl/pfc_time.sv
rtl/pfc_synd.sv
rtl/pfc_dout_fifo.sv
rtl/pfc_dout.sv
rtl/pfc_rmrx_fsq.sv
rtl/pfc_rmrx_buf.sv
rtl/pfc_rmrx_bind.sv
rtl/pfc_rmrx_chain.sv
rtl/pfc_rmrx_step.sv
rtl/pfc_rmrx_store.sv
rtl/pfc_rmrx_issue.sv
rtl/pfc_rmrx.sv
rtl/pfc_tbl_host.sv
rtl/pfc_tbl_copy.sv
rtl/pfc_tbl.sv
rtl/pfc_regs_axi.sv
rtl/pfc_regs_bist.sv
rtl/pfc_regs.sv
rtl/pfc_gng_urng.sv
rtl/pfc_gng_icdf.sv
rtl/pfc_gng.sv
rtl/pfc_prbs_step.sv
rtl/pfc_prbs_gen.sv
rtl/pfc_prbs_chk.sv
rtl/pfc_crc32.sv
rtl/pfc_bist_lb.sv
rtl/pfc_bist.sv
rtl/pfc_top.sv
rtl/pfc_top_layout.sv
