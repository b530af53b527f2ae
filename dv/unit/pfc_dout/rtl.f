rtl/pfc_pkg.sv
rtl/pfc_ram_1r1w.sv
rtl/pfc_synd.sv
rtl/pfc_dout_fifo.sv
rtl/pfc_dout.sv
