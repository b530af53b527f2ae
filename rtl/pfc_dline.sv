// Fixed-delay line in a two-port RAM ring, gated until it has filled.
module pfc_dline #(
    parameter int unsigned DELAY = 16,
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input  logic             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic             srst,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data,
    output logic             out_filled
);

  // The ring is one word shorter than the delay. Every cycle the pointer
  // word is read and overwritten together, and the RAM returns the old word.
  localparam int unsigned DEPTH = DELAY - 1;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DELAY + 1);

  logic [ PTR_W-1:0] ptr_q;
  logic [FILL_W-1:0] fill_q;

  // RING POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= '0;
    end else if (srst || ptr_q == PTR_W'(DEPTH - 1)) begin
      ptr_q <= '0;
    end else begin
      ptr_q <= ptr_q + 1'b1;
    end
  end

  // FILL COUNTER
  // Words written before a reset must never leave, so the output stays
  // gated for one full delay after reset or srst.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (srst) begin
      fill_q <= '0;
    end else if (fill_q != FILL_W'(DELAY)) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign out_filled = (fill_q == FILL_W'(DELAY));

  pfc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (1'b1),
      .waddr(ptr_q),
      .wdata(in_data),
      .re   (1'b1),
      .raddr(ptr_q),
      .rdata(out_data)
  );

  // ASSERTIONS
  initial begin
    if (DELAY < 3) $fatal(1, "pfc_dline: DELAY %0d below 3", DELAY);
  end

  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= FILL_W'(DELAY));

endmodule
