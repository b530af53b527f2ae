// Unit test of pfc_rmrx against a step-slot model of the LLR input.
module tb_pfc_rmrx;

  import pfc_pkg::*;

  localparam pfc_cfg_t CFG = '{
      lanes: 4,
      num_proc: 2,
      m_max: 16,
      t_max: 8,
      n_pre_banks: 12,
      enc_desc_depth: 8,
      dec_desc_depth: 8,
      cmpl_depth: 16,
      llr_buf_depth: 8,
      out_fifo_depth: 64
  };
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned HALF_W = LANES * LLR_W;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int PACK = 1;  // packing allowance P of the slot rule
  localparam int TAKE_SPACING = 1;  // slots from one descriptor take to the next
  // A descriptor pushed at edge e takes part in the comparisons of slot
  // e + OPEN_AFTER and later, and the descriptor queue of pfc_sched shows it
  // on the head interface from cycle e + QUEUE_DELAY.
  localparam int OPEN_AFTER = 3;
  localparam int QUEUE_DELAY = 6;
  // A take in slot s is made in cycle s + QUEUE_DELAY - OPEN_AFTER.
  localparam int TAKE_AFTER = QUEUE_DELAY - OPEN_AFTER;
  localparam int COUNT_WINDOW = 24;  // W, the latest NO_DESC or OVERRUN count after the rule's discard

  typedef pfc_types#(CFG)::desc_t desc_t;
  typedef pfc_types#(CFG)::ctx_t ctx_t;
  typedef pfc_types#(CFG)::llr_step_t llr_step_t;
  typedef pfc_types#(CFG)::tbl_row_t tbl_row_t;
  typedef pfc_types#(CFG)::tbl_code_t tbl_code_t;
  typedef pfc_types#(CFG)::lane_llr_t lane_llr_t;
  localparam int unsigned PHASE_W = pfc_types#(CFG)::PHASE_W;
  localparam int unsigned PROC_W = pfc_types#(CFG)::PROC_W;
  localparam int unsigned RECORD_W = pfc_types#(CFG)::RECORD_W;

  // STIMULUS AND MODEL RECORDS
  typedef enum int {
    FATE_NORMAL,
    FATE_LOST,
    FATE_SHORT,
    FATE_SHORT_NO_EOF,
    FATE_LONG,
    FATE_STEP_CUT,  // the last step is missing and so is eof
    FATE_LONG_ONE  // one excess half
  } fate_e;

  typedef struct {
    desc_t desc;
    bit    fresh;
    int    record;
    int    active;
    int    offset;
    int    start_phase;
    int    start_period;
    int    expected;      // steps, tail included
    fate_e fate;
    bit    stale_before;  // a frame with no descriptor is sent ahead of this one
    int    stale_count;   // further frames with stale tags sent ahead of this one
    int    stale_steps;   // their length in steps, 0 for 1 to 5
    int    pause;         // idle cycles ahead of its halves and those of its stale frames
    int    push;          // edge of the descriptor push
    int    take_slot;     // slot of its bind or lost take in the last model run, or -1
    int    bind_compare;  // slot of the comparison that bound it in that run
  } frame_t;

  typedef struct {
    logic [HALF_W-1:0] llr;
    bit                sof;
    bit                eof;
    bit                mrk;
    int                tag;
    int                step;   // step of the stream the half belongs to, for paced beats
    int                pause;  // idle cycles before the beat that starts with this half
  } half_t;

  typedef struct {
    int                   cycle;
    logic [2*HALF_W-1:0]  data;
    logic [PK_USER_W-1:0] user;
  } beat_t;

  typedef struct {
    bit        close;
    int        cycle;
    ctx_t      ctx;
    bit        marker;
    int        wait_cycles;
    lane_llr_t llr_u;
    lane_llr_t llr_v;
    bit        short_frame;
    bit        long_frame;
    bit        overrun;
    bit        underrun;
  } expect_t;

  // TABLES
  int tail_len[2][CFG.t_max];
  tbl_code_t code[2];
  tbl_code_t [1:0] code_packed;

  // SCENARIO
  frame_t frames[$];
  half_t halves[$];
  beat_t beats[$];
  expect_t expected[$];
  int desc_action[$];  // 1 bind, 0 lost, in descriptor order
  int exp_overrun;
  int exp_no_desc;
  int exp_underrun;
  int exp_short;
  int exp_long;
  int exp_lost;
  int capacity_edges;  // beats kept only because a step in the slot before freed one

  // NO_DESC and OVERRUN by the slot rule, one entry per counted beat in beat order
  typedef struct {
    int discard;   // cycle of the discard the rule gives
    bit optional;  // discarded within W cycles before a soft reset
  } rule_count_t;

  rule_count_t model_no_desc[$];  // of the last model run
  rule_count_t model_overrun[$];
  bit two_step_start[4][2];  // two-step frames bound, by rate and half of the frame start
  bit two_step_after_lost[4];  // the same, bound right after a lost take
  bit two_step_slot[4][2];  // two-step frames bound, by rate and code slot
  bit two_step_slot_after_lost[4][2];  // the same, bound right after a lost take
  bit two_step_slot_before_lost[4][2];  // the same, with a lost take next

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst = 1'b0;
  logic [2*HALF_W-1:0] s_llr_tdata;
  logic [PK_USER_W-1:0] s_llr_tuser;
  logic s_llr_tlast;
  logic s_llr_tvalid;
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
  logic rd_slot;
  logic [PHASE_W-1:0] rd_phase;
  tbl_row_t rd_row;
  logic out_valid;
  llr_step_t out_step;
  logic out_close;
  logic out_close_overrun;
  logic out_short;
  logic out_long;
  logic out_overrun;
  logic out_underrun;
  pfc_events_t events;

  always #5 clk = ~clk;

  pfc_rmrx #(
      .CFG(CFG)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .srst                (srst),
      .s_llr_tdata         (s_llr_tdata),
      .s_llr_tuser         (s_llr_tuser),
      .s_llr_tlast         (s_llr_tlast),
      .s_llr_tvalid        (s_llr_tvalid),
      .dec_head_valid      (dec_head_valid),
      .dec_head            (dec_head),
      .dec_head_record     (dec_head_record),
      .dec_head_fresh      (dec_head_fresh),
      .dec_head_len_mod    (dec_head_len_mod),
      .dec_head_len_periods(dec_head_len_periods),
      .dec_head_active     (dec_head_active),
      .dec_head_offset     (dec_head_offset),
      .dec_next_valid      (dec_next_valid),
      .dec_next            (dec_next),
      .dec_next_fresh      (dec_next_fresh),
      .dec_next_len_mod    (dec_next_len_mod),
      .dec_head_bind       (dec_head_bind),
      .dec_head_lost       (dec_head_lost),
      .rd_slot             (rd_slot),
      .rd_phase            (rd_phase),
      .rd_row              (rd_row),
      .code                (code_packed),
      .out_valid           (out_valid),
      .out_step            (out_step),
      .out_close           (out_close),
      .out_close_overrun   (out_close_overrun),
      .out_short           (out_short),
      .out_long            (out_long),
      .out_overrun         (out_overrun),
      .out_underrun        (out_underrun),
      .events              (events)
  );

  assign code_packed[0] = code[0];
  assign code_packed[1] = code[1];

  // TABLE PORT
  always_ff @(posedge clk) begin
    rd_row <= '0;
    rd_row.tail <= TAIL_W'(tail_len[rd_slot][rd_phase]);
  end

  // CODE SETUP
  function automatic int period_of(int rate);
    return rate + 1;
  endfunction

  function automatic bit v_sent(int slot, int rate, int index);
    return code[slot].punct[rate][index%period_of(rate)];
  endfunction

  task automatic make_codes(int v_bias);
    for (int slot = 0; slot < 2; slot++) begin
      int t;
      t = 2 + int'($urandom_range(CFG.t_max - 2));
      code[slot].t = t;
      code[slot].m = 4 + $urandom_range(CFG.m_max - 4);
      for (int rate = 0; rate < 4; rate++) begin
        logic [3:0] pattern;
        for (int k = 0; k < 4; k++) begin
          pattern[k] = ($urandom_range(99) < v_bias);
        end
        if (rate == 0 && v_bias >= 50) begin
          pattern[0] = 1'b1;
        end
        code[slot].punct[rate] = pattern;
      end
      for (int phase = 0; phase < CFG.t_max; phase++) begin
        tail_len[slot][phase] = (phase < t) ? $urandom_range(5) : 0;
      end
    end
  endtask

  // FRAME LIST
  int tag_next;

  task automatic make_frames(int count, int error_pct, int max_len, bit allow_lost);
    frames.delete();
    for (int i = 0; i < count; i++) begin
      frame_t f;
      int t;
      f.desc.tag = 16'(tag_next);
      tag_next++;
      f.desc.length = 24'(1 + $urandom_range(max_len - 1));
      f.desc.rate = pfc_rate_e'($urandom_range(3));
      f.desc.term = ($urandom_range(1) == 0);
      f.fresh = (i == 0) || frames[i-1].desc.term;
      f.desc.slot = f.fresh ? 1'($urandom_range(1)) : frames[i-1].desc.slot;
      f.record = i % CFG.cmpl_depth;
      f.active = f.fresh ? 1 + $urandom_range(CFG.num_proc - 1) : frames[i-1].active;
      f.offset = f.fresh ? $urandom_range(31) : frames[i-1].offset;
      t = code[f.desc.slot].t;
      if (f.fresh) begin
        f.start_phase  = 0;
        f.start_period = 0;
      end else begin
        int sum;
        sum = frames[i-1].start_phase + int'(frames[i-1].desc.length);
        f.start_phase = sum % t;
        f.start_period = (frames[i-1].start_period + sum / t) % 128;
      end
      f.expected = f.desc.length;
      if (f.desc.term) begin
        f.expected += tail_len[f.desc.slot][(f.start_phase+f.desc.length)%t];
      end
      f.fate = FATE_NORMAL;
      f.stale_before = 1'b0;
      f.stale_count = 0;
      f.stale_steps = 0;
      f.pause = 0;
      f.push = -1000000;
      if ($urandom_range(99) < error_pct) begin
        f.fate = fate_e'(1 + $urandom_range(3));
        if (!allow_lost && f.fate == FATE_LOST) f.fate = FATE_LONG;
      end
      if ($urandom_range(99) < error_pct / 2) begin
        f.stale_before = 1'b1;
      end
      frames.push_back(f);
    end
  endtask

  // DIRECTED FRAME LISTS
  task automatic add_frame(int rate, int length, bit term, int slot, fate_e fate);
    frame_t f;
    int i;
    int t;
    i = frames.size();
    f.desc.tag = 16'(tag_next);
    tag_next++;
    f.desc.length = 24'(length);
    f.desc.rate = pfc_rate_e'(rate);
    f.desc.term = term;
    f.fresh = (i == 0) || frames[i-1].desc.term;
    f.desc.slot = f.fresh ? 1'(slot) : frames[i-1].desc.slot;
    f.record = i % CFG.cmpl_depth;
    f.active = f.fresh ? 1 + $urandom_range(CFG.num_proc - 1) : frames[i-1].active;
    f.offset = f.fresh ? $urandom_range(31) : frames[i-1].offset;
    t = code[f.desc.slot].t;
    if (f.fresh) begin
      f.start_phase  = 0;
      f.start_period = 0;
    end else begin
      int sum;
      sum = frames[i-1].start_phase + int'(frames[i-1].desc.length);
      f.start_phase = sum % t;
      f.start_period = (frames[i-1].start_period + sum / t) % 128;
    end
    f.expected = length;
    if (term) f.expected += tail_len[f.desc.slot][(f.start_phase+length)%t];
    f.fate = fate;
    f.stale_before = 1'b0;
    f.stale_count = 0;
    f.stale_steps = 0;
    f.pause = 0;
    f.push = -1000000;
    frames.push_back(f);
  endtask

  function automatic int frame_half_count(int index);
    int count;
    count = 0;
    for (int j = 0; j < frames[index].expected; j++) begin
      count += 1 + int'(v_sent(frames[index].desc.slot, frames[index].desc.rate, j));
    end
    return count;
  endfunction

  // Fixed patterns send v at the first or at the last index of each period.
  task automatic set_patterns(bit v_last);
    for (int slot = 0; slot < 2; slot++) begin
      code[slot].punct[0] = 4'b0001;
      for (int rate = 1; rate < 4; rate++) begin
        code[slot].punct[rate] = v_last ? 4'(1 << rate) : 4'b0001;
      end
    end
  endtask

  // Each phase of a code slot gets a tail length of its own from 1 to T, so a
  // tail read at any other phase gives another length.
  task automatic set_distinct_tails();
    for (int slot = 0; slot < 2; slot++) begin
      int t;
      t = code[slot].t;
      for (int phase = 0; phase < t; phase++) tail_len[slot][phase] = phase + 1;
      for (int phase = t - 1; phase > 0; phase--) begin
        int pick;
        int keep;
        pick = $urandom_range(phase);
        keep = tail_len[slot][phase];
        tail_len[slot][phase] = tail_len[slot][pick];
        tail_len[slot][pick] = keep;
      end
    end
  endtask

  function automatic logic [HALF_W-1:0] random_llr();
    logic [HALF_W-1:0] value;
    for (int lane = 0; lane < LANES; lane++) begin
      value[lane*LLR_W+:LLR_W] = ($urandom_range(9) == 0) ? 6'b100000 : 6'($urandom);
    end
    return value;
  endfunction

  // HALF STREAM
  int stream_step;

  task automatic push_frame_halves(int tag, int slot, int rate, int steps, fate_e fate);
    half_t frame_halves[$];
    int keep;
    for (int j = 0; j < steps; j++) begin
      half_t h;
      h.llr   = random_llr();
      h.sof   = (j == 0);
      h.eof   = 1'b0;
      h.mrk   = ($urandom_range(3) == 0);
      h.tag   = tag;
      h.step  = stream_step;
      h.pause = 0;
      stream_step++;
      frame_halves.push_back(h);
      if (v_sent(slot, rate, j)) begin
        h.llr = random_llr();
        h.sof = 1'b0;
        h.mrk = 1'b0;
        frame_halves.push_back(h);
      end
    end
    keep = frame_halves.size();
    if ((fate == FATE_SHORT || fate == FATE_SHORT_NO_EOF) && keep > 1) begin
      keep = 1 + $urandom_range(keep - 2);
    end
    if (fate == FATE_STEP_CUT) begin
      keep -= 1 + int'(v_sent(slot, rate, steps - 1));
    end
    while (frame_halves.size() > keep) begin
      void'(frame_halves.pop_back());
    end
    if (fate == FATE_LONG || fate == FATE_LONG_ONE) begin
      int extra;
      extra = (fate == FATE_LONG_ONE) ? 1 : 1 + $urandom_range(3);
      for (int e = 0; e < extra; e++) begin
        half_t h;
        h.llr   = random_llr();
        h.sof   = 1'b0;
        h.eof   = 1'b0;
        h.mrk   = 1'b0;
        h.tag   = tag;
        h.step  = stream_step;
        h.pause = 0;
        stream_step++;
        frame_halves.push_back(h);
      end
    end
    if (fate != FATE_SHORT_NO_EOF && fate != FATE_STEP_CUT) begin
      frame_halves[$].eof = 1'b1;
    end
    foreach (frame_halves[i]) halves.push_back(frame_halves[i]);
  endtask

  // Tag of the descriptor at the head when the halves ahead of frame index
  // arrive: the first of the lost descriptors just before it, or its own.
  function automatic int head_tag_before(int index);
    int first;
    first = index;
    while (first > 0 && frames[first-1].fate == FATE_LOST) first--;
    return int'(frames[first].desc.tag);
  endfunction

  task automatic make_halves(int stale_tail);
    int pause;
    halves.delete();
    stream_step = 0;
    pause = 0;
    foreach (frames[i]) begin
      frame_t f;
      int first;
      f = frames[i];
      first = halves.size();
      pause += f.pause;
      if (f.stale_before) begin
        push_frame_halves(int'(f.desc.tag) - 2 - $urandom_range(200), 0, $urandom_range(3),
                          1 + $urandom_range(4), FATE_NORMAL);
      end
      // Stale tags lie behind the head, so these frames have no descriptor.
      for (int s = 0; s < f.stale_count; s++) begin
        push_frame_halves(head_tag_before(i) - 1 - $urandom_range(200), 0, $urandom_range(3),
                          (f.stale_steps > 0) ? f.stale_steps : 1 + $urandom_range(4), FATE_NORMAL);
      end
      if (f.fate != FATE_LOST) begin
        push_frame_halves(f.desc.tag, f.desc.slot, f.desc.rate, f.expected, f.fate);
      end
      if (halves.size() > first) begin
        halves[first].pause = pause;
        pause = 0;
      end
    end
    if (stale_tail) begin
      push_frame_halves(tag_next, 0, 0, 3, FATE_NORMAL);
    end
  endtask

  // BEAT PACKING
  task automatic make_beats(int start_cycle, int idle_pct, int partial_pct, int max_gap,
                            int frame_gap);
    int cycle;
    int h;
    beats.delete();
    cycle = start_cycle;
    h = 0;
    while (h < halves.size()) begin
      beat_t b;
      int count;
      count = (h + 1 < halves.size() && $urandom_range(99) >= partial_pct) ? 2 : 1;
      if (frame_gap > 0 && count == 2 && halves[h+1].sof) begin
        count = 1;
      end
      if (count == 2 && halves[h+1].pause > 0) begin
        count = 1;
      end
      cycle += halves[h].pause;
      if (frame_gap > 0 && halves[h].sof && h > 0) begin
        cycle += frame_gap;
      end
      b.cycle = cycle;
      b.data = '0;
      b.user = '0;
      b.user[0] = (count == 1);
      for (int k = 0; k < count; k++) begin
        half_t x;
        x = halves[h+k];
        b.data[k*HALF_W+:HALF_W] = x.llr;
        b.user[1+k] = x.sof;
        b.user[3+k] = x.eof;
        b.user[5+k] = x.mrk;
        if (x.sof) begin
          b.user[7+k*TAG_W+:TAG_W] = TAG_W'(x.tag);
        end
      end
      // Random data in an unused half checks that it is ignored.
      if (count == 1) begin
        b.data[HALF_W+:HALF_W] = random_llr();
      end
      beats.push_back(b);
      h += count;
      cycle += 1;
      if ($urandom_range(99) < idle_pct) begin
        cycle += 1 + $urandom_range(max_gap - 1);
      end
    end
  endtask

  // An encoder makes one step per cycle and sends a beat in the cycle its
  // second half is made, so the stream is packed at line rate.
  task automatic make_paced_beats(int start_cycle);
    int h;
    int shift;
    beats.delete();
    h = 0;
    shift = 0;
    while (h < halves.size()) begin
      beat_t b;
      int count;
      count = (h + 1 < halves.size() && halves[h+1].pause == 0) ? 2 : 1;
      shift += halves[h].pause;
      b.cycle = start_cycle + shift + halves[h+count-1].step + ((count == 1) ? 1 : 0);
      b.data = '0;
      b.user = '0;
      b.user[0] = (count == 1);
      for (int k = 0; k < count; k++) begin
        half_t x;
        x = halves[h+k];
        b.data[k*HALF_W+:HALF_W] = x.llr;
        b.user[1+k] = x.sof;
        b.user[3+k] = x.eof;
        b.user[5+k] = x.mrk;
        if (x.sof) begin
          b.user[7+k*TAG_W+:TAG_W] = TAG_W'(x.tag);
        end
      end
      beats.push_back(b);
      h += count;
    end
  endtask

  // MODEL
  // Steps are taken in stream order, each with the arrival cycle of its last
  // LLR, and the buffer occupancy follows from the slots given so far. Beyond
  // the slot rule the model applies the rules that the descriptor head
  // imposes: at most one descriptor take per slot, the comparisons of a frame
  // start run in fixed slots whatever the buffer holds and see only the
  // descriptors open in them, a frame is bound in the slot of its first step,
  // and a frame with no complete step or a close that no first step carries
  // takes a slot of its own.
  typedef struct {
    int cycle;
    int last_slot_of_beat;  // latest slot of a step with an LLR in it, or that holds its frame start in half 1
    int start_hold;  // last slot that holds its frame start in half 0
    int pending;  // halves of incomplete steps
    bit never;  // dropped, or discarded after a drop before any frame start
  } held_t;

  held_t held[$];
  int no_desc_half[$];  // by beat, as held: first half dropped for want of a descriptor, or -1
  bit beat_edge[$];  // by beat: kept only because the step in the slot before freed a beat
  bit beat_overrun[$];  // by beat: dropped for a full buffer
  int frame_index;
  int frame_steps;
  int last_step_exp;
  int segment_open;
  bit broken;
  bit pend_valid;
  int pend_beat;
  int last_slot;
  int head_free;  // first slot in which the descriptor head can be taken again
  bit nominal_valid;  // a step was given a nominal slot since the reset
  int nominal_last;
  bit close_valid;  // a close notice waits for its slot
  int close_slot;
  int close_beat;  // beat of the dropped u half it holds, or -1
  bit close_merge_ok;  // the next frame's first step may carry it
  bit close_by_nodesc;  // it was revealed by a frame with no descriptor
  int nodesc_run;  // halves of that frame so far

  function automatic int hold_of(int index);
    return (held[index].start_hold > held[index].last_slot_of_beat) ? held[index].start_hold :
        held[index].last_slot_of_beat;
  endfunction

  task automatic run_model(int first_cycle, int reset_cycle = -1);
    int mode;  // 0 drop, 1 bound, 2 no descriptor, 3 long excess
    int head;
    int step;
    int since;
    bit erase;
    half_t pend_half;
    int u_beat;
    int lost_count;
    int compare_slot;
    bit dead;
    int last_take_two_step;  // rate and code slot of a two-step frame bound by the last take, or -1

    expected.delete();
    desc_action.delete();
    exp_overrun = 0;
    exp_no_desc = 0;
    exp_underrun = 0;
    exp_short = 0;
    exp_long = 0;
    exp_lost = 0;
    capacity_edges = 0;
    two_step_start = '{default: '{default: 1'b0}};
    two_step_after_lost = '{default: 1'b0};
    two_step_slot = '{default: '{default: 1'b0}};
    two_step_slot_after_lost = '{default: '{default: 1'b0}};
    two_step_slot_before_lost = '{default: '{default: 1'b0}};
    last_take_two_step = -1;
    mode = 0;
    head = 0;
    frame_index = -1;
    step = 0;
    last_slot = first_cycle - 100;
    head_free = first_cycle - 100;
    nominal_valid = 1'b0;
    nominal_last = 0;
    close_valid = 1'b0;
    close_by_nodesc = 1'b0;
    nodesc_run = 0;
    segment_open = 0;
    last_step_exp = -1;
    frame_steps = 0;
    broken = 1'b0;
    since = 0;
    erase = 1'b0;
    pend_valid = 1'b0;
    pend_beat = 0;
    u_beat = 0;
    dead = 1'b1;
    held.delete();
    no_desc_half.delete();
    beat_edge.delete();
    beat_overrun.delete();
    model_no_desc.delete();
    model_overrun.delete();
    foreach (frames[i]) frames[i].take_slot = -1;

    foreach (beats[b]) begin
      int cycle;
      int occupancy;
      int count;
      bit nodesc;
      cycle = beats[b].cycle;
      if (reset_cycle >= 0 && cycle >= reset_cycle) begin
        rule_counts(reset_cycle);
        reset_cycle = -2;
      end
      no_desc_half.push_back(-1);
      beat_edge.push_back(1'b0);
      beat_overrun.push_back(1'b0);

      // Every kept beat from the first one with an LLR of an incomplete step
      // or of a step whose slot is this cycle or later counts.
      occupancy = 0;
      begin
        bit counting;
        counting = 1'b0;
        foreach (held[i]) begin
          if (held[i].cycle < cycle && (held[i].pending > 0 || hold_of(i) >= cycle)) begin
            counting = 1'b1;
          end
          if (counting && held[i].cycle < cycle && !held[i].never) begin
            occupancy++;
          end
        end
      end

      // Occupancy as it stood before the step in the slot just ending freed
      // its beat, with the beat of the cycle before added.
      begin
        bit counting;
        int before_release;
        counting = 1'b0;
        before_release = 0;
        foreach (held[i]) begin
          if (held[i].cycle == cycle - 1 || (held[i].cycle < cycle - 1 &&
              (held[i].pending > 0 || hold_of(
                  i
              ) >= cycle - 1))) begin
            counting = 1'b1;
          end
          if (counting && held[i].cycle < cycle && !held[i].never) begin
            before_release++;
          end
        end
        if (occupancy < int'(CFG.llr_buf_depth) && before_release >= int'(CFG.llr_buf_depth)) begin
          capacity_edges++;
          beat_edge[b] = 1'b1;
        end
      end

      if ($test$plusargs("DUMP")) begin
        string list;
        list = "";
        foreach (held[i]) begin
          if (held[i].cycle < cycle && (held[i].pending > 0 || hold_of(i) >= cycle)) begin
            list = {list, $sformatf(" %0d", i)};
          end
        end
        $display("model occ beat %0d cycle %0d occ %0d:%s", b, cycle, occupancy, list);
      end

      // Beats after a dropped one are discarded up to the next frame start,
      // so they are neither held nor counted as OVERRUN.
      if (dead && !beats[b].user[1] && !(beats[b].user[2] && !beats[b].user[0])) begin
        held.push_back('{cycle: cycle, last_slot_of_beat: -1000, start_hold: -1000, pending: 0,
                       never: 1'b1});
        continue;
      end
      // Overrun
      if (occupancy >= int'(CFG.llr_buf_depth)) begin
        exp_overrun++;
        beat_overrun[b] = 1'b1;
        if ($test$plusargs("DUMP")) $display("model overrun beat %0d cycle %0d", b, cycle);
        if (mode == 1) begin
          end_frame(1'b1, cycle);
        end
        mode = 0;
        held.push_back('{cycle: cycle, last_slot_of_beat: -1000, start_hold: -1000, pending: 0,
                       never: 1'b1});
        dead = 1'b1;
        continue;
      end

      dead = 1'b0;
      held.push_back('{cycle: cycle, last_slot_of_beat: -1000, start_hold: -1000, pending: 0,
                     never: 1'b0});
      count  = beats[b].user[0] ? 1 : 2;
      nodesc = 1'b0;
      for (int k = 0; k < count; k++) begin
        half_t x;
        x.llr = beats[b].data[k*HALF_W+:HALF_W];
        x.sof = beats[b].user[1+k];
        x.eof = beats[b].user[3+k];
        x.mrk = beats[b].user[5+k];
        x.tag = int'(beats[b].user[7+k*TAG_W+:TAG_W]);

        // Frame start and binding
        if (x.sof) begin
          // A close revealed by a frame of at most two halves with no
          // descriptor can still go with this frame's first step.
          if (mode == 2 && close_valid && close_by_nodesc && nodesc_run <= 2) begin
            close_merge_ok = 1'b1;
          end
          close_by_nodesc = 1'b0;
          if (mode == 1) begin
            end_frame(1'b0, cycle);
          end
          mode = 2;
          lost_count = 0;
          // The frame start is compared in consecutive slots from the one
          // before its beat or the slot of the last take, whichever is later,
          // and a comparison sees only the descriptors open in its slot.
          compare_slot = (cycle - 1 > head_free - TAKE_SPACING) ? cycle - 1 : head_free - TAKE_SPACING;
          while (head < frames.size() && frames[head].push + OPEN_AFTER <= compare_slot) begin
            int distance;
            distance = (x.tag - int'(frames[head].desc.tag)) & 16'hffff;
            if (distance == 0) begin
              frame_index = head;
              frames[frame_index].bind_compare = compare_slot;
              head++;
              desc_action.push_back(1);
              last_take_two_step = -1;
              if (frames[frame_index].desc.length == 2) begin
                int rate;
                int code_slot;
                rate = frames[frame_index].desc.rate;
                code_slot = frames[frame_index].desc.slot;
                two_step_start[rate][k] = 1'b1;
                two_step_slot[rate][code_slot] = 1'b1;
                if (lost_count > 0) begin
                  two_step_after_lost[rate] = 1'b1;
                  two_step_slot_after_lost[rate][code_slot] = 1'b1;
                end
                last_take_two_step = 2 * rate + code_slot;
              end
              mode = 1;
              step = 0;
              frame_steps = 0;
              if (frames[frame_index].fresh) begin
                broken = 1'b0;
                since = 0;
                erase = 1'b0;
                segment_open = 0;
              end
              break;
            end else if (distance < 32768) begin
              desc_action.push_back(0);
              frames[head].take_slot = compare_slot + 1;
              exp_lost++;
              lost_count++;
              if (last_take_two_step >= 0) begin
                two_step_slot_before_lost[last_take_two_step/2][last_take_two_step%2] = 1'b1;
              end
              last_take_two_step = -1;
              if (frames[head].fresh) begin
                segment_open = 0;
              end
              broken = 1'b1;
              head++;
              compare_slot++;
            end else begin
              break;
            end
          end
          if (lost_count > 0) begin
            head_free = ((cycle > head_free) ? cycle : head_free) + TAKE_SPACING * lost_count;
          end
          // The buffer holds the frame start through the slot in which its
          // last comparison acts. For a dropped half 0 that is its own hold.
          if (k == 0) begin
            held[held.size()-1].start_hold = compare_slot + 1;
          end else if (held[held.size()-1].last_slot_of_beat < compare_slot + 1) begin
            held[held.size()-1].last_slot_of_beat = compare_slot + 1;
          end
          // A frame start with no descriptor cannot carry the close it reveals.
          if (mode == 2) begin
            close_by_nodesc = close_merge_ok && close_valid;
            close_merge_ok = 1'b0;
            nodesc_run = 0;
          end
        end

        if (mode == 2) begin
          if (!nodesc) no_desc_half[b] = k;
          nodesc = 1'b1;
          nodesc_run++;
          continue;
        end
        if (mode == 3) begin
          if (x.eof) mode = 0;
          continue;
        end
        if (mode == 0) begin
          continue;
        end

        // Bound frame
        begin
          frame_t f;
          bit complete;
          half_t u_half;
          logic [HALF_W-1:0] v_llr;
          f = frames[frame_index];
          complete = 1'b0;
          if (!pend_valid) begin
            if (v_sent(f.desc.slot, f.desc.rate, step)) begin
              if (x.eof) begin
                end_frame(1'b0, cycle);
                mode = 0;
                continue;
              end
              pend_valid = 1'b1;
              pend_half  = x;
              pend_beat  = held.size() - 1;
              held[pend_beat].pending++;
              continue;
            end
            u_half = x;
            u_beat = held.size() - 1;
            v_llr = '0;
            complete = 1'b1;
          end else begin
            u_half = pend_half;
            u_beat = pend_beat;
            v_llr  = x.llr;
            held[pend_beat].pending--;
            pend_valid = 1'b0;
            complete   = 1'b1;
          end

          // Step complete
          if (complete) begin
            expect_t e;
            int slot;
            int nominal;
            int t;
            int phase_count;
            bit run_start;
            // A run starts at a step whose steps-since-start count is 0.
            run_start = broken || (since == 0);
            if (run_start) begin
              // A step that ends in half 0 was placed a cycle before its beat.
              nominal = cycle - ((k == 0) ? 1 : 0) + PACK;
              if (nominal_valid && nominal_last + 1 > nominal) nominal = nominal_last + 1;
            end else begin
              nominal = nominal_last + 1;
            end
            if (close_valid && !(close_merge_ok && step == 0 && cycle <= close_slot &&
                                 nominal <= close_slot && head_free <= close_slot)) begin
              settle_close(close_slot);
            end
            slot = (cycle > last_slot + 1) ? cycle : last_slot + 1;
            if (slot < nominal) slot = nominal;
            if (step == 0) begin
              if (slot < head_free) slot = head_free;
              head_free = slot + TAKE_SPACING;
              frames[frame_index].take_slot = slot;
            end
            nominal_valid = 1'b1;
            nominal_last  = nominal;
            if (close_valid) begin
              close_valid = 1'b0;
              if (close_beat >= 0 && held[close_beat].last_slot_of_beat < slot) begin
                held[close_beat].last_slot_of_beat = slot;
              end
            end
            if (broken) begin
              since = 0;
              erase = 1'b1;
              broken = 1'b0;
              segment_open = 0;
            end
            e.close = 1'b0;
            e.cycle = slot + int'(D_RX) - PACK;
            e.underrun = segment_open && (slot != last_slot + 1);
            if (e.underrun) exp_underrun++;
            segment_open = 1;
            last_slot = slot;
            if (held[u_beat].last_slot_of_beat < slot) begin
              held[u_beat].last_slot_of_beat = slot;
            end
            held[held.size()-1].last_slot_of_beat = slot;
            t = code[f.desc.slot].t;
            phase_count = f.start_phase + step;
            e.ctx = '0;
            e.ctx.tag = f.desc.tag;
            e.ctx.record = RECORD_W'(f.record);
            e.ctx.slot = f.desc.slot;
            e.ctx.rate = f.desc.rate;
            e.ctx.punct_index = 2'(step % period_of(f.desc.rate));
            e.ctx.phase = PHASE_W'(phase_count % t);
            e.ctx.period = PERIOD_W'((f.start_period + phase_count / t) % 128);
            e.ctx.since = pfc_types#(CFG)::M_W'(since);
            e.ctx.active = PROC_W'(f.active);
            e.ctx.offset = OFS_W'(f.offset);
            e.ctx.erase = erase && (since < int'(CFG.m_max));
            e.ctx.fresh = f.fresh && (step == 0);
            e.ctx.first = (step == 0);
            e.ctx.last_data = (step == int'(f.desc.length) - 1);
            e.ctx.last = (step == f.expected - 1) || x.eof;
            e.ctx.tail = (step >= int'(f.desc.length));
            e.ctx.term = f.desc.term;
            e.marker = u_half.mrk;
            e.wait_cycles = slot - nominal;
            for (int lane = 0; lane < LANES; lane++) begin
              logic [LLR_W-1:0] value;
              value = u_half.llr[lane*LLR_W+:LLR_W];
              e.llr_u[lane] = (value == 6'b100000) ? 6'b100001 : value;
              value = v_llr[lane*LLR_W+:LLR_W];
              e.llr_v[lane] = (value == 6'b100000) ? 6'b100001 : value;
            end
            e.short_frame = x.eof && (step < f.expected - 1);
            e.long_frame = (step == f.expected - 1) && !x.eof;
            e.overrun = 1'b0;
            if (since < int'(CFG.m_max)) since++;
            if (since >= int'(CFG.m_max)) erase = 1'b0;
            expected.push_back(e);
            last_step_exp = expected.size() - 1;
            frame_steps++;
            step++;
            if (e.short_frame) begin
              exp_short++;
              broken = 1'b1;
            end
            if (e.long_frame) exp_long++;
            if (e.ctx.last) begin
              mode = e.long_frame ? 3 : 0;
            end
          end
        end
      end
      if (nodesc) begin
        exp_no_desc++;
        if ($test$plusargs("DUMP")) $display("model nodesc beat %0d cycle %0d", b, cycle);
      end
    end
    if (reset_cycle != -2) rule_counts(reset_cycle);
  endtask

  // The rule discards a beat dropped for want of a descriptor in the first
  // cycle in which no LLR ahead of its first dropped half is held, and no
  // earlier than the cycle in which it is taken. An LLR of an incomplete step
  // is held until the step completes. Half 1 of a beat whose half 0 is
  // dropped lies behind the drop, except that a frame start in half 0 with
  // no other frame start in the beat holds the beat itself as long as the
  // model holds it for its comparisons. A beat dropped for a full buffer is
  // discarded in the cycle in which it is taken.
  //
  // With a soft reset first seen in cycle reset_cycle, only beats taken
  // before it are given. A beat discarded within W cycles before the reset
  // may count or not, and one discarded later is flushed and never counts.
  task automatic rule_counts(int reset_cycle);
    int ahead;  // latest slot of an LLR so far
    bit blocked;  // an LLR so far belongs to an incomplete step
    model_no_desc.delete();
    model_overrun.delete();
    ahead   = -1000000;
    blocked = 1'b0;
    foreach (held[i]) begin
      int slot;
      slot = held[i].last_slot_of_beat;
      if (close_valid && close_beat == i && close_slot > slot) slot = close_slot;
      if (held[i].start_hold > ahead) ahead = held[i].start_hold;
      if (no_desc_half[i] == 0) add_rule(model_no_desc, held[i].cycle, ahead, blocked, reset_cycle);
      if (held[i].pending > 0) blocked = 1'b1;
      if (slot > ahead) ahead = slot;
      if (no_desc_half[i] == 1) add_rule(model_no_desc, held[i].cycle, ahead, blocked, reset_cycle);
      if (beat_overrun[i]) add_rule(model_overrun, held[i].cycle, -1000000, 1'b0, reset_cycle);
    end
  endtask

  task automatic add_rule(ref rule_count_t list[$], input int taken, input int ahead,
                          input bit blocked, input int reset_cycle);
    rule_count_t entry;
    if (blocked) return;
    entry.discard  = (ahead + 1 > taken) ? ahead + 1 : taken;
    entry.optional = 1'b0;
    if (reset_cycle >= 0) begin
      if (entry.discard >= reset_cycle) return;
      entry.optional = (entry.discard >= reset_cycle - COUNT_WINDOW);
    end
    list.push_back(entry);
  endtask

  // A close that is not carried by the next frame's first step takes a slot
  // of its own, and the dropped u half it holds is held until then.
  task automatic settle_close(int slot);
    close_valid = 1'b0;
    last_slot   = slot;
    if (close_beat >= 0 && held[close_beat].last_slot_of_beat < slot) begin
      held[close_beat].last_slot_of_beat = slot;
    end
  endtask

  // A frame ends before its expected length. Its last complete step carries
  // the end when the beat that reveals it (or the dropped beat) is taken no
  // later than that step's slot, else a close notice follows the step. A
  // frame with no complete step takes a slot of its own, as if it were a step
  // completed by the beat that ends it.
  task automatic end_frame(bit overrun, int cycle);
    bit in_time;
    frame_t f;
    int slot;
    bit late_close;
    f = frames[frame_index];
    slot = last_slot;
    in_time = (frame_steps > 0) && (cycle <= expected[last_step_exp].cycle - int'(D_RX) + PACK);
    if (close_valid) settle_close(close_slot);
    late_close = (frame_steps > 0) && (frame_steps != f.expected) && !in_time;
    if (frame_steps == 0) begin
      slot = (cycle > last_slot + 1) ? cycle : last_slot + 1;
      if (slot < head_free) slot = head_free;
      head_free = slot + TAKE_SPACING;
      last_slot = slot;
      frames[frame_index].take_slot = slot;
    end
    if (late_close) begin
      close_valid = 1'b1;
      close_slot = (cycle > last_slot + 1) ? cycle : last_slot + 1;
      close_beat = pend_valid ? pend_beat : -1;
      close_merge_ok = 1'b1;
    end
    if (pend_valid) begin
      held[pend_beat].pending--;
      if (held[pend_beat].last_slot_of_beat < slot) held[pend_beat].last_slot_of_beat = slot;
      pend_valid = 1'b0;
    end
    if (frame_steps == f.expected) begin
      return;
    end
    exp_short++;
    broken = 1'b1;
    if (frame_steps > 0 && in_time) begin
      expected[last_step_exp].ctx.last = 1'b1;
      expected[last_step_exp].short_frame = 1'b1;
      expected[last_step_exp].overrun = overrun;
    end else begin
      expect_t e;
      e = '{default: 0};
      e.close = 1'b1;
      e.ctx = '0;
      e.ctx.tag = f.desc.tag;
      e.ctx.record = RECORD_W'(f.record);
      e.short_frame = 1'b1;
      e.overrun = overrun;
      expected.push_back(e);
    end
  endtask

  // DRIVERS AND MONITOR
  int cycle = -1;
  int errors;
  int beat_ptr;
  int exp_ptr;
  int desc_ptr;
  int act_ptr;
  int got_overrun;
  int got_no_desc;
  int got_underrun;
  int got_short;
  int got_long;
  int got_lost;
  int got_steps;
  int got_closes;
  int opened_cycle[int];  // by head: first shown in the cycle after a take
  bit opened_bind[int];  // and that take was a bind
  int bound_cycle[int];
  bit open_pending;  // the take of this cycle found no valid entry behind the head
  bit open_after_bind;

  // Counts checked against the rule, across a soft reset when the lists of
  // the cut stream are carried over
  rule_count_t rule_no_desc[$];
  rule_count_t rule_overrun[$];
  bit rule_active = 1'b0;
  bit rule_carry = 1'b0;  // the next run appends to the lists
  bit rule_carried;  // the lists hold a stream cut by a soft reset
  int rule_counted[2];  // NO_DESC, OVERRUN
  int rule_due[2];  // entries whose window has passed, optional ones skipped
  int rule_passed[2];  // entries passed for the lower bound
  int rule_open[2];  // entries discarded up to this cycle
  int rule_optional[2];
  int rule_lag[2];  // latest count after its discard, taking the counts in beat order
  int max_wait_seen;
  int seed;
  string scenario;
  bit checking = 1'b1;
  bit quiet = 1'b0;

  int scenario_errors;
  string known_list;  // scenarios listed as known issues, comma separated

  // A scenario listed as a known issue is run and reported, and its errors
  // do not fail the run.
  function automatic bit listed_known(string name);
    string item;
    item = "";
    for (int i = 0; i <= known_list.len(); i++) begin
      if (i == known_list.len() || known_list[i] == ",") begin
        if (item == name) return 1'b1;
        item = "";
      end else begin
        item = {item, string'(known_list[i])};
      end
    end
    return 1'b0;
  endfunction

  task automatic settle_known(string name);
    if (!listed_known(name)) return;
    if (scenario_errors != 0) begin
      $display("KNOWN %s: %0d errors, listed as a known issue", name, scenario_errors);
      errors -= scenario_errors;
    end else begin
      $display("PASS %s (listed as a known issue; remove it from the list)", name);
    end
  endtask

  task automatic error(string message);
    errors++;
    scenario_errors++;
    if (scenario_errors <= MAX_ERRORS) begin
      $display("ERROR %s cycle %0d: %s", scenario, cycle, message);
    end
  endtask

  // A descriptor is shown from QUEUE_DELAY cycles after its push, and the
  // head interface is shown for the cycle after this edge.
  function automatic bit shown(int index);
    return index < frames.size() && cycle + 1 >= frames[index].push + QUEUE_DELAY;
  endfunction

  // The fields behind a low valid are undefined, so they are driven with
  // random values in every such cycle. They come from a generator of their
  // own, so that a seed keeps the stimulus of every scenario.
  localparam int HEAD_BITS = $bits(desc_t) + RECORD_W + 1 + PHASE_W + PERIOD_W + PROC_W + OFS_W;
  localparam int NEXT_BITS = $bits(desc_t) + 1 + PHASE_W;

  logic [63:0] undefined_state;

  function automatic logic [127:0] undefined_bits();
    logic [127:0] bits;
    for (int word = 0; word < 2; word++) begin
      undefined_state ^= undefined_state << 13;
      undefined_state ^= undefined_state >> 7;
      undefined_state ^= undefined_state << 17;
      bits[word*64+:64] = undefined_state;
    end
    return bits;
  endfunction

  task automatic show_head(int index);
    dec_head_valid <= shown(index);
    {dec_head, dec_head_record, dec_head_fresh, dec_head_len_mod, dec_head_len_periods,
     dec_head_active, dec_head_offset} <= HEAD_BITS'(undefined_bits());
    if (shown(index)) begin
      frame_t f;
      int t;
      f = frames[index];
      t = code[f.desc.slot].t;
      dec_head <= f.desc;
      dec_head_record <= RECORD_W'(f.record);
      dec_head_fresh <= f.fresh;
      dec_head_len_mod <= PHASE_W'(int'(f.desc.length) % t);
      dec_head_len_periods <= PERIOD_W'((int'(f.desc.length) / t) % 128);
      dec_head_active <= PROC_W'(f.active);
      dec_head_offset <= OFS_W'(f.offset);
    end

    // Entry behind the head
    dec_next_valid <= shown(index) && shown(index + 1);
    {dec_next, dec_next_fresh, dec_next_len_mod} <= NEXT_BITS'(undefined_bits());
    if (shown(index) && shown(index + 1)) begin
      frame_t f;
      f = frames[index+1];
      dec_next <= f.desc;
      dec_next_fresh <= f.fresh;
      dec_next_len_mod <= PHASE_W'(int'(f.desc.length) % code[f.desc.slot].t);
    end
  endtask

  // A count must come no earlier than the discard that the rule gives and no
  // later than W cycles after it. The entries are in beat order, which is the
  // order of their discards, so the bounds of a cycle are two list positions.
  task automatic rule_check(int kind, ref rule_count_t list[$], input bit pulse);
    string name;
    name = (kind == 0) ? "NO_DESC" : "OVERRUN";
    rule_counted[kind] += int'(pulse);
    if (pulse && $test$plusargs("DUMP")) $display("rtl %s cycle %0d", name, cycle);
    if (pulse && rule_counted[kind] <= list.size() &&
        cycle - list[rule_counted[kind]-1].discard > rule_lag[kind]) begin
      rule_lag[kind] = cycle - list[rule_counted[kind]-1].discard;
    end
    while (rule_open[kind] < list.size() && list[rule_open[kind]].discard <= cycle) begin
      rule_open[kind]++;
    end
    while (rule_passed[kind] < list.size() &&
           list[rule_passed[kind]].discard + COUNT_WINDOW < cycle) begin
      if (!list[rule_passed[kind]].optional) rule_due[kind]++;
      rule_passed[kind]++;
    end
    if (rule_counted[kind] > rule_open[kind]) begin
      error($sformatf(
            "%s count %0d, but the rule has discarded %0d beats by this cycle",
            name,
            rule_counted[kind],
            rule_open[kind]
            ));
      rule_counted[kind] = rule_open[kind];
    end else if (rule_counted[kind] < rule_due[kind]) begin
      error($sformatf(
            "%s count %0d, but %0d beats were discarded more than %0d cycles ago",
            name,
            rule_counted[kind],
            rule_due[kind],
            COUNT_WINDOW
            ));
      rule_counted[kind] = rule_due[kind];
    end
  endtask

  always @(posedge clk) begin
    // Nothing may come out of a reset, except NO_DESC and OVERRUN counts of
    // beats dropped before it
    if (quiet && (out_valid || out_close || dec_head_bind || dec_head_lost ||
                  |(events.pulse & ~((NUM_CNT'(1) << CNT_NO_DESC) |
                                     (NUM_CNT'(1) << CNT_OVERRUN))))) begin
      error($sformatf(
            "output during reset: step %b close %b bind %b lost %b events %h",
            out_valid,
            out_close,
            dec_head_bind,
            dec_head_lost,
            events.pulse
            ));
    end

    // Descriptor head
    if (rst_n && !srst && checking && open_pending && dec_head_valid) begin
      opened_cycle[desc_ptr] = cycle;
      opened_bind[desc_ptr]  = open_after_bind;
    end
    open_pending = rst_n && !srst && checking && (dec_head_bind || dec_head_lost) &&
        !dec_next_valid;
    open_after_bind = dec_head_bind;
    if (rst_n && !srst && !checking && (dec_head_bind || dec_head_lost)) begin
      desc_ptr++;
    end
    if (rst_n && !srst && checking && (dec_head_bind || dec_head_lost)) begin
      if (act_ptr >= desc_action.size()) begin
        error("descriptor action beyond the model");
      end else if (desc_action[act_ptr] != int'(dec_head_bind)) begin
        error($sformatf(
              "descriptor %0d: expected %s", act_ptr, desc_action[act_ptr] ? "bind" : "lost"));
      end
      if (dec_head_bind) bound_cycle[desc_ptr] = cycle;
      act_ptr++;
      desc_ptr++;
    end
    show_head(desc_ptr);

    // Steps and close notices
    // A close that comes with a step ends the frame before that step.
    if (rst_n && checking && out_close) begin
      got_closes++;
      if (exp_ptr >= expected.size() || !expected[exp_ptr].close) begin
        error($sformatf("unexpected close (output %0d)", exp_ptr));
      end else begin
        expect_t e;
        e = expected[exp_ptr];
        exp_ptr++;
        if (!out_valid && (out_step.ctx.record != e.ctx.record || out_step.ctx.tag != e.ctx.tag ||
                           out_short != 1'b1 || out_overrun != e.overrun)) begin
          error($sformatf(
                "close of tag %h: got tag %h, short %b, overrun %b (expected %b)",
                e.ctx.tag,
                out_step.ctx.tag,
                out_short,
                out_overrun,
                e.overrun
                ));
        end
        if (out_close_overrun != e.overrun) begin
          error($sformatf(
                "close of tag %h: overrun expected %b, got %b",
                e.ctx.tag,
                e.overrun,
                out_close_overrun
                ));
        end
      end
    end
    if (rst_n && checking && out_valid) begin
      got_steps++;
      if (int'(out_step.wait_cycles) > max_wait_seen) max_wait_seen = int'(out_step.wait_cycles);
      if (exp_ptr >= expected.size() || expected[exp_ptr].close) begin
        error($sformatf("unexpected step (output %0d)", exp_ptr));
        if (exp_ptr < expected.size()) exp_ptr++;
      end else begin
        expect_t e;
        e = expected[exp_ptr];
        exp_ptr++;
        if (cycle != e.cycle) begin
          error($sformatf(
                "step %0d of tag %h: expected in cycle %0d, got %0d",
                e.ctx.phase,
                e.ctx.tag,
                e.cycle,
                cycle
                ));
        end
        if (out_step.ctx != e.ctx) begin
          error($sformatf("step of tag %h: ctx expected %h, got %h", e.ctx.tag, e.ctx, out_step.ctx
                ));
        end
        if (out_step.marker != e.marker || out_step.wait_cycles != WAIT_W'(e.wait_cycles)) begin
          error($sformatf(
                "step of tag %h: marker/wait expected %0d/%0d, got %0d/%0d",
                e.ctx.tag,
                e.marker,
                e.wait_cycles,
                out_step.marker,
                out_step.wait_cycles
                ));
        end
        if (out_step.llr_u != e.llr_u || out_step.llr_v != e.llr_v) begin
          error($sformatf(
                "step of tag %h: LLRs expected %h %h, got %h %h",
                e.ctx.tag,
                e.llr_u,
                e.llr_v,
                out_step.llr_u,
                out_step.llr_v
                ));
        end
        if ({out_short, out_long, out_overrun, out_underrun} !=
            {e.short_frame, e.long_frame, e.overrun, e.underrun}) begin
          error($sformatf(
                "step of tag %h: flags s/l/o/u expected %b%b%b%b, got %b%b%b%b",
                e.ctx.tag,
                e.short_frame,
                e.long_frame,
                e.overrun,
                e.underrun,
                out_short,
                out_long,
                out_overrun,
                out_underrun
                ));
        end
      end
    end
    if (rst_n && checking && exp_ptr < expected.size() && !expected[exp_ptr].close &&
        expected[exp_ptr].cycle < cycle) begin
      error(
          $sformatf(
          "step of tag %h missing in cycle %0d", expected[exp_ptr].ctx.tag, expected[exp_ptr].cycle
          ));
      exp_ptr++;
    end

    // Events
    if (rst_n && rule_active) begin
      rule_check(0, rule_no_desc, events.pulse[CNT_NO_DESC]);
      rule_check(1, rule_overrun, events.pulse[CNT_OVERRUN]);
    end
    if (rst_n && checking) begin
      got_overrun += int'(events.pulse[CNT_OVERRUN]);
      if (events.pulse[CNT_OVERRUN] && $test$plusargs("DUMP"))
        $display("rtl overrun cycle %0d", cycle);
      got_no_desc += int'(events.pulse[CNT_NO_DESC]);
      if (events.pulse[CNT_NO_DESC] && $test$plusargs("DUMP"))
        $display("rtl nodesc cycle %0d", cycle);
      got_underrun += int'(events.pulse[CNT_UNDERRUN]);
      got_short += int'(events.pulse[CNT_DEC_SHORT]) * (events.dec_short_two ? 2 : 1);
      got_long += int'(events.pulse[CNT_DEC_LONG]);
      got_lost += int'(dec_head_lost && !srst);
    end

    // Beats for the next cycle
    cycle <= cycle + 1;
    if (beat_ptr < beats.size() && beats[beat_ptr].cycle == cycle + 1) begin
      s_llr_tvalid <= 1'b1;
      s_llr_tdata <= beats[beat_ptr].data;
      s_llr_tuser <= beats[beat_ptr].user;
      s_llr_tlast <= |beats[beat_ptr].user[4:3];
      beat_ptr <= beat_ptr + 1;
    end else begin
      s_llr_tvalid <= 1'b0;
      s_llr_tdata  <= 'x;
      s_llr_tuser  <= 'x;
      s_llr_tlast  <= 1'bx;
    end
  end

  // SCENARIOS
  task automatic run_scenario(string name, int frame_count, int error_pct, int max_len, int v_bias,
                              int idle_pct, int partial_pct, int max_gap, int stale_tail,
                              int frame_gap, bit allow_lost);
    string only;
    scenario = name;
    scenario_errors = 0;
    if ($value$plusargs("ONLY=%s", only) && only != name) begin
      void'($urandom);
      return;
    end
    prepare(cycle + 10, frame_count, error_pct, max_len, v_bias, idle_pct, partial_pct, max_gap,
            stale_tail, frame_gap, allow_lost);
    finish(name);
    settle_known(name);

    // Soft reset between scenarios, with the model restarting fresh
    srst <= 1'b1;
    repeat (3) @(posedge clk);
    srst <= 1'b0;
    frames.delete();
    repeat (2) @(posedge clk);
  endtask

  task automatic prepare(int start, int frame_count, int error_pct, int max_len, int v_bias,
                         int idle_pct, int partial_pct, int max_gap, int stale_tail, int frame_gap,
                         bit allow_lost);
    make_codes(v_bias);
    make_frames(frame_count, error_pct, max_len, allow_lost);
    make_halves(stale_tail);
    make_beats(start, idle_pct, partial_pct, max_gap, frame_gap);
    run_model(start);
    dump_stream();
    start_run();
  endtask

  task automatic dump_stream();
    if ($test$plusargs("DUMP")) begin
      foreach (frames[i]) begin
        $display(
            "frame %h len %0d exp %0d rate %0d slot %0d term %0d fresh %0d fate %0d stale %0d/%0d",
            frames[i].desc.tag, frames[i].desc.length, frames[i].expected, frames[i].desc.rate,
            frames[i].desc.slot, frames[i].desc.term, frames[i].fresh, frames[i].fate,
            frames[i].stale_before, frames[i].stale_count);
      end
      foreach (beats[i]) begin
        $display("beat %0d cycle %0d user %h", i, beats[i].cycle, beats[i].user);
      end
      foreach (expected[i]) begin
        $display("exp %0d close %0d cycle %0d tag %h last %0d wait %0d underrun %0d", i,
                 expected[i].close, expected[i].cycle, expected[i].ctx.tag, expected[i].ctx.last,
                 expected[i].wait_cycles, expected[i].underrun);
      end
      for (int slot = 0; slot < 2; slot++) begin
        $display("code %0d t %0d punct %h", slot, code[slot].t, code[slot].punct);
      end
    end
  endtask

  task automatic start_run();
    beat_ptr = 0;
    exp_ptr = 0;
    desc_ptr = 0;
    act_ptr = 0;
    got_overrun = 0;
    got_no_desc = 0;
    got_underrun = 0;
    got_short = 0;
    got_long = 0;
    got_lost = 0;
    got_steps = 0;
    got_closes = 0;
    opened_cycle.delete();
    opened_bind.delete();
    bound_cycle.delete();
    open_pending  = 1'b0;
    max_wait_seen = 0;
    rule_start();
  endtask

  // The counts of the model run take over the checked lists, or join a cut
  // stream's lists behind a soft reset.
  task automatic rule_start();
    if (!rule_carry) begin
      rule_no_desc.delete();
      rule_overrun.delete();
      rule_counted = '{0, 0};
      rule_due = '{0, 0};
      rule_passed = '{0, 0};
      rule_open = '{0, 0};
      rule_lag = '{0, 0};
      rule_carried = 1'b0;
    end
    foreach (model_no_desc[i]) rule_no_desc.push_back(model_no_desc[i]);
    foreach (model_overrun[i]) rule_overrun.push_back(model_overrun[i]);
    rule_optional = '{0, 0};
    foreach (rule_no_desc[i]) rule_optional[0] += int'(rule_no_desc[i].optional);
    foreach (rule_overrun[i]) rule_optional[1] += int'(rule_overrun[i].optional);
    rule_carried = rule_carried || rule_carry;
    rule_carry   = 1'b0;
    rule_active  = 1'b1;
  endtask

  task automatic finish(string name);
    int last_cycle;
    last_cycle = beats[$].cycle;
    while (cycle < last_cycle + 200 + 2 * int'(CFG.llr_buf_depth) * 4) begin
      @(posedge clk);
    end
    if (exp_ptr != expected.size()) begin
      error($sformatf("%0d of %0d outputs seen", exp_ptr, expected.size()));
    end
    if (act_ptr != desc_action.size()) begin
      error($sformatf("%0d of %0d descriptor actions seen", act_ptr, desc_action.size()));
    end

    // Every window of the rule has closed by now. Across a soft reset the
    // counts of both streams are checked against the rule alone.
    rule_active = 1'b0;
    for (int kind = 0; kind < 2; kind++) begin
      int size;
      size = (kind == 0) ? rule_no_desc.size() : rule_overrun.size();
      if (rule_passed[kind] != size) begin
        error($sformatf(
              "%s: %0d of %0d rule windows closed at the end",
              (kind == 0) ? "NO_DESC" : "OVERRUN",
              rule_passed[kind],
              size
              ));
      end
    end
    // With optional entries the counts do not pair with entries, so no lag is given.
    if (rule_counted[0] + rule_counted[1] != 0 && rule_optional[0] + rule_optional[1] == 0) begin
      $display("%s: latest count %0d cycles after the rule's discard for NO_DESC, %0d for OVERRUN",
               name, rule_lag[0], rule_lag[1]);
    end
    if (rule_carried) begin
      $display("%s: NO_DESC %0d counted, %0d to %0d by the rule; OVERRUN %0d counted, %0d to %0d",
               name, rule_counted[0], rule_no_desc.size() - rule_optional[0], rule_no_desc.size(),
               rule_counted[1], rule_overrun.size() - rule_optional[1], rule_overrun.size());
    end
    if ((!rule_carried && (got_overrun != exp_overrun || got_no_desc != exp_no_desc)) ||
        got_underrun != exp_underrun || got_short != exp_short || got_long != exp_long ||
        got_lost != exp_lost) begin
      error($sformatf(
            "events overrun/no_desc/underrun/short/long/lost expected %0d/%0d/%0d/%0d/%0d/%0d, got %0d/%0d/%0d/%0d/%0d/%0d",
            exp_overrun,
            exp_no_desc,
            exp_underrun,
            exp_short,
            exp_long,
            exp_lost,
            got_overrun,
            got_no_desc,
            got_underrun,
            got_short,
            got_long,
            got_lost
            ));
    end
    $display(
        "%s: %0d beats, %0d steps, %0d closes, events o/n/u/s/l/lost %0d/%0d/%0d/%0d/%0d/%0d, %0d errors",
        name, beats.size(), got_steps, got_closes, exp_overrun, exp_no_desc, exp_underrun,
        exp_short, exp_long, exp_lost, scenario_errors);
  endtask

  typedef enum int {
    DIR_LOST_RATE,     // a lost descriptor, then a frame of another rate
    DIR_SHORT_RATES,   // short frames back to back through all four rates
    DIR_HALF1_CHAINS,  // chains that start in half 1 at every rate, packed at line rate
    DIR_ONE_STEPS,     // one-step frames of one chain through all four rates
    DIR_CONSUME_TWO,   // two halves leave before a frame start, from a step or a drop
    DIR_STALE_LOST,    // lost descriptors, a two-step frame, stale one-step frames, then its chain
    DIR_BIND_STALE,    // a one-step frame behind a backlog, stale one-step frames, then its chain
    DIR_HALF_FRAMES,   // one-half and one-step frames back to back behind eight lost descriptors
    DIR_CAPACITY,      // a backlog held at the buffer depth by lost descriptors
    DIR_TWO_STEPS,     // two-step frames back to back, some right after lost descriptors
    DIR_BOTH_SLOTS,    // chains of two-step frames at every rate in both code slots
    DIR_BUFFER_LIMIT,  // rate-1/2 frames at line rate behind depth - 1 and depth lost descriptors
    DIR_PINNED_PUSH,   // a frame behind a held backlog and a lost descriptor, its own pushed late
    DIR_COUNT_LAG,     // beats with no descriptor held behind a late frame, then lost takes
    DIR_NODESC_PAIR,   // a two-half frame with no descriptor waits out lost takes ahead of B
    DIR_READY_AT_TAKE  // N is first shown in the cycle after the take of H, then binds
  } directed_e;

  // Edges of the push of D, relative to the beat of F's frame start
  localparam int PUSH_FIRST = -6;
  localparam int PUSH_LAST = 10;

  // Frames with no descriptor put ahead of a listed frame start
  int lag_next [$];  // tag of the frame start they go ahead of
  int lag_tag  [$];
  int lag_steps[$];  // rate-1/2 steps, one beat each

  // With lead set, the inserted frames take over the idle cycles that were
  // put ahead of the frame start, so they arrive right before it.
  task automatic insert_lag_frames(bit lead = 1'b0);
    half_t rest[$];
    rest = halves;
    halves.delete();
    foreach (rest[i]) begin
      if (rest[i].sof) begin
        foreach (lag_next[g]) begin
          if (rest[i].tag == lag_next[g]) begin
            int first;
            first = halves.size();
            push_frame_halves(lag_tag[g], 0, 0, lag_steps[g], FATE_NORMAL);
            if (lead) begin
              halves[first].pause = rest[i].pause;
              rest[i].pause = 0;
            end
          end
        end
      end
      halves.push_back(rest[i]);
    end
  endtask

  // N of each group of the ready-at-take stream, the edge of its first
  // showing from the cycle after the take of H, whether H is bound, and the
  // slot of that take in the first model run
  int ready_head[$];
  int ready_edge[$];
  bit ready_bind[$];
  int ready_take[$];

  localparam int PACE_JITTER = 0;  // idle cycles and partial beats at random
  localparam int PACE_LINE = 1;  // one step per cycle, as an encoder sends them
  localparam int PACE_PACKED = 2;  // two halves in every beat, no idle cycle

  // Sets bits 1:0 of every pattern from variant, so that four variants send v
  // at both, either or neither of the first two steps of a frame.
  task automatic set_two_step_patterns(int variant);
    for (int slot = 0; slot < 2; slot++) begin
      for (int rate = 0; rate < 4; rate++) begin
        int choice;
        choice = (variant + rate + 2 * slot) % 4;
        code[slot].punct[rate][1:0] = 2'(choice);
        if (rate == 0) code[slot].punct[rate] = {3'b000, 1'(choice)};
      end
    end
  endtask

  task automatic run_directed(string name, directed_e kind, bit v_last, int pacing,
                              int variant = 0);
    string only;
    int start;
    int depth;
    scenario = name;
    scenario_errors = 0;
    if ($value$plusargs("ONLY=%s", only) && only != name) begin
      return;
    end
    start = cycle + 10;
    depth = int'(CFG.llr_buf_depth);
    make_codes(60);
    set_patterns(v_last);
    if (kind == DIR_TWO_STEPS || kind == DIR_BOTH_SLOTS) set_two_step_patterns(variant);
    frames.delete();
    lag_next.delete();
    lag_tag.delete();
    lag_steps.delete();
    ready_head.delete();
    ready_edge.delete();
    ready_bind.delete();
    if (kind == DIR_READY_AT_TAKE) set_distinct_tails();
    case (kind)
      DIR_COUNT_LAG: begin
        // A one-step frame A waits depth - 1 slots behind lost descriptors,
        // and a frame F with no descriptor follows it at line rate, so the
        // rule holds depth - 1 beats of F up to A's slot and discards them
        // together. F's tag lies past up to dec_desc_depth further lost
        // descriptors, so the unit drops F only after as many takes, and
        // the NO_DESC counts of the held beats leave one a cycle. This is
        // the longest lag from the rule's discard to the count.
        for (int group = 0; group < 12; group++) begin
          int first;
          int lost_after;
          first = frames.size();
          lost_after = (group % 3 == 0) ? 1 : (group % 3 == 1) ? 4 : int'(CFG.dec_desc_depth);
          for (int i = 0; i < depth - 1; i++) begin
            add_frame($urandom_range(3), 1 + $urandom_range(5), 1'b1, $urandom_range(1), FATE_LOST);
          end
          add_frame(0, 1, 1'b0, $urandom_range(1), FATE_NORMAL);
          for (int i = 0; i < lost_after; i++) begin
            add_frame($urandom_range(3), 1 + $urandom_range(5), 1'b1, $urandom_range(1), FATE_LOST);
          end
          lag_tag.push_back(int'(16'(tag_next)));
          lag_steps.push_back(depth - 1 - (group % 2) * $urandom_range(depth - 2));
          tag_next++;
          add_frame($urandom_range(3), 1 + $urandom_range(5), $urandom_range(1), $urandom_range(1),
                    FATE_NORMAL);
          lag_next.push_back(int'(frames[$].desc.tag));
          frames[first].pause = 4 * depth;
          frames[$].pause = 6 * depth;
        end
      end
      DIR_NODESC_PAIR: begin
        // N, one rate-1/2 step with no descriptor, comes from an idle input
        // right ahead of B. Its tag lies past the lost descriptors queued
        // ahead of B and behind B's own, so N waits at the window head while
        // they are taken and is then dropped in the slot of B's comparison.
        for (int group = 0; group < 24; group++) begin
          int first;
          first = frames.size();
          for (int i = 0; i <= group % 4; i++) begin
            add_frame($urandom_range(3), 1 + $urandom_range(5), 1'b1, $urandom_range(1), FATE_LOST);
          end
          lag_tag.push_back(int'(16'(tag_next)));
          lag_steps.push_back(1);
          tag_next++;
          add_frame($urandom_range(3), 1 + $urandom_range(6), $urandom_range(1), $urandom_range(1),
                    FATE_NORMAL);
          lag_next.push_back(int'(frames[$].desc.tag));
          frames[first].pause = 4 * depth;
        end
      end
      DIR_READY_AT_TAKE: begin
        // H is taken, either bound to its own frame or lost at the frame
        // start of X, which has no descriptor. N behind H is pushed so that
        // it is first shown from two cycles before to two cycles after the
        // cycle that follows the take, and then binds a terminated frame.
        // Even groups take H by a bind, and N is fresh in half of them.
        for (int group = 0; group < 40; group++) begin
          int first;
          bit bind_take;
          bit fresh;
          first = frames.size();
          bind_take = (group % 2 == 0);
          fresh = (group % 4 < 2);
          if (!bind_take) begin
            add_frame($urandom_range(3), 1 + $urandom_range(3), $urandom_range(1), $urandom_range(1
                      ), FATE_NORMAL);
          end
          add_frame($urandom_range(3), 1 + $urandom_range(5), fresh, $urandom_range(1),
                    bind_take ? FATE_NORMAL : FATE_LOST);
          if (!bind_take) begin
            lag_tag.push_back(int'(16'(tag_next)));
            lag_steps.push_back(1 + $urandom_range(1));
            tag_next++;
          end
          add_frame($urandom_range(3), 1 + $urandom_range(7), 1'b1, $urandom_range(1), FATE_NORMAL);
          if (!bind_take) lag_next.push_back(int'(frames[$].desc.tag));
          // Two idle cycles or more ahead of N leave it open for its frame
          // start at an edge of 0.
          frames[$].pause = 2 + $urandom_range(3);
          frames[first].pause = 4 * depth;
          ready_head.push_back(frames.size() - 1);
          ready_edge.push_back((group / 4) % 5 - 2);
          ready_bind.push_back(bind_take);
        end
      end
      DIR_STALE_LOST: begin
        // Three lost descriptors ahead of A (two steps, fresh) and B (continuous,
        // same chain). Three one-step frames with stale tags come between A and
        // B. With variant 1 the number of lost descriptors and stale frames
        // varies from group to group.
        for (int group = 0; group < 24; group++) begin
          int lost;
          int stale;
          lost  = (variant == 0) ? 3 : 1 + $urandom_range(4);
          stale = (variant == 0) ? 3 : 1 + $urandom_range(4);
          for (int i = 0; i < lost; i++) begin
            add_frame($urandom_range(3), 1 + $urandom_range(6), (i == lost - 1) || ($urandom_range(1
                      ) == 0), $urandom_range(1), FATE_LOST);
          end
          add_frame($urandom_range(3), 2, 1'b0, $urandom_range(1), FATE_NORMAL);
          frames[$].pause = (pacing == PACE_LINE) ? 0 : 3 * depth;
          add_frame($urandom_range(3), 1 + $urandom_range(9), $urandom_range(1), 0, FATE_NORMAL);
          frames[$].stale_count = stale;
          frames[$].stale_steps = 1;
        end
      end
      DIR_BIND_STALE: begin
        // A rate-4/5 frame sent packed builds a backlog of a few halves, so
        // the one-step frame A behind it binds and ends in one cycle with
        // the stale frames and the frame start of B already held. B must
        // take the slot after A.
        for (int group = 0; group < 24; group++) begin
          add_frame(3, 6 + $urandom_range(4), 1'b0, $urandom_range(1), FATE_NORMAL);
          add_frame($urandom_range(3), 1, 1'b0, 0, FATE_NORMAL);
          add_frame($urandom_range(3), 2 + $urandom_range(4), 1'b1, 0, FATE_NORMAL);
          frames[$].stale_count = 3 + $urandom_range(1);
          frames[$].stale_steps = 1;
        end
      end
      DIR_HALF_FRAMES: begin
        // With v sent at the last pattern index, a one-step frame above rate
        // 1/2 is a single half.
        for (int group = 0; group < 4; group++) begin
          for (int i = 0; i < 8; i++) begin
            add_frame($urandom_range(3), 1 + $urandom_range(3), $urandom_range(1), $urandom_range(1
                      ), FATE_LOST);
          end
          frames[$-7].pause = 4 * depth;
          for (int i = 0; i < 40; i++) begin
            add_frame(($urandom_range(3) == 0) ? 0 : 1 + $urandom_range(2), 1, 1'b0, $urandom_range(
                      1), FATE_NORMAL);
          end
        end
      end
      DIR_CAPACITY: begin
        // A rate-1/2 frame sent at line rate behind k lost descriptors keeps
        // k beats in the buffer, and the step in the slot before each beat
        // frees the oldest one. Other rates and a frame start in half 1 come
        // with k around the depth as well.
        for (int lost = depth - 2; lost <= depth + 1; lost++) begin
          for (int rate = 0; rate < 4; rate++) begin
            for (int shift = 0; shift < 2; shift++) begin
              int first;
              first = frames.size();
              if (shift == 1) add_frame(1, 1, 1'b0, $urandom_range(1), FATE_NORMAL);
              for (int i = 0; i < lost; i++) begin
                add_frame($urandom_range(3), 1 + $urandom_range(5), 1'b1, $urandom_range(1),
                          FATE_LOST);
              end
              add_frame(rate, 3 * depth + $urandom_range(depth), $urandom_range(1), $urandom_range(1
                        ), FATE_NORMAL);
              frames[first].pause = 4 * depth;
            end
          end
        end
      end
      DIR_TWO_STEPS: begin
        // Two-step frames of every rate back to back. About a third of them
        // come right after lost descriptors, so a bind is followed by a lost
        // take.
        for (int i = 0; i < 160; i++) begin
          if ($urandom_range(2) == 0) begin
            for (int lost = $urandom_range(1); lost >= 0; lost--) begin
              add_frame($urandom_range(3), 1 + $urandom_range(3), $urandom_range(1), $urandom_range(
                        1), FATE_LOST);
            end
          end
          add_frame(i % 4, 2, ($urandom_range(3) == 0), $urandom_range(1), FATE_NORMAL);
        end
      end
      DIR_BOTH_SLOTS: begin
        // Chains of four two-step frames, one at each rate, alternate between
        // the code slots. Lost descriptors of the chain come before every
        // other frame, with the pattern flipped halfway, so each rate and
        // slot binds both right after a lost take and right before one.
        for (int chain = 0; chain < 32; chain++) begin
          int code_slot;
          int round;
          code_slot = chain % 2;
          round = chain / 2;
          for (int i = 0; i < 4; i++) begin
            if ((round / 8 + i) % 2 == 1) begin
              for (int lost = $urandom_range(1); lost >= 0; lost--) begin
                add_frame($urandom_range(3), 1 + $urandom_range(3), 1'b0, code_slot, FATE_LOST);
              end
            end
            add_frame((i + round) % 4, 2, (i == 3), code_slot, FATE_NORMAL);
          end
        end
      end
      DIR_BUFFER_LIMIT: begin
        // A rate-1/2 frame at line rate behind k lost descriptors gets its
        // first step k slots after its frame start, so k of its beats are
        // held. With k = depth - 1 each beat from the depth-th on is kept only
        // because the step in the slot before frees the oldest, and with
        // k = depth the beat after the first depth is dropped and counted.
        for (int round = 0; round < 4; round++) begin
          for (int lost = depth - 1; lost <= depth; lost++) begin
            int first;
            first = frames.size();
            for (int i = 0; i < lost; i++) begin
              add_frame($urandom_range(3), 1 + $urandom_range(5), 1'b1, $urandom_range(1),
                        FATE_LOST);
            end
            add_frame(0, 2 * depth + $urandom_range(depth), $urandom_range(1), $urandom_range(1),
                      FATE_NORMAL);
            frames[first].pause = 4 * depth;
          end
        end
      end
      DIR_PINNED_PUSH: begin
        // Frame A is held behind eight lost descriptors, so its last steps
        // take slots after the beat of the frame start of F. Only the lost
        // descriptor Y is queued ahead of D, the descriptor of F, which each
        // group pushes at another edge around that beat.
        for (int offset = PUSH_FIRST; offset <= PUSH_LAST; offset++) begin
          for (int i = 0; i < 8; i++) begin
            add_frame($urandom_range(3), 1 + $urandom_range(3), 1'b1, $urandom_range(1), FATE_LOST);
          end
          frames[$-7].pause = 4 * depth;
          add_frame(3, 14, 1'b0, $urandom_range(1), FATE_NORMAL);
          add_frame($urandom_range(3), 1 + $urandom_range(3), 1'b0, 0, FATE_LOST);
          add_frame(3, 2, 1'b1, 0, FATE_NORMAL);
        end
      end
      DIR_LOST_RATE: begin
        for (int group = 0; group < 30; group++) begin
          int lost_rate;
          int next_rate;
          lost_rate = $urandom_range(3);
          next_rate = (lost_rate + 1 + $urandom_range(2)) % 4;
          add_frame($urandom_range(3), 2 + $urandom_range(10), $urandom_range(1), $urandom_range(1),
                    FATE_NORMAL);
          add_frame(lost_rate, 1 + $urandom_range(10), $urandom_range(1), $urandom_range(1),
                    FATE_LOST);
          add_frame(next_rate, 1 + $urandom_range(10), $urandom_range(1), $urandom_range(1),
                    FATE_NORMAL);
        end
      end
      DIR_ONE_STEPS: begin
        for (int i = 0; i < 160; i++) begin
          add_frame(i % 4, 1, 1'b0, $urandom_range(1), FATE_NORMAL);
        end
      end
      DIR_CONSUME_TWO: begin
        // A rate-1/2 frame whose last step never comes ends short at the next
        // frame start, right after a step of u and v. A frame whose punctured
        // last step is followed by one excess half ends in time, and the
        // next frame binds to an idle input.
        for (int group = 0; group < 25; group++) begin
          int rate;
          rate = 1 + $urandom_range(2);
          add_frame(0, 2 + $urandom_range(6), 1'b0, $urandom_range(1), FATE_STEP_CUT);
          add_frame($urandom_range(3), 1 + $urandom_range(4), 1'b0, $urandom_range(1), FATE_NORMAL);
          add_frame(rate, 2 + (rate + 1) * $urandom_range(3), 1'b0, $urandom_range(1),
                    FATE_LONG_ONE);
          add_frame($urandom_range(3), 1 + $urandom_range(4), 1'b0, $urandom_range(1), FATE_NORMAL);
        end
      end
      DIR_SHORT_RATES: begin
        for (int i = 0; i < 120; i++) begin
          add_frame(i % 4, 2 + $urandom_range(1), ($urandom_range(3) == 0), $urandom_range(1),
                    FATE_NORMAL);
        end
      end
      default: begin
        int halves_before;
        halves_before = 0;
        for (int round = 0; round < 3; round++) begin
          for (int rate = 0; rate < 4; rate++) begin
            int length;
            // A filler chain that leaves the next frame start in half 1
            length = 2;
            add_frame(1 + $urandom_range(2), length, 1'b1, $urandom_range(1), FATE_NORMAL);
            while (((halves_before + frame_half_count(
                frames.size() - 1
            )) % 2) == 0) begin
              void'(frames.pop_back());
              tag_next--;
              length++;
              add_frame(1 + $urandom_range(2), length, 1'b1, $urandom_range(1), FATE_NORMAL);
            end
            halves_before += frame_half_count(frames.size() - 1);
            add_frame(rate, 4 + $urandom_range(10), 1'b0, $urandom_range(1), FATE_NORMAL);
            halves_before += frame_half_count(frames.size() - 1);
            add_frame((rate + round) % 4, 2 + $urandom_range(6), 1'b1, 0, FATE_NORMAL);
            halves_before += frame_half_count(frames.size() - 1);
          end
        end
      end
    endcase
    make_halves(0);
    if (kind == DIR_COUNT_LAG) insert_lag_frames();
    if (kind == DIR_NODESC_PAIR) insert_lag_frames(1'b1);
    if (kind == DIR_READY_AT_TAKE) insert_lag_frames();
    case (pacing)
      PACE_LINE: make_paced_beats(start);
      PACE_PACKED: make_beats(start, 0, 0, 1, 0);
      default: make_beats(start, 10, 2, 3, 0);
    endcase
    if (kind == DIR_PINNED_PUSH) set_pushes();
    if (kind == DIR_READY_AT_TAKE) begin
      run_model(start);
      set_ready_pushes();
    end
    run_model(start);
    dump_stream();
    start_run();
    finish(name);
    if (kind == DIR_PINNED_PUSH) check_pushes();
    if (kind == DIR_READY_AT_TAKE) check_ready_at_take();

    // Each directed stream must reach the case it was written for.
    if (kind == DIR_CAPACITY && capacity_edges == 0) begin
      error("no beat was kept by the release of the slot before it at a full buffer");
    end
    if (kind == DIR_TWO_STEPS) begin
      for (int rate = 0; rate < 4; rate++) begin
        if (pacing == PACE_PACKED && !(two_step_start[rate][0] && two_step_start[rate][1])) begin
          error($sformatf("two-step frames of rate index %0d did not start in both halves", rate));
        end
        if (!two_step_after_lost[rate]) begin
          error($sformatf("no two-step frame of rate index %0d bound after a lost take", rate));
        end
      end
    end
    if (kind == DIR_BOTH_SLOTS) begin
      for (int rate = 0; rate < 4; rate++) begin
        for (int code_slot = 0; code_slot < 2; code_slot++) begin
          if (!(two_step_slot[rate][code_slot] && two_step_slot_after_lost[rate][code_slot] &&
                two_step_slot_before_lost[rate][code_slot])) begin
            error($sformatf(
                  "two-step frames of rate index %0d in slot %0d: bound %b, after a lost take %b, before one %b",
                  rate,
                  code_slot,
                  two_step_slot[rate][code_slot],
                  two_step_slot_after_lost[rate][code_slot],
                  two_step_slot_before_lost[rate][code_slot]
                  ));
          end
        end
      end
    end
    if (kind == DIR_BUFFER_LIMIT) check_capacity_limit(depth);
    if (kind == DIR_NODESC_PAIR && exp_no_desc < 24) begin
      error($sformatf(
            "%0d beats with no descriptor, expected one for each of the 24 groups", exp_no_desc));
    end
    if (kind == DIR_COUNT_LAG) begin
      int together;
      int most;
      together = 0;
      most = 0;
      foreach (model_no_desc[i]) begin
        together = (i > 0 && model_no_desc[i].discard == model_no_desc[i-1].discard) ?
            together + 1 : 1;
        if (together > most) most = together;
      end
      if (most < depth - 1) begin
        error(
            $sformatf(
            "at most %0d beats with no descriptor discarded together, expected %0d", most, depth - 1
            ));
      end
    end
    if (kind == DIR_STALE_LOST) begin
      int follow;
      follow = stale_follow();
      $display("%s: %0d of 24 next frames in the slot after the two-step frame", name, follow);
      if (pacing == PACE_PACKED && variant == 0 && follow == 0) begin
        error("no frame behind stale frames was expected in the slot after the two-step frame");
      end
    end
    if (kind == DIR_STALE_LOST || kind == DIR_HALF_FRAMES || kind == DIR_CAPACITY) begin
      $display("%s: %0d lost takes, %0d beats kept at the capacity edge", name, exp_lost,
               capacity_edges);
    end

    // A packed stream has no gap and no wait, so the model must not expect
    // any. A lost descriptor can hold the next frame back by one slot, and
    // an excess half takes a cycle of its own.
    if (pacing == PACE_LINE && (kind == DIR_SHORT_RATES || kind == DIR_HALF1_CHAINS ||
                                kind == DIR_ONE_STEPS)) begin
      foreach (expected[i]) begin
        if (!expected[i].close && (expected[i].wait_cycles != 0 || expected[i].underrun)) begin
          error($sformatf(
                "model expects wait %0d, underrun %b for a packed step of tag %h",
                expected[i].wait_cycles,
                expected[i].underrun,
                expected[i].ctx.tag
                ));
          break;
        end
      end
      if (got_underrun != 0 || max_wait_seen != 0) begin
        error($sformatf("packed stream: %0d underruns, wait up to %0d", got_underrun, max_wait_seen
              ));
      end
    end

    settle_known(name);
    srst <= 1'b1;
    repeat (3) @(posedge clk);
    srst <= 1'b0;
    frames.delete();
    repeat (2) @(posedge clk);
  endtask

  // F follows the lost Y, which follows A.
  function automatic bit pinned_frame(int index);
    return index > 1 && frames[index].fate == FATE_NORMAL && frames[index-1].fate == FATE_LOST &&
        frames[index-2].fate == FATE_NORMAL;
  endfunction

  // D is the last descriptor of each group of the pushed stream. It is
  // pushed at its group's offset from the beat that holds the frame start of
  // F, and every later descriptor no earlier, because pushes keep queue order.
  task automatic set_pushes();
    int offset;
    offset = PUSH_FIRST;
    foreach (frames[i]) begin
      if (i > 0 && frames[i].push < frames[i-1].push) frames[i].push = frames[i-1].push;
      if (pinned_frame(i)) begin
        foreach (beats[b]) begin
          if ((beats[b].user[1] && beats[b].user[7+:TAG_W] == frames[i].desc.tag) ||
              (beats[b].user[2] && !beats[b].user[0] &&
               beats[b].user[7+TAG_W+:TAG_W] == frames[i].desc.tag)) begin
            frames[i].push = beats[b].cycle + offset;
            break;
          end
        end
        offset++;
      end
    end
    if (offset != PUSH_LAST + 1) error($sformatf("%0d pushed groups built", offset - PUSH_FIRST));
  endtask

  // Both outcomes must come up across the push edges: F bound to D, and F
  // dropped with D left for the next group to find lost.
  task automatic check_pushes();
    int bound;
    int dropped;
    bound   = 0;
    dropped = 0;
    foreach (frames[i]) begin
      bit seen;
      if (!pinned_frame(i)) continue;
      seen = 1'b0;
      foreach (expected[e]) begin
        if (!expected[e].close && expected[e].ctx.tag == frames[i].desc.tag) seen = 1'b1;
      end
      if (seen) bound++;
      else dropped++;
    end
    $display("%s: F bound in %0d groups, dropped in %0d", scenario, bound, dropped);
    if (bound == 0 || dropped == 0) error("the pushed stream did not give both outcomes");
  endtask

  // The take slots of the first model run place the pushes, and every later
  // descriptor is pushed no earlier. N must open by the comparison of its
  // own frame start, or that frame would find no descriptor and the later
  // groups would move, so an edge is cut back to the latest one that allows
  // this.
  task automatic set_ready_pushes();
    ready_take.delete();
    foreach (ready_head[g]) begin
      int index;
      int take_slot;
      int latest;
      index = ready_head[g];
      take_slot = frames[index-1].take_slot;
      latest = frames[index].bind_compare - take_slot - 1;
      if (take_slot < 0 || frames[index].take_slot < 0) begin
        error($sformatf(
              "frame %h or %h: not taken", frames[index-1].desc.tag, frames[index].desc.tag));
      end
      if (ready_edge[g] > latest) ready_edge[g] = latest;
      ready_take.push_back(take_slot);
      frames[index].push = take_slot + TAKE_AFTER + 1 + ready_edge[g] - QUEUE_DELAY;
    end
    foreach (frames[i]) begin
      if (i > 0 && frames[i].push < frames[i-1].push) frames[i].push = frames[i-1].push;
    end
  endtask

  // In the unit, N must be first shown in the cycle after the take exactly
  // when its edge is 0, and every N must bind. The take of H must stay in
  // its slot when the pushes are placed.
  task automatic check_ready_at_take();
    int reached[2][2];  // by a bound H and a fresh N
    int total;
    int earliest;  // bound in the cycle after it was first shown
    reached = '{default: '{default: 0}};
    total = 0;
    earliest = 0;
    foreach (ready_head[g]) begin
      int index;
      bit opened;
      index  = ready_head[g];
      opened = opened_cycle.exists(index) && opened_bind[index] == ready_bind[g];
      if (frames[index-1].take_slot != ready_take[g]) begin
        error($sformatf(
              "frame %h: take moved from slot %0d to %0d with the pushes placed",
              frames[index-1].desc.tag,
              ready_take[g],
              frames[index-1].take_slot
              ));
      end
      if (!bound_cycle.exists(index)) begin
        error($sformatf("N of tag %h, edge %0d: not bound", frames[index].desc.tag, ready_edge[g]));
      end else if (opened) begin
        reached[ready_bind[g]][frames[index].fresh]++;
        total++;
        earliest += int'(bound_cycle[index] == opened_cycle[index] + 1);
      end
      if (opened != (ready_edge[g] == 0)) begin
        error($sformatf(
              "N of tag %h, edge %0d: first shown in the cycle after the take %b",
              frames[index].desc.tag,
              ready_edge[g],
              opened
              ));
      end
    end
    $display(
        "%s: %0d new heads first shown in the cycle after the take and bound (%0d in the next cycle), fresh/continuing %0d/%0d after a bind, %0d/%0d after a lost take",
        scenario, total, earliest, reached[1][1], reached[1][0], reached[0][1], reached[0][0]);
    foreach (reached[b, f]) begin
      if (reached[b][f] == 0) begin
        error($sformatf(
              "no %s N first shown in the cycle after a %s",
              f ? "fresh" : "continuing",
              b ? "bind" : "lost take"
              ));
      end
    end
  endtask

  // The model must keep or drop the beats of each frame of the capacity
  // stream as the arithmetic of its comment gives, so that the comparison
  // with the unit covers both sides of the limit.
  task automatic check_capacity_limit(int depth);
    int lost;
    int edges;
    lost  = 0;
    edges = 0;
    foreach (frames[i]) begin
      int start;
      if (frames[i].fate == FATE_LOST) begin
        lost++;
        continue;
      end
      start = -1;
      foreach (beats[b]) begin
        if (beats[b].user[1] && int'(beats[b].user[7+:TAG_W]) == int'(frames[i].desc.tag)) begin
          start = b;
          break;
        end
      end
      if (start < 0 || start + 2 * depth > beats.size()) begin
        error($sformatf("frame %h: beats not found", frames[i].desc.tag));
      end else begin
        for (int m = 0; m < 2 * depth; m++) begin
          bit drop;
          drop = (lost == depth) && (m == depth);
          if (beat_overrun[start+m] != drop) begin
            error($sformatf(
                  "model: frame %h behind %0d lost descriptors, beat %0d dropped %b, expected %b",
                  frames[i].desc.tag,
                  lost,
                  m,
                  beat_overrun[start+m],
                  drop
                  ));
          end
          if (lost == depth - 1 && m >= depth && !beat_edge[start+m]) begin
            error($sformatf(
                  "model: frame %h behind %0d lost descriptors, beat %0d not kept at the edge",
                  frames[i].desc.tag,
                  lost,
                  m
                  ));
          end
          edges += int'(lost == depth - 1 && m >= depth && beat_edge[start+m]);
        end
      end
      lost = 0;
    end
    $display("%s: %0d beats kept at the capacity edge, %0d dropped at the limit", scenario, edges,
             exp_overrun);
  endtask

  // Groups of the stale-frame stream whose next frame is expected in the
  // slot right after the last step of the two-step frame ahead of it
  function automatic int stale_follow();
    int count;
    count = 0;
    for (int i = 1; i < frames.size(); i++) begin
      int last_a;
      int first_b;
      if (frames[i].stale_count == 0 || frames[i-1].fate != FATE_NORMAL ||
          frames[i-1].desc.length != 2) begin
        continue;
      end
      last_a  = -1;
      first_b = -1;
      foreach (expected[e]) begin
        if (expected[e].close) continue;
        if (expected[e].ctx.tag == frames[i-1].desc.tag) last_a = expected[e].cycle;
        if (expected[e].ctx.tag == frames[i].desc.tag && first_b < 0) first_b = expected[e].cycle;
      end
      if (last_a >= 0 && first_b == last_a + 1) count++;
    end
    return count;
  endfunction

  // Random frames with many lost descriptors, most of them followed by a
  // burst of short frames with stale tags.
  task automatic run_stale_bursts(string name, int pacing);
    string only;
    int start;
    scenario = name;
    scenario_errors = 0;
    if ($value$plusargs("ONLY=%s", only) && only != name) begin
      return;
    end
    start = cycle + 10;
    make_codes(50);
    make_frames(120, 10, 8, 1'b1);
    foreach (frames[i]) begin
      bit after_lost;
      after_lost = (i > 0) && (frames[i-1].fate == FATE_LOST);
      if ($urandom_range(99) < (after_lost ? 70 : 15)) begin
        frames[i].stale_count = 1 + $urandom_range(4);
        frames[i].stale_steps = 1 + $urandom_range(1);
      end
      if (i + 1 < frames.size() && $urandom_range(99) < 30) frames[i].fate = FATE_LOST;
    end
    make_halves(1);
    case (pacing)
      PACE_LINE: make_paced_beats(start);
      PACE_PACKED: make_beats(start, 0, 0, 1, 0);
      default: make_beats(start, 5, 3, 3, 0);
    endcase
    run_model(start);
    dump_stream();
    start_run();
    finish(name);
    settle_known(name);
    srst <= 1'b1;
    repeat (3) @(posedge clk);
    srst <= 1'b0;
    frames.delete();
    repeat (2) @(posedge clk);
  endtask

  // A reset in mid-traffic, then a fresh stream whose first beat comes in
  // the first cycle after the reset. With aim >= 0 a soft reset is first seen
  // aim cycles after the rule's discard of a beat with no descriptor, so the
  // resets sweep the count window.
  task automatic run_reset_scenario(string name, bit hard, int aim = -1);
    int cut;
    int length;
    int first_start;
    string only;
    scenario = name;
    scenario_errors = 0;
    if ($value$plusargs("ONLY=%s", only) && only != name) begin
      return;
    end
    checking = 1'b0;
    first_start = cycle + 10;
    prepare(first_start, 60, 20, 16, 40, 20, 4, 8, 0, 0, 1'b1);
    cut = cycle + 40 + $urandom_range(120);
    length = 2 + $urandom_range(4);
    if (aim >= 0 && model_no_desc.size() != 0) begin
      cut = model_no_desc[$urandom_range(model_no_desc.size()-1)].discard + aim - 1;
      if (cut < cycle + 2) cut = cycle + 2;
    end

    // The reset is first seen in cycle cut + 1. The counts of the cut stream
    // are checked against the rule for that reset, and those of the new
    // stream join them. A hard reset clears the counts in flight, so the cut
    // stream is not checked then.
    if (!hard) begin
      run_model(first_start, cut + 1);
      rule_start();
      rule_carry = 1'b1;
    end else begin
      rule_active = 1'b0;
    end
    while (cycle < cut) @(posedge clk);
    if (hard) rst_n <= 1'b0;
    else srst <= 1'b1;
    // Outputs registered before the reset edge may still show in its first
    // cycle, so the check starts one cycle later.
    repeat (2) @(posedge clk);
    quiet = 1'b1;
    repeat (length - 1) @(posedge clk);
    checking = 1'b1;
    prepare(cycle + 2, 60, 20, 16, 40, 20, 4, 8, 1, 0, 1'b1);
    @(posedge clk);
    if (hard) rst_n <= 1'b1;
    else srst <= 1'b0;
    quiet = 1'b0;
    finish(name);
    settle_known(name);
    srst <= 1'b1;
    repeat (3) @(posedge clk);
    srst <= 1'b0;
    frames.delete();
    repeat (2) @(posedge clk);
  endtask

  initial begin
    // Without +SEED the simulator seed is taken, so a run with
    // +verilator+seed+N alone still varies the stimulus.
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    undefined_state = {32'h9e3779b9, 32'(seed)} | 64'd1;
    if (!$value$plusargs("KNOWN=%s", known_list)) known_list = "";
    errors = 0;
    tag_next = 16'hfff0;
    s_llr_tvalid = 1'b0;
    frames.delete();
    desc_ptr = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_scenario("clean", 60, 0, 12, 60, 30, 3, 4, 0, 0, 1'b0);
    run_scenario("clean_dense", 60, 0, 20, 20, 5, 2, 3, 0, 0, 1'b0);
    run_scenario("spaced_errors", 80, 40, 12, 60, 30, 5, 6, 1, 16, 1'b0);
    run_scenario("errors", 80, 30, 12, 60, 30, 5, 6, 1, 0, 1'b1);
    run_scenario("overrun", 80, 10, 16, 10, 1, 2, 2, 1, 0, 1'b1);
    run_scenario("mixed", 200, 20, 16, 40, 20, 4, 8, 1, 0, 1'b1);
    run_reset_scenario("soft_reset", 1'b0);
    run_reset_scenario("hard_reset", 1'b1);
    for (int aim = 0; aim <= COUNT_WINDOW + 2; aim += 2) begin
      run_reset_scenario($sformatf("soft_reset_window_%0d", aim), 1'b0, aim);
    end

    // One-step frames back to back, so a terminated frame often binds in the
    // cycle after the head moved and learns its tail length late.
    run_scenario("single_steps", 200, 0, 1, 80, 30, 2, 2, 0, 0, 1'b0);

    run_directed("lost_then_rate", DIR_LOST_RATE, 1'b1, 1'b0);
    run_directed("lost_then_rate_paced", DIR_LOST_RATE, 1'b0, 1'b1);
    run_directed("short_rates", DIR_SHORT_RATES, 1'b1, 1'b1);
    run_directed("short_rates_jitter", DIR_SHORT_RATES, 1'b0, 1'b0);
    run_directed("half1_v_last", DIR_HALF1_CHAINS, 1'b1, 1'b1);
    run_directed("half1_v_first", DIR_HALF1_CHAINS, 1'b0, 1'b1);
    run_directed("one_steps_v_last", DIR_ONE_STEPS, 1'b1, 1'b1);
    run_directed("one_steps_v_first", DIR_ONE_STEPS, 1'b0, 1'b1);
    run_directed("consume_two", DIR_CONSUME_TWO, 1'b0, 1'b1);
    run_directed("consume_two_jitter", DIR_CONSUME_TWO, 1'b0, 1'b0);

    // Drop runs behind lost descriptors, the frame-start backlog, the
    // capacity edge and two-step frames
    run_directed("stale_lost_paced", DIR_STALE_LOST, 1'b0, PACE_LINE);
    run_directed("stale_lost_packed", DIR_STALE_LOST, 1'b1, PACE_PACKED);
    run_directed("stale_lost_varied", DIR_STALE_LOST, 1'b0, PACE_JITTER, 1);
    run_directed("stale_lost_varied_paced", DIR_STALE_LOST, 1'b1, PACE_LINE, 1);
    run_stale_bursts("stale_bursts_paced", PACE_LINE);
    run_stale_bursts("stale_bursts_packed", PACE_PACKED);
    run_stale_bursts("stale_bursts_jitter", PACE_JITTER);
    run_directed("half_frames_packed", DIR_HALF_FRAMES, 1'b1, PACE_PACKED);
    run_directed("half_frames_paced", DIR_HALF_FRAMES, 1'b1, PACE_LINE);
    run_directed("capacity_paced", DIR_CAPACITY, 1'b1, PACE_LINE);
    run_directed("capacity_packed", DIR_CAPACITY, 1'b0, PACE_PACKED);
    for (int variant = 0; variant < 4; variant++) begin
      run_directed($sformatf("two_steps_packed_%0d", variant), DIR_TWO_STEPS, 1'b0, PACE_PACKED,
                   variant);
      run_directed($sformatf("two_steps_paced_%0d", variant), DIR_TWO_STEPS, 1'b0, PACE_LINE,
                   variant);
    end

    run_directed("bind_stale_packed", DIR_BIND_STALE, 1'b1, PACE_PACKED);

    // Two-step frames at every rate in both code slots, and the capacity limit
    for (int variant = 0; variant < 4; variant++) begin
      run_directed($sformatf("two_step_slots_packed_%0d", variant), DIR_BOTH_SLOTS, 1'b0,
                   PACE_PACKED, variant);
      run_directed($sformatf("two_step_slots_paced_%0d", variant), DIR_BOTH_SLOTS, 1'b0, PACE_LINE,
                   variant);
    end
    run_directed("capacity_limit", DIR_BUFFER_LIMIT, 1'b1, PACE_LINE);
    run_directed("pinned_push", DIR_PINNED_PUSH, 1'b1, PACE_LINE);
    run_directed("count_lag", DIR_COUNT_LAG, 1'b1, PACE_PACKED);

    // Two halves skipped ahead of a frame start that acts in the same cycle
    run_directed("nodesc_pair_packed", DIR_NODESC_PAIR, 1'b1, PACE_PACKED);
    run_directed("nodesc_pair_jitter", DIR_NODESC_PAIR, 1'b0, PACE_JITTER);

    // A new head first shown in the cycle after a take, then bound
    run_directed("ready_at_take", DIR_READY_AT_TAKE, 1'b0, PACE_PACKED);
    run_directed("ready_at_take_jitter", DIR_READY_AT_TAKE, 1'b1, PACE_JITTER);

    if (errors != 0) begin
      $fatal(1, "tb_pfc_rmrx: seed %0d, %0d errors", seed, errors);
    end
    $display("PASS tb_pfc_rmrx");
    $finish;
  end

  // Watchdog
  initial begin
    #2000000;
    $fatal(1, "tb_pfc_rmrx: watchdog, seed %0d", seed);
  end

endmodule
