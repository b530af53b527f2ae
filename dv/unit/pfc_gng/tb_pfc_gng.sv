// Unit testbench of pfc_gng against model vectors, with sample capture and an inverse-CDF sweep for the statistics check.
module tb_pfc_gng;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned KEY_W = pfc_gng_table::SUB_W + pfc_gng_table::OFFSET_W;
  localparam int unsigned MAGNITUDE_W = pfc_gng_table::MAGNITUDE_W;
  localparam int unsigned CORE_STAGES = 3;

  logic clk = 1'b0;
  always #5 clk = !clk;

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG) $fatal(1, "tb_pfc_gng: watchdog at cycle %0d", cycle);
  end

  // MODEL VECTORS
  logic [2:0] done;
  int         errors [3];
  int         checked[3];

  tb_gng_vectors #(
      .LANES(1)
  ) u_lanes1 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0]),
      .checked(checked[0])
  );

  tb_gng_vectors #(
      .LANES(4)
  ) u_lanes4 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1]),
      .checked(checked[1])
  );

  tb_gng_vectors #(
      .LANES(32)
  ) u_lanes32 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2]),
      .checked(checked[2])
  );

  // CAPTURE
  localparam pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT;
  localparam int unsigned SAMPLES = 2 * CFG.lanes;

  logic                     capture_rst_n = 1'b0;
  logic                     capture_enable = 1'b0;
  logic                     capture_load = 1'b0;
  logic [       31:0]       capture_seed = '0;
  logic [       15:0]       capture_scale = '0;
  logic                     capture_valid;
  logic [SAMPLES-1:0][15:0] capture_noise;

  pfc_gng #(
      .CFG(CFG)
  ) u_capture (
      .clk(clk),
      .rst_n(capture_rst_n),
      .enable(capture_enable),
      .seed_load(capture_load),
      .seed(capture_seed),
      .scale(capture_scale),
      .noise_valid(capture_valid),
      .noise(capture_noise)
  );

  task automatic run_capture(input string path);
    int fd;
    int unsigned beats;
    int unsigned taken = 0;
    if (!$value$plusargs("SCALE=%h", capture_scale)) $fatal(1, "tb_pfc_gng: +SCALE missing");
    if (!$value$plusargs("SEED=%h", capture_seed)) $fatal(1, "tb_pfc_gng: +SEED missing");
    if (!$value$plusargs("BEATS=%d", beats)) $fatal(1, "tb_pfc_gng: +BEATS missing");
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "tb_pfc_gng: cannot write %s", path);

    @(negedge clk);
    capture_rst_n = 1'b1;
    capture_load  = 1'b1;
    @(negedge clk);
    capture_load   = 1'b0;
    capture_enable = 1'b1;
    while (taken < beats) begin
      #1;
      if (capture_valid) begin
        $fwrite(fd, "%h\n", capture_noise);
        taken++;
      end
      @(negedge clk);
    end
    $fclose(fd);
  endtask

  // INVERSE-CDF SWEEP
  logic [           31:0] sweep_uniform = '0;
  logic                   sweep_sign;
  logic [MAGNITUDE_W-1:0] sweep_magnitude;

  pfc_gng_icdf u_sweep (
      .clk(clk),
      .uniform(sweep_uniform),
      .sign(sweep_sign),
      .magnitude(sweep_magnitude)
  );

  logic [31:0] sweep_queue[$];
  int          sweep_fd;

  task automatic sweep_one(input logic [30:0] address);
    @(negedge clk);
    sweep_uniform = {1'b0, address};
    sweep_queue.push_back({1'b0, address});
    #1;
    if (sweep_queue.size() > CORE_STAGES) begin
      if (sweep_sign) $fatal(1, "tb_pfc_gng: sweep sign set");
      $fwrite(sweep_fd, "%h %h\n", sweep_queue.pop_front(), sweep_magnitude);
    end
  endtask

  // Both ends of every group of addresses that share a table offset, and
  // every address where an octave has fewer addresses than offsets.
  task automatic run_sweep(input string path);
    sweep_fd = $fopen(path, "w");
    if (sweep_fd == 0) $fatal(1, "tb_pfc_gng: cannot write %s", path);
    for (int octave = 0; octave < 31; octave++) begin
      int mant_w = 30 - octave;
      int drop = mant_w - KEY_W;
      if (drop >= 0) begin
        for (int key = 0; key < (1 << KEY_W); key++) begin
          logic [30:0] first = 31'((64'(1) << mant_w) + (64'(key) << drop));
          sweep_one(first);
          if (drop > 0) sweep_one(first + 31'((64'(1) << drop) - 1));
        end
      end else begin
        for (int rest = 0; rest < (1 << mant_w); rest++) sweep_one(31'((1 << mant_w) + rest));
      end
    end
    sweep_one('0);
    repeat (CORE_STAGES) sweep_one('1);
    $fclose(sweep_fd);
  endtask

  // SEQUENCE
  initial begin
    string path;
    if ($value$plusargs("CAPTURE=%s", path)) run_capture(path);
    if ($value$plusargs("SWEEP=%s", path)) run_sweep(path);
    wait (&done);
    for (int i = 0; i < 3; i++) begin
      $display("vectors %0d: %0d beats checked, %0d errors", i, checked[i], errors[i]);
    end
    if (errors.sum() != 0) $fatal(1, "FAIL tb_pfc_gng: %0d mismatches", errors.sum());
    $display("PASS tb_pfc_gng");
    $finish;
  end


endmodule
