rtl/pfc_pkg.sv
rtl/pfc_rmtx.sv
