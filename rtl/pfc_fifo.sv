// First-word fall-through FIFO in flops.
module pfc_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type data_t = logic
) (
    input  logic                        clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input  logic                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                        clear,
    input  logic                        in_valid,
    output logic                        in_ready,
    input  data_t                       in_data,
    output logic                        out_valid,
    input  logic                        out_ready,
    output data_t                       out_data,
    output logic  [$clog2(DEPTH+1)-1:0] level
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  data_t               mem      [DEPTH];
  logic  [  PTR_W-1:0] wr_ptr_q;
  logic  [  PTR_W-1:0] rd_ptr_q;
  logic  [LEVEL_W-1:0] level_q;
  logic                push;
  logic                stalled;
  logic                pop;

  // HANDSHAKES
  // Neither side transfers in a clear cycle, so nothing is taken and lost.
  assign in_ready = (level_q != LEVEL_W'(DEPTH)) && !clear;
  assign out_valid = (level_q != '0) && !clear;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign stalled = out_valid && !out_ready;

  // POINTERS AND LEVEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else if (clear) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + PTR_W'(1);
      end
      if (push && !pop) begin
        level_q <= level_q + LEVEL_W'(1);
      end else if (pop && !push) begin
        level_q <= level_q - LEVEL_W'(1);
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_q] <= in_data;
    end
  end

  assign out_data = mem[rd_ptr_q];
  assign level = level_q;

  // ASSERTIONS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> level_q < LEVEL_W'(DEPTH))
  else $error("pfc_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> level_q != '0)
  else $error("pfc_fifo: pop while empty");

  // verilator lint_off CMPCONST
  // The bound is constant when DEPTH + 1 is a power of two.
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level_q <= LEVEL_W'(DEPTH))
  else $error("pfc_fifo: level %0d above depth", level_q);
  // verilator lint_on CMPCONST

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> clear || out_valid && $stable(
      out_data
  ))
  else $error("pfc_fifo: head changed while stalled");

endmodule
