// Unit testbench of pfc_rmtx against a puncturing and packing model.
`ifndef PFC_LANES
`define PFC_LANES 32
`endif

module tb_pfc_rmtx;
  import pfc_pkg::pfc_types;

  function automatic pfc_pkg::pfc_cfg_t build_cfg();
    pfc_pkg::pfc_cfg_t cfg;
    cfg = pfc_pkg::PFC_CFG_DEFAULT;
    cfg.lanes = `PFC_LANES;
    return cfg;
  endfunction

  localparam pfc_pkg::pfc_cfg_t CFG = build_cfg();
  localparam int LANES = CFG.lanes;
  localparam int TAG_W = pfc_pkg::TAG_W;
  localparam int USER_W = pfc_pkg::PK_USER_W;
  localparam int RECORD_W = pfc_types#(CFG)::RECORD_W;
  localparam int DONE_DELAY_MAX = 3;  // beat taken to completion pulse

  typedef pfc_types#(CFG)::code_step_t code_step_t;
  typedef pfc_types#(CFG)::tbl_code_t tbl_code_t;
  typedef pfc_types#(CFG)::ctx_t ctx_t;
  typedef logic [LANES-1:0] lanes_t;

  // DUT
  logic                      clk;
  logic                      rst_n = 1'b0;
  logic                      srst = 1'b0;
  logic                      srst_next = 1'b0;
  logic                      in_valid = 1'b0;
  logic                      in_ready;
  code_step_t                in_step;
  tbl_code_t  [         1:0] code;
  logic       [ 2*LANES-1:0] m_coded_tdata;
  logic       [  USER_W-1:0] m_coded_tuser;
  logic                      m_coded_tlast;
  logic                      m_coded_tvalid;
  logic                      m_coded_tready = 1'b0;
  logic                      enc_frame_done;
  logic       [RECORD_W-1:0] enc_frame_record;
  logic                      enc_frame_term_fail;

  pfc_rmtx #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .srst(srst),
      .srst_next(srst_next),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_step(in_step),
      .code(code),
      .m_coded_tdata(m_coded_tdata),
      .m_coded_tuser(m_coded_tuser),
      .m_coded_tlast(m_coded_tlast),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tready(m_coded_tready),
      .enc_frame_done(enc_frame_done),
      .enc_frame_record(enc_frame_record),
      .enc_frame_term_fail(enc_frame_term_fail)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // PUNCTURE PATTERNS
  logic [3:0] pattern[2][4];
  int seed;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      code[slot]   = '0;
      code[slot].m = 7;
      code[slot].t = 3;
      for (int rate = 0; rate < 4; rate++) code[slot].punct[rate] = pattern[slot][rate];
    end
  end

  function automatic int urand(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // MODEL
  typedef struct packed {
    lanes_t              data;
    logic                sof;
    logic                eof;
    logic                mrk;
    logic [TAG_W-1:0]    tag;
    logic [RECORD_W-1:0] record;
    logic                term_fail;
  } half_t;

  typedef struct packed {
    logic [2*LANES-1:0] tdata;
    logic [USER_W-1:0]  tuser;
    logic               tlast;
    half_t              low;
    half_t              high;
    longint             cycle;  // cycle in which the beat became complete
  } beat_t;

  typedef struct packed {
    logic [RECORD_W-1:0] record;
    logic                term_fail;
    longint              cycle;
  } done_t;

  int    count_straddle;  // steps whose code half opens the next beat

  beat_t expected_beat                                                [$];
  done_t expected_done                                                [$];
  half_t model_hold;
  bit    model_hold_valid;

  function automatic beat_t make_beat(half_t low, half_t high, bit partial, longint cycle);
    beat_t beat;
    beat.low = low;
    beat.high = high;
    beat.tdata = {high.data, low.data};
    beat.tuser = '0;
    beat.tuser[0] = partial;
    beat.tuser[1] = low.sof;
    beat.tuser[2] = high.sof;
    beat.tuser[3] = low.eof;
    beat.tuser[4] = high.eof;
    beat.tuser[5] = low.mrk;
    beat.tuser[6] = high.mrk;
    beat.tuser[22:7] = low.sof ? low.tag : '0;
    beat.tuser[38:23] = high.sof ? high.tag : '0;
    beat.tlast = low.eof || high.eof;
    beat.cycle = cycle;
    return beat;
  endfunction

  function automatic void model_add_half(half_t half, longint cycle);
    if (model_hold_valid) begin
      expected_beat.push_back(make_beat(model_hold, half, 1'b0, cycle));
      model_hold_valid = 1'b0;
    end else begin
      model_hold = half;
      model_hold_valid = 1'b1;
    end
  endfunction

  function automatic void model_step(code_step_t step, longint cycle);
    half_t info;
    half_t parity;
    bit send_code = pattern[step.ctx.slot][step.ctx.rate][step.ctx.punct_index];
    info = '0;
    info.data = step.u;
    info.sof = step.ctx.first;
    info.mrk = step.marker;
    info.tag = step.ctx.tag;
    info.eof = step.ctx.last && !send_code;
    info.record = step.ctx.record;
    info.term_fail = step.term_fail;
    parity = '0;
    parity.data = step.v;
    parity.eof = step.ctx.last;
    parity.record = step.ctx.record;
    parity.term_fail = step.term_fail;
    if (model_hold_valid && send_code) count_straddle++;
    model_add_half(info, cycle);
    if (send_code) model_add_half(parity, cycle);
  endfunction

  // STIMULUS
  code_step_t pending[$];
  int marker_pct;
  int one_step_pct;

  function automatic void add_frame(bit half_rate);
    int slot = int'($urandom % 2);
    pfc_pkg::pfc_rate_e rate = half_rate ? pfc_pkg::RATE_1_2 : pfc_pkg::pfc_rate_e'($urandom % 4);
    int length = (($urandom % 100) < one_step_pct) ? 1 : urand(1, 24);
    logic [TAG_W-1:0] tag = TAG_W'($urandom);
    logic [RECORD_W-1:0] record = RECORD_W'($urandom);
    bit term = 1'($urandom);
    for (int j = 0; j < length; j++) begin
      code_step_t step;
      ctx_t ctx;
      ctx = ctx_t'({$urandom, $urandom, $urandom, $urandom});
      ctx.tag = tag;
      ctx.record = record;
      ctx.slot = 1'(slot);
      ctx.rate = rate;
      ctx.punct_index = 2'(j % (int'(rate) + 1));
      ctx.first = j == 0;
      ctx.last = j == length - 1;
      ctx.term = term;
      ctx.tail = term && j > length / 2;
      ctx.last_data = term ? j == length / 2 : ctx.last;
      step.ctx = ctx;
      step.marker = ($urandom % 100) < marker_pct;
      step.term_fail = ctx.last && term && ($urandom % 3) == 0;
      step.u = lanes_t'({$urandom, $urandom});
      step.v = lanes_t'({$urandom, $urandom});
      pending.push_back(step);
    end
  endfunction

  // RUN
  longint cycle;
  int ready_pct;
  int gap_pct;
  int max_cycles;
  int beats_checked;
  int frames_done;
  int steps_sent;
  int count_partial;
  int count_sof[2];
  int count_eof[2];
  int count_mrk[2];
  int count_two_ends;
  int resets;
  int first_cycle_dones;  // completions in the first cycle of a soft reset
  bit srst_before;  // soft reset in the previous cycle
  bit first_after_reset;
  longint offered_since = -1;
  longint last_take = -10;
  longint last_done = -10;
  int latencies_checked;

  task automatic run_cycle();
    bit packer_free;
    @(posedge clk);
    cycle++;
    if (cycle > longint'(max_cycles))
      $fatal(1, "tb_pfc_rmtx: seed %0d, watchdog at cycle %0d", seed, cycle);

    if (srst && (in_ready || m_coded_tvalid))
      $fatal(1, "tb_pfc_rmtx: seed %0d, transfer offered in soft reset", seed);
    // A record that completes in the first cycle of a soft reset is kept, and
    // every later one is aborted without a completion.
    if (srst && srst_before && enc_frame_done)
      $fatal(
          1,
          "tb_pfc_rmtx: seed %0d, cycle %0d, completion after the first cycle of a soft reset",
          seed,
          cycle
      );
    if (srst && !srst_before && !enc_frame_done && expected_done.size() != 0 &&
        cycle == ((expected_done[0].cycle + 1 > last_done + 1) ? expected_done[0].cycle + 1 : last_done + 1))
      $fatal(
          1,
          "tb_pfc_rmtx: seed %0d, cycle %0d, completion due in the first cycle of a soft reset dropped",
          seed,
          cycle
      );
    if (srst && !srst_before && enc_frame_done) first_cycle_dones++;
    srst_before = srst;
    if (!rst_n && (m_coded_tvalid || enc_frame_done))
      $fatal(1, "tb_pfc_rmtx: seed %0d, output valid in reset", seed);
    if (first_after_reset && !in_ready)
      $fatal(1, "tb_pfc_rmtx: seed %0d, cycle %0d, step refused right after reset", seed, cycle);
    first_after_reset = 1'b0;

    // A step is refused only while a second packed beat waits behind the port beat.
    packer_free = expected_beat.size() < 2;
    if (rst_n && !srst && in_ready != packer_free)
      $fatal(
          1,
          "tb_pfc_rmtx: seed %0d, cycle %0d, ready %b with %0d beats waiting",
          seed,
          cycle,
          in_ready,
          expected_beat.size()
      );

    // Expected beats, in the order the spec forms them
    if (rst_n && in_valid && in_ready) begin
      void'(pending.pop_front());
      model_step(in_step, cycle);
      steps_sent++;
    end else if (rst_n && !srst && !in_valid && model_hold_valid && packer_free) begin
      expected_beat.push_back(make_beat(model_hold, half_t'(0), 1'b1, cycle));
      model_hold_valid = 1'b0;
    end

    // A complete beat is presented in the cycle after it was formed
    if (rst_n && !srst && expected_beat.size() != 0 && expected_beat[0].cycle == cycle - 1
        && !m_coded_tvalid)
      $fatal(
          1,
          "tb_pfc_rmtx: seed %0d, cycle %0d, beat formed at %0d not presented",
          seed,
          cycle,
          expected_beat[0].cycle
      );

    // Every beat is first offered in the cycle after it is formed, or right
    // after the beat ahead of it is taken.
    if (m_coded_tvalid && offered_since < 0) begin
      longint due;
      offered_since = cycle;
      if (expected_beat.size() != 0) begin
        due = expected_beat[0].cycle + 1;
        if (last_take + 1 > due) due = last_take + 1;
        if (cycle != due)
          $fatal(
              1,
              "tb_pfc_rmtx: seed %0d, cycle %0d, beat formed at %0d first offered, expected %0d",
              seed,
              cycle,
              expected_beat[0].cycle,
              due
          );
        latencies_checked++;
      end
    end

    if (m_coded_tvalid && m_coded_tready) begin
      beat_t beat;
      if (expected_beat.size() == 0)
        $fatal(1, "tb_pfc_rmtx: seed %0d, cycle %0d, unexpected beat", seed, cycle);
      beat = expected_beat.pop_front();
      if (m_coded_tdata !== beat.tdata || m_coded_tuser !== beat.tuser
          || m_coded_tlast !== beat.tlast)
        $fatal(
            1,
            "tb_pfc_rmtx: seed %0d, cycle %0d, beat %0d: expected %h user %h last %b, got %h user %h last %b",
            seed,
            cycle,
            beats_checked,
            beat.tdata,
            beat.tuser,
            beat.tlast,
            m_coded_tdata,
            m_coded_tuser,
            m_coded_tlast
        );
      if (beat.low.eof) expected_done.push_back('{beat.low.record, beat.low.term_fail, cycle});
      if (beat.high.eof) expected_done.push_back('{beat.high.record, beat.high.term_fail, cycle});
      count_partial += int'(beat.tuser[0]);
      for (int half = 0; half < 2; half++) begin
        count_sof[half] += int'(beat.tuser[1+half]);
        count_eof[half] += int'(beat.tuser[3+half]);
        count_mrk[half] += int'(beat.tuser[5+half]);
      end
      count_two_ends += int'(beat.tuser[4:3] == 2'b11);
      beats_checked++;
      last_take = cycle;
      offered_since = -1;
    end

    if (enc_frame_done) begin
      done_t done;
      if (expected_done.size() == 0)
        $fatal(1, "tb_pfc_rmtx: seed %0d, cycle %0d, unexpected frame completion", seed, cycle);
      done = expected_done.pop_front();
      if (cycle != ((done.cycle + 1 > last_done + 1) ? done.cycle + 1 : last_done + 1))
        $fatal(
            1,
            "tb_pfc_rmtx: seed %0d, cycle %0d, completion of the beat taken at %0d, previous at %0d",
            seed,
            cycle,
            done.cycle,
            last_done
        );
      last_done = cycle;
      if (enc_frame_record !== done.record || enc_frame_term_fail !== done.term_fail)
        $fatal(
            1,
            "tb_pfc_rmtx: seed %0d, cycle %0d, completion expected record %0d fail %b, got %0d %b",
            seed,
            cycle,
            done.record,
            done.term_fail,
            enc_frame_record,
            enc_frame_term_fail
        );
      frames_done++;
    end
    if (rst_n && !srst && expected_done.size() != 0 && cycle - expected_done[0].cycle > longint'(DONE_DELAY_MAX))
      $fatal(
          1,
          "tb_pfc_rmtx: seed %0d, cycle %0d, completion of the beat at %0d is late",
          seed,
          cycle,
          expected_done[0].cycle
      );

    // Drive the next cycle
    if (!(in_valid && !in_ready) || srst || !rst_n) begin
      if (pending.size() != 0 && !srst && rst_n && ($urandom % 100) >= gap_pct) begin
        in_valid <= 1'b1;
        in_step  <= pending[0];
      end else begin
        in_valid <= 1'b0;
        in_step  <= code_step_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      end
    end
    m_coded_tready <= ($urandom % 100) < ready_pct;
  endtask

  task automatic drain();
    while (pending.size() != 0 || model_hold_valid || expected_beat.size() != 0
           || expected_done.size() != 0)
      run_cycle();
    repeat (4) run_cycle();
  endtask

  // Soft or hard reset under traffic, then a step offered in the first cycle after it
  task automatic path_reset(int hold, bit hard);
    // The soft reset is announced one cycle ahead, as pfc_regs does.
    if (hard) begin
      rst_n <= 1'b0;
    end else begin
      srst_next <= 1'b1;
      run_cycle();
      srst <= 1'b1;
    end
    in_valid <= 1'b0;
    for (int left = hold; left > 0; left--) begin
      if (left == 1) srst_next <= 1'b0;
      run_cycle();
      pending.delete();
    end
    expected_beat.delete();
    expected_done.delete();
    model_hold_valid = 1'b0;
    offered_since = -1;
    add_frame(1'b0);
    in_valid <= 1'b1;
    in_step  <= pending[0];
    first_after_reset = 1'b1;
    srst  <= 1'b0;
    rst_n <= 1'b1;
    resets++;
  endtask

  // Frame P ends in half 0 and the one-half frame Q fills half 1 of the beat
  // taken in cycle b, so P completes in b + 1 and Q in b + 2. With the soft
  // reset first read as 1 in b + offset, a record that completes in that cycle
  // or earlier is kept. At offset 0 the beat is not even offered.
  task automatic two_ends_case(int offset);
    longint beat_cycle;
    int done_before;
    int expected;
    ready_pct = 100;
    gap_pct   = 0;
    drain();
    pattern[0][3] = 4'b0000;
    for (int frame = 0; frame < 2; frame++) begin
      code_step_t step;
      ctx_t ctx;
      ctx = '0;
      ctx.tag = TAG_W'(16'h0b00 + 2 * offset + frame);
      ctx.record = RECORD_W'(frame + 1);
      ctx.slot = 1'b0;
      ctx.rate = pfc_pkg::RATE_4_5;
      ctx.first = 1'b1;
      ctx.last = 1'b1;
      ctx.last_data = 1'b1;
      step = '0;
      step.ctx = ctx;
      step.u = lanes_t'({$urandom, $urandom});
      step.v = lanes_t'({$urandom, $urandom});
      pending.push_back(step);
    end
    // Both steps are offered from the cycle after next, and the beat that
    // holds them is taken two cycles after the first step.
    beat_cycle  = cycle + 4;
    done_before = frames_done;
    while (cycle < beat_cycle + offset - 2) run_cycle();
    srst_next <= 1'b1;
    run_cycle();
    srst <= 1'b1;
    run_cycle();
    srst_next <= 1'b0;
    run_cycle();
    srst <= 1'b0;
    run_cycle();
    expected = int'(beat_cycle + 1 <= beat_cycle + offset) + int'(beat_cycle + 2 <= beat_cycle + offset);
    if (frames_done - done_before != expected || (offset > 0 && last_take != beat_cycle))
      $fatal(
          1,
          "tb_pfc_rmtx: seed %0d, soft reset at b + %0d: %0d completions, expected %0d (beat taken at %0d, b = %0d)",
          seed,
          offset,
          frames_done - done_before,
          expected,
          last_take,
          beat_cycle
      );
    pending.delete();
    expected_beat.delete();
    expected_done.delete();
    model_hold_valid = 1'b0;
    offered_since = -1;
    resets++;
  endtask

  initial begin
    int epochs;
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("EPOCHS=%d", epochs)) epochs = 40;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;
    void'($urandom(seed));
    for (int slot = 0; slot < 2; slot++)
    for (int rate = 0; rate < 4; rate++) pattern[slot][rate] = 4'($urandom);
    in_step = '0;
    model_hold_valid = 1'b0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int offset = 0; offset <= 2; offset++) two_ends_case(offset);
    $display("tb_pfc_rmtx: soft reset at b, b + 1 and b + 2 of a beat that ends two frames passed");

    for (int epoch = 0; epoch < epochs; epoch++) begin
      automatic int frames = urand(20, 60);
      automatic int beats_before = beats_checked;
      automatic int steps_before = steps_sent;
      for (int slot = 0; slot < 2; slot++)
      for (int rate = 0; rate < 4; rate++) pattern[slot][rate] = 4'($urandom);
      ready_pct = urand(30, 100);
      gap_pct = urand(0, 40);
      marker_pct = (epoch % 3 == 0) ? 100 : 20;
      one_step_pct = (epoch % 4 == 0) ? 80 : 15;
      if (epoch % 5 == 1) begin
        // Rate 1/2 with every v sent must run one beat per cycle
        for (int slot = 0; slot < 2; slot++) pattern[slot][0] = 4'hF;
        ready_pct = 100;
        gap_pct   = 0;
      end
      for (int frame = 0; frame < frames; frame++) begin
        add_frame(epoch % 5 == 1);
        while (pending.size() > 48) run_cycle();
        if (epoch % 6 == 5 && epoch % 5 != 1 && frame == frames / 2) begin
          repeat (urand(0, 20)) run_cycle();
          path_reset(urand(1, 3), epoch % 12 == 11);
        end
      end
      if (epoch % 5 == 1) begin
        drain();
        if (beats_checked - beats_before != steps_sent - steps_before)
          $fatal(
              1,
              "tb_pfc_rmtx: seed %0d, rate 1/2 gave %0d beats for %0d steps",
              seed,
              beats_checked - beats_before,
              steps_sent - steps_before
          );
      end else begin
        drain();
      end
    end

    if (count_partial == 0 || count_sof[0] == 0 || count_sof[1] == 0 || count_eof[0] == 0
        || count_eof[1] == 0 || count_mrk[0] == 0 || count_mrk[1] == 0 || count_two_ends == 0
        || count_straddle == 0 || resets == 0 || first_cycle_dones == 0)
      $fatal(1, "tb_pfc_rmtx: seed %0d, a packing case was not reached", seed);
    $display(
        "tb_pfc_rmtx: %0d steps, %0d beats, %0d partial, %0d frames, %0d beats with two frame ends, %0d resets, %0d completions in a reset's first cycle, %0d first offers timed",
        steps_sent, beats_checked, count_partial, frames_done, count_two_ends, resets,
        first_cycle_dones, latencies_checked);
    $display("PASS tb_pfc_rmtx");
    $finish;
  end

endmodule
