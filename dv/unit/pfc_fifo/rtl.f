rtl/pfc_pkg.sv
rtl/pfc_fifo.sv
