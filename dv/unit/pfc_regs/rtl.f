rtl/pfc_pkg.sv
rtl/pfc_fifo.sv
rtl/pfc_ram_1r1w.sv
rtl/pfc_tbl_host.sv
rtl/pfc_tbl_copy.sv
rtl/pfc_tbl.sv
rtl/pfc_regs_axi.sv
rtl/pfc_regs_bist.sv
rtl/pfc_regs.sv
