// Stand-in for the noise generator with its port list, for the test-path unit test only.
module pfc_gng #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         enable,
    input  logic                         seed_load,
    input  logic [           31:0]       seed,
    input  logic [           15:0]       scale,
    output logic                         noise_valid,
    output logic [2*CFG.lanes-1:0][15:0] noise
);

  localparam int unsigned FILL = 3;

  logic [31:0] state;
  logic [ 1:0] fill;

  function automatic logic [31:0] xorshift(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= 32'h1;
      fill  <= '0;
    end else if (seed_load) begin
      state <= (seed == 0) ? 32'h1 : seed;
      fill  <= '0;
    end else if (enable) begin
      state <= xorshift(state);
      if (fill != 2'(FILL)) fill <= fill + 2'd1;
    end
  end

  assign noise_valid = enable && fill == 2'(FILL);

  // Samples of every magnitude, so that the loopback saturates in both directions.
  always_comb begin
    logic [31:0] mix;
    mix = state ^ {16'h0, scale};
    for (int j = 0; j < 2 * CFG.lanes; j++) begin
      mix = xorshift(mix + 32'(j));
      noise[j] = 16'($signed(mix[15:0]) >>> mix[19:16]);
    end
  end

endmodule
