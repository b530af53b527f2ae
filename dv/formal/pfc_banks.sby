[tasks]
prove
bmc_two

[options]
prove: mode prove
bmc_two: mode bmc
bmc_two: depth 40

[engines]
prove: abc pdr
bmc_two: smtbmc yices

[script]
prove: read_slang -D FORMAL pfc_pkg.sv pfc_dec_pkg.sv pfc_ram_sp.sv pfc_ram_1r1w.sv pfc_bank.sv pfc_dline.sv pfc_cnu.sv pfc_vnu.sv pfc_pre_store.sv pfc_post_store.sv pfc_dctl.sv pfc_dproc.sv pfc_dec_head.sv pfc_dec_core.sv pfc_formal_banks.sv --top pfc_formal_banks
bmc_two: read_slang -D FORMAL -G NUM_PROC=2 pfc_pkg.sv pfc_dec_pkg.sv pfc_ram_sp.sv pfc_ram_1r1w.sv pfc_bank.sv pfc_dline.sv pfc_cnu.sv pfc_vnu.sv pfc_pre_store.sv pfc_post_store.sv pfc_dctl.sv pfc_dproc.sv pfc_dec_head.sv pfc_dec_core.sv pfc_formal_banks.sv --top pfc_formal_banks
prep -top pfc_formal_banks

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
rtl/pfc_dctl.sv
rtl/pfc_dproc.sv
rtl/pfc_dec_head.sv
rtl/pfc_dec_core.sv
dv/formal/pfc_formal_banks.sv
