module tb_pfc_time;

  import pfc_pkg::pfc_types;

  localparam pfc_pkg::pfc_cfg_t CFG = '{
      lanes: 4,
      num_proc: 2,
      m_max: 16,
      t_max: 8,
      n_pre_banks: 12,
      enc_desc_depth: 8,
      dec_desc_depth: 8,
      cmpl_depth: 16,
      llr_buf_depth: 16,
      out_fifo_depth: 64
  };
  localparam int unsigned DELAY = pfc_pkg::L_HEAD + CFG.num_proc * (CFG.m_max + pfc_pkg::P_PROC);
  localparam int unsigned SEED = 7;
  localparam int unsigned CYCLES = 4000;

  typedef pfc_types#(CFG)::llr_step_t llr_step_t;
  typedef pfc_types#(CFG)::ctx_t ctx_t;
  typedef pfc_types#(CFG)::lane_bits_t lane_bits_t;

  typedef struct packed {
    logic       valid;
    ctx_t       ctx;
    logic       marker;
    logic [11:0] wait_cycles;
    lane_bits_t chan_u;
    lane_bits_t chan_v;
    logic [5:0] flags;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst = 1'b0;
  logic in_valid;
  llr_step_t in_step;
  logic in_close, in_close_overrun, in_short, in_long, in_overrun, in_underrun;
  logic out_valid;
  ctx_t out_ctx;
  logic out_marker;
  logic [11:0] out_wait;
  lane_bits_t out_chan_u, out_chan_v;
  logic out_close, out_close_overrun, out_short, out_long, out_overrun, out_underrun;

  always #5 clk = ~clk;

  pfc_time #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .srst        (srst),
      .in_valid    (in_valid),
      .in_step     (in_step),
      .in_close    (in_close),
      .in_close_overrun(in_close_overrun),
      .in_short    (in_short),
      .in_long     (in_long),
      .in_overrun  (in_overrun),
      .in_underrun (in_underrun),
      .out_valid   (out_valid),
      .out_ctx     (out_ctx),
      .out_marker  (out_marker),
      .out_wait    (out_wait),
      .out_chan_u  (out_chan_u),
      .out_chan_v  (out_chan_v),
      .out_close   (out_close),
      .out_close_overrun(out_close_overrun),
      .out_short   (out_short),
      .out_long    (out_long),
      .out_overrun (out_overrun),
      .out_underrun(out_underrun)
  );

  // MODEL
  // The expected output of a cycle is the input DELAY cycles earlier, or
  // all zero when that input came before the last reset ended.
  expect_t history[$];
  int unsigned since_reset;
  int unsigned checked;
  int unsigned valid_seen;

  function automatic expect_t sample_input();
    expect_t entry;
    entry = '0;
    entry.valid = in_valid;
    entry.ctx = in_step.ctx;
    entry.marker = in_step.marker;
    entry.wait_cycles = in_step.wait_cycles;
    for (int lane = 0; lane < CFG.lanes; lane++) begin
      entry.chan_u[lane] = in_step.llr_u[lane][pfc_pkg::LLR_W-1];
      entry.chan_v[lane] = in_step.llr_v[lane][pfc_pkg::LLR_W-1];
    end
    entry.flags = {in_close, in_close_overrun, in_short, in_long, in_overrun, in_underrun};
    return entry;
  endfunction

  task automatic drive_random();
    llr_step_t step;
    for (int word = 0; word < ($bits(step) + 31) / 32; word++) begin
      step = (step << 32) | llr_step_t'($urandom());
    end
    in_step <= step;
    in_close <= ($urandom_range(0, 19) == 0);
    in_valid <= ($urandom_range(0, 3) != 0);
    {in_close_overrun, in_short, in_long, in_overrun, in_underrun} <= 5'($urandom());
  endtask

  initial begin
    void'($urandom(SEED));
    in_valid = 1'b0;
    in_step = '0;
    {in_close, in_close_overrun, in_short, in_long, in_overrun, in_underrun} = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Soft reset in mid-traffic, and a hard reset once
      if (cycle == 1500) srst <= 1'b1;
      if (cycle == 1504) srst <= 1'b0;
      if (cycle == 2800) rst_n <= 1'b0;
      if (cycle == 2803) rst_n <= 1'b1;
      drive_random();
      @(posedge clk);
    end
    if (valid_seen == 0) $fatal(1, "tb_pfc_time: seed %0d, no valid output seen", SEED);
    $display("checked %0d cycles, %0d valid outputs", checked, valid_seen);
    $display("PASS tb_pfc_time");
    $finish;
  end

  // CHECKER
  always @(posedge clk) begin
    expect_t got;
    expect_t want;
    got = '0;
    got.valid = out_valid;
    got.ctx = out_ctx;
    got.marker = out_marker;
    got.wait_cycles = out_wait;
    got.chan_u = out_chan_u;
    got.chan_v = out_chan_v;
    got.flags = {out_close, out_close_overrun, out_short, out_long, out_overrun, out_underrun};
    if (!rst_n || srst) begin
      history.delete();
      since_reset = 0;
    end else begin
      if (history.size() == DELAY) begin
        want = history.pop_front();
      end else begin
        want = '0;
      end
      if (got !== want) begin
        $fatal(1, "tb_pfc_time: seed %0d, cycle %0d after reset, expected %h, got %h", SEED,
               since_reset, want, got);
      end
      checked++;
      if (got.valid) valid_seen++;
      since_reset++;
      history.push_back(sample_input());
    end
  end

  // WATCHDOG
  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $fatal(1, "tb_pfc_time: watchdog");
  end

endmodule
