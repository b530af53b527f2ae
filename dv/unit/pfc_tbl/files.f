dv/unit/pfc_tbl/tb_pfc_tbl.sv
