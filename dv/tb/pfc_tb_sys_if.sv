interface pfc_tb_sys_if (
    input logic clk
);
  logic            rst_n;
  logic            irq;
  longint unsigned cycle;  // rising edges since time 0, the first edge is 0
endinterface
