rtl/pfc_pkg.sv
rtl/pfc_tbl.sv
