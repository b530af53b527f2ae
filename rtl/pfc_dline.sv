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

  // The ring is one word shorter than the delay. Every cycle it writes the
  // pointer word and reads the word after it, so the two ports never meet
  // on a word, and an output register makes up the last cycle.
  localparam int unsigned DEPTH = DELAY - 1;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DELAY + 1);

  logic [ PTR_W-1:0] write_ptr_q;
  logic [ PTR_W-1:0] read_ptr_q;
  logic [FILL_W-1:0] fill_q;
  logic [ WIDTH-1:0] ram_rdata;

  // RING POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (srst || write_ptr_q == PTR_W'(DEPTH - 1)) begin
      write_ptr_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= PTR_W'(1);
    end else if (srst) begin
      read_ptr_q <= PTR_W'(1);
    end else if (read_ptr_q == PTR_W'(DEPTH - 1)) begin
      read_ptr_q <= '0;
    end else begin
      read_ptr_q <= read_ptr_q + 1'b1;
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
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .READ_HOLD(1'b0)
  ) u_ram (
      .clk  (clk),
      .we   (1'b1),
      .waddr(write_ptr_q),
      .wdata(in_data),
      .re   (1'b1),
      .raddr(read_ptr_q),
      .rdata(ram_rdata)
  );

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    out_data <= ram_rdata;
  end

  // ASSERTIONS
  initial begin
    if (DELAY < 3) $fatal(1, "pfc_dline: DELAY %0d below 3", DELAY);
  end

  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= FILL_W'(DELAY));

  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_ptr_q == ((write_ptr_q == PTR_W'(DEPTH - 1)) ? PTR_W'(0) : write_ptr_q + 1'b1));

endmodule
