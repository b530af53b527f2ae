dv/formal/pfc_formal_desc_q.sv
dv/formal/pfc_formal_cmpl_q.sv
