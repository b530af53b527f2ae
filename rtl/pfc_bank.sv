// Single-port memory bank shared by several requesters, one access per cycle.
module pfc_bank #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 256,
    parameter int unsigned PORTS = 2,
    parameter bit READ_HOLD = 1'b1  // rdata held after the cycle that follows a read
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [PORTS-1:0]                    req,
    input  logic [PORTS-1:0]                    we,
    input  logic [PORTS-1:0][$clog2(DEPTH)-1:0] addr,
    input  logic [PORTS-1:0][        WIDTH-1:0] wdata,
    output logic [WIDTH-1:0]                    rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic [ PORTS-1:0] grant;
  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ WIDTH-1:0] ram_wdata;

  // PORT MUX
  // The lowest requesting port wins if two ever meet, which the assertion
  // below rules out in a correct design.
  assign grant = req & (~req + PORTS'(1));

  always_comb begin
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    for (int port = 0; port < PORTS; port++) begin
      ram_we    = ram_we | (grant[port] & we[port]);
      ram_addr  = ram_addr | ({ADDR_W{grant[port]}} & addr[port]);
      ram_wdata = ram_wdata | ({WIDTH{grant[port]}} & wdata[port]);
    end
  end

  assign ram_en = |req;

  pfc_ram_sp #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .READ_HOLD(READ_HOLD)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(rdata)
  );

  // ASSERTIONS
  // The proof tools take only a one-expression immediate form.
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      assert ((req & (req - PORTS'(1))) == '0);
    end
  end
`else
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req))
  else $error("pfc_bank: requests %b meet in one cycle", req);
`endif

endmodule
