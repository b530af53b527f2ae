rtl/pfc_pkg.sv
rtl/pfc_fifo.sv
rtl/pfc_tbl.sv
rtl/pfc_regs.sv
