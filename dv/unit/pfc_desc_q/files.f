dv/unit/pfc_desc_q/tb_pfc_desc_q.sv
