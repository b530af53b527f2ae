// Random model comparison for pfc_bank, pfc_ram_sp and pfc_ram_1r1w.
module tb_pfc_bank;

  localparam int unsigned SEED = 32'h0ba9_4c11;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG = 200000;

  // WIDE BANK (macro tiles when PFC_ASAP7_MACROS is set)
  parameter int unsigned WIDE_DEPTH = 64;
  parameter int unsigned WIDE_WIDTH = 256;
  localparam int unsigned WIDE_PORTS = 3;

  // NARROW BANK (flops always)
  localparam int unsigned NARROW_DEPTH = 24;
  localparam int unsigned NARROW_WIDTH = 12;
  localparam int unsigned NARROW_PORTS = 5;

  // TWO-PORT RAM
  parameter int unsigned TWO_DEPTH = 192;
  parameter int unsigned TWO_WIDTH = 70;

  typedef logic [WIDE_WIDTH-1:0] wide_word_t;
  typedef logic [NARROW_WIDTH-1:0] narrow_word_t;
  typedef logic [TWO_WIDTH-1:0] two_word_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned checks;
  bit priority_phase;

  logic [WIDE_PORTS-1:0] wide_req;
  logic [WIDE_PORTS-1:0] wide_we;
  logic [WIDE_PORTS-1:0][$clog2(WIDE_DEPTH)-1:0] wide_addr;
  logic [WIDE_PORTS-1:0][WIDE_WIDTH-1:0] wide_wdata;
  logic [WIDE_WIDTH-1:0] wide_rdata;

  logic [NARROW_PORTS-1:0] narrow_req;
  logic [NARROW_PORTS-1:0] narrow_we;
  logic [NARROW_PORTS-1:0][$clog2(NARROW_DEPTH)-1:0] narrow_addr;
  logic [NARROW_PORTS-1:0][NARROW_WIDTH-1:0] narrow_wdata;
  logic [NARROW_WIDTH-1:0] narrow_rdata;

  logic two_we;
  logic [$clog2(TWO_DEPTH)-1:0] two_waddr;
  logic [TWO_WIDTH-1:0] two_wdata;
  logic two_re;
  logic [$clog2(TWO_DEPTH)-1:0] two_raddr;
  logic [TWO_WIDTH-1:0] two_rdata;

  // DUTS
  pfc_bank #(
      .DEPTH(WIDE_DEPTH),
      .WIDTH(WIDE_WIDTH),
      .PORTS(WIDE_PORTS)
  ) u_wide (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (wide_req),
      .we   (wide_we),
      .addr (wide_addr),
      .wdata(wide_wdata),
      .rdata(wide_rdata)
  );

  pfc_bank #(
      .DEPTH(NARROW_DEPTH),
      .WIDTH(NARROW_WIDTH),
      .PORTS(NARROW_PORTS)
  ) u_narrow (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (narrow_req),
      .we   (narrow_we),
      .addr (narrow_addr),
      .wdata(narrow_wdata),
      .rdata(narrow_rdata)
  );

  pfc_ram_1r1w #(
      .DEPTH(TWO_DEPTH),
      .WIDTH(TWO_WIDTH)
  ) u_two (
      .clk  (clk),
      .we   (two_we),
      .waddr(two_waddr),
      .wdata(two_wdata),
      .re   (two_re),
      .raddr(two_raddr),
      .rdata(two_rdata)
  );

  // MODELS
  wide_word_t wide_mem[WIDE_DEPTH];
  bit wide_known[WIDE_DEPTH];
  wide_word_t wide_expect;
  bit wide_expect_known;

  narrow_word_t narrow_mem[NARROW_DEPTH];
  bit narrow_known[NARROW_DEPTH];
  narrow_word_t narrow_expect;
  bit narrow_expect_known;

  two_word_t two_mem[TWO_DEPTH];
  bit two_known[TWO_DEPTH];
  two_word_t two_expect;
  bit two_expect_known;

  function automatic logic [255:0] random_bits();
    logic [255:0] bits;
    for (int word = 0; word < 8; word++) begin
      bits[word*32+:32] = $urandom();
    end
    return bits;
  endfunction

  // Requests are one-hot or idle, except in the priority phase where the
  // assertion is off and several ports may request together.
  function automatic logic [7:0] random_req(int unsigned ports, bit allow_many);
    logic [7:0] req;
    req = '0;
    if (allow_many) begin
      req = 8'($urandom_range(0, (1 << ports) - 1));
    end else if ($urandom_range(0, 3) != 0) begin
      req[$urandom_range(0, ports-1)] = 1'b1;
    end
    return req;
  endfunction

  function automatic int lowest(int unsigned ports, logic [7:0] req);
    for (int port = 0; port < ports; port++) begin
      if (req[port]) return port;
    end
    return -1;
  endfunction

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_pfc_bank: watchdog at cycle %0d", cycle);
  end

  // STIMULUS AND CHECK
  task automatic drive_random();
    logic [7:0] req;
    bit hot;
    hot = priority_phase;

    req = random_req(WIDE_PORTS, hot);
    wide_req = req[WIDE_PORTS-1:0];
    for (int port = 0; port < WIDE_PORTS; port++) begin
      wide_we[port] = $urandom_range(0, 1) == 1;
      wide_addr[port] = $clog2(WIDE_DEPTH)'($urandom_range(0, WIDE_DEPTH - 1));
      wide_wdata[port] = random_bits();
    end

    req = random_req(NARROW_PORTS, hot);
    narrow_req = req[NARROW_PORTS-1:0];
    for (int port = 0; port < NARROW_PORTS; port++) begin
      narrow_we[port] = $urandom_range(0, 1) == 1;
      narrow_addr[port] = $clog2(NARROW_DEPTH)'($urandom_range(0, NARROW_DEPTH - 1));
      narrow_wdata[port] = NARROW_WIDTH'($urandom());
    end

    // One read in four names the word written in that cycle. Its result is
    // not defined, so it is left unchecked here, and tb_pfc_ram checks that
    // the wrapper returns X for it.
    two_we = $urandom_range(0, 1) == 1;
    two_re = $urandom_range(0, 2) != 0;
    two_waddr = $clog2(TWO_DEPTH)'($urandom_range(0, TWO_DEPTH - 1));
    two_raddr = ($urandom_range(0, 3) == 0) ? two_waddr :
        $clog2(TWO_DEPTH)'($urandom_range(0, TWO_DEPTH - 1));
    two_wdata = TWO_WIDTH'(random_bits());
  endtask

  task automatic check_outputs();
    if (wide_expect_known) begin
      checks++;
      if (wide_rdata !== wide_expect)
        $fatal(
            1,
            "tb_pfc_bank: seed %0h cycle %0d wide rdata expected %h got %h",
            SEED,
            cycle,
            wide_expect,
            wide_rdata
        );
    end
    if (narrow_expect_known) begin
      checks++;
      if (narrow_rdata !== narrow_expect)
        $fatal(
            1,
            "tb_pfc_bank: seed %0h cycle %0d narrow rdata expected %h got %h",
            SEED,
            cycle,
            narrow_expect,
            narrow_rdata
        );
    end
    if (two_expect_known) begin
      checks++;
      if (two_rdata !== two_expect)
        $fatal(
            1,
            "tb_pfc_bank: seed %0h cycle %0d 1r1w rdata expected %h got %h",
            SEED,
            cycle,
            two_expect,
            two_rdata
        );
    end
  endtask

  // Advance the models with the requests presented in this cycle. Read data
  // of a never-written word is unknown, so only written words are checked.
  task automatic update_models();
    int port;

    port = lowest(WIDE_PORTS, 8'(wide_req));
    if (port >= 0) begin
      if (wide_we[port]) begin
        wide_mem[wide_addr[port]]   = wide_wdata[port];
        wide_known[wide_addr[port]] = 1'b1;
      end else begin
        wide_expect = wide_mem[wide_addr[port]];
        wide_expect_known = wide_known[wide_addr[port]];
      end
    end

    port = lowest(NARROW_PORTS, 8'(narrow_req));
    if (port >= 0) begin
      if (narrow_we[port]) begin
        narrow_mem[narrow_addr[port]]   = narrow_wdata[port];
        narrow_known[narrow_addr[port]] = 1'b1;
      end else begin
        narrow_expect = narrow_mem[narrow_addr[port]];
        narrow_expect_known = narrow_known[narrow_addr[port]];
      end
    end

    if (two_re) begin
      two_expect = two_mem[two_raddr];
      two_expect_known = two_known[two_raddr] && !(two_we && two_waddr == two_raddr);
    end
    if (two_we) begin
      two_mem[two_waddr]   = two_wdata;
      two_known[two_waddr] = 1'b1;
    end
  endtask

  initial begin
    void'($urandom(SEED));
    cycle = 0;
    checks = 0;
    priority_phase = 1'b0;
    wide_expect_known = 1'b0;
    narrow_expect_known = 1'b0;
    two_expect_known = 1'b0;
    for (int index = 0; index < WIDE_DEPTH; index++) wide_known[index] = 1'b0;
    for (int index = 0; index < NARROW_DEPTH; index++) narrow_known[index] = 1'b0;
    for (int index = 0; index < TWO_DEPTH; index++) two_known[index] = 1'b0;

    wide_req = '0;
    narrow_req = '0;
    two_we = 1'b0;
    two_re = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int step = 0; step < CYCLES; step++) begin
      // Collisions only in the last quarter, with the assertions off.
      if (step == (3 * CYCLES) / 4) begin
        $assertoff;
        priority_phase = 1'b1;
      end
      @(negedge clk);
      check_outputs();
      drive_random();
      update_models();
    end
    @(negedge clk);
    check_outputs();

    if (checks < CYCLES) $fatal(1, "tb_pfc_bank: only %0d read checks", checks);
    $display("tb_pfc_bank: %0d read checks", checks);
    $display("PASS tb_pfc_bank");
    $finish;
  end

endmodule
