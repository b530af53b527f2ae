// Random traffic against pfc_sched with behavioral models of the host, the framer, pfc_rmtx, pfc_rmrx and pfc_dout.
module tb_pfc_sched #(
    parameter pfc_pkg::pfc_cfg_t CFG = '{
        lanes: 8,
        num_proc: 2,
        m_max: 32,
        t_max: 16,
        n_pre_banks: 12,
        enc_desc_depth: 8,
        dec_desc_depth: 8,
        cmpl_depth: 16,
        llr_buf_depth: 16,
        out_fifo_depth: 64
    },
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t,
    parameter type cmpl_t = pfc_pkg::pfc_types#(CFG)::cmpl_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t,
    parameter type enc_step_t = pfc_pkg::pfc_types#(CFG)::enc_step_t
);

  import pfc_pkg::*;

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned RECORD_W = pfc_types#(CFG)::RECORD_W;
  localparam int unsigned PHASE_W = pfc_types#(CFG)::PHASE_W;
  localparam int unsigned T_W = pfc_types#(CFG)::T_W;
  localparam int unsigned M_W = pfc_types#(CFG)::M_W;
  localparam int unsigned CYCLES = 60000;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned PROC_W = pfc_types#(CFG)::PROC_W;
  localparam int unsigned BURST_FRAMES = CFG.enc_desc_depth;
  // A decoder descriptor pushed at edge e must be open for the comparisons of
  // slot e + 3. The take of that slot reaches the queue in cycle e + 7 and is
  // decided on comparisons registered from the head and next views of cycle
  // e + 6, so both views must show the entry from edge e + 5.
  localparam int unsigned SHOW_EDGES = 5;
  // Largest counts of a frame: 2^24 - 1 data and 511 tail steps, two received
  // bits and one check per lane and step
  localparam int unsigned STEPS_W = pfc_pkg::LEN_W + 1;
  localparam int unsigned CORRECTED_W = STEPS_W + $clog2(2 * LANES);
  localparam int unsigned UNSAT_W = STEPS_W + $clog2(LANES);

  // MODEL RECORDS
  typedef struct {
    desc_t d;
    bit fresh;
    bit started;  // first data beat bound (encoder) or bound or lost (decoder)
    logic [PROC_W-1:0] active;
    logic [OFS_W-1:0] offset;
    int period_len;
    int tau;
    logic [LANES:0] beats[$];  // {marker, data}
    bit short_frame;
    bit long_frame;
    bit term_fail;
    bit aborted;
    bit lost;
    bit completed;
    longint push_cycle;
    longint complete_cycle;
    logic [RECORD_W-1:0] record;
    pfc_status_t dec_status;
    logic [31:0] steps;
    logic [31:0] corrected;
    logic [31:0] unsat;
  } frame_t;

  typedef struct {
    logic [LANES-1:0] data;
    logic user;
    logic last;
  } beat_t;

  typedef struct {
    int seq;
    longint due;
  } pending_done_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int seed;

  // DUT SIGNALS
  logic enc_srst;
  logic enc_srst_next;
  logic dec_srst;
  logic [PROC_W-1:0] dec_cfg_active;
  logic [OFS_W-1:0] dec_cfg_offset;
  logic desc_push_valid;
  logic desc_push_path;
  desc_t desc_push;
  logic desc_push_ok;
  logic cmpl_pop_valid;
  logic cmpl_pop_path;
  cmpl_t enc_cmpl_head;
  logic enc_cmpl_ready;
  cmpl_t dec_cmpl_head;
  logic dec_cmpl_ready;
  logic [7:0] enc_desc_level;
  logic [7:0] dec_desc_level;
  logic [7:0] enc_cmpl_free;
  logic [7:0] dec_cmpl_free;
  logic [1:0] slot_valid;
  tbl_code_t [1:0] slot_code;
  logic [1:0] slot_busy;
  logic tbl_rd_slot;
  logic [PHASE_W-1:0] tbl_rd_phase;
  tbl_row_t tbl_rd_row;
  logic [LANES-1:0] s_info_tdata;
  logic s_info_tuser;
  logic s_info_tlast;
  logic s_info_tvalid;
  logic s_info_tready;
  logic enc_step_valid;
  enc_step_t enc_step;
  logic enc_step_ready;
  logic enc_frame_done;
  logic [RECORD_W-1:0] enc_frame_record;
  logic enc_frame_term_fail;
  logic dec_head_valid;
  desc_t dec_head;
  logic [RECORD_W-1:0] dec_head_record;
  logic dec_head_fresh;
  logic [PHASE_W-1:0] dec_head_len_mod;
  logic [PERIOD_W-1:0] dec_head_len_periods;
  logic [PROC_W-1:0] dec_head_active;
  logic [OFS_W-1:0] dec_head_offset;
  logic dec_next_valid;
  desc_t dec_next;
  logic dec_next_fresh;
  logic [PHASE_W-1:0] dec_next_len_mod;
  logic dec_head_bind;
  logic dec_head_lost;
  logic dec_frame_done;
  logic [RECORD_W-1:0] dec_frame_record;
  pfc_status_t dec_frame_status;
  logic [31:0] dec_frame_steps;
  logic [31:0] dec_frame_corrected;
  logic [31:0] dec_frame_unsat;
  pfc_events_t events;

  pfc_sched #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .enc_srst(enc_srst),
      .enc_srst_next(enc_srst_next),
      .dec_srst(dec_srst),
      .dec_cfg_active(dec_cfg_active),
      .dec_cfg_offset(dec_cfg_offset),
      .desc_push_valid(desc_push_valid),
      .desc_push_path(desc_push_path),
      .desc_push(desc_push),
      .desc_push_ok(desc_push_ok),
      .cmpl_pop_valid(cmpl_pop_valid),
      .cmpl_pop_path(cmpl_pop_path),
      .enc_cmpl_head(enc_cmpl_head),
      .enc_cmpl_ready(enc_cmpl_ready),
      .dec_cmpl_head(dec_cmpl_head),
      .dec_cmpl_ready(dec_cmpl_ready),
      .enc_desc_level(enc_desc_level),
      .dec_desc_level(dec_desc_level),
      .enc_cmpl_free(enc_cmpl_free),
      .dec_cmpl_free(dec_cmpl_free),
      .slot_valid(slot_valid),
      .slot_code(slot_code),
      .slot_busy(slot_busy),
      .tbl_rd_slot(tbl_rd_slot),
      .tbl_rd_phase(tbl_rd_phase),
      .tbl_rd_row(tbl_rd_row),
      .s_info_tdata(s_info_tdata),
      .s_info_tuser(s_info_tuser),
      .s_info_tlast(s_info_tlast),
      .s_info_tvalid(s_info_tvalid),
      .s_info_tready(s_info_tready),
      .enc_step_valid(enc_step_valid),
      .enc_step(enc_step),
      .enc_step_ready(enc_step_ready),
      .enc_frame_done(enc_frame_done),
      .enc_frame_record(enc_frame_record),
      .enc_frame_term_fail(enc_frame_term_fail),
      .dec_head_valid(dec_head_valid),
      .dec_head(dec_head),
      .dec_head_record(dec_head_record),
      .dec_head_fresh(dec_head_fresh),
      .dec_head_len_mod(dec_head_len_mod),
      .dec_head_len_periods(dec_head_len_periods),
      .dec_head_active(dec_head_active),
      .dec_head_offset(dec_head_offset),
      .dec_next_valid(dec_next_valid),
      .dec_next(dec_next),
      .dec_next_fresh(dec_next_fresh),
      .dec_next_len_mod(dec_next_len_mod),
      .dec_head_bind(dec_head_bind),
      .dec_head_lost(dec_head_lost),
      .dec_frame_done(dec_frame_done),
      .dec_frame_record(dec_frame_record),
      .dec_frame_status(dec_frame_status),
      .dec_frame_steps(dec_frame_steps),
      .dec_frame_corrected(dec_frame_corrected),
      .dec_frame_unsat(dec_frame_unsat),
      .events(events)
  );

  // STUB TABLE
  int slot_period[2];

  function automatic int tail_of(int slot, int phase, int period_len);
    return (phase * 3 + slot * 5 + period_len) % 11;
  endfunction

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_code[s]   = '0;
      slot_code[s].t = T_W'(slot_period[s]);
      slot_code[s].m = '0;
    end
  end

  always_ff @(posedge clk) begin
    tbl_rd_row <= '0;
    tbl_rd_row.tail <= TAIL_W'(tail_of(
        int'(tbl_rd_slot), int'(tbl_rd_phase), slot_period[tbl_rd_slot]
    ));
  end

  // STANDALONE REMAINDER UNIT
  logic mod_in_valid;
  logic [LEN_W-1:0] mod_in_length;
  logic [T_W-1:0] mod_in_period_len;
  logic [15:0] mod_in_index;
  logic mod_out_valid;
  logic [15:0] mod_out_index;
  logic [PHASE_W-1:0] mod_out_len_mod;
  logic [PERIOD_W-1:0] mod_out_len_periods;
  int mod_checked;

  pfc_len_mod #(
      .CFG(CFG),
      .INDEX_W(16)
  ) u_len_mod (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(mod_in_valid),
      .in_length(mod_in_length),
      .in_period_len(mod_in_period_len),
      .in_index(mod_in_index),
      .out_valid(mod_out_valid),
      .out_index(mod_out_index),
      .out_len_mod(mod_out_len_mod),
      .out_len_periods(mod_out_len_periods)
  );

  // MODEL STATE
  frame_t enc_frames[$];
  frame_t dec_frames[$];
  int enc_host_next;  // next enc record the host pops
  int dec_host_next;
  int enc_bind_next;  // next enc frame the input binds to
  int enc_bind_index;
  bit enc_bind_drop;
  bit enc_mid_frame;
  int enc_step_next;  // next enc frame the step model expects
  int enc_accept_floor;  // first enc frame accepted after the last soft reset
  bit dec_tag_known;  // a dec descriptor was accepted since the last reset
  logic [15:0] dec_tag_last;
  int dec_accept_floor;
  int dec_queue[$];  // dec frames waiting at the head
  int dec_inflight[$];
  pending_done_t enc_dones[$];
  bit [1:0] chain_open;
  bit [1:0] chain_slot;
  logic [PROC_W-1:0] dec_chain_active;
  logic [OFS_W-1:0] dec_chain_offset;
  beat_t info_list[$];
  bit info_presented;

  // step model of the current enc frame
  bit step_active;
  int step_index;
  bit step_in_tail;
  int step_tail_left;
  int model_phase;
  int model_period;
  int model_since;

  // latency check
  bit expect_beat_step;
  beat_t expect_beat;
  bit bound_beat_step;  // beat taken last cycle with the step output free
  int start_window = -1;  // frame whose first beat is taken and whose first step is not yet shown
  beat_t bound_beat;

  // event counts
  int ev_enc_frames;
  int ev_dec_frames;
  int ev_enc_short;
  int ev_enc_long;
  int ev_dec_lost;
  int exp_enc_short;
  int exp_enc_long;
  int exp_dec_lost;
  int exp_short_min;
  int exp_long_min;

  // traffic knobs
  int push_pct;
  int info_pct;
  int ready_pct;
  int head_pct;  // decoder head taken as bound, a quarter of that again as lost
  bit burst_mode;
  int srst_left[2];
  int srst_pending[2];  // length of a soft reset that starts in the next cycle
  int slot_down_left[2];
  int enc_steps_seen;
  int dec_done_seen;
  int refusals_seen;
  int full_refusals[2];  // refused while queue full, by path
  int carried_heads;  // decoder heads whose chain values differ from DEC_CFG at the time
  int srst_count;
  int tag_refusals;  // dec pushes refused for their tag alone
  int srst_done_kept;  // enc records completed in the first cycle of a soft reset
  bit enc_srst_first;  // the enc soft reset started in this cycle, its abort waits for the done
  longint forced_srst_cycle[2] = '{-1, -1};
  longint forced_lost_first = -1;  // drive cycles that take the decoder head as lost
  longint forced_lost_last = -1;
  int forced_srst_length[2];

  // DIRECTED PUSHES
  typedef struct {
    bit path;
    desc_t d;
    bit expect_ok;
    string what;
  } directed_push_t;

  directed_push_t directed_pushes[$];

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_pfc_sched: watchdog at cycle %0d (seed %0d)", cycle, seed);
    end
  end

  function automatic void fail(string msg);
    $fatal(1, "tb_pfc_sched: cycle %0d seed %0d: %s", cycle, seed, msg);
  endfunction

  // MODEL HELPERS
  function automatic bit slot_model_busy(int slot);
    if (chain_open[0] && chain_slot[0] == 1'(slot)) return 1;
    if (chain_open[1] && chain_slot[1] == 1'(slot)) return 1;
    foreach (enc_frames[i]) begin
      if (!enc_frames[i].completed && enc_frames[i].d.slot == 1'(slot)) return 1;
    end
    foreach (dec_frames[i]) begin
      if (!dec_frames[i].completed && dec_frames[i].d.slot == 1'(slot)) return 1;
    end
    return 0;
  endfunction

  // Decoder tags follow the previous accepted decoder tag by 1 to 32767, modulo 2^16.
  function automatic bit tag_in_order(bit path, logic [15:0] tag);
    int distance;
    if (!path || !dec_tag_known) return 1;
    distance = (int'(tag) - int'(dec_tag_last) + 65536) % 65536;
    return distance >= 1 && distance <= 32767;
  endfunction

  // Accepted frames that have not started count against the descriptor queue.
  function automatic int unstarted(bit path);
    int n = 0;
    if (path) return dec_queue.size();
    foreach (enc_frames[i]) begin
      if (!enc_frames[i].aborted && !enc_frames[i].started) n++;
    end
    return n;
  endfunction

  function automatic int reserved(bit path);
    return path ? (dec_frames.size() - dec_host_next) : (enc_frames.size() - enc_host_next);
  endfunction

  function automatic bit host_ready(bit path);
    if (path) begin
      return dec_host_next < dec_frames.size() && dec_frames[dec_host_next].completed &&
          dec_frames[dec_host_next].complete_cycle < cycle;
    end
    return enc_host_next < enc_frames.size() && enc_frames[enc_host_next].completed &&
        enc_frames[enc_host_next].complete_cycle < cycle;
  endfunction

  function automatic void complete_frame(bit path, int seq);
    if (path) begin
      dec_frames[seq].completed = 1;
      dec_frames[seq].complete_cycle = cycle;
    end else begin
      enc_frames[seq].completed = 1;
      enc_frames[seq].complete_cycle = cycle;
    end
  endfunction

  // Expected status bits of a record, valid to bank_conflict
  function automatic pfc_status_t expected_status(frame_t f, bit path);
    pfc_status_t st;
    st = path ? f.dec_status : '0;
    if (f.aborted || f.lost) begin
      st = '0;
    end
    if (!path && !f.aborted) begin
      st.short_frame = f.short_frame;
      st.long_frame  = f.long_frame;
      st.term_fail   = f.term_fail;
    end
    st.lost = f.lost;
    st.aborted = f.aborted;
    st.valid = 1'b1;
    st.terminated = f.d.term;
    st.frame_err = st.short_frame | st.long_frame | st.term_fail | st.aborted |
        st.ofifo_overflow | st.lost | st.overrun | st.underrun | st.bank_conflict;
    return st;
  endfunction

  function automatic int aborted_count();
    int n = 0;
    foreach (enc_frames[i]) n += int'(enc_frames[i].aborted);
    foreach (dec_frames[i]) n += int'(dec_frames[i].aborted);
    return n;
  endfunction

  function automatic frame_t new_frame(desc_t d, bit fresh, int period_len);
    frame_t f;
    f.d = d;
    f.fresh = fresh;
    f.started = 0;
    f.active = '0;
    f.offset = '0;
    f.period_len = period_len;
    f.tau = 0;
    f.beats.delete();
    f.short_frame = 0;
    f.long_frame = 0;
    f.term_fail = 0;
    f.aborted = 0;
    f.lost = 0;
    f.completed = 0;
    f.push_cycle = cycle;
    f.complete_cycle = 0;
    f.record = '0;
    f.dec_status = '0;
    f.steps = '0;
    f.corrected = '0;
    f.unsat = '0;
    return f;
  endfunction

  function automatic desc_t random_desc(bit path);
    desc_t d;
    int r;
    d = '0;
    d.tag = 16'($urandom);
    if (path && dec_tag_known) begin
      r = $urandom_range(0, 99);
      if (r < 80) d.tag = dec_tag_last + 16'($urandom_range(1, 4));
      else if (r < 84) d.tag = dec_tag_last;
      else if (r < 88) d.tag = dec_tag_last + 16'h8000;
      else if (r < 92) d.tag = dec_tag_last - 16'($urandom_range(1, 100));
      else if (r < 95) d.tag = dec_tag_last + 16'h7fff;
    end
    d.rate = pfc_rate_e'($urandom_range(0, 3));
    d.term = ($urandom_range(0, 99) < 65);
    d.slot = 1'($urandom_range(0, 1));
    if (chain_open[path] && $urandom_range(0, 99) < 85) begin
      d.slot = chain_slot[path];
    end
    r = $urandom_range(0, 99);
    if (r < 3) begin
      d.length = '0;
    end else if (path && r < 40) begin
      d.length = LEN_W'($urandom_range(1, (1 << LEN_W) - 1));
    end else if (r < 12) begin
      d.length = LEN_W'($urandom_range(1, 3));
    end else if (r < 92) begin
      d.length = LEN_W'($urandom_range(4, 40));
    end else begin
      d.length = LEN_W'($urandom_range(41, 120));
    end
    return d;
  endfunction

  // Input frame of a newly accepted encoder descriptor, exact, short or long
  function automatic void add_info_frame(int length, bit exact_or_short);
    int beats;
    int r;
    r = $urandom_range(0, 99);
    beats = length;
    if (r < 20 && length > 1) begin
      beats = $urandom_range(1, length - 1);
    end else if (r >= 80 && !exact_or_short) begin
      beats = length + $urandom_range(1, 4);
    end
    for (int i = 0; i < beats; i++) begin
      beat_t b;
      b.data = LANES'($urandom);
      b.user = ($urandom_range(0, 9) == 0);
      b.last = (i == beats - 1);
      info_list.push_back(b);
    end
  endfunction

  // Input binding model: every beat taken is bound to a frame or dropped
  function automatic void bind_beat(beat_t b);
    enc_mid_frame = !b.last;
    if (enc_bind_drop) begin
      if (b.last) enc_bind_drop = 0;
      return;
    end
    while (enc_bind_next < enc_frames.size() && enc_frames[enc_bind_next].aborted) begin
      enc_bind_next++;
      enc_bind_index = 0;
    end
    if (enc_bind_next >= enc_frames.size()) fail("info beat taken with no open descriptor");
    if (!enc_frames[enc_bind_next].started) start_window = enc_bind_next;
    enc_frames[enc_bind_next].started = 1;
    enc_frames[enc_bind_next].beats.push_back({b.user, b.data});
    if (b.last && enc_bind_index < int'(enc_frames[enc_bind_next].d.length) - 1) begin
      enc_frames[enc_bind_next].short_frame = 1;
      exp_enc_short++;
      enc_bind_next++;
      enc_bind_index = 0;
    end else if (enc_bind_index == int'(enc_frames[enc_bind_next].d.length) - 1) begin
      if (!b.last) begin
        enc_frames[enc_bind_next].long_frame = 1;
        exp_enc_long++;
        enc_bind_drop = 1;
      end
      enc_bind_next++;
      enc_bind_index = 0;
    end else begin
      enc_bind_index++;
    end
  endfunction

  // Step model: checks one step leaving toward the encoder
  function automatic void check_step(enc_step_t got);
    frame_t f;
    enc_step_t exp;
    int length;
    if (!step_active) begin
      while (enc_step_next < enc_frames.size() && enc_frames[enc_step_next].aborted) begin
        enc_step_next++;
      end
      if (enc_step_next >= enc_frames.size()) fail("step issued with no descriptor");
      f = enc_frames[enc_step_next];
      if (f.fresh) begin
        model_phase  = 0;
        model_period = 0;
        model_since  = 0;
      end
      step_active = 1;
      step_index = 0;
      step_in_tail = 0;
      length = int'(f.d.length);
      enc_frames[enc_step_next].tau = f.d.term ?
          tail_of(int'(f.d.slot), (model_phase + length) % f.period_len, f.period_len) : 0;
      step_tail_left = enc_frames[enc_step_next].tau;
      enc_frames[enc_step_next].steps = 32'(length + step_tail_left);
    end
    f = enc_frames[enc_step_next];
    length = int'(f.d.length);

    exp = '0;
    exp.ctx.tag = f.d.tag;
    exp.ctx.record = got.ctx.record;
    exp.ctx.slot = f.d.slot;
    exp.ctx.rate = f.d.rate;
    exp.ctx.punct_index = 2'(step_index % (int'(f.d.rate) + 1));
    exp.ctx.phase = PHASE_W'(model_phase);
    exp.ctx.period = PERIOD_W'(model_period);
    exp.ctx.since = M_W'(model_since);
    exp.ctx.fresh = f.fresh && step_index == 0;
    exp.ctx.first = (step_index == 0);
    exp.ctx.tail = step_in_tail;
    exp.ctx.term = f.d.term;
    exp.ctx.last_data = !step_in_tail && step_index == length - 1;
    exp.ctx.last = step_in_tail ? (step_tail_left == 1) :
        (step_index == length - 1 && step_tail_left == 0);
    if (!step_in_tail && step_index < f.beats.size()) begin
      {exp.marker, exp.u} = f.beats[step_index];
    end else if (!step_in_tail && !f.short_frame) begin
      fail($sformatf("data step %0d of tag %h issued before its beat", step_index, f.d.tag));
    end

    if (step_index == 0) enc_frames[enc_step_next].record = got.ctx.record;
    if (step_index == 0 && start_window == enc_step_next) start_window = -1;
    if (got !== exp) begin
      fail($sformatf("step %0d of tag %h: expected %h got %h", step_index, f.d.tag, exp, got));
    end
    enc_steps_seen++;

    // advance
    model_phase++;
    if (model_phase == f.period_len) begin
      model_phase  = 0;
      model_period = (model_period + 1) % 128;
    end
    if (model_since < int'(CFG.m_max)) model_since++;
    if (exp.ctx.last) begin
      pending_done_t pd;
      pd.seq = enc_step_next;
      pd.due = cycle + $urandom_range(1, 6);
      enc_dones.push_back(pd);
      step_active = 0;
      enc_step_next++;
    end else if (step_in_tail) begin
      step_tail_left--;
      step_index++;
    end else if (step_index == length - 1) begin
      step_in_tail = 1;
      step_index++;
    end else begin
      step_index++;
    end
  endfunction

  function automatic void abort_path(bit path);
    if (path) begin
      foreach (dec_frames[i]) begin
        if (!dec_frames[i].completed) begin
          dec_frames[i].aborted = 1;
          complete_frame(1, i);
        end
      end
      dec_queue.delete();
      dec_inflight.delete();
      dec_accept_floor = dec_frames.size();
      dec_tag_known = 0;
    end else begin
      foreach (enc_frames[i]) begin
        if (!enc_frames[i].completed) begin
          enc_frames[i].aborted = 1;
          complete_frame(0, i);
        end
      end
      enc_dones.delete();
      enc_bind_drop = enc_bind_drop || enc_mid_frame;
      enc_bind_next = enc_frames.size();
      enc_bind_index = 0;
      enc_step_next = enc_frames.size();
      step_active = 0;
      expect_beat_step = 0;
      bound_beat_step = 0;
      start_window = -1;
      enc_accept_floor = enc_frames.size();
    end
    chain_open[path] = 0;
  endfunction

  // OUTPUT CHECKS, on registered state after each rising edge
  task automatic check_outputs();
    int level;
    if (enc_cmpl_ready !== host_ready(0)) fail($sformatf("enc_cmpl_ready %0b", enc_cmpl_ready));
    if (dec_cmpl_ready !== host_ready(1)) fail($sformatf("dec_cmpl_ready %0b", dec_cmpl_ready));
    if (int'(enc_cmpl_free) != int'(CFG.cmpl_depth) - reserved(0)) begin
      fail($sformatf(
           "enc_cmpl_free %0d, expected %0d", enc_cmpl_free, int'(CFG.cmpl_depth) - reserved(0)));
    end
    if (int'(dec_cmpl_free) != int'(CFG.cmpl_depth) - reserved(1)) begin
      fail($sformatf(
           "dec_cmpl_free %0d, expected %0d", dec_cmpl_free, int'(CFG.cmpl_depth) - reserved(1)));
    end
    if (int'(dec_desc_level) != dec_queue.size()) begin
      fail($sformatf("dec_desc_level %0d, expected %0d", dec_desc_level, dec_queue.size()));
    end
    // A frame starts when its first step is issued, which is between the
    // handshake of its first beat and the step leaving toward the encoder.
    level = int'(enc_desc_level);
    if (level != unstarted(0) && !(start_window >= 0 && level == unstarted(0) + 1)) begin
      fail($sformatf("enc_desc_level %0d, expected %0d", level, unstarted(0)));
    end
    for (int s = 0; s < 2; s++) begin
      if (slot_busy[s] !== slot_model_busy(s)) begin
        fail($sformatf("slot_busy[%0d] %0b", s, slot_busy[s]));
      end
    end
    if (expect_beat_step) begin
      if (!enc_step_valid || enc_step.u !== expect_beat.data ||
          enc_step.marker !== expect_beat.user || enc_step.ctx.tail) begin
        fail("step not presented two cycles after its info handshake");
      end
      expect_beat_step = 0;
    end
    // The soft reset driven last is still applied here, while TREADY already
    // belongs to the cycle that enc_srst_next announced.
    if (cycle > 0 && ((srst_left[0] > 0 && enc_step_valid) || (enc_srst_next && s_info_tready))) begin
      fail("encoder path active during soft reset");
    end
    if (dec_head_valid) begin
      int seq;
      if (dec_queue.size() == 0) fail("dec head valid with an empty model queue");
      seq = dec_queue[0];
      if (dec_head !== dec_frames[seq].d || dec_head_fresh !== dec_frames[seq].fresh) begin
        fail($sformatf(
             "dec head %h fresh %0b, expected %h %0b",
             dec_head,
             dec_head_fresh,
             dec_frames[seq].d,
             dec_frames[seq].fresh
             ));
      end
      if (dec_head_active != dec_cfg_active || dec_head_offset != dec_cfg_offset) begin
        carried_heads++;
      end
      if (dec_head_active !== dec_frames[seq].active || dec_head_offset !== dec_frames[seq].offset)
      begin
        fail($sformatf(
             "dec head tag %h active %0d offset %0d, expected %0d %0d",
             dec_head.tag,
             dec_head_active,
             dec_head_offset,
             dec_frames[seq].active,
             dec_frames[seq].offset
             ));
      end
      if (int'(dec_head_len_mod) != int'(dec_frames[seq].d.length) % dec_frames[seq].period_len ||
          int'(dec_head_len_periods) !=
          (int'(dec_frames[seq].d.length) / dec_frames[seq].period_len) % 128) begin
        fail($sformatf(
             "len %0d T %0d: mod %0d periods %0d",
             dec_frames[seq].d.length,
             dec_frames[seq].period_len,
             dec_head_len_mod,
             dec_head_len_periods
             ));
      end
    end else if (dec_queue.size() != 0 && srst_left[1] == 0 &&
                 dec_frames[dec_queue[0]].push_cycle + SHOW_EDGES < cycle) begin
      fail("dec head not shown at the fifth edge after its push");
    end

    // Entry behind the head
    if (dec_next_valid) begin
      int seq;
      if (!dec_head_valid || dec_queue.size() < 2) begin
        fail("dec next valid without a head and a second queued descriptor");
      end else begin
        seq = dec_queue[1];
        if (dec_next !== dec_frames[seq].d || dec_next_fresh !== dec_frames[seq].fresh ||
            int'(dec_next_len_mod) != int'(dec_frames[seq].d.length) % dec_frames[seq].period_len)
        begin
          fail($sformatf(
               "dec next %h fresh %0b mod %0d, expected %h %0b",
               dec_next,
               dec_next_fresh,
               dec_next_len_mod,
               dec_frames[seq].d,
               dec_frames[seq].fresh
               ));
        end
      end
    end else if (dec_queue.size() > 1 && srst_left[1] == 0 &&
                 dec_frames[dec_queue[1]].push_cycle + SHOW_EDGES < cycle) begin
      fail("dec next not shown at the fifth edge after its push");
    end
  endtask

  // HOST
  task automatic drive_host();
    bit path;
    desc_t d;
    bit exp_ok;
    bit full;
    desc_push_valid = 0;
    cmpl_pop_valid  = 0;

    if (directed_pushes.size() != 0 || $urandom_range(0, 99) < push_pct) begin
      bit other_ok;
      bit directed;
      directed_push_t push;
      directed = directed_pushes.size() != 0;
      if (directed) begin
        push = directed_pushes.pop_front();
        path = push.path;
        d = push.d;
      end else begin
        path = burst_mode ? 1'b0 : 1'($urandom_range(0, 1));
        d = random_desc(path);
      end
      full = unstarted(path) == int'(path ? CFG.dec_desc_depth : CFG.enc_desc_depth);
      other_ok = srst_left[path] == 0 && !full && reserved(path) < int'(CFG.cmpl_depth) &&
          slot_valid[d.slot] && !(chain_open[path] && chain_slot[path] != d.slot) && d.length != 0;
      exp_ok = other_ok && tag_in_order(path, d.tag);
      if (other_ok && !exp_ok) tag_refusals++;
      if (directed && exp_ok != push.expect_ok) begin
        fail($sformatf(
             "directed push %s: the model expects ok %0b, the case %0b",
             push.what,
             exp_ok,
             push.expect_ok
             ));
      end
      desc_push_valid = 1;
      desc_push_path = path;
      desc_push = d;
      #1;
      // The queue still counts a frame whose first beat is taken until its first step is issued.
      if (exp_ok && !path && start_window >= 0 && unstarted(
              0
          ) == int'(CFG.enc_desc_depth) - 1 && desc_push_ok === 1'b0) begin
        exp_ok = 0;
        full   = 1;
      end
      if (desc_push_ok !== exp_ok) begin
        fail($sformatf("push path %0d desc %h: ok %0b, expected %0b", path, d, desc_push_ok, exp_ok
             ));
      end
      if (!exp_ok) refusals_seen++;
      if (full && srst_left[path] == 0) full_refusals[path]++;
      if (exp_ok) begin
        frame_t f;
        f = new_frame(d, !chain_open[path], slot_period[d.slot]);
        if (path) begin
          if (f.fresh) begin
            dec_chain_active = dec_cfg_active;
            dec_chain_offset = dec_cfg_offset;
          end
          f.active = dec_chain_active;
          f.offset = dec_chain_offset;
        end
        chain_open[path] = !d.term;
        chain_slot[path] = d.slot;
        if (path) begin
          dec_tag_known = 1;
          dec_tag_last  = d.tag;
        end
        if (path) begin
          dec_queue.push_back(dec_frames.size());
          dec_frames.push_back(f);
        end else begin
          enc_frames.push_back(f);
          add_info_frame(int'(d.length), burst_mode);
        end
      end
    end

    if ($urandom_range(0, 99) < 40) begin
      path = 1'($urandom_range(0, 1));
      if (host_ready(path)) begin
        frame_t f;
        cmpl_t got;
        pfc_status_t st;
        cmpl_pop_valid = 1;
        cmpl_pop_path = path;
        f = path ? dec_frames[dec_host_next] : enc_frames[enc_host_next];
        got = path ? dec_cmpl_head : enc_cmpl_head;
        st = expected_status(f, path);
        if (got.tag !== f.d.tag || got.status !== st) begin
          fail($sformatf(
               "path %0d record tag %h status %h, expected tag %h status %h",
               path,
               got.tag,
               got.status,
               f.d.tag,
               st
               ));
        end
        if (f.aborted || f.lost) begin
          f.steps = '0;
          f.corrected = '0;
          f.unsat = '0;
        end
        if (got.steps !== f.steps) begin
          fail($sformatf(
               "path %0d tag %h steps %0d, expected %0d", path, f.d.tag, got.steps, f.steps));
        end
        if (got.corrected !== (path ? f.corrected : '0) || got.unsat !== (path ? f.unsat : '0)) begin
          fail($sformatf(
               "path %0d tag %h corrected %0d unsat %0d, expected %0d %0d",
               path,
               f.d.tag,
               got.corrected,
               got.unsat,
               f.corrected,
               f.unsat
               ));
        end
        if (path) dec_host_next++;
        else enc_host_next++;
      end
    end
  endtask

  // FRAMER AND ENCODER SIDE
  task automatic drive_encoder_side();
    enc_frame_done = 0;
    enc_frame_record = '0;
    enc_frame_term_fail = 0;
    // The encoder is cleared by the same soft reset, so it takes no step meanwhile.
    enc_step_ready = ($urandom_range(0, 99) < ready_pct) && srst_left[0] == 0;

    if (!info_presented && info_list.size() != 0 && $urandom_range(0, 99) < info_pct) begin
      info_presented = 1;
    end
    s_info_tvalid = info_presented;
    if (info_presented) begin
      s_info_tdata = info_list[0].data;
      s_info_tuser = info_list[0].user;
      s_info_tlast = info_list[0].last;
    end else begin
      s_info_tdata = LANES'($urandom);
      s_info_tuser = 1'($urandom);
      s_info_tlast = 1'($urandom);
    end

    // A record that completes in the first cycle of a soft reset is kept, and the
    // soft reset aborts every other reserved record.
    if ((srst_left[0] == 0 || enc_srst_first) && !hold_enc_dones && enc_dones.size() != 0 &&
        enc_dones[0].due <= cycle) begin
      int seq;
      seq = enc_dones[0].seq;
      enc_dones.pop_front();
      enc_frame_done = 1;
      enc_frame_record = enc_frames[seq].record;
      enc_frame_term_fail = enc_frames[seq].d.term && ($urandom_range(0, 9) == 0);
      enc_frames[seq].term_fail = enc_frame_term_fail;
      complete_frame(0, seq);
      if (enc_srst_first) srst_done_kept++;
    end
    if (enc_srst_first) begin
      abort_path(0);
      enc_srst_first = 0;
    end
  endtask

  task automatic sample_encoder_side();
    bit out_free;
    out_free = !enc_step_valid || enc_step_ready;
    if (enc_step_valid && enc_step_ready) begin
      check_step(enc_step);
    end
    // A beat is bound in the cycle after its handshake and shown one cycle later.
    if (bound_beat_step) begin
      expect_beat_step = out_free;
      expect_beat = bound_beat;
      bound_beat_step = 0;
    end
    if (s_info_tvalid && s_info_tready) begin
      beat_t b;
      b = info_list.pop_front();
      info_presented = 0;
      if (!enc_bind_drop) begin
        bound_beat_step = out_free;
        bound_beat = b;
      end
      bind_beat(b);
    end
  endtask

  // LLR INPUT AND OUTPUT SIDE
  task automatic drive_decoder_side();
    dec_head_bind = 0;
    dec_head_lost = 0;
    dec_frame_done = 0;
    dec_frame_record = '0;
    dec_frame_status = '0;
    dec_frame_steps = '0;
    dec_frame_corrected = '0;
    dec_frame_unsat = '0;
    if (srst_left[1] > 0) return;

    if (dec_head_valid && dec_queue.size() != 0) begin
      int r;
      int seq;
      r = (cycle >= forced_lost_first && cycle <= forced_lost_last) ? head_pct :
          $urandom_range(0, 99);
      seq = dec_queue[0];
      if (r < head_pct) begin
        dec_head_bind = 1;
        dec_frames[seq].record = dec_head_record;
        void'(dec_queue.pop_front());
        dec_inflight.push_back(seq);
      end else if (r < head_pct + head_pct / 4 + 1) begin
        dec_head_lost = 1;
        void'(dec_queue.pop_front());
        dec_frames[seq].lost  = 1;
        dec_frames[seq].steps = 0;
        exp_dec_lost++;
        complete_frame(1, seq);
      end
    end

    if (dec_inflight.size() != 0 && $urandom_range(0, 99) < 30) begin
      int seq;
      pfc_status_t st;
      seq = dec_inflight.pop_front();
      st  = '0;
      if ($urandom_range(0, 4) == 0) begin
        st.overrun = 1'($urandom);
        st.underrun = 1'($urandom);
        st.bank_conflict = 1'($urandom);
        st.ofifo_overflow = 1'($urandom);
        st.short_frame = 1'($urandom);
        st.long_frame = 1'($urandom);
      end
      dec_frame_done = 1;
      dec_frame_record = dec_frames[seq].record;
      dec_frame_status = st;
      dec_frame_steps = 32'(STEPS_W'($urandom));
      dec_frame_corrected = 32'(CORRECTED_W'($urandom));
      dec_frame_unsat = 32'(UNSAT_W'($urandom));
      dec_frames[seq].dec_status = st;
      dec_frames[seq].steps = dec_frame_steps;
      dec_frames[seq].corrected = dec_frame_corrected;
      dec_frames[seq].unsat = dec_frame_unsat;
      dec_done_seen++;
      complete_frame(1, seq);
    end
  endtask

  // SOFT RESETS AND SLOT REWRITES
  task automatic drive_resets_and_slots();
    for (int path = 0; path < 2; path++) begin
      if (srst_left[path] > 0) begin
        srst_left[path]--;
      end else if (srst_pending[path] > 0) begin
        srst_left[path] = srst_pending[path];
        srst_pending[path] = 0;
        srst_count++;
        if (path == 0) enc_srst_first = 1;
        else abort_path(1);
      end else if (!burst_mode && $urandom_range(0, 1999) == 0) begin
        srst_pending[path] = $urandom_range(1, 4);
      end
      if (forced_srst_cycle[path] == cycle + 1) begin
        srst_pending[path] = forced_srst_length[path];
      end
    end
    // The encoder path registers its TREADY, so it sees its soft reset one cycle ahead.
    enc_srst = (srst_left[0] > 0);
    enc_srst_next = (srst_left[0] > 1) || (srst_pending[0] > 0);
    dec_srst = (srst_left[1] > 0);

    // DEC_CFG moves at random, also in the cycle of a push
    if ($urandom_range(0, 39) == 0) begin
      dec_cfg_active = PROC_W'($urandom_range(1, int'(CFG.num_proc)));
      dec_cfg_offset = OFS_W'($urandom_range(0, 31));
    end

    for (int s = 0; s < 2; s++) begin
      if (slot_down_left[s] > 0) begin
        slot_down_left[s]--;
        if (slot_down_left[s] == 0) begin
          slot_period[s] = $urandom_range(2, int'(CFG.t_max));
          slot_valid[s]  = 1'b1;
        end
      end else if (!burst_mode && $urandom_range(0, 599) == 0 && !slot_model_busy(s)) begin
        slot_valid[s] = 1'b0;
        slot_down_left[s] = $urandom_range(1, 30);
      end
    end
  endtask

  // REMAINDER UNIT
  int mod_length_q[$];
  int mod_period_q[$];
  int mod_index_q [$];
  int mod_serial;

  task automatic drive_len_mod();
    if (mod_out_valid) begin
      int length;
      int period_len;
      int index;
      if (mod_length_q.size() == 0) fail("len_mod result with no request");
      length = mod_length_q.pop_front();
      period_len = mod_period_q.pop_front();
      index = mod_index_q.pop_front();
      if (int'(mod_out_index) != index || int'(mod_out_len_mod) != length % period_len ||
          int'(mod_out_len_periods) != (length / period_len) % 128) begin
        fail($sformatf(
             "len_mod %0d T %0d: got mod %0d periods %0d",
             length,
             period_len,
             mod_out_len_mod,
             mod_out_len_periods
             ));
      end
      mod_checked++;
    end
    mod_in_valid = ($urandom_range(0, 3) != 0);
    mod_in_length = ($urandom_range(0, 3) == 0) ? LEN_W'($urandom_range(0, 300)) : LEN_W'($urandom);
    mod_in_period_len = T_W'($urandom_range(2, int'(CFG.t_max)));
    mod_in_index = 16'(mod_serial);
    if (mod_in_valid) begin
      mod_length_q.push_back(int'(mod_in_length));
      mod_period_q.push_back(int'(mod_in_period_len));
      mod_index_q.push_back(mod_serial);
      mod_serial++;
    end
  endtask

  // EVENTS
  always @(posedge clk) begin
    if (rst_n) begin
      ev_enc_frames <= ev_enc_frames + int'(events.pulse[CNT_ENC_FRAMES]);
      ev_dec_frames <= ev_dec_frames + int'(events.pulse[CNT_DEC_FRAMES]);
      ev_enc_short  <= ev_enc_short + int'(events.pulse[CNT_ENC_SHORT]);
      ev_enc_long   <= ev_enc_long + int'(events.pulse[CNT_ENC_LONG]);
      ev_dec_lost   <= ev_dec_lost + int'(events.pulse[CNT_DEC_LOST]);
    end
  end

  // REGISTERED INFO READY
  // Info TREADY comes from a register, so the inputs driven in a cycle (info
  // TVALID, the encoder's ready and the soft reset) must not move it.
  logic ready_held;
  int   ready_checks;

  task automatic check_ready_held();
    if (s_info_tready !== ready_held) begin
      fail($sformatf(
           "info TREADY moved from %0b to %0b with the inputs of its cycle",
           ready_held,
           s_info_tready
           ));
    end
    ready_checks++;
  endtask

  // SEQUENCE
  task automatic run_cycle_sampled();
    @(negedge clk);
    check_outputs();
    ready_held = s_info_tready;
    drive_resets_and_slots();
    drive_host();
    drive_encoder_side();
    drive_decoder_side();
    drive_len_mod();
    #1;
    check_ready_held();
  endtask

  task automatic run_cycle();
    run_cycle_sampled();
    sample_encoder_side();
  endtask

  // DIRECTED CASES
  bit hold_enc_dones;

  function automatic desc_t directed_desc(logic [15:0] tag, int length);
    desc_t d;
    d = '0;
    d.tag = tag;
    d.term = 1'b1;
    d.length = LEN_W'(length);
    return d;
  endfunction

  task automatic push_directed(bit path, logic [15:0] tag, bit expect_ok, string what);
    directed_push_t push;
    push.path = path;
    push.d = directed_desc(tag, 5);
    push.expect_ok = expect_ok;
    push.what = what;
    directed_pushes.push_back(push);
    while (directed_pushes.size() != 0) run_cycle();
  endtask

  // One decoder descriptor, then rst_n, which clears the queues and the tag reference
  task automatic hard_reset_case();
    push_directed(1, 16'h4000, 1, "first after the first rst_n");
    @(negedge clk);
    rst_n = 1'b0;
    desc_push_valid = 0;
    cmpl_pop_valid = 0;
    dec_frames.delete();
    dec_queue.delete();
    dec_inflight.delete();
    dec_host_next = 0;
    dec_accept_floor = 0;
    dec_tag_known = 0;
    chain_open = '0;
    mod_length_q.delete();
    mod_period_q.delete();
    mod_index_q.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Decoder tag order, with the expected answers worked out from the rule
  task automatic tag_order_case();
    int refused_before;
    refused_before = tag_refusals;
    push_directed(1, 16'h1234, 1, "first after rst_n, 0xd234 ahead of the tag before it");
    push_directed(1, 16'h1235, 1, "one ahead");
    push_directed(1, 16'h1235, 0, "equal");
    push_directed(1, 16'h9235, 0, "32768 ahead");
    push_directed(1, 16'h1234, 0, "one behind");
    push_directed(1, 16'h9234, 1, "32767 ahead");
    push_directed(1, 16'h9224, 0, "16 behind");
    push_directed(1, 16'h9226, 0, "2 ahead of the refused tag, 14 behind");
    push_directed(1, 16'h9235, 1, "one ahead after two refusals");
    push_directed(0, 16'h0000, 1, "encoder, behind");
    push_directed(0, 16'h0000, 1, "encoder, equal");
    push_directed(1, 16'hfff0, 1, "28091 ahead");
    push_directed(1, 16'h0005, 1, "21 ahead across the wrap");

    forced_srst_cycle[1]  = cycle + 3;
    forced_srst_length[1] = 2;
    repeat (8) run_cycle();
    if (srst_left[1] != 0 || dec_queue.size() != 0) fail("decoder soft reset of the tag case");
    push_directed(1, 16'h0003, 1, "first after a decoder soft reset, behind the old tag");
    push_directed(1, 16'h0003, 0, "equal after the soft reset");
    push_directed(1, 16'h0002, 0, "behind after the soft reset");
    push_directed(1, 16'h0004, 1, "one ahead after the soft reset");
    if (tag_refusals - refused_before != 7) begin
      fail($sformatf("tag case: %0d tag refusals, expected 7", tag_refusals - refused_before));
    end
    $display("tb_pfc_sched: decoder tag order case passed");
  endtask

  // Edges from a decoder push to the first edge at which the head (view 0) or
  // the entry behind it (view 1) shows the descriptor with its remainder
  function automatic int shown_edges(int seq, bit view);
    desc_t shown;
    logic [PHASE_W-1:0] len_mod;
    bit valid;
    valid   = view ? dec_next_valid : dec_head_valid;
    shown   = view ? dec_next : dec_head;
    len_mod = view ? dec_next_len_mod : dec_head_len_mod;
    if (!valid || shown !== dec_frames[seq].d) return -1;
    if (int'(len_mod) != int'(dec_frames[seq].d.length) % dec_frames[seq].period_len) return -1;
    if (!view && int'(dec_head_len_periods) !=
        (int'(dec_frames[seq].d.length) / dec_frames[seq].period_len) % 128) begin
      return -1;
    end
    return int'(cycle - dec_frames[seq].push_cycle) - 1;
  endfunction

  task automatic expect_shown(int seq, bit view, string what);
    int edges;
    edges = -1;
    for (int c = 0; c < 12 && edges < 0; c++) begin
      run_cycle();
      edges = shown_edges(seq, view);
    end
    if (edges != int'(SHOW_EDGES)) begin
      fail($sformatf("%s: shown %0d edges after its push, expected %0d", what, edges, SHOW_EDGES));
    end
  endtask

  // Pushes to an empty queue, behind a head, and behind two heads that are
  // taken as lost at the fourth and fifth edges after the push
  task automatic dec_show_case();
    int first;
    forced_srst_cycle[1]  = cycle + 3;
    forced_srst_length[1] = 2;
    repeat (8) run_cycle();
    if (srst_left[1] != 0 || dec_queue.size() != 0) fail("decoder soft reset of the show case");

    first = dec_frames.size();
    directed_pushes.push_back('{1, directed_desc(16'h0100, (1 << LEN_W) - 1), 1, "show, empty"});
    run_cycle();
    expect_shown(first, 0, "descriptor pushed into an empty queue");

    directed_pushes.push_back('{1, directed_desc(16'h0101, 1000003), 1, "show, behind a head"});
    run_cycle();
    expect_shown(first + 1, 1, "descriptor pushed behind a head");

    directed_pushes.push_back('{1, directed_desc(16'h0102, 4099), 1, "show, behind two"});
    forced_lost_first = cycle + 5;
    forced_lost_last  = cycle + 6;
    run_cycle();
    expect_shown(first + 2, 0, "descriptor pushed behind two heads taken as lost");
    forced_lost_first = -1;
    forced_lost_last  = -1;
    if (dec_queue.size() != 1 || dec_queue[0] != first + 2) fail("show case: lost takes");
    $display("tb_pfc_sched: decoder descriptors shown %0d edges after their push", SHOW_EDGES);
  endtask

  task automatic wait_encoder_idle();
    for (int c = 0; c < 2000; c++) begin
      if (!step_active && enc_step_next >= enc_frames.size() && enc_dones.size() == 0 &&
          info_list.size() == 0 && enc_host_next >= enc_frames.size()) begin
        return;
      end
      run_cycle();
    end
    fail("encoder path not idle before a directed case");
  endtask

  // Two frames completing in consecutive cycles X and X + 1, as two frames ended
  // by one coded beat do, with the soft reset first read as 1 in X + offset. A
  // record is kept when it completes in that cycle or earlier.
  task automatic enc_srst_case(int offset);
    int first;
    longint done_cycle;
    bit expect_aborted[2];
    wait_encoder_idle();
    first = enc_frames.size();
    hold_enc_dones = 1;
    for (int frame = 0; frame < 2; frame++) begin
      directed_push_t push;
      push.path = 0;
      push.d = directed_desc(16'(16'h0e00 + 16 * (offset + 1) + frame), 1);
      push.expect_ok = 1;
      push.what = "encoder frame of the soft-reset case";
      directed_pushes.push_back(push);
    end
    for (int c = 0; c < 200 && enc_dones.size() < 2; c++) run_cycle();
    if (enc_dones.size() != 2) fail("soft-reset case: the two frames did not finish their steps");

    done_cycle = cycle + 4;
    enc_dones[0].due = done_cycle;
    enc_dones[1].due = done_cycle + 1;
    forced_srst_cycle[0] = done_cycle + offset;
    forced_srst_length[0] = 2;
    hold_enc_dones = 0;
    repeat (10) run_cycle();

    expect_aborted[0] = offset < 0;
    expect_aborted[1] = offset < 1;
    for (int frame = 0; frame < 2; frame++) begin
      if (!enc_frames[first+frame].completed ||
          enc_frames[first+frame].aborted != expect_aborted[frame]) begin
        fail($sformatf(
             "soft reset at completion %0d: frame %0d aborted %0b, expected %0b",
             offset,
             frame,
             enc_frames[first+frame].aborted,
             expect_aborted[frame]
             ));
      end
    end
    // The host checks both records against the model when it pops them.
    for (int c = 0; c < 2000 && enc_host_next < first + 2; c++) run_cycle();
    if (enc_host_next < first + 2) fail("soft-reset case: records not popped");
  endtask

  int burst_frames;
  int burst_first;
  int bubbles;
  bit burst_running;

  initial begin
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    cycle = 0;
    rst_n = 0;
    slot_period[0] = 5;
    slot_period[1] = 7;
    slot_valid = 2'b11;
    enc_srst = 0;
    enc_srst_next = 0;
    dec_srst = 0;
    dec_cfg_active = PROC_W'(CFG.num_proc);
    dec_cfg_offset = OFS_W'(1);
    dec_chain_active = '0;
    dec_chain_offset = '0;
    desc_push_valid = 0;
    desc_push_path = 0;
    desc_push = '0;
    cmpl_pop_valid = 0;
    cmpl_pop_path = 0;
    s_info_tvalid = 0;
    s_info_tdata = '0;
    s_info_tuser = 0;
    s_info_tlast = 0;
    enc_step_ready = 0;
    enc_frame_done = 0;
    enc_frame_record = '0;
    enc_frame_term_fail = 0;
    dec_head_bind = 0;
    dec_head_lost = 0;
    dec_frame_done = 0;
    dec_frame_record = '0;
    dec_frame_status = '0;
    dec_frame_steps = '0;
    dec_frame_corrected = '0;
    dec_frame_unsat = '0;
    mod_in_valid = 0;
    mod_in_length = '0;
    mod_in_period_len = T_W'(2);
    mod_in_index = '0;
    repeat (5) @(negedge clk);
    rst_n = 1;

    // Directed cases, with no random pushes, soft resets or decoder takes
    burst_mode = 1;
    push_pct = 0;
    info_pct = 100;
    ready_pct = 100;
    head_pct = 0;
    hard_reset_case();
    tag_order_case();
    for (int offset = -1; offset <= 1; offset++) begin
      enc_srst_case(offset);
    end
    $display(
        "tb_pfc_sched: encoder soft reset at the completion cycle minus 1, 0 and plus 1 passed");
    dec_show_case();

    // Back-to-back burst: descriptors first, then a source and sink that never stall
    wait_encoder_idle();
    burst_mode = 1;
    push_pct = 100;
    info_pct = 0;
    ready_pct = 100;
    head_pct = 25;
    burst_first = enc_frames.size();
    for (int c = 0; c < 200 && enc_frames.size() - burst_first < BURST_FRAMES; c++) begin
      run_cycle();
    end
    push_pct = 0;
    repeat (20) run_cycle();
    info_pct = 100;
    burst_running = 0;
    bubbles = 0;
    burst_frames = enc_frames.size() - burst_first;
    while (enc_step_next < enc_frames.size()) begin
      run_cycle_sampled();
      if (enc_step_valid) burst_running = 1;
      else if (burst_running) bubbles++;
      sample_encoder_side();
    end
    if (bubbles != 0) fail($sformatf("%0d idle cycles inside the back-to-back burst", bubbles));
    $display("tb_pfc_sched: burst of %0d frames, %0d steps, no idle cycle", burst_frames,
             enc_steps_seen);

    // Random traffic
    burst_mode = 0;
    for (int c = 0; c < CYCLES; c++) begin
      if (c % 5000 == 0) begin
        push_pct  = $urandom_range(5, 40);
        info_pct  = $urandom_range(30, 100);
        ready_pct = $urandom_range(30, 100);
        head_pct  = ($urandom_range(0, 2) == 0) ? 1 : 25;
      end
      run_cycle();
    end

    // Drain
    push_pct  = 0;
    info_pct  = 100;
    ready_pct = 100;
    while (enc_host_next < enc_frames.size() || dec_host_next < dec_frames.size()) begin
      run_cycle();
    end
    repeat (40) run_cycle();

    if (ev_enc_frames != enc_frames.size() || ev_dec_frames != dec_frames.size()) begin
      fail($sformatf(
           "frame events %0d/%0d, expected %0d/%0d",
           ev_enc_frames,
           ev_dec_frames,
           enc_frames.size(),
           dec_frames.size()
           ));
    end
    exp_short_min = 0;
    exp_long_min  = 0;
    foreach (enc_frames[i]) begin
      if (!enc_frames[i].aborted) begin
        exp_short_min += int'(enc_frames[i].short_frame);
        exp_long_min += int'(enc_frames[i].long_frame);
      end
    end
    // A frame aborted after its last data step has already pulsed its flag.
    if (ev_enc_short < exp_short_min || ev_enc_short > exp_enc_short ||
        ev_enc_long < exp_long_min || ev_enc_long > exp_enc_long || ev_dec_lost != exp_dec_lost) begin
      fail($sformatf(
           "short/long/lost events %0d/%0d/%0d, expected %0d/%0d/%0d",
           ev_enc_short,
           ev_enc_long,
           ev_dec_lost,
           exp_enc_short,
           exp_enc_long,
           exp_dec_lost
           ));
    end
    if (full_refusals[0] == 0 || full_refusals[1] == 0 || carried_heads == 0 ||
        tag_refusals == 0 || srst_done_kept == 0) begin
      fail($sformatf(
           "coverage: full refusals %0d/%0d, heads with carried settings %0d, tag refusals %0d, records kept at a soft reset %0d",
           full_refusals[0],
           full_refusals[1],
           carried_heads,
           tag_refusals,
           srst_done_kept
           ));
    end
    $display("tb_pfc_sched: %0d/%0d full refusals, %0d head cycles with carried settings",
             full_refusals[0], full_refusals[1], carried_heads);
    $display(
        "tb_pfc_sched: %0d enc records, %0d dec records, %0d steps, %0d refusals, %0d remainders",
        enc_frames.size(), dec_frames.size(), enc_steps_seen, refusals_seen, mod_checked);
    $display("tb_pfc_sched: %0d short, %0d long, %0d lost, %0d aborted, %0d soft resets",
             exp_enc_short, exp_enc_long, exp_dec_lost, aborted_count(), srst_count);
    $display(
        "tb_pfc_sched: %0d tag refusals, %0d encoder records completed in a soft reset's first cycle",
        tag_refusals, srst_done_kept);
    $display("tb_pfc_sched: info TREADY held against its inputs in %0d cycles", ready_checks);
    $display("PASS tb_pfc_sched");
    $finish;
  end

endmodule
