// RAM wrappers on the macro models against their behavioral arrays, shape by shape.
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

  logic clk;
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
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] model_rdata;
    bit armed;
    bit read_last;
    int unsigned reads;
    int unsigned holds;

    pfc_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .MACRO_MIN_BITS(1)
    ) u_macro (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(macro_rdata)
    );

    pfc_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .MACRO_MIN_BITS(0)
    ) u_model (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(model_rdata)
    );

    initial begin
      if (u_macro.g_macro.SHAPE != SP_SHAPE[index])
        $fatal(
            1,
            "tb_pfc_ram: sp %0dx%0d picked shape %0d, expected %0d",
            DEPTH,
            WIDTH,
            u_macro.g_macro.SHAPE,
            SP_SHAPE[index]
        );
    end

    always @(posedge clk) begin
      read_last <= en && !we;
      if (en && !we && cycle > DEPTH) armed <= 1'b1;
    end

    // Every word is written once before the first read, so both arrays
    // hold the same contents.
    always @(negedge clk) begin
      if (armed) begin
        if (macro_rdata !== model_rdata) begin
          $display("tb_pfc_ram: seed %0h cycle %0d sp %0dx%0d rdata macro %h model %h", SEED,
                   cycle, DEPTH, WIDTH, macro_rdata, model_rdata);
          errors++;
        end
        if (read_last) reads++;
        else holds++;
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
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] model_rdata;
    bit armed;
    bit read_last;
    int unsigned reads;
    int unsigned holds;
    int unsigned collisions;

    pfc_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .MACRO_MIN_BITS(1)
    ) u_macro (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(macro_rdata)
    );

    pfc_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .MACRO_MIN_BITS(0)
    ) u_model (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(model_rdata)
    );

    initial begin
      if (u_macro.g_macro.SHAPE != RF_SHAPE[index])
        $fatal(
            1,
            "tb_pfc_ram: 1r1w %0dx%0d picked shape %0d, expected %0d",
            DEPTH,
            WIDTH,
            u_macro.g_macro.SHAPE,
            RF_SHAPE[index]
        );
    end

    always @(posedge clk) begin
      read_last <= re;
      if (re && cycle > DEPTH) armed <= 1'b1;
      if (re && we && raddr == waddr && cycle > DEPTH) collisions++;
    end

    always @(negedge clk) begin
      if (armed) begin
        if (macro_rdata !== model_rdata) begin
          $display("tb_pfc_ram: seed %0h cycle %0d 1r1w %0dx%0d rdata macro %h model %h", SEED,
                   cycle, DEPTH, WIDTH, macro_rdata, model_rdata);
          errors++;
        end
        if (read_last) reads++;
        else holds++;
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
  end

  // PHASES
  // Read and write rates change every phase, so runs of idle cycles test
  // the read hold and runs of back-to-back reads test the tile select.
  initial begin
    void'($urandom(SEED));
    cycle = 0;
    errors = 0;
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

    for (int index = 0; index < SP_CASES; index++) begin
      int unsigned reads;
      int unsigned holds;
      case (index)
        0: {reads, holds} = {g_sp[0].reads, g_sp[0].holds};
        1: {reads, holds} = {g_sp[1].reads, g_sp[1].holds};
        2: {reads, holds} = {g_sp[2].reads, g_sp[2].holds};
        3: {reads, holds} = {g_sp[3].reads, g_sp[3].holds};
        4: {reads, holds} = {g_sp[4].reads, g_sp[4].holds};
        5: {reads, holds} = {g_sp[5].reads, g_sp[5].holds};
        6: {reads, holds} = {g_sp[6].reads, g_sp[6].holds};
        7: {reads, holds} = {g_sp[7].reads, g_sp[7].holds};
        8: {reads, holds} = {g_sp[8].reads, g_sp[8].holds};
        9: {reads, holds} = {g_sp[9].reads, g_sp[9].holds};
        10: {reads, holds} = {g_sp[10].reads, g_sp[10].holds};
        default: {reads, holds} = {g_sp[11].reads, g_sp[11].holds};
      endcase
      $display("tb_pfc_ram: sp %0dx%0d %0d reads %0d holds checked", SP_DEPTH[index],
               SP_WIDTH[index], reads, holds);
      if (reads < 1000 || holds < 1000)
        $fatal(
            1, "tb_pfc_ram: sp %0dx%0d checked too few cycles", SP_DEPTH[index], SP_WIDTH[index]
        );
    end

    for (int index = 0; index < RF_CASES; index++) begin
      int unsigned reads;
      int unsigned holds;
      int unsigned collisions;
      case (index)
        0: {reads, holds, collisions} = {g_rf[0].reads, g_rf[0].holds, g_rf[0].collisions};
        1: {reads, holds, collisions} = {g_rf[1].reads, g_rf[1].holds, g_rf[1].collisions};
        2: {reads, holds, collisions} = {g_rf[2].reads, g_rf[2].holds, g_rf[2].collisions};
        3: {reads, holds, collisions} = {g_rf[3].reads, g_rf[3].holds, g_rf[3].collisions};
        4: {reads, holds, collisions} = {g_rf[4].reads, g_rf[4].holds, g_rf[4].collisions};
        default: {reads, holds, collisions} = {g_rf[5].reads, g_rf[5].holds, g_rf[5].collisions};
      endcase
      $display("tb_pfc_ram: 1r1w %0dx%0d %0d reads %0d holds %0d collisions checked",
               RF_DEPTH[index], RF_WIDTH[index], reads, holds, collisions);
      if (reads < 1000 || holds < 1000 || collisions < 100)
        $fatal(
            1, "tb_pfc_ram: 1r1w %0dx%0d checked too few cycles", RF_DEPTH[index], RF_WIDTH[index]
        );
    end

    if (errors != 0) $fatal(1, "tb_pfc_ram: %0d mismatches", errors);
    $display("PASS tb_pfc_ram");
    $finish;
  end

endmodule
