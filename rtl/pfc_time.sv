// Fixed delay line that carries each decoder step's side information beside pfc_dec_core.
module pfc_time #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type ctx_t = pfc_pkg::pfc_types#(CFG)::ctx_t,
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter type lane_bits_t = pfc_pkg::pfc_types#(CFG)::lane_bits_t,
    parameter int unsigned DELAY = pfc_pkg::dec_latency(CFG) - pfc_pkg::L_TAIL
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic srst,

    input logic      in_valid,
    input llr_step_t in_step,
    input logic      in_close,          // frame closed after its last issued step
    input logic      in_close_overrun,
    input logic      in_short,
    input logic      in_long,
    input logic      in_overrun,
    input logic      in_underrun,

    output logic                             out_valid,
    output ctx_t                             out_ctx,
    output logic                             out_marker,
    output logic       [pfc_pkg::WAIT_W-1:0] out_wait,
    output lane_bits_t                       out_chan_u,         // sign of the channel LLR
    output lane_bits_t                       out_chan_v,
    output logic                             out_close,
    output logic                             out_close_overrun,
    output logic                             out_short,
    output logic                             out_long,
    output logic                             out_overrun,
    output logic                             out_underrun
);

  // The lint tool loses class parameters that reach a child instance, so the
  // word width is summed from the configuration and checked against $bits.
  localparam int unsigned RECORD_W = pfc_pkg::clog2_min1(CFG.cmpl_depth);
  localparam int unsigned PHASE_W = pfc_pkg::clog2_min1(CFG.t_max);
  localparam int unsigned M_W = $clog2(CFG.m_max + 1);
  localparam int unsigned PROC_W = $clog2(CFG.num_proc + 1);
  localparam int unsigned CTX_W = pfc_pkg::TAG_W + RECORD_W + 5 + PHASE_W + pfc_pkg::PERIOD_W +
      M_W + PROC_W + pfc_pkg::OFS_W + 7;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned WAIT_W = pfc_pkg::WAIT_W;
  localparam int unsigned ADDR_W = $clog2(DELAY);
  localparam int unsigned FILL_W = $clog2(DELAY + 1);

  typedef struct packed {
    logic              valid;
    logic              close;
    logic              close_overrun;
    logic              short_frame;
    logic              long_frame;
    logic              overrun;
    logic              underrun;
    logic              marker;
    logic [WAIT_W-1:0] wait_cycles;
    logic [LANES-1:0]  chan_u;
    logic [LANES-1:0]  chan_v;
    ctx_t              ctx;
  } entry_t;

  localparam int unsigned ENTRY_W = 8 + WAIT_W + 2 * LANES + CTX_W;

  entry_t               wr_entry;
  entry_t               rd_entry;
  logic   [ ADDR_W-1:0] wr_addr_q;
  logic   [ ADDR_W-1:0] rd_addr_q;
  logic   [ FILL_W-1:0] fill_q;
  logic                 filled;
  logic   [ENTRY_W-1:0] rd_word;

  // ENTRY
  always_comb begin
    wr_entry = '0;
    wr_entry.valid = in_valid;
    wr_entry.close = in_close;
    wr_entry.close_overrun = in_close_overrun;
    wr_entry.short_frame = in_short;
    wr_entry.long_frame = in_long;
    wr_entry.overrun = in_overrun;
    wr_entry.underrun = in_underrun;
    wr_entry.marker = in_step.marker;
    wr_entry.wait_cycles = in_step.wait_cycles;
    wr_entry.ctx = in_step.ctx;
    for (int lane = 0; lane < LANES; lane++) begin
      wr_entry.chan_u[lane] = in_step.llr_u[lane][pfc_pkg::LLR_W-1];
      wr_entry.chan_v[lane] = in_step.llr_v[lane][pfc_pkg::LLR_W-1];
    end
  end

  // RING POINTERS
  // The ring has DELAY words and is read one word ahead of the write, so the
  // word read in a cycle is never the one written in it. The read pointer
  // is a register of its own because each pointer drives the address of
  // every RAM tile.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q <= '0;
    end else if (wr_addr_q == ADDR_W'(DELAY - 1)) begin
      wr_addr_q <= '0;
    end else begin
      wr_addr_q <= wr_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_addr_q <= ADDR_W'(1);
    end else if (rd_addr_q == ADDR_W'(DELAY - 1)) begin
      rd_addr_q <= '0;
    end else begin
      rd_addr_q <= rd_addr_q + 1'b1;
    end
  end

  // FILL GATE
  // Words written before the last reset may still sit in the ring, so every
  // control bit stays low until the ring has been rewritten once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (srst) begin
      fill_q <= '0;
    end else if (fill_q != FILL_W'(DELAY)) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign filled = (fill_q == FILL_W'(DELAY));

  // STORAGE
  pfc_ram_1r1w #(
      .DEPTH(DELAY),
      .WIDTH(ENTRY_W),
      .READ_HOLD(1'b0)
  ) u_ram (
      .clk  (clk),
      .we   (1'b1),
      .waddr(wr_addr_q),
      .wdata(wr_entry),
      .re   (1'b1),
      .raddr(rd_addr_q),
      .rdata(rd_word)
  );

  assign rd_entry = filled ? entry_t'(rd_word) : '0;

  // OUTPUTS
  assign out_valid = rd_entry.valid;
  assign out_ctx = rd_entry.ctx;
  assign out_marker = rd_entry.marker;
  assign out_wait = rd_entry.wait_cycles;
  assign out_chan_u = rd_entry.chan_u;
  assign out_chan_v = rd_entry.chan_v;
  assign out_close = rd_entry.close;
  assign out_close_overrun = rd_entry.close_overrun;
  assign out_short = rd_entry.short_frame;
  assign out_long = rd_entry.long_frame;
  assign out_overrun = rd_entry.overrun;
  assign out_underrun = rd_entry.underrun;

  // ASSERTIONS
  initial begin
    assert ($bits(entry_t) == ENTRY_W)
    else $fatal(1, "pfc_time: entry width %0d, expected %0d", $bits(entry_t), ENTRY_W);
    assert (DELAY >= 2)
    else $fatal(1, "pfc_time: DELAY %0d below 2", DELAY);
  end

  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_addr_q == ((wr_addr_q == ADDR_W'(DELAY - 1)) ? '0 : wr_addr_q + 1'b1));

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {out_valid, out_close, out_marker, out_ctx.first, out_ctx.last, out_ctx.tail}
  ))
  else $error("pfc_time: unknown control bit at the output");

endmodule
