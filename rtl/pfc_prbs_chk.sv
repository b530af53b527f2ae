// PRBS checker on decoded out with per-frame reseeding and saturating error counts.
module pfc_prbs_chk #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic srst,

    // Configuration
    input logic        enable,
    input logic [ 1:0] sel,
    input logic [30:0] seed,
    input logic        clear,

    // Decoded beat at its handshake
    input logic                       beat_valid,
    input logic [      CFG.lanes-1:0] beat_data,
    input logic                       beat_sof,
    input logic                       beat_err,
    input logic                       beat_last,
    input logic [pfc_pkg::WAIT_W-1:0] beat_wait,
    input logic [ pfc_pkg::TAG_W-1:0] beat_tag,

    // Live counts
    output logic [47:0] bits_count,
    output logic [47:0] errors_count,
    output logic [47:0] frames_count,
    output logic        in_frame
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned ERR_W = $clog2(LANES + 1);
  localparam logic [47:0] COUNT_MAX = '1;

  // CAPTURE
  logic capture_valid;
  logic [LANES-1:0] capture_data;
  logic capture_sof;
  logic capture_err;
  logic capture_last;
  logic capture_close;  // closing beat, no decoded step
  logic [pfc_pkg::TAG_W-1:0] capture_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
      capture_data  <= '0;
      capture_sof   <= 1'b0;
      capture_err   <= 1'b0;
      capture_last  <= 1'b0;
      capture_close <= 1'b0;
      capture_tag   <= '0;
    end else begin
      capture_valid <= beat_valid && enable;
      if (beat_valid) begin
        capture_data  <= beat_data;
        capture_sof   <= beat_sof;
        capture_err   <= beat_err;
        capture_last  <= beat_last;
        capture_close <= beat_err && (&beat_wait);
        capture_tag   <= beat_tag;
      end
    end
  end

  // COMPARE
  logic open_q;
  logic [30:0] state_q;
  logic [LANES-1:0] expected;
  logic [30:0] expected_next;
  logic framed;
  logic compare_valid;
  logic compare_start;
  logic compare_end;
  logic compare_err;
  logic compare_taken;
  logic [LANES-1:0] compare_diff;

  pfc_prbs_step #(
      .LANES(LANES)
  ) u_step (
      .sel(sel),
      .load(capture_sof),
      .seed(seed),
      .tag(capture_tag),
      .state(state_q),
      .bits(expected),
      .next_state(expected_next)
  );

  assign framed = capture_valid && (capture_sof || open_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      state_q <= '0;
      compare_valid <= 1'b0;
      compare_start <= 1'b0;
      compare_end <= 1'b0;
      compare_err <= 1'b0;
      compare_taken <= 1'b0;
      compare_diff <= '0;
    end else begin
      if (srst || !enable) begin
        open_q <= 1'b0;
      end else if (framed) begin
        open_q <= !capture_last;
      end
      if (framed) begin
        state_q <= expected_next;
      end
      compare_valid <= framed;
      compare_start <= framed && capture_sof;
      compare_end   <= framed && capture_last;
      compare_err   <= framed && capture_err;
      compare_taken <= framed && !capture_close;
      compare_diff  <= (framed && !capture_close) ? capture_data ^ expected : '0;
    end
  end

  assign in_frame = open_q;

  // TALLY
  logic bad_q;
  logic bad_now;
  logic tally_bits;
  logic tally_frame;
  logic [ERR_W-1:0] tally_errors;
  logic [ERR_W-1:0] diff_count;

  always_comb begin
    diff_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      diff_count = diff_count + ERR_W'(compare_diff[lane]);
    end
  end

  assign bad_now = (!compare_start && bad_q) || compare_err || (|compare_diff);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= 1'b0;
      tally_bits <= 1'b0;
      tally_frame <= 1'b0;
      tally_errors <= '0;
    end else begin
      if (compare_valid) begin
        bad_q <= bad_now && !compare_end;
      end
      tally_bits   <= compare_taken;
      tally_frame  <= compare_end && bad_now;
      tally_errors <= diff_count;
    end
  end

  // COUNTERS
  // A clear and a tally in one cycle leave the tally.
  function automatic logic [47:0] saturate_add(input logic [47:0] base, input logic [47:0] amount);
    logic [48:0] sum;
    sum = {1'b0, base} + {1'b0, amount};
    return sum[48] ? COUNT_MAX : sum[47:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_count   <= '0;
      errors_count <= '0;
      frames_count <= '0;
    end else begin
      bits_count   <= saturate_add(clear ? '0 : bits_count, tally_bits ? 48'(LANES) : '0);
      errors_count <= saturate_add(clear ? '0 : errors_count, 48'(tally_errors));
      frames_count <= saturate_add(clear ? '0 : frames_count, 48'(tally_frame));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_taken_framed :
  assert property (@(posedge clk) disable iff (assert_off) compare_taken |-> compare_valid);
  a_diff_only_taken :
  assert property (@(posedge clk) disable iff (assert_off) !compare_taken |-> compare_diff == '0);
  a_state_nonzero :
  assert property (@(posedge clk) disable iff (assert_off) compare_valid |-> state_q != '0);
`endif

endmodule
