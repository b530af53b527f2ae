// Gaussian noise generator with one sample per coded bit of a beat.
module pfc_gng #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         enable,
    input  logic                         seed_load,
    input  logic [           31:0]       seed,
    input  logic [           15:0]       scale,        // Q8.8, K*sigma in LLR units
    output logic                         noise_valid,
    output logic [2*CFG.lanes-1:0][15:0] noise         // LSB 1/16 LLR unit
);

  localparam int unsigned SAMPLES = 2 * CFG.lanes;
  localparam int unsigned MAGNITUDE_W = pfc_gng_table::MAGNITUDE_W;
  localparam int unsigned MANTISSA_W = 10;  // scale rounded to 10 significant bits
  localparam int unsigned EXPONENT_W = 4;
  localparam int unsigned PRODUCT_W = MAGNITUDE_W + MANTISSA_W + 1;
  localparam int unsigned SCALE_CUT = 11;  // product columns left out of the sum
  localparam int unsigned BASE_SHIFT = 9;  // 2^-11 times the mantissa LSB, down to 2^-4
  // The seeded state gives the first uniform, which is dropped because it is
  // a plain function of the seed. Three core stages and the scale stage follow.
  localparam int unsigned FILL = 5;
  localparam int unsigned FILL_W = $clog2(FILL + 1);

  if (SAMPLES > pfc_gng_table::STREAMS) begin : g_stream_check
    $error("pfc_gng: the table holds seed masks for %0d streams only", pfc_gng_table::STREAMS);
  end

  // REFILL COUNT
  // The generator states have no reset. The first edge after a reset loads
  // seed 0 in their place.
  logic              boot_q;
  logic              load;
  logic [      31:0] load_seed;
  logic [FILL_W-1:0] fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_q <= 1'b1;
    end else begin
      boot_q <= 1'b0;
    end
  end

  assign load = seed_load || boot_q;
  assign load_seed = seed_load ? seed : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (load) begin
      fill_q <= '0;
    end else if (fill_q != FILL_W'(FILL)) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign noise_valid = enable && fill_q == FILL_W'(FILL);

  // SCALE NORMALIZATION
  // Shared by every sample. The scale is split into a rounded 10-bit mantissa
  // and a shift, and the bias holds the rounding constant of that shift plus
  // the expected value of the partial products that the samples leave out.
  logic [                    15:0] normalized;
  logic [          EXPONENT_W-1:0] exponent;
  logic [            MANTISSA_W:0] rounded_mantissa;
  logic [          MANTISSA_W-1:0] mantissa;
  logic [$clog2(MANTISSA_W+1)-1:0] weight;
  logic [           PRODUCT_W-1:0] bias;
  logic [          MANTISSA_W-1:0] mantissa_q;
  logic [          EXPONENT_W-1:0] exponent_q;
  logic [           PRODUCT_W-1:0] bias_q;

  // The exponent is the leading-zero count, and 15 for a zero scale.
  always_comb begin
    exponent = EXPONENT_W'(15);
    for (int b = 1; b < 16; b++) begin
      if (scale[b]) exponent = EXPONENT_W'(15 - b);
    end
  end

  assign normalized = scale << exponent;
  assign rounded_mantissa = {1'b0, normalized[15-:MANTISSA_W]} + (MANTISSA_W + 1)'(normalized[15-MANTISSA_W]);
  assign mantissa = rounded_mantissa[MANTISSA_W] ? '1 : rounded_mantissa[MANTISSA_W-1:0];
  assign weight = $countones(mantissa);
  assign bias = (((PRODUCT_W'(weight) << SCALE_CUT) - PRODUCT_W'(mantissa)) >> 1)
              + (PRODUCT_W'(1) << (BASE_SHIFT - 1 + 32'(exponent)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mantissa_q <= '0;
      exponent_q <= '0;
      bias_q     <= '0;
    end else begin
      mantissa_q <= mantissa;
      exponent_q <= exponent;
      bias_q     <= bias;
    end
  end

  // SAMPLES
  // Every stage advances at every edge, and enable only gates noise_valid.
  // The library has no enable flip-flop, so a hold would cost a multiplexer
  // on each of the 180 or so registers of a sample.
  for (genvar i = 0; i < SAMPLES; i++) begin : g_sample
    logic [           31:0] uniform;
    logic                   sign;
    logic [MAGNITUDE_W-1:0] magnitude;
    logic [  PRODUCT_W-1:0] product;
    logic [           15:0] rounded;

    pfc_gng_urng #(
        .STREAM(i)
    ) u_urng (
        .clk(clk),
        .seed_load(load),
        .seed(load_seed),
        .uniform(uniform)
    );

    pfc_gng_icdf u_icdf (
        .clk(clk),
        .uniform(uniform),
        .sign(sign),
        .magnitude(magnitude)
    );

    // SCALE MULTIPLY
    // The partial products below column SCALE_CUT are left out, and the bias
    // stands in for their mean. The result never leaves 15 bits, so no
    // saturation stage is needed.
    always_comb begin
      product = bias_q;
      for (int b = 0; b < MANTISSA_W; b++) begin
        product += (PRODUCT_W'(magnitude & {MAGNITUDE_W{mantissa_q[b]}}) << b)
                 & ~PRODUCT_W'((1 << SCALE_CUT) - 1);
      end
    end

    assign rounded = product[PRODUCT_W-1:BASE_SHIFT] >> exponent_q;

    always_ff @(posedge clk) begin
      noise[i] <= sign ? -rounded : rounded;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_valid_needs_enable :
  assert property (@(posedge clk) disable iff (assert_off) noise_valid |-> enable)
  else $error("pfc_gng: noise valid while disabled");

  a_seed_load_refills :
  assert property (@(posedge clk) disable iff (assert_off) load |=> !noise_valid)
  else $error("pfc_gng: noise valid straight after a seed load");

  a_fill_range :
  assert property (@(posedge clk) disable iff (assert_off) fill_q <= FILL_W'(FILL))
  else $error("pfc_gng: refill count out of range");

  for (genvar i = 0; i < SAMPLES; i++) begin : g_check
    a_state_allowed :
    assert property (@(posedge clk) disable iff (assert_off || boot_q)
        g_sample[i].u_urng.state_q[0][31:1] != '0 && g_sample[i].u_urng.state_q[1][31:3] != '0
        && g_sample[i].u_urng.state_q[2][31:4] != '0)
    else $error("pfc_gng: stream %0d reached a forbidden state", i);

    a_rounded_range :
    assert property (@(posedge clk) disable iff (assert_off) !g_sample[i].rounded[15])
    else $error("pfc_gng: sample %0d out of range", i);
  end
`endif

endmodule
