rtl/pfc_pkg.sv
rtl/pfc_gng_table.sv
rtl/pfc_gng_urng.sv
rtl/pfc_gng_icdf.sv
rtl/pfc_gng.sv
