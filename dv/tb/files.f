dv/tb/pfc_tb_sys_if.sv
dv/tb/pfc_tb_axil_if.sv
dv/tb/pfc_tb_stream_if.sv
dv/tb/pfc_tb_pkg.sv
dv/tb/pfc_tb_tests_pkg.sv
dv/tb/pfc_tb_protocol.sv
dv/tb/pfc_tb_latency.sv
dv/tb/pfc_tb_top.sv
