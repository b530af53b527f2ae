// Piecewise-quadratic inverse CDF of the half-normal, from one 32-bit uniform to a signed sample.
module pfc_gng_icdf
  import pfc_gng_table::*;
(
    input  logic                   clk,
    input  logic [           31:0] uniform,
    output logic                   sign,
    output logic [MAGNITUDE_W-1:0] magnitude  // unit normal, LSB 2^-11
);

  localparam int unsigned ADDRESS_W = 31;
  localparam int unsigned OCTAVE_W = 5;
  localparam int unsigned KEY_W = SUB_W + OFFSET_W;
  localparam int unsigned Y_W = C0_W;
  localparam int unsigned CURVE_W = C2_W + HIGH_W;
  localparam int unsigned PRODUCT_W = C1_W + OFFSET_W;

  // The partial products below column PRODUCT_CUT are left out. The table is
  // fitted to this sum, so no correction term is added.
  function automatic logic [PRODUCT_W-1:0] truncated_product(input logic [C1_W-1:0] slope,
                                                             input logic [OFFSET_W-1:0] offset);
    logic [PRODUCT_W-1:0] sum;
    sum = '0;
    for (int b = 0; b < OFFSET_W; b++) begin
      sum += (PRODUCT_W'(slope & {C1_W{offset[b]}}) << b) & ~PRODUCT_W'((1 << PRODUCT_CUT) - 1);
    end
    return sum;
  endfunction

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
    sign_s1_q   <= uniform[31];
    octave_s1_q <= octave;
    key_s1_q    <= normalized[ADDRESS_W-2-:KEY_W];
  end

  // COEFFICIENTS AND SLOPE
  logic         [ INDEX_W-1:0] index_s1;
  slope_coeff_t                coeff_s1;
  logic         [OFFSET_W-1:0] offset_s1;
  // verilator lint_off UNUSEDSIGNAL
  logic         [ CURVE_W-1:0] curve_s1;
  // verilator lint_on UNUSEDSIGNAL
  logic                        sign_s2_q;
  logic         [ INDEX_W-1:0] index_s2_q;
  logic         [    C1_W-1:0] slope_s2_q;
  logic         [OFFSET_W-1:0] offset_s2_q;

  assign index_s1  = {octave_s1_q, key_s1_q[KEY_W-1-:SUB_W]};
  assign coeff_s1  = slope_coeff(index_s1);
  assign offset_s1 = key_s1_q[OFFSET_W-1:0];
  assign curve_s1  = coeff_s1.c2 * offset_s1[OFFSET_W-1-:HIGH_W];

  always_ff @(posedge clk) begin
    sign_s2_q   <= sign_s1_q;
    index_s2_q  <= index_s1;
    slope_s2_q  <= coeff_s1.c1 - C1_W'(curve_s1[CURVE_W-1:HIGH_W]);
    offset_s2_q <= offset_s1;
  end

  // VALUE
  // The c0 table is read here, beside the multiply, so that stage 2 holds the
  // 7-bit index rather than the 17-bit coefficient.
  logic [       C0_W-1:0] c0_s2;
  // verilator lint_off UNUSEDSIGNAL
  logic [  PRODUCT_W-1:0] product_s2;
  logic [        Y_W-1:0] y_s2;
  // verilator lint_on UNUSEDSIGNAL
  logic                   sign_s3_q;
  logic [MAGNITUDE_W-1:0] magnitude_s3_q;

  assign c0_s2 = base_coeff(index_s2_q);
  assign product_s2 = truncated_product(slope_s2_q, offset_s2_q);
  assign y_s2 = c0_s2 - Y_W'(product_s2[PRODUCT_W-1:OFFSET_W]);

  always_ff @(posedge clk) begin
    sign_s3_q      <= sign_s2_q;
    magnitude_s3_q <= y_s2[Y_W-1:GUARD_W];
  end

  assign sign = sign_s3_q;
  assign magnitude = magnitude_s3_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checked on stage 1, because every bit pattern there is a legal segment
  // and offset, while the later stages start from arbitrary contents.
  logic [     C1_W-1:0] slope_check;
  // verilator lint_off UNUSEDSIGNAL
  logic [PRODUCT_W-1:0] product_check;
  // verilator lint_on UNUSEDSIGNAL
  assign slope_check   = coeff_s1.c1 - C1_W'(curve_s1[CURVE_W-1:HIGH_W]);
  assign product_check = truncated_product(slope_check, offset_s1);

  a_slope_no_borrow :
  assert property (@(posedge clk) coeff_s1.c1 >= C1_W'(curve_s1[CURVE_W-1:HIGH_W]))
  else $error("pfc_gng_icdf: negative slope in segment %0d", index_s1);

  a_value_no_borrow :
  assert property (@(posedge clk) base_coeff(index_s1) >= Y_W'(product_check[PRODUCT_W-1:OFFSET_W]))
  else $error("pfc_gng_icdf: negative value in segment %0d", index_s1);
`endif

endmodule
