dv/unit/pfc_dec_core/tb_dec_core_run.sv
