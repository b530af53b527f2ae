rtl/pfc_pkg.sv
rtl/pfc_enc.sv
