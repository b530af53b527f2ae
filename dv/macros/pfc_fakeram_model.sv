// Behavioral model of a one-port fakeram7 macro.
module pfc_fakeram_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 21
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // The output is driven unknown after every cycle without a read, write
  // cycles included, so that a user relying on it is caught. Verilator
  // turns the X into random bits under --x-assign unique.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
