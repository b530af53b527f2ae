// Unit testbench of the test path against vectors from Python (NumPy LFSR, zlib CRC-32).
`ifndef PFC_LANES
`define PFC_LANES 32
`endif

module tb_pfc_bist;

  function automatic pfc_pkg::pfc_cfg_t build_cfg();
    pfc_pkg::pfc_cfg_t cfg;
    cfg = pfc_pkg::PFC_CFG_DEFAULT;
    cfg.lanes = `PFC_LANES;
    return cfg;
  endfunction

  localparam pfc_pkg::pfc_cfg_t CFG = build_cfg();
  localparam int LANES = CFG.lanes;
  localparam int SAMPLES = 2 * LANES;
  localparam int USER_W = pfc_pkg::PK_USER_W;
  localparam int DEC_USER_W = pfc_pkg::DEC_USER_W;
  localparam int WAIT_W = pfc_pkg::WAIT_W;
  localparam int LLR_BEAT_W = SAMPLES * pfc_pkg::LLR_W;
  localparam int NUM_WIDTHS = 9;
  localparam int CRC_WIDTHS[NUM_WIDTHS] = '{1, 2, 4, 8, 12, 32, 48, 64, 384};
  localparam int STAT_DELAY = 3;  // beat edge to statistics edge

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   all_compared_err_steps = 0;

  always #5 clk = !clk;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  function automatic int open_case(input string name);
    int fd = 0;
    string prefix = "";
    for (int depth = 0; depth < 8 && fd == 0; depth++) begin
      fd = $fopen({prefix, "dv/tests/cases/bist/", name}, "r");
      prefix = {prefix, "../"};
    end
    if (fd == 0) $fatal(1, "cannot open %s", name);
    return fd;
  endfunction

  // Serial CRC-32, one bit at a time, for the stream checks of the whole block
  function automatic logic [31:0] crc_bits(input logic [31:0] crc, input logic [1023:0] data,
                                           input int width);
    int nbits = 8 * ((width + 7) / 8);
    for (int p = 0; p < nbits; p++) begin
      logic feedback = crc[0] ^ (p < width ? data[p] : 1'b0);
      crc = (crc >> 1) ^ (feedback ? 32'hEDB8_8320 : 32'h0);
    end
    return crc;
  endfunction

  // PRBS STEP
  logic [1:0] step_sel;
  logic step_load;
  logic [30:0] step_seed;
  logic [15:0] step_tag;
  logic [30:0] step_state;
  logic [LANES-1:0] step_bits;
  logic [30:0] step_next;

  pfc_prbs_step #(
      .LANES(LANES)
  ) u_step (
      .sel(step_sel),
      .load(step_load),
      .seed(step_seed),
      .tag(step_tag),
      .state(step_state),
      .bits(step_bits),
      .next_state(step_next)
  );

  task automatic test_prbs_step();
    int fd;
    int checked = 0;
    int sel;
    int step;
    logic [31:0] seed;
    logic [15:0] tag;
    logic [31:0] word;
    string line;
    fd = open_case($sformatf("prbs_l%0d.txt", LANES));
    while ($fgets(
        line, fd
    )) begin
      if (line.substr(0, 0) == "#") continue;
      void'($sscanf(line, "%d %h %h %d %h", sel, seed, tag, step, word));
      step_sel  = 2'(sel);
      step_seed = seed[30:0];
      step_tag  = tag;
      step_load = step == 0;
      #1;
      if (step_bits !== word[LANES-1:0]) begin
        fail($sformatf(
             "prbs sel %0d seed %h tag %h step %0d: %h, expected %h",
             sel,
             seed,
             tag,
             step,
             step_bits,
             word[LANES-1:0]
             ));
      end
      step_state = step_next;
      checked++;
    end
    $fclose(fd);
    $display("prbs step: %0d steps checked", checked);
  endtask

  // CRC
  logic crc_clear[NUM_WIDTHS];
  logic crc_valid[NUM_WIDTHS];
  logic [383:0] crc_data[NUM_WIDTHS];
  logic [31:0] crc_signature[NUM_WIDTHS];
  int crc_checked[NUM_WIDTHS];
  bit crc_done[NUM_WIDTHS];

  for (genvar w = 0; w < NUM_WIDTHS; w++) begin : g_crc
    pfc_crc32 #(
        .DATA_W(CRC_WIDTHS[w])
    ) u_crc (
        .clk(clk),
        .rst_n(rst_n),
        .clear(crc_clear[w]),
        .beat_valid(crc_valid[w]),
        .beat_data(crc_data[w][CRC_WIDTHS[w]-1:0]),
        .signature(crc_signature[w])
    );

    initial begin
      int fd;
      int width;
      int beats;
      logic [31:0] expected;
      logic [383:0] value;
      string line;
      crc_clear[w] = 1'b0;
      crc_valid[w] = 1'b0;
      crc_data[w] = '0;
      crc_checked[w] = 0;
      crc_done[w] = 1'b0;
      wait (rst_n);
      fd = open_case("crc.txt");
      while ($fgets(
          line, fd
      )) begin
        if (line.substr(0, 3) != "case") continue;
        void'($sscanf(line, "case %d %d %h", width, beats, expected));
        if (width != CRC_WIDTHS[w]) continue;
        @(negedge clk);
        crc_clear[w] = 1'b1;
        @(negedge clk);
        crc_clear[w] = 1'b0;
        for (int beat = 0; beat < beats; beat++) begin
          void'($fgets(line, fd));
          void'($sscanf(line, "%h", value));
          while ($urandom_range(3) == 0) @(negedge clk);
          crc_valid[w] = 1'b1;
          crc_data[w]  = value;
          @(negedge clk);
          crc_valid[w] = 1'b0;
          crc_data[w]  = 'x;
        end
        repeat (STAT_DELAY + 1) @(negedge clk);
        if (crc_signature[w] !== expected) begin
          fail($sformatf(
               "crc width %0d beats %0d: %h, expected %h", width, beats, crc_signature[w], expected
               ));
        end
        crc_checked[w]++;
      end
      $fclose(fd);
      crc_done[w] = 1'b1;
    end
  end

  // LOOPBACK ARITHMETIC
  logic lb_valid = 1'b0;
  logic [7:0] lb_k;
  logic [SAMPLES-1:0] lb_bits;
  logic [SAMPLES-1:0][15:0] lb_noise;
  logic [USER_W-1:0] lb_user;
  logic lb_last;
  logic lb_out_valid;
  logic [LLR_BEAT_W-1:0] lb_out_data;
  logic [USER_W-1:0] lb_out_user;
  logic lb_out_last;

  pfc_bist_lb #(
      .CFG(CFG)
  ) u_lb (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .k(lb_k),
      .coded_valid(lb_valid),
      .coded_tdata(lb_bits),
      .coded_tuser(lb_user),
      .coded_tlast(lb_last),
      .noise(lb_noise),
      .llr_tvalid(lb_out_valid),
      .llr_tdata(lb_out_data),
      .llr_tuser(lb_out_user),
      .llr_tlast(lb_out_last)
  );

  task automatic test_loopback_arithmetic();
    int fd;
    int checked = 0;
    logic [7:0] k;
    logic [SAMPLES-1:0] bits;
    logic [SAMPLES*16-1:0] noise;
    logic [LLR_BEAT_W-1:0] expected;
    logic [USER_W-1:0] user;
    string line;
    fd = open_case($sformatf("loopback_l%0d.txt", LANES));
    while ($fgets(
        line, fd
    )) begin
      if (line.substr(0, 0) == "#") continue;
      void'($sscanf(line, "%h %h %h %h", k, bits, noise, expected));
      user = USER_W'({$urandom, $urandom});
      @(negedge clk);
      lb_valid = 1'b1;
      lb_k = k;
      lb_bits = bits;
      lb_noise = noise;
      lb_user = user;
      lb_last = user[0];
      @(negedge clk);
      lb_valid = 1'b0;
      lb_bits  = 'x;
      lb_noise = 'x;
      if (lb_out_valid) fail("loopback beat one cycle early");
      @(negedge clk);
      if (!lb_out_valid || lb_out_data !== expected || lb_out_user !== user ||
          lb_out_last !== user[0]) begin
        fail($sformatf("loopback k %h: llr %h, expected %h", k, lb_out_data, expected));
      end
      checked++;
    end
    $fclose(fd);
    $display("loopback arithmetic: %0d beats checked", checked);
  endtask

  // WHOLE TEST PATH
  logic enc_srst = 1'b0;
  logic dec_srst = 1'b0;
  logic prbs_en = 1'b0;
  logic chk_en = 1'b1;
  logic crc_en = 1'b1;
  logic lb_en = 1'b0;
  logic noise_en = 1'b0;
  logic [1:0] prbs_sel = 2'd3;
  logic [30:0] prbs_seed = 31'd1;
  logic [15:0] marker_period = '0;
  logic [31:0] gng_seed = 32'd1;
  logic gng_load = 1'b0;
  logic [7:0] k_value = 8'h40;
  logic [15:0] ksigma = '0;
  logic clear = 1'b0;
  logic snapshot = 1'b0;
  logic chk_in_frame;
  logic noise_ready;
  logic [47:0] snap_bits;
  logic [47:0] snap_errors;
  logic [47:0] snap_frames;
  logic [31:0] snap_ignored;
  logic [3:0][31:0] snap_crc;
  logic open_valid = 1'b0;
  logic open_first = 1'b0;
  logic open_last = 1'b0;
  logic [15:0] open_tag = '0;
  logic open_drop = 1'b0;
  logic [LANES-1:0] s_info_tdata = '0;
  logic s_info_tuser = 1'b0;
  logic s_info_tlast = 1'b0;
  logic s_info_tvalid = 1'b0;
  logic s_info_tready;
  logic [LANES-1:0] tx_info_tdata;
  logic tx_info_tuser;
  logic tx_info_tlast;
  logic tx_info_tvalid;
  logic tx_info_tready = 1'b0;
  logic [SAMPLES-1:0] tx_coded_tdata = '0;
  logic [USER_W-1:0] tx_coded_tuser = '0;
  logic tx_coded_tlast = 1'b0;
  logic tx_coded_tvalid = 1'b0;
  logic tx_coded_tready;
  logic [SAMPLES-1:0] m_coded_tdata;
  logic [USER_W-1:0] m_coded_tuser;
  logic m_coded_tlast;
  logic m_coded_tvalid;
  logic m_coded_tready = 1'b0;
  logic [LLR_BEAT_W-1:0] s_llr_tdata = '0;
  logic [USER_W-1:0] s_llr_tuser = '0;
  logic s_llr_tlast = 1'b0;
  logic s_llr_tvalid = 1'b0;
  logic [LLR_BEAT_W-1:0] rx_llr_tdata;
  logic [USER_W-1:0] rx_llr_tuser;
  logic rx_llr_tlast;
  logic rx_llr_tvalid;
  logic [LANES-1:0] m_dec_tdata = '0;
  logic [DEC_USER_W-1:0] m_dec_tuser = '0;
  logic m_dec_tlast = 1'b0;
  logic m_dec_tvalid = 1'b0;
  logic m_dec_tready = 1'b0;

  pfc_bist #(
      .CFG(CFG)
  ) u_bist (
      .clk(clk),
      .rst_n(rst_n),
      .enc_srst(enc_srst),
      .dec_srst(dec_srst),
      .prbs_en(prbs_en),
      .chk_en(chk_en),
      .crc_en(crc_en),
      .lb_en(lb_en),
      .noise_en(noise_en),
      .prbs_sel(prbs_sel),
      .prbs_seed(prbs_seed),
      .marker_period(marker_period),
      .gng_seed(gng_seed),
      .gng_load(gng_load),
      .lb_k(k_value),
      .lb_ksigma(ksigma),
      .clear(clear),
      .snapshot(snapshot),
      .chk_in_frame(chk_in_frame),
      .noise_ready(noise_ready),
      .snap_bits(snap_bits),
      .snap_errors(snap_errors),
      .snap_frames(snap_frames),
      .snap_ignored(snap_ignored),
      .snap_crc(snap_crc),
      .open_valid(open_valid),
      .open_first(open_first),
      .open_last(open_last),
      .open_tag(open_tag),
      .open_drop(open_drop),
      .s_info_tdata(s_info_tdata),
      .s_info_tuser(s_info_tuser),
      .s_info_tlast(s_info_tlast),
      .s_info_tvalid(s_info_tvalid),
      .s_info_tready(s_info_tready),
      .tx_info_tdata(tx_info_tdata),
      .tx_info_tuser(tx_info_tuser),
      .tx_info_tlast(tx_info_tlast),
      .tx_info_tvalid(tx_info_tvalid),
      .tx_info_tready(tx_info_tready),
      .tx_coded_tdata(tx_coded_tdata),
      .tx_coded_tuser(tx_coded_tuser),
      .tx_coded_tlast(tx_coded_tlast),
      .tx_coded_tvalid(tx_coded_tvalid),
      .tx_coded_tready(tx_coded_tready),
      .m_coded_tdata(m_coded_tdata),
      .m_coded_tuser(m_coded_tuser),
      .m_coded_tlast(m_coded_tlast),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tready(m_coded_tready),
      .s_llr_tdata(s_llr_tdata),
      .s_llr_tuser(s_llr_tuser),
      .s_llr_tlast(s_llr_tlast),
      .s_llr_tvalid(s_llr_tvalid),
      .rx_llr_tdata(rx_llr_tdata),
      .rx_llr_tuser(rx_llr_tuser),
      .rx_llr_tlast(rx_llr_tlast),
      .rx_llr_tvalid(rx_llr_tvalid),
      .m_dec_tdata(m_dec_tdata),
      .m_dec_tuser(m_dec_tuser),
      .m_dec_tlast(m_dec_tlast),
      .m_dec_tvalid(m_dec_tvalid),
      .m_dec_tready(m_dec_tready)
  );

  // Reference sequence of one frame from the PRBS vector file
  typedef struct {
    int sel;
    logic [30:0] seed;
    logic [15:0] tag;
    logic [LANES-1:0] steps[40];
  } prbs_case_t;

  prbs_case_t prbs_cases[$];

  task automatic load_prbs_cases();
    int fd;
    int sel;
    int step;
    logic [31:0] seed;
    logic [15:0] tag;
    logic [31:0] word;
    string line;
    prbs_case_t entry;
    fd = open_case($sformatf("prbs_l%0d.txt", LANES));
    while ($fgets(
        line, fd
    )) begin
      if (line.substr(0, 0) == "#") continue;
      void'($sscanf(line, "%d %h %h %d %h", sel, seed, tag, step, word));
      if (step == 0) begin
        entry.sel  = sel;
        entry.seed = seed[30:0];
        entry.tag  = tag;
      end
      entry.steps[step] = word[LANES-1:0];
      if (step == 39) prbs_cases.push_back(entry);
    end
    $fclose(fd);
  endtask

  task automatic take_snapshot();
    @(negedge clk);
    snapshot = 1'b1;
    @(negedge clk);
    snapshot = 1'b0;
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  // Source frames through a modelled encoder input, then the same beats through the checker
  typedef struct {
    logic [LANES-1:0] data;
    logic sof;
    logic err;
    logic last;
    logic [15:0] tag;
  } dec_beat_t;

  task automatic test_source_and_checker(input int sel);
    dec_beat_t beats[$];
    logic [30:0] frame_seed[$];
    logic [31:0] info_crc = 32'hFFFF_FFFF;
    logic [31:0] dec_crc = 32'hFFFF_FFFF;
    longint expect_bits = 0;
    longint expect_errors = 0;
    longint expect_frames = 0;
    int frames = 0;
    int compared_err_steps = 0;  // err beats that are not closing beats
    bit close_next = 1'b0;

    if (prbs_cases.size() == 0) load_prbs_cases();
    @(negedge clk);
    enc_srst = 1'b1;
    dec_srst = 1'b1;
    @(negedge clk);
    prbs_sel = 2'(sel);
    prbs_en = 1'b1;
    chk_en = 1'b1;
    crc_en = 1'b1;
    marker_period = 16'd3;
    @(negedge clk);
    enc_srst = 1'b0;
    dec_srst = 1'b0;
    pulse_clear();

    // Source: one frame per vector case, with random ready gaps
    foreach (prbs_cases[index]) begin
      prbs_case_t entry = prbs_cases[index];
      int length = 1 + $urandom_range(39);
      @(negedge clk);
      if (entry.sel != prbs_sel) begin
        continue;
      end
      prbs_seed = entry.seed;
      for (int step = 0; step < length; step++) begin
        open_valid = 1'b1;
        open_first = step == 0;
        open_last = step == length - 1;
        open_tag = entry.tag;
        tx_info_tready = $urandom_range(2) != 0;
        @(posedge clk);
        while (!tx_info_tready) begin
          #1;
          if (!tx_info_tvalid) fail("source not valid with a frame open");
          @(negedge clk);
          tx_info_tready = $urandom_range(2) != 0;
          @(posedge clk);
        end
        if (tx_info_tdata !== entry.steps[step]) begin
          fail($sformatf(
               "source tag %h step %0d: %h, expected %h",
               entry.tag,
               step,
               tx_info_tdata,
               entry.steps[step]
               ));
        end
        if (tx_info_tlast !== (step == length - 1) || tx_info_tuser !== (step % 3 == 0)) begin
          fail($sformatf("source step %0d: last %b user %b", step, tx_info_tlast, tx_info_tuser));
        end
        info_crc = crc_bits(info_crc, 1024'(tx_info_tdata), LANES);
        beats.push_back('{tx_info_tdata, step == 0, 1'b0, step == length - 1, entry.tag});
        if (step == 0) frame_seed.push_back(entry.seed);
        @(negedge clk);
        open_valid = 1'b0;
        tx_info_tready = 1'b0;
      end
      frames++;
    end

    // A dropping input gets one empty TLAST beat
    open_drop = 1'b1;
    tx_info_tready = 1'b1;
    #1;
    if (!tx_info_tvalid || !tx_info_tlast || tx_info_tdata !== '0) fail("no drop beat");
    @(negedge clk);
    info_crc = crc_bits(info_crc, '0, LANES);
    open_drop = 1'b0;
    tx_info_tready = 1'b0;
    if (s_info_tready) fail("information in ready in PRBS mode");

    // Checker: the same frames with flipped bits, early closes and a frame cut by a new sof
    // A frame closed early ends either on its last data step, which is still
    // compared, or on a closing beat (err and wait all ones), which is not.
    foreach (beats[index]) begin
      dec_beat_t beat = beats[index];
      logic [LANES-1:0] flip = '0;
      logic [WAIT_W-1:0] wait_field = '0;
      bit closing;
      bit compared;
      int frame_bad = 0;
      if ($urandom_range(5) == 0) flip[$urandom_range(LANES-1)] = 1'b1;
      if ($urandom_range(9) == 0) flip = flip | LANES'($urandom);
      if (beat.last && $urandom_range(2) == 0) beat.err = 1'b1;
      case ($urandom_range(7))
        0: wait_field = '1;
        1: wait_field = '1 - WAIT_W'(1);
        2: wait_field = WAIT_W'($urandom);
        default: wait_field = '0;
      endcase
      if (beat.err) begin
        close_next = !close_next;
        if (close_next) begin
          wait_field = '1;
          flip = beat.data;
        end else if (wait_field == '1) begin
          wait_field = '1 - WAIT_W'(1);
        end
      end
      closing = beat.err && (wait_field == '1);
      compared = !closing;
      beat.data ^= flip;
      @(negedge clk);
      if (beat.sof) prbs_seed = frame_seed.pop_front();
      m_dec_tvalid = 1'b1;
      m_dec_tdata = beat.data;
      m_dec_tuser = '0;
      m_dec_tuser[1] = beat.sof;
      m_dec_tuser[2] = beat.err;
      m_dec_tuser[3+:WAIT_W] = wait_field;
      m_dec_tuser[15+:16] = beat.tag;
      m_dec_tlast = beat.last;
      m_dec_tready = 1'b0;
      while (!m_dec_tready) begin
        @(negedge clk);
        m_dec_tready = $urandom_range(3) != 0;
      end
      @(posedge clk);
      dec_crc = crc_bits(dec_crc, 1024'(beat.data), LANES);
      if (compared) begin
        expect_bits += LANES;
        expect_errors += $countones(flip);
        compared_err_steps += int'(beat.err);
      end
      beats[index].err = beat.err || (compared && flip != 0);
      if (beat.last) begin
        for (int back = index; back >= 0; back--) begin
          if (beats[back].err) frame_bad = 1;
          if (beats[back].sof) break;
        end
        expect_frames += frame_bad;
      end
    end
    @(negedge clk);
    m_dec_tvalid = 1'b0;
    m_dec_tready = 1'b0;

    // Beats outside a frame count nowhere
    m_dec_tvalid = 1'b1;
    m_dec_tready = 1'b1;
    m_dec_tuser  = '0;
    m_dec_tdata  = '1;
    @(negedge clk);
    dec_crc = crc_bits(dec_crc, 1024'(m_dec_tdata), LANES);
    m_dec_tvalid = 1'b0;
    if (chk_in_frame) fail("checker open after the last TLAST");

    repeat (STAT_DELAY) @(negedge clk);
    take_snapshot();
    if (snap_bits !== 48'(expect_bits) || snap_errors !== 48'(expect_errors) ||
        snap_frames !== 48'(expect_frames)) begin
      fail($sformatf(
           "checker bits %0d errors %0d frames %0d, expected %0d %0d %0d",
           snap_bits,
           snap_errors,
           snap_frames,
           expect_bits,
           expect_errors,
           expect_frames
           ));
    end
    if (snap_crc[0] !== ~info_crc || snap_crc[3] !== ~dec_crc) begin
      fail($sformatf(
           "crc info %h dec %h, expected %h %h", snap_crc[0], snap_crc[3], ~info_crc, ~dec_crc));
    end
    $display(
        "source and checker, PRBS select %0d: %0d frames, %0d bits, %0d errors, %0d bad frames, %0d err steps compared",
        sel, frames, expect_bits, expect_errors, expect_frames, compared_err_steps);
    all_compared_err_steps += compared_err_steps;
  endtask

  // Statistics see a beat at the third edge after it
  task automatic test_snapshot_timing();
    pulse_clear();
    repeat (STAT_DELAY + 1) @(negedge clk);
    m_dec_tvalid = 1'b1;
    m_dec_tready = 1'b1;
    m_dec_tdata  = '0;
    @(negedge clk);
    m_dec_tvalid = 1'b0;
    repeat (STAT_DELAY - 1) @(negedge clk);
    snapshot = 1'b1;
    @(negedge clk);
    snapshot = 1'b0;
    if (snap_crc[3] !== 32'h0) fail("snapshot at edge e + 3 holds the beat");
    snapshot = 1'b1;
    @(negedge clk);
    snapshot = 1'b0;
    if (snap_crc[3] !== ~crc_bits(32'hFFFF_FFFF, '0, LANES)) fail("snapshot at e + 4 misses beat");

    // A clear at the edge where a beat enters keeps the beat
    m_dec_tvalid = 1'b1;
    @(negedge clk);
    m_dec_tvalid = 1'b0;
    @(negedge clk);
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    take_snapshot();
    if (snap_crc[3] !== ~crc_bits(32'hFFFF_FFFF, '0, LANES))
      fail("clear dropped the entering beat");
    m_dec_tready = 1'b0;
  endtask

  // Loopback through the whole block, with and without noise
  task automatic test_block_loopback();
    int ignored = 0;
    int noisy = 0;
    @(negedge clk);
    enc_srst = 1'b1;
    dec_srst = 1'b1;
    prbs_en  = 1'b0;
    lb_en    = 1'b1;
    k_value  = 8'h2C;
    @(negedge clk);
    enc_srst = 1'b0;
    dec_srst = 1'b0;
    pulse_clear();
    for (int beat = 0; beat < 300; beat++) begin
      logic [SAMPLES-1:0] bits = SAMPLES'({$urandom, $urandom});
      logic [USER_W-1:0] user = USER_W'({$urandom, $urandom});
      logic [SAMPLES-1:0][15:0] noise;
      logic [LLR_BEAT_W-1:0] expected;
      if (beat == 150) begin
        noise_en = 1'b1;
        ksigma   = 16'h0180;
        gng_load = 1'b1;
        @(negedge clk);
        gng_load = 1'b0;
        repeat (5) @(negedge clk);
      end
      @(negedge clk);
      tx_coded_tvalid = 1'b1;
      tx_coded_tdata = bits;
      tx_coded_tuser = user;
      tx_coded_tlast = user[3];
      m_coded_tready = $urandom_range(1);
      s_llr_tvalid = $urandom_range(1);
      ignored += s_llr_tvalid;
      #1;
      if (!tx_coded_tready || m_coded_tvalid || m_coded_tdata !== '0) fail("coded port not quiet");
      noise = (noise_en && u_bist.noise_valid) ? u_bist.noise : '0;
      noisy += noise != '0;
      for (int j = 0; j < SAMPLES; j++) begin
        int sum = (bits[j] ? -int'(k_value) : int'(k_value)) + int'($signed(noise[j])) + 8;
        int value = sum >>> 4;
        value = value > 31 ? 31 : (value < -31 ? -31 : value);
        expected[6*j+:6] = 6'(value);
      end
      @(negedge clk);
      tx_coded_tvalid = 1'b0;
      s_llr_tvalid = 1'b0;
      @(posedge clk);
      #1;
      if (!rx_llr_tvalid || rx_llr_tdata !== expected || rx_llr_tuser !== user ||
          rx_llr_tlast !== user[3]) begin
        fail($sformatf("block loopback beat %0d: %h, expected %h", beat, rx_llr_tdata, expected));
      end
    end
    if (noisy < 100) fail($sformatf("only %0d beats met noise", noisy));
    repeat (STAT_DELAY + 1) @(negedge clk);
    take_snapshot();
    if (snap_ignored !== 32'(ignored))
      fail($sformatf("ignored %0d, expected %0d", snap_ignored, ignored));
    lb_en = 1'b0;
    noise_en = 1'b0;
    @(negedge clk);
    s_llr_tvalid = 1'b1;
    s_llr_tdata  = '1;
    #1;
    if (!rx_llr_tvalid || rx_llr_tdata !== '1) fail("LLR in not passed through");
    s_llr_tvalid = 1'b0;
  endtask

  // Checker and signatures enabled straight out of reset
  task automatic test_after_reset();
    logic [31:0] empty = 32'h0;
    m_dec_tvalid = 1'b1;
    m_dec_tready = 1'b1;
    m_dec_tdata  = LANES'(32'h5A5A_5A5A);
    m_dec_tuser  = '0;
    @(negedge clk);
    m_dec_tvalid = 1'b0;
    m_dec_tready = 1'b0;
    repeat (STAT_DELAY) @(negedge clk);
    take_snapshot();
    if (snap_bits !== '0 || snap_frames !== '0 || chk_in_frame) fail("beat before any sof counted");
    if (snap_crc[0] !== empty || snap_crc[1] !== empty || snap_crc[2] !== empty) begin
      fail($sformatf("signatures after reset %h %h %h", snap_crc[0], snap_crc[1], snap_crc[2]));
    end
    if (snap_crc[3] !== ~crc_bits(32'hFFFF_FFFF, 1024'(LANES'(32'h5A5A_5A5A)), LANES)) begin
      fail($sformatf("decoded signature after reset %h", snap_crc[3]));
    end
    chk_en = 1'b0;
    crc_en = 1'b0;
  endtask

  // A decoded beat transferred in the first cycle of a decoder soft reset is still compared
  task automatic test_checker_reset_edge();
    @(negedge clk);
    chk_en = 1'b1;
    prbs_sel = 2'd3;
    prbs_seed = 31'd1;
    pulse_clear();
    m_dec_tvalid = 1'b1;
    m_dec_tready = 1'b1;
    m_dec_tuser = '0;
    m_dec_tuser[1] = 1'b1;
    m_dec_tlast = 1'b0;
    m_dec_tdata = '0;
    @(negedge clk);
    m_dec_tuser[1] = 1'b0;
    dec_srst = 1'b1;
    @(negedge clk);
    m_dec_tvalid = 1'b0;
    @(negedge clk);
    dec_srst = 1'b0;
    repeat (STAT_DELAY + 1) @(negedge clk);
    take_snapshot();
    if (snap_bits !== 48'(2 * LANES)) fail($sformatf("reset-edge beat: bits %0d", snap_bits));
    if (chk_in_frame) fail("frame still open after a decoder soft reset");
    chk_en = 1'b0;
  endtask

  task automatic send_dec_beat(input logic [LANES-1:0] data, input bit sof, input bit err,
                               input logic [WAIT_W-1:0] wait_field, input logic [15:0] tag,
                               input bit last);
    @(negedge clk);
    m_dec_tvalid = 1'b1;
    m_dec_tready = 1'b1;
    m_dec_tdata = data;
    m_dec_tuser = '0;
    m_dec_tuser[1] = sof;
    m_dec_tuser[2] = err;
    m_dec_tuser[3+:WAIT_W] = wait_field;
    m_dec_tuser[15+:16] = tag;
    m_dec_tlast = last;
    @(negedge clk);
    m_dec_tvalid = 1'b0;
    m_dec_tready = 1'b0;
    m_dec_tlast  = 1'b0;
  endtask

  // FRAMES CLOSED EARLY
  // Three frames of one vector case. The first two end on their last data
  // step with TLAST and err (one wrong lane, then none, with wait 4094), which
  // is compared. The third ends on a closing beat, which is not.
  task automatic test_early_close();
    prbs_case_t entry;
    logic [LANES-1:0] flip;
    entry = prbs_cases[0];
    flip  = LANES'(1) << (LANES - 1);
    @(negedge clk);
    dec_srst = 1'b1;
    @(negedge clk);
    prbs_sel = 2'(entry.sel);
    prbs_seed = entry.seed;
    chk_en = 1'b1;
    @(negedge clk);
    dec_srst = 1'b0;
    pulse_clear();

    for (int step = 0; step < 4; step++) begin
      send_dec_beat(entry.steps[step] ^ (step == 3 ? flip : '0), step == 0, step == 3,
                    WAIT_W'(step), entry.tag, step == 3);
    end
    for (int step = 0; step < 2; step++) begin
      send_dec_beat(entry.steps[step], step == 0, step == 1, step == 1 ? '1 - WAIT_W'(1) : '0,
                    entry.tag, step == 1);
    end
    for (int step = 0; step < 3; step++) begin
      send_dec_beat(entry.steps[step], step == 0, 1'b0, '0, entry.tag, 1'b0);
    end
    send_dec_beat('0, 1'b0, 1'b1, '1, entry.tag, 1'b1);

    repeat (STAT_DELAY) @(negedge clk);
    take_snapshot();
    if (snap_bits !== 48'(9 * LANES) || snap_errors !== 48'd1 || snap_frames !== 48'd3) begin
      fail($sformatf(
           "frames closed early: bits %0d errors %0d frames %0d, expected %0d 1 3",
           snap_bits,
           snap_errors,
           snap_frames,
           9 * LANES
           ));
    end
    if (chk_in_frame) fail("frame still open after a closing beat");
    $display("frames closed early: %0d bits, %0d errors, %0d errored frames", snap_bits,
             snap_errors, snap_frames);
    chk_en = 1'b0;
  endtask

  // A soft reset of either path drops loopback beats in flight
  task automatic test_loopback_flush();
    for (int path = 0; path < 2; path++) begin
      @(negedge clk);
      tx_coded_tvalid = 1'b1;
      tx_coded_tdata  = '1;
      @(negedge clk);
      tx_coded_tvalid = 1'b0;
      if (path == 0) enc_srst = 1'b1;
      else dec_srst = 1'b1;
      repeat (3) begin
        #1;
        if (rx_llr_tvalid) fail($sformatf("loopback beat left after soft reset of path %0d", path));
        @(negedge clk);
      end
      enc_srst = 1'b0;
      dec_srst = 1'b0;
    end
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    test_after_reset();
    test_prbs_step();
    test_loopback_arithmetic();
    for (int sel = 0; sel < 4; sel++) test_source_and_checker(sel);
    if (all_compared_err_steps == 0) fail("no err beat of a frame closed early was compared");
    test_snapshot_timing();
    test_checker_reset_edge();
    test_early_close();
    test_block_loopback();
    lb_en = 1'b1;
    test_loopback_flush();
    lb_en = 1'b0;
    for (int w = 0; w < NUM_WIDTHS; w++) begin
      wait (crc_done[w]);
      $display("crc width %0d: %0d cases checked", CRC_WIDTHS[w], crc_checked[w]);
    end
    if (errors == 0) begin
      $display("PASS tb_pfc_bist");
    end else begin
      $display("FAIL tb_pfc_bist: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "tb_pfc_bist: watchdog");
  end

endmodule
