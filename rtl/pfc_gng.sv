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
  localparam int unsigned PRODUCT_W = MAGNITUDE_W + 16;
  localparam int unsigned SHIFT = 15;  // 2^-11 times 2^-8 down to 2^-4
  // The seeded state gives the first uniform, which is dropped because it is
  // a plain function of the seed. Three core stages and the scale stage follow.
  localparam int unsigned FILL = 5;
  localparam int unsigned FILL_W = $clog2(FILL + 1);

  if (SAMPLES > pfc_gng_table::STREAMS) begin : g_stream_check
    $error("pfc_gng: the table holds seed masks for %0d streams only", pfc_gng_table::STREAMS);
  end

  // REFILL COUNT
  logic [FILL_W-1:0] fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (seed_load) begin
      fill_q <= '0;
    end else if (enable && fill_q != FILL_W'(FILL)) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign noise_valid = enable && fill_q == FILL_W'(FILL);

  // SAMPLES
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
        .rst_n(rst_n),
        .enable(enable),
        .seed_load(seed_load),
        .seed(seed),
        .uniform(uniform)
    );

    pfc_gng_icdf u_icdf (
        .clk(clk),
        .enable(enable),
        .uniform(uniform),
        .sign(sign),
        .magnitude(magnitude)
    );

    // Rounding never leaves 15 bits, because the largest magnitude code times
    // the largest scale is below 2^30, so no saturation stage is needed.
    assign product = magnitude * scale;
    assign rounded = 16'((product + PRODUCT_W'(1 << (SHIFT - 1))) >> SHIFT);

    always_ff @(posedge clk) begin
      if (enable) noise[i] <= sign ? -rounded : rounded;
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
  assert property (@(posedge clk) disable iff (assert_off) seed_load |=> !noise_valid)
  else $error("pfc_gng: noise valid straight after a seed load");

  a_fill_range :
  assert property (@(posedge clk) disable iff (assert_off) fill_q <= FILL_W'(FILL))
  else $error("pfc_gng: refill count out of range");

  for (genvar i = 0; i < SAMPLES; i++) begin : g_check
    a_rounded_range :
    assert property (@(posedge clk) disable iff (assert_off) !g_sample[i].rounded[15])
    else $error("pfc_gng: sample %0d out of range", i);
  end
`endif

endmodule
