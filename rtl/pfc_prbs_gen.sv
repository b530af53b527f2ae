// PRBS source that feeds the encoder path one information step per handshake.
module pfc_prbs_gen #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic srst,

    // Configuration
    input logic        enable,
    input logic [ 1:0] sel,
    input logic [30:0] seed,
    input logic [15:0] marker_period,

    // Open encoder frame
    input logic                      open_valid,  // the encoder path wants an information step
    input logic                      open_first,
    input logic                      open_last,
    input logic [pfc_pkg::TAG_W-1:0] open_tag,
    input logic                      open_drop,   // the input discards beats up to TLAST

    // Information stream
    output logic [CFG.lanes-1:0] tdata,
    output logic                 tuser,
    output logic                 tlast,
    output logic                 tvalid,
    input  logic                 tready
);

  localparam int unsigned LANES = CFG.lanes;

  logic [30:0] state_q;
  logic [15:0] marker_count_q;
  logic [LANES-1:0] step_bits;
  logic [30:0] step_next;
  logic [15:0] marker_index;
  logic [15:0] marker_index_next;
  logic step_taken;

  pfc_prbs_step #(
      .LANES(LANES)
  ) u_step (
      .sel(sel),
      .load(open_first),
      .seed(seed),
      .tag(open_tag),
      .state(state_q),
      .bits(step_bits),
      .next_state(step_next)
  );

  // MARKERS
  assign marker_index = open_first ? 16'd0 : marker_count_q;
  assign marker_index_next = (marker_index + 16'd1 == marker_period) ? 16'd0 : marker_index + 16'd1;

  // STREAM
  // A dropping input gets one empty TLAST beat so that it comes back to a frame start.
  assign tvalid = enable && !srst && (open_drop || open_valid);
  assign tdata = open_drop ? '0 : step_bits;
  assign tuser = !open_drop && marker_period != 16'd0 && marker_index == 16'd0;
  assign tlast = open_drop || open_last;
  assign step_taken = tvalid && tready && !open_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
      marker_count_q <= '0;
    end else if (step_taken) begin
      state_q <= step_next;
      marker_count_q <= marker_index_next;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_stable :
  assert property (@(posedge clk) disable iff (assert_off || !enable || srst)
    tvalid && !tready && !open_drop |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ));
  a_state_nonzero :
  assert property (@(posedge clk) disable iff (assert_off) step_taken |=> state_q != '0);
`endif

endmodule
