dv/unit/pfc_regs/tb_pfc_regs.sv
