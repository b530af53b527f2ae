rtl/pfc_pkg.sv
rtl/pfc_dec_pkg.sv
rtl/pfc_ram_sp.sv
rtl/pfc_ram_1r1w.sv
rtl/pfc_bank.sv
rtl/pfc_dline.sv
rtl/pfc_cnu.sv
rtl/pfc_vnu.sv
rtl/pfc_pre_store.sv
rtl/pfc_post_store.sv
rtl/pfc_dctl.sv
rtl/pfc_dproc.sv
rtl/pfc_dec_head.sv
rtl/pfc_dec_core.sv
