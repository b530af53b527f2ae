interface pfc_tb_stream_if (
    input logic clk
);
  logic [383:0] tdata;  // widest stream of the widest build, the top uses the low bits
  logic [ 38:0] tuser;
  logic         tlast;
  logic         tvalid;
  logic         tready;
endinterface
