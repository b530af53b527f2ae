rtl/pfc_pkg.sv
rtl/pfc_fifo.sv
rtl/pfc_synd.sv
rtl/pfc_dout.sv
