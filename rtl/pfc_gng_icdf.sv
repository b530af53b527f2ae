// Piecewise-quadratic inverse CDF of the half-normal, from one 32-bit uniform to a signed sample.
module pfc_gng_icdf
  import pfc_gng_table::*;
(
    input  logic                   clk,
    input  logic                   enable,
    input  logic [           31:0] uniform,
    output logic                   sign,
    output logic [MAGNITUDE_W-1:0] magnitude  // unit normal, LSB 2^-11
);

  localparam int unsigned ADDRESS_W = 31;
  localparam int unsigned OCTAVE_W = 5;
  localparam int unsigned KEY_W = SUB_W + OFFSET_W;
  localparam int unsigned Y_W = C0_W;
  localparam int unsigned CURVE_W = C2_W + HIGH_W;

  // SEGMENT SELECT
  logic [ADDRESS_W-1:0] address;
  logic [ OCTAVE_W-1:0] octave;
  // verilator lint_off UNUSEDSIGNAL
  // The leading one and the bits below the key are dropped.
  logic [ADDRESS_W-1:0] normalized;
  // verilator lint_on UNUSEDSIGNAL
  logic                 sign_s1_q;
  logic [ OCTAVE_W-1:0] octave_s1_q;
  logic [    KEY_W-1:0] key_s1_q;

  assign address = uniform[ADDRESS_W-1:0];

  // The octave is the leading-zero count, and 31 marks the all-zero address.
  always_comb begin
    octave = OCTAVE_W'(ADDRESS_W);
    for (int b = 0; b < ADDRESS_W; b++) begin
      if (address[b]) octave = OCTAVE_W'(ADDRESS_W - 1 - b);
    end
  end

  assign normalized = address << octave;

  always_ff @(posedge clk) begin
    if (enable) begin
      sign_s1_q   <= uniform[31];
      octave_s1_q <= octave;
      key_s1_q    <= normalized[ADDRESS_W-2-:KEY_W];
    end
  end

  // COEFFICIENTS AND SLOPE
  coeff_t                coeff_s1;
  logic   [OFFSET_W-1:0] offset_s1;
  // verilator lint_off UNUSEDSIGNAL
  logic   [ CURVE_W-1:0] curve_s1;
  // verilator lint_on UNUSEDSIGNAL
  logic                  sign_s2_q;
  logic   [    C0_W-1:0] c0_s2_q;
  logic   [    C1_W-1:0] slope_s2_q;
  logic   [OFFSET_W-1:0] offset_s2_q;

  assign coeff_s1  = coeff({octave_s1_q, key_s1_q[KEY_W-1-:SUB_W]});
  assign offset_s1 = key_s1_q[OFFSET_W-1:0];
  assign curve_s1  = coeff_s1.c2 * offset_s1[OFFSET_W-1-:HIGH_W];

  always_ff @(posedge clk) begin
    if (enable) begin
      sign_s2_q   <= sign_s1_q;
      c0_s2_q     <= coeff_s1.c0;
      slope_s2_q  <= coeff_s1.c1 - C1_W'(curve_s1[CURVE_W-1:HIGH_W]);
      offset_s2_q <= offset_s1;
    end
  end

  // VALUE
  // verilator lint_off UNUSEDSIGNAL
  logic [C1_W+OFFSET_W-1:0] product_s2;
  logic [          Y_W-1:0] y_s2;
  // verilator lint_on UNUSEDSIGNAL
  logic                     sign_s3_q;
  logic [  MAGNITUDE_W-1:0] magnitude_s3_q;

  assign product_s2 = slope_s2_q * offset_s2_q;
  assign y_s2 = c0_s2_q - Y_W'(product_s2[C1_W+OFFSET_W-1:OFFSET_W]);

  always_ff @(posedge clk) begin
    if (enable) begin
      sign_s3_q      <= sign_s2_q;
      magnitude_s3_q <= y_s2[Y_W-1:GUARD_W];
    end
  end

  assign sign = sign_s3_q;
  assign magnitude = magnitude_s3_q;

endmodule
