// Single-port RAM, one access per cycle, read data one cycle later.
module pfc_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 256,
`ifdef PFC_ASAP7_LAYOUT
    parameter int unsigned MACRO_MIN_BITS = 512,
`elsif PFC_ASAP7_MACROS
    parameter int unsigned MACRO_MIN_BITS = 4097,
`else
    parameter int unsigned MACRO_MIN_BITS = 0,  // flops only
`endif
    parameter bit READ_HOLD = 1'b1  // rdata held after the cycle that follows a read
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam bit USE_MACRO = (MACRO_MIN_BITS != 0) && (DEPTH * WIDTH >= MACRO_MIN_BITS);

  // MACRO SHAPES
  // Footprints are the LEF outlines in um2 with the 2 um placement halo on
  // every side, so a few small tiles can beat one large one. The 64x256
  // macro is left out because a row of 64x28 tiles is always smaller.
  localparam int unsigned SHAPES = 8;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{21, 25, 28, 64, 32, 34, 256, 39};
  localparam int unsigned FOOTPRINT[SHAPES] = '{145, 171, 186, 530, 569, 595, 3278, 4151};

  function automatic int unsigned pick_shape();
    int unsigned best_cost = '1;
    int unsigned best = 0;
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      int unsigned rows;
      int unsigned columns;
      rows = (DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape];
      columns = (WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape];
      if (rows * columns * FOOTPRINT[shape] < best_cost) begin
        best_cost = rows * columns * FOOTPRINT[shape];
        best = shape;
      end
    end
    return best;
  endfunction

  if (!USE_MACRO) begin : g_model

    // BEHAVIORAL ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    logic [WIDTH-1:0] read_word_q;

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_word_q <= mem[addr];
      end
    end

    if (READ_HOLD) begin : g_hold
      assign rdata = read_word_q;
    end else begin : g_no_hold
      // Without the hold, rdata is unknown after a cycle with no read, as
      // at a macro output, so that a reader that relies on a held word
      // fails in simulation.
      logic read_q;

      always_ff @(posedge clk) begin
        read_q <= en && !we;
      end

`ifdef SYNTHESIS
      assign rdata = read_word_q;
`else
      assign rdata = read_q ? read_word_q : 'x;
`endif
    end

  end else begin : g_macro

    localparam int unsigned SHAPE = pick_shape();
    localparam int unsigned MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int unsigned MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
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

        case (SHAPE)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    // READ HOLD
    // The macro output changes on a write and goes unknown while ce_in is
    // low, so a reader that looks later gets the last read word from flops.
    always_ff @(posedge clk) begin
      read_q <= en && !we;
      if (en && !we) begin
        row_q <= row_sel;
      end
    end

    assign rdata_padded = row_rdata[row_q];

    if (READ_HOLD) begin : g_hold
      logic [WIDTH-1:0] rdata_hold_q;

      always_ff @(posedge clk) begin
        if (read_q) begin
          rdata_hold_q <= rdata_padded[WIDTH-1:0];
        end
      end

      assign rdata = read_q ? rdata_padded[WIDTH-1:0] : rdata_hold_q;
    end else begin : g_no_hold
      assign rdata = rdata_padded[WIDTH-1:0];
    end

  end

endmodule
