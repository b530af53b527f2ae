// Replays one vector file from the reference model on a pfc_gng of the given lane count.
module tb_gng_vectors #(
    parameter int unsigned LANES = 1
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checked
);

  function automatic pfc_pkg::pfc_cfg_t build_cfg();
    pfc_pkg::pfc_cfg_t cfg;
    cfg = pfc_pkg::PFC_CFG_DEFAULT;
    cfg.lanes = LANES;
    return cfg;
  endfunction

  localparam pfc_pkg::pfc_cfg_t CFG = build_cfg();
  localparam int unsigned SAMPLES = 2 * LANES;

  // DUT
  logic                     rst_n = 1'b0;
  logic                     enable = 1'b0;
  logic                     seed_load = 1'b0;
  logic [       31:0]       seed = '0;
  logic [       15:0]       scale = '0;
  logic                     noise_valid;
  logic [SAMPLES-1:0][15:0] noise;

  pfc_gng #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .seed_load(seed_load),
      .seed(seed),
      .scale(scale),
      .noise_valid(noise_valid),
      .noise(noise)
  );

  // Case files are looked up from the run folder, whatever the build depth.
  function automatic int open_cases();
    int    fd = 0;
    string folder;
    string prefix = "";
    if ($value$plusargs("CASES=%s", folder))
      return $fopen($sformatf("%s/lanes%0d.txt", folder, LANES), "r");
    for (int depth = 0; depth < 8 && fd == 0; depth++) begin
      fd = $fopen($sformatf("%sdv/tests/cases/gng/lanes%0d.txt", prefix, LANES), "r");
      prefix = {prefix, "../"};
    end
    return fd;
  endfunction

  // REPLAY
  initial begin
    int fd;
    int line_number;
    string line;
    int unsigned rst;
    int unsigned enable_in;
    int unsigned load_in;
    int unsigned valid_expected;
    logic [31:0] seed_in;
    logic [15:0] scale_in;
    logic [SAMPLES-1:0][15:0] expected;

    done = 1'b0;
    errors = 0;
    checked = 0;
    fd = open_cases();
    if (fd == 0) $fatal(1, "tb_gng_vectors: no vector file for %0d lanes", LANES);
    repeat (3) @(posedge clk);
    line_number = 0;

    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (line.substr(0, 0) == "#") continue;
      if ($sscanf(
              line,
              "%d %d %d %h %h %d %h",
              rst,
              enable_in,
              load_in,
              seed_in,
              scale_in,
              valid_expected,
              expected
          ) != 7) begin
        $fatal(1, "tb_gng_vectors: lanes %0d line %0d unreadable", LANES, line_number);
      end

      @(negedge clk);
      rst_n = !rst[0];
      enable = enable_in[0];
      seed_load = load_in[0];
      seed = seed_in;
      scale = scale_in;
      #1;

      if (noise_valid !== valid_expected[0]) begin
        errors++;
        if (errors <= 10) begin
          $display("lanes %0d line %0d: noise_valid %b, expected %0d", LANES, line_number,
                   noise_valid, valid_expected);
        end
      end else if (noise_valid) begin
        checked++;
        for (int i = 0; i < SAMPLES; i++) begin
          if (noise[i] !== expected[i]) begin
            errors++;
            if (errors <= 10) begin
              $display("lanes %0d line %0d sample %0d: noise %h, expected %h", LANES, line_number,
                       i, noise[i], expected[i]);
            end
          end
        end
      end
    end

    $fclose(fd);
    if (checked == 0) $fatal(1, "tb_gng_vectors: lanes %0d checked no sample", LANES);
    done = 1'b1;
  end

endmodule
