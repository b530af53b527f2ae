// RAM wrappers in all four forms against a reference array, shape by shape.
module tb_pfc_ram;

  localparam int unsigned SEED = 32'h5f1f_0107;
  localparam int unsigned CYCLES = 24000;
  localparam int unsigned WATCHDOG = 40000;
  localparam int unsigned PHASE = 1000;

  // CASES
  // Each case names the tile shape the wrapper must pick (index into its
  // shape list), so a change of footprint rule shows up here.
  localparam int unsigned SP_CASES = 12;
  localparam int SP_DEPTH[SP_CASES] = '{16, 64, 40, 64, 128, 256, 256, 256, 2048, 200, 300, 3000};
  localparam int SP_WIDTH[SP_CASES] = '{32, 25, 28, 256, 64, 32, 34, 256, 39, 20, 70, 39};
  localparam int SP_SHAPE[SP_CASES] = '{0, 1, 2, 2, 3, 4, 5, 6, 7, 4, 1, 7};
  localparam int unsigned RF_CASES = 6;
  localparam int RF_DEPTH[RF_CASES] = '{16, 32, 128, 300, 1700, 32};
  localparam int RF_WIDTH[RF_CASES] = '{40, 64, 64, 50, 70, 100};
  localparam int RF_SHAPE[RF_CASES] = '{0, 1, 2, 2, 2, 0};

  // MACRO SIZES
  // Depth and width of each shape, in the order of the wrapper's shape list,
  // give the number of tiles a case must build.
  localparam int SP_MACRO_DEPTH[8] = '{64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int SP_MACRO_WIDTH[8] = '{21, 25, 28, 64, 32, 34, 256, 39};
  localparam int RF_MACRO_DEPTH[3] = '{32, 64, 128};
  localparam int RF_MACRO_WIDTH[3] = '{46, 64, 64};

  // Every macro model records its path when it is built, so that a wrapper
  // with a tile too many or too few fails the count.
  bind pfc_fakeram_model pfc_ram_census u_census ();
  bind pfc_fakeregfile_model pfc_ram_census u_census ();

  // FORMS
  // Form f uses macro tiles when f is even and the behavioral array when it
  // is odd, and keeps the read hold when f is below 2.
  localparam int unsigned FORMS = 4;

  logic clk;
  logic done;
  int unsigned cycle;
  int unsigned read_pct;
  int unsigned write_pct;
  int unsigned collide_pct;
  int unsigned errors;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_pfc_ram: watchdog at cycle %0d", cycle);
  end

  function automatic logic [255:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // SINGLE-PORT CASES
  for (genvar index = 0; index < SP_CASES; index++) begin : g_sp
    localparam int unsigned DEPTH = SP_DEPTH[index];
    localparam int unsigned WIDTH = SP_WIDTH[index];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic en;
    logic we;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0] wdata;
    logic [FORMS-1:0][WIDTH-1:0] rdata;
    logic [WIDTH-1:0] ref_mem[DEPTH];
    logic [WIDTH-1:0] expect_word;
    bit armed;
    bit read_last;
    int unsigned reads;
    int unsigned holds;
    int unsigned unknowns;
    int unsigned stale;

    for (genvar form = 0; form < FORMS; form++) begin : g_form
      pfc_ram_sp #(
          .DEPTH         (DEPTH),
          .WIDTH         (WIDTH),
          .MACRO_MIN_BITS((form % 2 == 0) ? 1 : 0),
          .READ_HOLD     (form < 2)
      ) u_ram (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata[form])
      );
    end

    initial begin
      if (g_form[0].u_ram.g_macro.SHAPE != SP_SHAPE[index])
        $fatal(
            1,
            "tb_pfc_ram: sp %0dx%0d picked shape %0d, expected %0d",
            DEPTH,
            WIDTH,
            g_form[0].u_ram.g_macro.SHAPE,
            SP_SHAPE[index]
        );
    end

    // MACRO COUNT
    localparam int unsigned TILES = ((DEPTH + SP_MACRO_DEPTH[SP_SHAPE[index]] - 1) /
                                     SP_MACRO_DEPTH[SP_SHAPE[index]]) *
        ((WIDTH + SP_MACRO_WIDTH[SP_SHAPE[index]] - 1) / SP_MACRO_WIDTH[SP_SHAPE[index]]);

    initial begin
      #1;
      for (int form = 0; form < FORMS; form++) begin
        int unsigned built;
        built = pfc_ram_census_pkg::count_under(
            $sformatf("tb_pfc_ram.g_sp[%0d].g_form[%0d].u_ram.", index, form));
        if (built != ((form % 2 == 0) ? TILES : 0)) begin
          $display("tb_pfc_ram: sp %0dx%0d form %0d built %0d macros, expected %0d", DEPTH, WIDTH,
                   form, built, (form % 2 == 0) ? TILES : 0);
          errors++;
        end
      end
    end

    // REFERENCE
    always @(posedge clk) begin
      read_last <= en && !we;
      if (en && !we) begin
        expect_word <= ref_mem[addr];
        if (cycle > DEPTH) armed <= 1'b1;
      end
      if (en && we) ref_mem[addr] <= wdata;
    end

    // Every word is written once before the first read. A form without the
    // hold is checked only in the cycle after a read, and must not show the
    // last word in most other cycles.
    always @(negedge clk) begin
      if (armed) begin
        if (read_last) reads++;
        else holds++;
        for (int form = 0; form < FORMS; form++) begin
          if (read_last || form < 2) begin
            if (rdata[form] !== expect_word) begin
              $display("tb_pfc_ram: seed %0h cycle %0d sp %0dx%0d form %0d rdata %h expected %h",
                       SEED, cycle, DEPTH, WIDTH, form, rdata[form], expect_word);
              errors++;
            end
          end else begin
            unknowns++;
            if (rdata[form] === expect_word) stale++;
          end
        end
      end

      wdata = WIDTH'(random_word());
      if (cycle <= DEPTH) begin
        en   = 1'b1;
        we   = 1'b1;
        addr = ADDR_W'(cycle % DEPTH);
      end else begin
        en   = $urandom_range(0, 99) < read_pct + write_pct;
        we   = $urandom_range(0, read_pct + write_pct) < write_pct;
        addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      end
    end

    always @(posedge done) begin
      $display("tb_pfc_ram: sp %0dx%0d %0d reads %0d holds %0d unheld (%0d stale) checked", DEPTH,
               WIDTH, reads, holds, unknowns, stale);
      if (reads < 1000 || holds < 1000) begin
        $display("tb_pfc_ram: sp %0dx%0d checked too few cycles", DEPTH, WIDTH);
        errors++;
      end
      if (stale * 100 > unknowns) begin
        $display("tb_pfc_ram: sp %0dx%0d keeps the word without the hold", DEPTH, WIDTH);
        errors++;
      end
    end
  end

  // ONE-READ ONE-WRITE CASES
  for (genvar index = 0; index < RF_CASES; index++) begin : g_rf
    localparam int unsigned DEPTH = RF_DEPTH[index];
    localparam int unsigned WIDTH = RF_WIDTH[index];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic we;
    logic [ADDR_W-1:0] waddr;
    logic [WIDTH-1:0] wdata;
    logic re;
    logic [ADDR_W-1:0] raddr;
    logic [FORMS-1:0][WIDTH-1:0] rdata;
    logic [WIDTH-1:0] ref_mem[DEPTH];
    logic [WIDTH-1:0] expect_word;
    logic [WIDTH-1:0] collide_word;
    bit expect_unknown;
    bit armed;
    bit read_last;
    int unsigned reads;
    int unsigned holds;
    int unsigned collisions;
    int unsigned unknowns;
    int unsigned stale;

    for (genvar form = 0; form < FORMS; form++) begin : g_form
      pfc_ram_1r1w #(
          .DEPTH         (DEPTH),
          .WIDTH         (WIDTH),
          .MACRO_MIN_BITS((form % 2 == 0) ? 1 : 0),
          .READ_HOLD     (form < 2)
      ) u_ram (
          .clk  (clk),
          .we   (we),
          .waddr(waddr),
          .wdata(wdata),
          .re   (re),
          .raddr(raddr),
          .rdata(rdata[form])
      );
    end

    initial begin
      if (g_form[0].u_ram.g_macro.SHAPE != RF_SHAPE[index])
        $fatal(
            1,
            "tb_pfc_ram: 1r1w %0dx%0d picked shape %0d, expected %0d",
            DEPTH,
            WIDTH,
            g_form[0].u_ram.g_macro.SHAPE,
            RF_SHAPE[index]
        );
    end

    // MACRO COUNT
    localparam int unsigned TILES = ((DEPTH + RF_MACRO_DEPTH[RF_SHAPE[index]] - 1) /
                                     RF_MACRO_DEPTH[RF_SHAPE[index]]) *
        ((WIDTH + RF_MACRO_WIDTH[RF_SHAPE[index]] - 1) / RF_MACRO_WIDTH[RF_SHAPE[index]]);

    initial begin
      #1;
      for (int form = 0; form < FORMS; form++) begin
        int unsigned built;
        built = pfc_ram_census_pkg::count_under(
            $sformatf("tb_pfc_ram.g_rf[%0d].g_form[%0d].u_ram.", index, form));
        if (built != ((form % 2 == 0) ? TILES : 0)) begin
          $display("tb_pfc_ram: 1r1w %0dx%0d form %0d built %0d macros, expected %0d", DEPTH,
                   WIDTH, form, built, (form % 2 == 0) ? TILES : 0);
          errors++;
        end
      end
    end

    // REFERENCE
    // A read of the word written at the same edge has no defined result.
    always @(posedge clk) begin
      read_last <= re;
      if (re) begin
        expect_word <= ref_mem[raddr];
        collide_word <= wdata;
        expect_unknown <= we && waddr == raddr;
        if (cycle > DEPTH) armed <= 1'b1;
      end
      if (we) ref_mem[waddr] <= wdata;
    end

    // A same-word read and write must return neither the old nor the new
    // word in any form, so that a user relying on one of them fails.
    always @(negedge clk) begin
      if (armed) begin
        if (read_last) reads++;
        else holds++;
        if (read_last && expect_unknown) collisions++;
        for (int form = 0; form < FORMS; form++) begin
          if (read_last || form < 2) begin
            if (expect_unknown ? (rdata[form] === expect_word || rdata[form] === collide_word) :
                rdata[form] !== expect_word) begin
              $display(
                  "tb_pfc_ram: seed %0h cycle %0d 1r1w %0dx%0d form %0d rdata %h expected %s%h",
                  SEED, cycle, DEPTH, WIDTH, form, rdata[form],
                  expect_unknown ? "unknown, not " : "", expect_word);
              errors++;
            end
          end else begin
            unknowns++;
            if (rdata[form] === expect_word) stale++;
          end
        end
      end

      wdata = WIDTH'(random_word());
      if (cycle <= DEPTH) begin
        we    = 1'b1;
        waddr = ADDR_W'(cycle % DEPTH);
        re    = 1'b0;
        raddr = '0;
      end else begin
        we = $urandom_range(0, 99) < write_pct;
        waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
        re = $urandom_range(0, 99) < read_pct;
        raddr = ($urandom_range(0, 99) < collide_pct) ? waddr :
            ADDR_W'($urandom_range(0, DEPTH - 1));
      end
    end

    always @(posedge done) begin
      $display(
          "tb_pfc_ram: 1r1w %0dx%0d %0d reads %0d holds %0d collisions %0d unheld (%0d stale) checked",
          DEPTH, WIDTH, reads, holds, collisions, unknowns, stale);
      if (reads < 1000 || holds < 1000 || collisions < 100) begin
        $display("tb_pfc_ram: 1r1w %0dx%0d checked too few cycles", DEPTH, WIDTH);
        errors++;
      end
      if (stale * 100 > unknowns) begin
        $display("tb_pfc_ram: 1r1w %0dx%0d keeps the word without the hold", DEPTH, WIDTH);
        errors++;
      end
    end
  end

  // PHASES
  // Read and write rates change every phase, so runs of idle cycles test
  // the read hold and runs of back-to-back reads test the tile select.
  initial begin
    void'($urandom(SEED));
    cycle = 0;
    errors = 0;
    done = 1'b0;
    read_pct = 50;
    write_pct = 30;
    collide_pct = 20;

    repeat (CYCLES) begin
      @(posedge clk);
      if (cycle % PHASE == 0) begin
        read_pct = $urandom_range(0, 100);
        write_pct = $urandom_range(0, 100 - read_pct);
        collide_pct = $urandom_range(0, 40);
      end
    end

    done = 1'b1;
    #1;
    if (errors != 0) $fatal(1, "tb_pfc_ram: %0d errors", errors);
    $display("PASS tb_pfc_ram");
    $finish;
  end

endmodule
