// Two-port RAM with one write and one read port, read data one cycle later.
module pfc_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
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
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam bit USE_MACRO = (MACRO_MIN_BITS != 0) && (DEPTH * WIDTH >= MACRO_MIN_BITS);

  // MACRO SHAPES
  // Footprints are the LEF outlines in um2 with the 2 um placement halo on
  // every side.
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{32, 64, 128};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{46, 64, 64};
  localparam int unsigned FOOTPRINT[SHAPES] = '{210, 396, 465};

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
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    logic [WIDTH-1:0] read_word_q;

    // The platform leaves a read of the word written at the same edge
    // undefined. Simulation returns X for it, as the macro models do, so
    // that a user that depends on either word fails its tests.
    always_ff @(posedge clk) begin
      if (re) begin
`ifdef SYNTHESIS
        read_word_q <= mem[raddr];
`else
        read_word_q <= (we && waddr == raddr) ? 'x : mem[raddr];
`endif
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
        read_q <= re;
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

    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [ROW_W-1:0] wrow_sel;
    logic [ROW_W-1:0] rrow_sel;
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
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign wrow_sel = waddr[ADDR_W-1:MACRO_ADDR_W];
      assign rrow_sel = raddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_waddr = MACRO_ADDR_W'(waddr);
      assign macro_raddr = MACRO_ADDR_W'(raddr);
      assign wrow_sel = '0;
      assign rrow_sel = '0;
    end

    assign wdata_padded = PADDED_W'(wdata);

    // TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;
      logic row_re;
      assign row_we = we && (wrow_sel == ROW_W'(row));
      assign row_re = re && (rrow_sel == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (SHAPE)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata)
            );
          end
          2: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata)
            );
          end
        endcase
      end
    end

    // READ HOLD
    // The macro output is unknown after a cycle without a read, so a reader
    // that looks later gets the last read word from flops.
    always_ff @(posedge clk) begin
      read_q <= re;
      if (re) begin
        row_q <= rrow_sel;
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
