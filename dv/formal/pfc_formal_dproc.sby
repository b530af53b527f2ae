[tasks]
prove

[options]
prove: mode prove
prove: depth 26

[engines]
prove: smtbmc yices

[script]
read_slang -D FORMAL pfc_pkg.sv pfc_dec_pkg.sv pfc_ram_sp.sv pfc_ram_1r1w.sv pfc_bank.sv pfc_dline.sv pfc_cnu.sv pfc_vnu.sv pfc_pre_store.sv pfc_post_store.sv pfc_dproc.sv pfc_formal_dproc.sv --top pfc_formal_dproc
prep -top pfc_formal_dproc

[files]
rtl/pfc_pkg.sv
rtl/pfc_dec_pkg.sv
rtl/pfc_ram_sp.sv
rtl/pfc_ram_1r1w.sv
rtl/pfc_bank.sv
rtl/pfc_dline.sv
rtl/pfc_cnu.sv
rtl/pfc_vnu.sv
rtl/pfc_pre_store.sv
rtl/pfc_post_store.sv
rtl/pfc_dproc.sv
dv/formal/pfc_formal_dproc.sv
