rtl/pfc_pkg.sv
rtl/pfc_gng_table.sv
rtl/pfc_gng_urng.sv
rtl/pfc_gng_icdf.sv
rtl/pfc_gng.sv
rtl/pfc_prbs_step.sv
rtl/pfc_prbs_gen.sv
rtl/pfc_prbs_chk.sv
rtl/pfc_crc32.sv
rtl/pfc_bist_lb.sv
rtl/pfc_bist.sv
