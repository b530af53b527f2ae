// Random model comparison for pfc_fifo at several depths.
module tb_pfc_fifo;

  localparam int unsigned SEED = 32'h5f1f_0004;
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned WATCHDOG = 100000;
  localparam int unsigned NUM_DUT = 4;

  typedef struct packed {
    logic [15:0] serial;
    logic [3:0]  flags;
  } item_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned pops;

  logic [NUM_DUT-1:0] clear;
  logic [NUM_DUT-1:0] in_valid;
  logic [NUM_DUT-1:0] in_ready;
  item_t [NUM_DUT-1:0] in_data;
  logic [NUM_DUT-1:0] out_valid;
  logic [NUM_DUT-1:0] out_ready;
  item_t [NUM_DUT-1:0] out_data;
  int unsigned level[NUM_DUT];

  // DUTS
  // Depths 1, 2, 3 and 5 cover the single entry and the pointer wrap at a
  // depth that is not a power of two.
  for (genvar dut = 0; dut < NUM_DUT; dut++) begin : g_dut
    localparam int unsigned DEPTH = (dut == 0) ? 1 : (dut == 1) ? 2 : (dut == 2) ? 3 : 5;
    logic [$clog2(DEPTH+1)-1:0] dut_level;

    pfc_fifo #(
        .DEPTH (DEPTH),
        .data_t(item_t)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear[dut]),
        .in_valid (in_valid[dut]),
        .in_ready (in_ready[dut]),
        .in_data  (in_data[dut]),
        .out_valid(out_valid[dut]),
        .out_ready(out_ready[dut]),
        .out_data (out_data[dut]),
        .level    (dut_level)
    );

    assign level[dut] = int'(dut_level);
  end

  function automatic int unsigned depth_of(int dut);
    return (dut == 0) ? 1 : (dut == 1) ? 2 : (dut == 2) ? 3 : 5;
  endfunction

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_pfc_fifo: watchdog at cycle %0d", cycle);
  end

  // MODEL
  item_t queue[NUM_DUT][$];
  logic [15:0] serial[NUM_DUT];

  task automatic check_dut(int dut);
    int unsigned depth;
    bit expect_valid;
    depth = depth_of(dut);
    expect_valid = (queue[dut].size() != 0) && !clear[dut];

    if (level[dut] != queue[dut].size())
      $fatal(
          1,
          "tb_pfc_fifo: seed %0h cycle %0d fifo %0d level expected %0d got %0d",
          SEED,
          cycle,
          dut,
          queue[dut].size(),
          level[dut]
      );
    if (out_valid[dut] !== expect_valid)
      $fatal(
          1,
          "tb_pfc_fifo: seed %0h cycle %0d fifo %0d out_valid expected %0b got %0b",
          SEED,
          cycle,
          dut,
          expect_valid,
          out_valid[dut]
      );
    if (in_ready[dut] !== ((queue[dut].size() < depth) && !clear[dut]))
      $fatal(
          1,
          "tb_pfc_fifo: seed %0h cycle %0d fifo %0d in_ready wrong at level %0d",
          SEED,
          cycle,
          dut,
          queue[dut].size()
      );
    if (expect_valid && out_data[dut] !== queue[dut][0])
      $fatal(
          1,
          "tb_pfc_fifo: seed %0h cycle %0d fifo %0d out_data expected %h got %h",
          SEED,
          cycle,
          dut,
          queue[dut][0],
          out_data[dut]
      );
  endtask

  // Each phase changes the fill and drain rates, so the FIFOs sit empty,
  // full and in between for long stretches.
  task automatic drive(int dut, int unsigned in_pct, int unsigned out_pct, int unsigned clear_pct);
    clear[dut] = $urandom_range(0, 999) < clear_pct;
    in_valid[dut] = $urandom_range(0, 99) < in_pct;
    out_ready[dut] = $urandom_range(0, 99) < out_pct;
    in_data[dut].serial = serial[dut];
    in_data[dut].flags = 4'($urandom());
  endtask

  task automatic advance(int dut);
    bit push;
    bit pop;
    push = in_valid[dut] && in_ready[dut];
    pop  = out_valid[dut] && out_ready[dut];
    if (clear[dut]) begin
      queue[dut].delete();
    end else begin
      if (pop) begin
        void'(queue[dut].pop_front());
        pops++;
      end
      if (push) begin
        queue[dut].push_back(in_data[dut]);
        serial[dut]++;
      end
    end
  endtask

  initial begin
    int unsigned in_pct;
    int unsigned out_pct;
    int unsigned clear_pct;

    void'($urandom(SEED));
    cycle = 0;
    pops = 0;
    clear = '0;
    in_valid = '0;
    out_ready = '0;
    in_data = '0;
    for (int dut = 0; dut < NUM_DUT; dut++) serial[dut] = '0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    in_pct = 50;
    out_pct = 50;
    clear_pct = 0;
    for (int step = 0; step < CYCLES; step++) begin
      if (step % 1000 == 0) begin
        in_pct = $urandom_range(0, 100);
        out_pct = $urandom_range(0, 100);
        clear_pct = ($urandom_range(0, 3) == 0) ? 20 : 0;
      end

      // Hard reset in mid-traffic once, then an access in its first cycle.
      if (step == CYCLES / 2) begin
        @(negedge clk);
        rst_n = 1'b0;
        for (int dut = 0; dut < NUM_DUT; dut++) queue[dut].delete();
        @(negedge clk);
        rst_n = 1'b1;
      end

      @(negedge clk);
      for (int dut = 0; dut < NUM_DUT; dut++) drive(dut, in_pct, out_pct, clear_pct);
      #1;
      for (int dut = 0; dut < NUM_DUT; dut++) begin
        check_dut(dut);
        advance(dut);
      end
    end

    if (pops < CYCLES / 2) $fatal(1, "tb_pfc_fifo: only %0d pops", pops);
    $display("tb_pfc_fifo: %0d pops checked", pops);
    $display("PASS tb_pfc_fifo");
    $finish;
  end

endmodule
