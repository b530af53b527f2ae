rtl/pfc_pkg.sv
rtl/pfc_ram_1r1w.sv
rtl/pfc_rmrx_fsq.sv
rtl/pfc_rmrx_buf.sv
rtl/pfc_rmrx_bind.sv
rtl/pfc_rmrx_chain.sv
rtl/pfc_rmrx_step.sv
rtl/pfc_rmrx_store.sv
rtl/pfc_rmrx_issue.sv
rtl/pfc_rmrx.sv
