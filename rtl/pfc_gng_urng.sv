// Combined Tausworthe generator (taus88) that gives one 32-bit uniform per cycle.
module pfc_gng_urng #(
    parameter int unsigned STREAM = 0
) (
    input  logic        clk,
    input  logic        seed_load,
    input  logic [31:0] seed,
    output logic [31:0] uniform
);

  typedef logic [2:0][31:0] state_t;

  // Each component gets one forced high bit, so no seed gives a state below
  // the minimum of its component (2, 8 and 16). A step drops the low bits of
  // every component (1, 3 and 4 bits), so the first word takes the seed
  // rotated left by one to keep seed bit 0.
  function automatic state_t seeded(input logic [31:0] value);
    state_t mask;
    state_t result;
    mask = pfc_gng_table::seed_mask(STREAM);
    result[0] = ({value[30:0], value[31]} ^ mask[0]) | 32'h8000_0000;
    result[1] = (value ^ mask[1]) | 32'h4000_0000;
    result[2] = (value ^ mask[2]) | 32'h2000_0000;
    return result;
  endfunction

  state_t state_q;
  state_t state_next;

  // STEP
  always_comb begin
    state_next[0] = {state_q[0][19:1], 13'd0} ^ {19'd0, state_q[0][31:19] ^ state_q[0][18:6]};
    state_next[1] = {state_q[1][27:3], 7'd0} ^ {25'd0, state_q[1][31:25] ^ state_q[1][29:23]};
    state_next[2] = {state_q[2][14:4], 21'd0} ^ {11'd0, state_q[2][31:11] ^ state_q[2][28:8]};
  end

  // The state is data and has no reset, and the parent loads it at the first
  // edge after a reset.
  always_ff @(posedge clk) begin
    if (seed_load) begin
      state_q <= seeded(seed);
    end else begin
      state_q <= state_next;
    end
  end

  assign uniform = state_q[0] ^ state_q[1] ^ state_q[2];

endmodule
