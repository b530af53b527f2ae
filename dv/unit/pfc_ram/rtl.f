rtl/pfc_ram_sp.sv
rtl/pfc_ram_1r1w.sv
