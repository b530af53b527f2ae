// Single-port RAM, one access per cycle, read data one cycle later.
module pfc_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
`ifdef PFC_ASAP7_MACROS
  localparam int unsigned FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_LIMIT;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_model

    // BEHAVIORAL ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macro

    // MACRO SHAPE
    // Shallow arrays take 64x256 tiles, mid-depth ones 128x64, and deep
    // ones a column of 256-word tiles, narrow or wide by the data width.
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : 256;
    localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 64) ? 256 :
                                          (MACRO_DEPTH == 128) ? 64 :
                                          (WIDTH > 64) ? 256 : 32;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row_sel;
    logic [PADDED_W-1:0] wdata_padded;
    logic [ROWS-1:0][PADDED_W-1:0] row_rdata;
    // verilator lint_off UNUSEDSIGNAL
    // The last column of tiles can be wider than the data.
    logic [PADDED_W-1:0] rdata_padded;
    // verilator lint_on UNUSEDSIGNAL
    logic read_q;
    logic [ROW_W-1:0] row_q;
    logic [WIDTH-1:0] rdata_hold_q;

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row_sel = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row_sel = '0;
    end

    assign wdata_padded = PADDED_W'(wdata);

    // TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      assign row_en = en && (row_sel == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO_WIDTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end

    // READ HOLD
    // The macro output changes on a write and goes unknown while ce_in is
    // low, so the last read word is kept in flops to hold rdata.
    always_ff @(posedge clk) begin
      read_q <= en && !we;
      if (en && !we) begin
        row_q <= row_sel;
      end
      if (read_q) begin
        rdata_hold_q <= rdata_padded[WIDTH-1:0];
      end
    end

    assign rdata_padded = row_rdata[row_q];
    assign rdata = read_q ? rdata_padded[WIDTH-1:0] : rdata_hold_q;

  end

endmodule
