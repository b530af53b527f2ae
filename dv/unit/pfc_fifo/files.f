dv/unit/pfc_fifo/tb_pfc_fifo.sv
