dv/unit/pfc_bist/pfc_gng.sv
