// Loopback from coded beats to LLR beats through BPSK, added noise and 6-bit quantization.
module pfc_bist_lb #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic flush,  // drops the beats in flight

    // Configuration
    input logic [7:0] k,  // unsigned Q4.4

    // Coded beat and its noise
    input logic                                coded_valid,
    input logic [       2*CFG.lanes-1:0]       coded_tdata,
    input logic [pfc_pkg::PK_USER_W-1:0]       coded_tuser,
    input logic                                coded_tlast,
    input logic [       2*CFG.lanes-1:0][15:0] noise,        // 1/16 LLR units, already gated

    // LLR beat
    output logic                                  llr_tvalid,
    output logic [2*CFG.lanes*pfc_pkg::LLR_W-1:0] llr_tdata,
    output logic [        pfc_pkg::PK_USER_W-1:0] llr_tuser,
    output logic                                  llr_tlast
);

  localparam int unsigned SAMPLES = 2 * CFG.lanes;
  localparam int unsigned LLR_W = pfc_pkg::LLR_W;
  localparam int unsigned SUM_W = 18;
  localparam int unsigned LLR_MAX = 31;

  // CAPTURE
  logic capture_valid;
  logic [SAMPLES-1:0] capture_bits;
  logic [pfc_pkg::PK_USER_W-1:0] capture_tuser;
  logic capture_tlast;
  logic [SAMPLES-1:0][15:0] capture_noise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
      capture_bits  <= '0;
      capture_tuser <= '0;
      capture_tlast <= 1'b0;
      capture_noise <= '0;
    end else begin
      capture_valid <= coded_valid && !flush;
      if (coded_valid) begin
        capture_bits  <= coded_tdata;
        capture_tuser <= coded_tuser;
        capture_tlast <= coded_tlast;
        capture_noise <= noise;
      end
    end
  end

  // QUANTIZE
  // The sum is rounded half up by adding 8 before the shift by four.
  logic [SAMPLES-1:0][LLR_W-1:0] quantized;

  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      logic signed [SUM_W-1:0] sum;
      logic signed [SUM_W-5:0] rounded;
      sum = (capture_bits[j] ? -$signed(SUM_W'(k)) : $signed(SUM_W'(k))) +
          $signed({{(SUM_W - 16) {capture_noise[j][15]}}, capture_noise[j]}) + SUM_W'(8);
      rounded = (SUM_W - 4)'(sum >>> 4);
      if (rounded > $signed((SUM_W - 4)'(LLR_MAX))) begin
        quantized[j] = LLR_W'(LLR_MAX);
      end else if (rounded < -$signed((SUM_W - 4)'(LLR_MAX))) begin
        quantized[j] = LLR_W'(-LLR_MAX);
      end else begin
        quantized[j] = rounded[LLR_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_tvalid <= 1'b0;
      llr_tdata  <= '0;
      llr_tuser  <= '0;
      llr_tlast  <= 1'b0;
    end else begin
      llr_tvalid <= capture_valid && !flush;
      if (capture_valid) begin
        llr_tdata <= quantized;
        llr_tuser <= capture_tuser;
        llr_tlast <= capture_tlast;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  for (genvar j = 0; j < SAMPLES; j++) begin : g_range
    a_range :
    assert property (@(posedge clk) disable iff (assert_off)
      capture_valid |-> quantized[j] != LLR_W'(1 << (LLR_W - 1)));
  end
  a_llr_follows_capture :
  assert property (@(posedge clk) disable iff (assert_off) llr_tvalid |-> $past(capture_valid));
`endif

endmodule
