[tasks]
desc_q
desc_q_entry
desc_q_mod: bounded
cmpl_q_enc
cmpl_q_enc_record
cmpl_q_dec
cmpl_q_dec_record
cmpl_q_race: bounded

[options]
~bounded: mode prove
bounded: mode bmc
cmpl_q_race: depth 8
desc_q_mod: depth 16

[engines]
~bounded: abc pdr
bounded: smtbmc yices

[script]
desc_q: read_slang -D FORMAL -G DEPTH=4 -G ENTRY_CHECKS=0 pfc_pkg.sv pfc_len_mod.sv pfc_ram_1r1w.sv pfc_desc_q.sv pfc_formal_desc_q.sv --top pfc_formal_desc_q
desc_q_entry: read_slang -D FORMAL -G DEPTH=2 -G CONTROL_CHECKS=0 -G CHECK_MOD=0 -G TRACKS=1 -G LENGTH_MASK=24'h800003 -G TAG_MASK=16'h8001 pfc_pkg.sv pfc_len_mod.sv pfc_ram_1r1w.sv pfc_desc_q.sv pfc_formal_desc_q.sv --top pfc_formal_desc_q
desc_q_mod: read_slang -D FORMAL -G DEPTH=2 -G CONTROL_CHECKS=0 -G CHECK_MOD=1 -G TRACKS=1 -G LENGTH_MASK=24'h800003 -G TAG_MASK=16'h8001 pfc_pkg.sv pfc_len_mod.sv pfc_ram_1r1w.sv pfc_desc_q.sv pfc_formal_desc_q.sv --top pfc_formal_desc_q
cmpl_q_enc: read_slang -D FORMAL -G DEC_COUNTS=0 -G CMPL_DEPTH=4 -G RECORD_CHECKS=0 pfc_pkg.sv pfc_ram_1r1w.sv pfc_cmpl_q.sv pfc_formal_cmpl_q.sv --top pfc_formal_cmpl_q
cmpl_q_enc_record: read_slang -D FORMAL -G DEC_COUNTS=0 -G CMPL_DEPTH=2 -G CONTROL_CHECKS=0 -G TRACKS=1 -G COUNT_MASK=32'h03000003 -G TAG_MASK=16'h8001 pfc_pkg.sv pfc_ram_1r1w.sv pfc_cmpl_q.sv pfc_formal_cmpl_q.sv --top pfc_formal_cmpl_q
cmpl_q_dec: read_slang -D FORMAL -G DEC_COUNTS=1 -G CMPL_DEPTH=4 -G RECORD_CHECKS=0 pfc_pkg.sv pfc_ram_1r1w.sv pfc_cmpl_q.sv pfc_formal_cmpl_q.sv --top pfc_formal_cmpl_q
cmpl_q_dec_record: read_slang -D FORMAL -G DEC_COUNTS=1 -G CMPL_DEPTH=2 -G CONTROL_CHECKS=0 -G TRACKS=1 -G COUNT_MASK=32'h03000003 -G TAG_MASK=16'h8001 pfc_pkg.sv pfc_ram_1r1w.sv pfc_cmpl_q.sv pfc_formal_cmpl_q.sv --top pfc_formal_cmpl_q
cmpl_q_race: read_slang -D FORMAL -G DEC_COUNTS=1 -G CMPL_DEPTH=4 -G DONE_MEETS_ABORT=1 -G CONTROL_CHECKS=0 -G TRACKS=1 pfc_pkg.sv pfc_ram_1r1w.sv pfc_cmpl_q.sv pfc_formal_cmpl_q.sv --top pfc_formal_cmpl_q
desc_q: prep -top pfc_formal_desc_q
desc_q_entry: prep -top pfc_formal_desc_q
desc_q_mod: prep -top pfc_formal_desc_q
cmpl_q_enc: prep -top pfc_formal_cmpl_q
cmpl_q_enc_record: prep -top pfc_formal_cmpl_q
cmpl_q_dec: prep -top pfc_formal_cmpl_q
cmpl_q_dec_record: prep -top pfc_formal_cmpl_q
cmpl_q_race: prep -top pfc_formal_cmpl_q

[files]
rtl/pfc_pkg.sv
rtl/pfc_len_mod.sv
rtl/pfc_ram_1r1w.sv
rtl/pfc_desc_q.sv
rtl/pfc_cmpl_q.sv
dv/formal/pfc_formal_desc_q.sv
dv/formal/pfc_formal_cmpl_q.sv
