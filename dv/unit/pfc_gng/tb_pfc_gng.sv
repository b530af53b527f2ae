// Unit testbench of pfc_gng: model vectors, a seed-bit check, and sample capture and an inverse-CDF sweep for the statistics check.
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

  // SEED BITS
  // Flipping any one seed bit must change the uniforms and the noise of every
  // stream. The default build holds every stream that a smaller build uses.
  localparam int unsigned SEED_RUN = 24;  // steps and valid beats compared per seed
  localparam logic [31:0] SEED_BASES[4] = '{
      32'h0000_0000,
      32'hFFFF_FFFF,
      32'h8000_0001,
      32'h6C07_8965
  };

  typedef logic [SAMPLES-1:0][31:0] uniform_beat_t;
  typedef logic [SAMPLES-1:0][15:0] noise_beat_t;

  logic                 seed_rst_n = 1'b0;
  logic                 seed_load = 1'b0;
  logic          [31:0] seed_value = '0;
  logic                 seed_valid;
  noise_beat_t          seed_noise;
  uniform_beat_t        seed_uniform;

  logic                 seed_done = 1'b0;
  int                   seed_errors = 0;
  int                   seed_pairs = 0;

  pfc_gng #(
      .CFG(CFG)
  ) u_seed (
      .clk(clk),
      .rst_n(seed_rst_n),
      .enable(1'b1),
      .seed_load(seed_load),
      .seed(seed_value),
      .scale(16'h0180),
      .noise_valid(seed_valid),
      .noise(seed_noise)
  );

  for (genvar i = 0; i < SAMPLES; i++) begin : g_seed_uniform
    assign seed_uniform[i] = u_seed.g_sample[i].uniform;
  end

  uniform_beat_t uniform_base[SEED_RUN];
  uniform_beat_t uniform_trial[SEED_RUN];
  noise_beat_t noise_base[SEED_RUN];
  noise_beat_t noise_trial[SEED_RUN];

  // The uniform of the seeded state is left out, because the noise never uses it.
  task automatic record_seed(input logic [31:0] value);
    int steps = 0;
    int beats = 0;
    @(negedge clk);
    seed_value = value;
    seed_load  = 1'b1;
    @(negedge clk);
    seed_load = 1'b0;
    while (steps < SEED_RUN || beats < SEED_RUN) begin
      @(negedge clk);
      #1;
      if (steps < SEED_RUN) uniform_trial[steps++] = seed_uniform;
      if (seed_valid && beats < SEED_RUN) noise_trial[beats++] = seed_noise;
    end
  endtask

  task automatic compare_seed(input logic [31:0] base, input int unsigned bit_index);
    for (int i = 0; i < SAMPLES; i++) begin
      bit uniform_same = 1'b1;
      bit noise_same = 1'b1;
      for (int k = 0; k < SEED_RUN; k++) begin
        if (uniform_trial[k][i] != uniform_base[k][i]) uniform_same = 1'b0;
        if (noise_trial[k][i] != noise_base[k][i]) noise_same = 1'b0;
      end
      seed_pairs++;
      if (uniform_same || noise_same) begin
        seed_errors++;
        if (seed_errors <= 10) begin
          $display("seed %h and bit %0d flipped: stream %0d repeats its %s", base, bit_index, i,
                   uniform_same ? "uniforms" : "noise");
        end
      end
    end
  endtask

  initial begin
    repeat (2) @(negedge clk);
    seed_rst_n = 1'b1;
    foreach (SEED_BASES[s]) begin
      record_seed(SEED_BASES[s]);
      uniform_base = uniform_trial;
      noise_base   = noise_trial;
      for (int b = 0; b < 32; b++) begin
        record_seed(SEED_BASES[s] ^ (32'd1 << b));
        compare_seed(SEED_BASES[s], b);
      end
    end
    seed_done = 1'b1;
  end

  // SEQUENCE
  initial begin
    string path;
    if ($value$plusargs("CAPTURE=%s", path)) run_capture(path);
    if ($value$plusargs("SWEEP=%s", path)) run_sweep(path);
    wait (&done && seed_done);
    for (int i = 0; i < 3; i++) begin
      $display("vectors %0d: %0d beats checked, %0d errors", i, checked[i], errors[i]);
    end
    $display("seed bits: %0d stream pairs checked, %0d repeated", seed_pairs, seed_errors);
    if (errors.sum() != 0 || seed_errors != 0) begin
      $fatal(1, "FAIL tb_pfc_gng: %0d mismatches, %0d repeated streams", errors.sum(), seed_errors);
    end
    $display("PASS tb_pfc_gng");
    $finish;
  end


endmodule
