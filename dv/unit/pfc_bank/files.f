dv/unit/pfc_bank/tb_pfc_bank.sv
