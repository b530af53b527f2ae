rtl/pfc_pkg.sv
rtl/pfc_len_mod.sv
rtl/pfc_ram_1r1w.sv
rtl/pfc_desc_q.sv
rtl/pfc_cmpl_q.sv
