// Full copy of the per-phase table words for host read-back, with write forwarding.
module pfc_tbl_host #(
    parameter int unsigned ADDR_W = 11
) (
    input logic clk,
    input logic rst_n,

    input  logic              wr_valid,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [      31:0] wr_data,
    input  logic [ADDR_W-1:0] rd_addr,   // word shown on rd_data in the next cycle
    output logic [      31:0] rd_data
);

  logic [31:0] ram_data;
  logic forward_q;
  logic [31:0] forward_data_q;

  pfc_ram_1r1w #(
      .DEPTH(1 << ADDR_W),
      .WIDTH(32),
      .READ_HOLD(1'b0)
  ) u_ram (
      .clk  (clk),
      .we   (wr_valid),
      .waddr(wr_addr),
      .wdata(wr_data),
      .re   (1'b1),
      .raddr(rd_addr),
      .rdata(ram_data)
  );

  // WRITE FORWARDING
  // The RAM returns the old word when the word being read is written at the
  // same edge, so the new word is kept and shown in its place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= wr_valid && wr_addr == rd_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      forward_data_q <= wr_data;
    end
  end

  assign rd_data = forward_q ? forward_data_q : ram_data;

endmodule
