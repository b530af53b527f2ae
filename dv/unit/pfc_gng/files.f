dv/unit/pfc_gng/tb_gng_vectors.sv
