// Unit test of pfc_dout with a parity-check model, an output FIFO model and a throttling sink.
module tb_pfc_dout;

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
      llr_buf_depth: 16,
      out_fifo_depth: 16
  };
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned DEPTH = CFG.out_fifo_depth;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned HISTORY = 4096;
  localparam int STALLS[3] = '{1, 10, 100};
  localparam int WAIT_CLOSE = (1 << WAIT_W) - 1;  // a closing beat's wait
  localparam int WAIT_DATA_MAX = WAIT_CLOSE - 1;

  typedef pfc_types#(CFG)::ctx_t ctx_t;
  typedef pfc_types#(CFG)::lane_bits_t lane_bits_t;
  typedef pfc_types#(CFG)::tbl_row_t tbl_row_t;
  typedef pfc_types#(CFG)::tbl_code_t tbl_code_t;
  localparam int unsigned PHASE_W = pfc_types#(CFG)::PHASE_W;
  localparam int unsigned RECORD_W = pfc_types#(CFG)::RECORD_W;
  localparam int unsigned M_W = pfc_types#(CFG)::M_W;

  typedef struct {
    int         cycle;
    bit         close;
    ctx_t       ctx;
    bit         marker;
    int         wait_cycles;
    lane_bits_t hard_u;
    lane_bits_t hard_v;
    lane_bits_t chan_u;
    lane_bits_t chan_v;
    bit         short_frame;
    bit         long_frame;
    bit         overrun;
    bit         underrun;
    bit         bank_conflict;
    int         frame;
    bit         carried;        // the step also closes the frame before it
    bit         close_overrun;
    bit         carry_end;      // model: the step ends its frame through a carried close
    bit         carry_overrun;
  } item_t;

  typedef struct {
    int          tag;
    int          record;
    bit          term;
    pfc_status_t status;
    int          steps;
    int          corrected;
    int          unsat;
    bit          beats_open;
    bit          dropping;
  } frame_t;

  typedef struct {
    bit         close;
    lane_bits_t data;
    bit         marker;
    bit         sof;
    bit         err;
    bit         last;
    int         wait_cycles;
    int         tag;
    int         nominal;
  } beat_t;

  // CODE
  int        m_code;
  int        t_code;
  int        delay     [CFG.t_max][4];  // a, b1, b2, b3 of a check phase
  int        fwd       [CFG.t_max][4];  // fa, fb1, fb2, fb3 of a bit phase
  tbl_code_t code      [2];
  tbl_code_t [1:0] code_packed;

  // SCENARIO
  item_t     items     [$];  // as driven
  item_t     model_items[$];  // with carried closes placed where the output takes them
  frame_t    frames    [$];
  beat_t     beats_exp [$];
  int        done_exp  [$];  // frame indices in completion order

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst = 1'b0;
  logic in_valid;
  lane_bits_t in_hard_u;
  lane_bits_t in_hard_v;
  logic in_bank_conflict;
  logic side_valid;
  ctx_t side_ctx;
  logic side_marker;
  logic [WAIT_W-1:0] side_wait;
  lane_bits_t side_chan_u;
  lane_bits_t side_chan_v;
  logic side_close;
  logic side_close_overrun;
  logic side_short;
  logic side_long;
  logic side_overrun;
  logic side_underrun;
  logic rd_slot;
  logic [PHASE_W-1:0] rd_phase;
  tbl_row_t rd_row;
  lane_bits_t m_dec_tdata;
  logic [DEC_USER_W-1:0] m_dec_tuser;
  logic m_dec_tlast;
  logic m_dec_tvalid;
  logic m_dec_tready;
  logic dec_frame_done;
  logic [RECORD_W-1:0] dec_frame_record;
  pfc_status_t dec_frame_status;
  logic [31:0] dec_frame_steps;
  logic [31:0] dec_frame_corrected;
  logic [31:0] dec_frame_unsat;
  pfc_events_t events;

  always #5 clk = ~clk;

  pfc_dout #(
      .CFG(CFG)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .srst               (srst),
      .in_valid           (in_valid),
      .in_hard_u          (in_hard_u),
      .in_hard_v          (in_hard_v),
      .in_bank_conflict   (in_bank_conflict),
      .side_valid         (side_valid),
      .side_ctx           (side_ctx),
      .side_marker        (side_marker),
      .side_wait          (side_wait),
      .side_chan_u        (side_chan_u),
      .side_chan_v        (side_chan_v),
      .side_close         (side_close),
      .side_close_overrun (side_close_overrun),
      .side_short         (side_short),
      .side_long          (side_long),
      .side_overrun       (side_overrun),
      .side_underrun      (side_underrun),
      .rd_slot            (rd_slot),
      .rd_phase           (rd_phase),
      .rd_row             (rd_row),
      .code               (code_packed),
      .m_dec_tdata        (m_dec_tdata),
      .m_dec_tuser        (m_dec_tuser),
      .m_dec_tlast        (m_dec_tlast),
      .m_dec_tvalid       (m_dec_tvalid),
      .m_dec_tready       (m_dec_tready),
      .dec_frame_done     (dec_frame_done),
      .dec_frame_record   (dec_frame_record),
      .dec_frame_status   (dec_frame_status),
      .dec_frame_steps    (dec_frame_steps),
      .dec_frame_corrected(dec_frame_corrected),
      .dec_frame_unsat    (dec_frame_unsat),
      .events             (events)
  );

  assign code_packed[0] = code[0];
  assign code_packed[1] = code[1];

  always_ff @(posedge clk) begin
    rd_row <= '0;
    for (int k = 0; k < 4; k++) begin
      rd_row.fwd[k] <= $clog2(CFG.m_max)'(fwd[rd_phase][k]);
      rd_row.delay[k] <= $clog2(CFG.m_max)'(delay[rd_phase][k]);
    end
  end

  // CODE SETUP
  // Each delay term is (phi - pi(phi)) mod T plus whole periods, with pi a
  // derangement, so the term permutes the phases and no forward offset is a
  // multiple of T.
  task automatic make_code();
    int perm[CFG.t_max];
    t_code = 2 + $urandom_range(CFG.t_max - 2);
    m_code = t_code + 1 + $urandom_range(CFG.m_max - t_code - 1);
    if (m_code < 4) m_code = 4;  // smallest code memory of the specification
    for (int term = 0; term < 4; term++) begin
      bit ok;
      ok = 1'b0;
      while (!ok) begin
        for (int p = 0; p < t_code; p++) perm[p] = p;
        for (int p = t_code - 1; p > 0; p--) begin
          int j;
          int x;
          j = $urandom_range(p);
          x = perm[p];
          perm[p] = perm[j];
          perm[j] = x;
        end
        ok = 1'b1;
        for (int p = 0; p < t_code; p++) if (perm[p] == p) ok = 1'b0;
        if (ok) begin
          for (int p = 0; p < t_code; p++) begin
            int d;
            int whole;
            d = (p - perm[p] + t_code) % t_code;
            whole = (m_code - 1 - d) / t_code;
            d += t_code * $urandom_range(whole);
            delay[p][term] = d;
            fwd[perm[p]][term] = d;
          end
        end
      end
    end
    code[0] = '0;
    code[0].m = M_W'(m_code);
    code[0].t = $clog2(CFG.t_max + 1)'(t_code);
    for (int rate = 0; rate < 4; rate++) code[0].punct[rate] = 4'($urandom);
    code[0].punct[0][0] = 1'b1;
    code[1] = code[0];
  endtask

  // STIMULUS
  // Bits of the current run of steps, zero before the run start.
  lane_bits_t hist_u[HISTORY];
  lane_bits_t hist_v[HISTORY];
  lane_bits_t dec_u[HISTORY];
  lane_bits_t dec_v[HISTORY];

  function automatic lane_bits_t bit_at(int t, bit decided, bit is_v);
    if (t < 0) return '0;
    if (decided) return is_v ? dec_v[t] : dec_u[t];
    return is_v ? hist_v[t] : hist_u[t];
  endfunction

  task automatic push_close(int f, int cycle, bit overrun);
    item_t it;
    it = '{default: 0};
    it.close = 1'b1;
    it.cycle = cycle;
    it.ctx = '0;
    it.ctx.tag = TAG_W'(frames[f].tag);
    it.ctx.record = RECORD_W'(frames[f].record);
    it.ctx.term = frames[f].term;
    it.short_frame = 1'b1;
    it.overrun = overrun;
    it.frame = f;
    items.push_back(it);
  endtask

  // A carried close ends the previous step's frame on that step when it is
  // in the cycle before, else with a closing beat in that cycle.
  task automatic make_model_items();
    int last_step;
    model_items.delete();
    last_step = -1;
    foreach (items[i]) begin
      item_t it;
      it = items[i];
      if (it.carried) begin
        if (last_step >= 0 && model_items[last_step].cycle == it.cycle - 1) begin
          model_items[last_step].carry_end = 1'b1;
          model_items[last_step].carry_overrun = it.close_overrun;
        end else begin
          item_t c;
          c = '{default: 0};
          c.close = 1'b1;
          c.cycle = it.cycle - 1;
          c.ctx = '0;
          c.ctx.tag = TAG_W'(frames[model_items[last_step].frame].tag);
          c.ctx.record = RECORD_W'(frames[model_items[last_step].frame].record);
          c.ctx.term = frames[model_items[last_step].frame].term;
          c.short_frame = 1'b1;
          c.overrun = it.close_overrun;
          c.frame = model_items[last_step].frame;
          model_items.push_back(c);
        end
        it.carried = 1'b0;
      end
      model_items.push_back(it);
      if (!it.close) last_step = model_items.size() - 1;
    end
  endtask

  task automatic make_items(int frame_count, int error_pct, int start_cycle);
    int cycle;
    int run_t;
    int chain_t;
    bit prev_term;
    bit restart;
    int carry_frame;
    bit carry_overrun;
    items.delete();
    carry_frame = -1;
    carry_overrun = 1'b0;
    frames.delete();
    cycle = start_cycle;
    run_t = 0;
    chain_t = 0;
    prev_term = 1'b1;
    restart = 1'b0;
    for (int f = 0; f < frame_count; f++) begin
      frame_t fr;
      int length;
      int tail;
      int steps;
      int rate;
      bit term;
      bit fresh;
      bit short_end;
      bit use_close;
      bit flip;
      int flip_step;
      int since;
      length = 1 + $urandom_range(11);
      term = dr8_mode || ($urandom_range(1) == 0);
      tail = term ? $urandom_range(3) : 0;
      rate = $urandom_range(3);
      fresh = prev_term;
      short_end = !dr8_mode && ($urandom_range(99) < error_pct);
      use_close = short_end && ($urandom_range(1) == 0);
      flip = dr8_mode ? (f == 0) : ($urandom_range(99) < 40);
      steps = length + tail;
      if (short_end) steps = use_close ? $urandom_range(steps - 1) : 1 + $urandom_range(steps - 1);
      flip_step = $urandom_range(steps > 0 ? steps - 1 : 0);
      if (fresh) chain_t = 0;
      if (fresh || restart) run_t = 0;
      fr = '{tag: f * 7 + 3, record: f % CFG.cmpl_depth, term: term, status: '0, steps: 0,
             corrected: 0, unsat: 0, beats_open: 0, dropping: 0};
      frames.push_back(fr);
      if (fresh && $urandom_range(3) == 0) cycle += $urandom_range(6);
      if (carry_frame >= 0 && steps == 0) begin
        push_close(carry_frame, cycle, carry_overrun);
        carry_frame = -1;
        cycle++;
      end
      for (int j = 0; j < steps; j++) begin
        item_t it;
        int phase;
        lane_bits_t u;
        lane_bits_t v;
        phase = chain_t % t_code;
        u = LANES'($urandom);
        v = bit_at(run_t - m_code, 0, 1) ^ bit_at(run_t - delay[phase][0], 0, 1) ^
            bit_at(run_t - delay[phase][1], 0, 0) ^ bit_at(run_t - delay[phase][2], 0, 0) ^
            bit_at(run_t - delay[phase][3], 0, 0);
        hist_u[run_t] = u;
        hist_v[run_t] = v;
        dec_u[run_t] = u;
        dec_v[run_t] = v;
        if (flip && j == flip_step) begin
          int lane;
          lane = $urandom_range(LANES - 1);
          // A flipped v always breaks its own check, which is the frame's.
          if (!dr8_mode && $urandom_range(1) == 0) dec_u[run_t][lane] = !dec_u[run_t][lane];
          else dec_v[run_t][lane] = !dec_v[run_t][lane];
        end
        since = run_t < int'(CFG.m_max) ? run_t : int'(CFG.m_max);
        it = '{default: 0};
        it.cycle = cycle;
        if (j == 0 && carry_frame >= 0) begin
          it.carried = 1'b1;
          it.close_overrun = carry_overrun;
          carry_frame = -1;
        end
        it.ctx = '0;
        it.ctx.tag = TAG_W'(fr.tag);
        it.ctx.record = RECORD_W'(fr.record);
        it.ctx.rate = pfc_rate_e'(rate);
        it.ctx.punct_index = 2'(j % (rate + 1));
        it.ctx.phase = PHASE_W'(phase);
        it.ctx.period = PERIOD_W'((chain_t / t_code) % 128);
        it.ctx.since = M_W'(since);
        it.ctx.erase = restart && (since < int'(CFG.m_max));
        it.ctx.fresh = fresh && (j == 0);
        it.ctx.first = (j == 0);
        it.ctx.last_data = (j == length - 1);
        it.ctx.last = (j == steps - 1) && !use_close;
        it.ctx.tail = (j >= length);
        it.ctx.term = term;
        it.marker = ($urandom_range(4) == 0);
        // A few waits near the top of the field reach the data saturation
        if ($urandom_range(3) != 0) it.wait_cycles = 0;
        else if ($urandom_range(15) == 0) it.wait_cycles = 4080 + $urandom_range(15);
        else it.wait_cycles = $urandom_range(20);
        it.hard_u = dec_u[run_t];
        it.hard_v = dec_v[run_t];
        it.chan_u = u ^ LANES'($urandom_range(3) == 0 ? $urandom : 0);
        it.chan_v = code[0].punct[rate][j%(rate+1)] ? v ^ LANES'($urandom_range(3) == 0 ? $urandom : 0)
                                                   : '0;
        it.short_frame = short_end && !use_close && (j == steps - 1);
        it.long_frame = !short_end && (j == steps - 1) && ($urandom_range(9) == 0);
        it.overrun = it.short_frame && ($urandom_range(1) == 0);
        it.underrun = ($urandom_range(30) == 0);
        it.bank_conflict = ($urandom_range(40) == 0);
        it.frame = f;
        items.push_back(it);
        cycle++;
        run_t++;
        chain_t++;
      end
      if (use_close && steps > 0 && f + 1 < frame_count && $urandom_range(1) == 0) begin
        carry_frame = f;
        carry_overrun = ($urandom_range(1) == 0);
      end else if (use_close) begin
        push_close(f, cycle, $urandom_range(1) == 0);
        cycle++;
      end
      prev_term = term;
      restart = short_end && !term;
      if (f + 1 == frame_count && carry_frame >= 0) begin
        push_close(carry_frame, cycle, carry_overrun);
        cycle++;
      end
      if ($urandom_range(4) == 0) cycle += 1 + $urandom_range(3);
    end
  endtask

  // ONLINE MODEL
  int cycle = -1;
  int errors;
  int item_ptr;
  int write_ptr;
  int written;
  int taken;
  int close_pending;
  int done_ptr;
  int sink_pct;
  int stall_len;  // nonzero: the sink stalls for exactly this many cycles at a time
  int stall_left;
  int gap_left;
  int last_take;
  int stalls_seen;
  int offered_since;
  int got_beats;
  int got_overflow;
  int saturated;  // data beats offered with the wait field saturated
  int overflow_now;  // first dropped steps the model writes in this cycle
  int overflow_last;  // the same, one cycle earlier
  longint exp_corrected_total;
  longint got_corrected_total;
  longint exp_unsat_total;
  longint got_unsat_total;
  int seed;
  string scenario;
  bit checking = 1'b1;
  bit quiet = 1'b0;
  bit driving = 1'b1;
  bit dr8_mode = 1'b0;

  task automatic error(string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %s cycle %0d: %s", scenario, cycle, message);
  endtask

  function automatic int popcount(lane_bits_t value);
    return $countones(value);
  endfunction

  // Syndrome of every step, from the parity-check equation on the decided
  // bits of its run (zero before the run start)
  int unsat_of[$];
  task automatic compute_unsat();
    int run_t;
    unsat_of.delete();
    run_t = 0;
    foreach (model_items[i]) begin
      item_t it;
      lane_bits_t s;
      int phase;
      it = model_items[i];
      if (it.close) begin
        unsat_of.push_back(0);
        continue;
      end
      if (it.ctx.since == '0) run_t = 0;
      dec_u[run_t] = it.hard_u;
      dec_v[run_t] = it.hard_v;
      phase = int'(it.ctx.phase);
      s = bit_at(run_t, 1, 1) ^ bit_at(run_t - m_code, 1, 1) ^ bit_at(run_t - delay[phase][0], 1, 1) ^
          bit_at(run_t - delay[phase][1], 1, 0) ^ bit_at(run_t - delay[phase][2], 1, 0) ^
          bit_at(run_t - delay[phase][3], 1, 0);
      unsat_of.push_back(popcount(s));
      run_t++;
    end
  endtask

  task automatic model_write(int w);
    int held;
    held = written - taken;
    overflow_now = 0;
    if (close_pending >= 0 && held < int'(DEPTH)) begin
      beat_t b;
      b = '{close: 1, data: '0, marker: 0, sof: 0, err: 1, last: 1, wait_cycles: 0,
            tag: frames[close_pending].tag, nominal: w + int'(D_OUT)};
      beats_exp.push_back(b);
      written++;
      held++;
      close_pending = -1;
    end
    while (write_ptr < model_items.size() && model_items[write_ptr].cycle + int'(L_TAIL) == w) begin
      item_t it;
      frame_t fr;
      it = model_items[write_ptr];
      fr = frames[it.frame];
      write_ptr++;
      if (it.close) begin
        fr.status.short_frame = 1'b1;
        fr.status.overrun |= it.overrun;
        if (fr.beats_open && !fr.dropping) begin
          if (held < int'(DEPTH)) begin
            beats_exp.push_back('{close: 1, data: '0, marker: 0, sof: 0, err: 1, last: 1,
                                  wait_cycles: 0, tag: fr.tag, nominal: w + int'(D_OUT)});
            written++;
            held++;
          end else begin
            close_pending = it.frame;
          end
        end
        fr.beats_open = 1'b0;
        done_exp.push_back(it.frame);
        frames[it.frame] = fr;
        continue;
      end
      fr.steps++;
      fr.corrected += popcount(it.hard_u ^ it.chan_u);
      if (code[0].punct[it.ctx.rate][it.ctx.punct_index]) begin
        fr.corrected += popcount(it.hard_v ^ it.chan_v);
      end
      fr.unsat += unsat_of[write_ptr-1];
      fr.status.short_frame |= it.short_frame || it.carry_end;
      fr.status.long_frame |= it.long_frame;
      fr.status.overrun |= it.overrun || (it.carry_end && it.carry_overrun);
      fr.status.underrun |= it.underrun;
      fr.status.bank_conflict |= it.bank_conflict;
      if (!it.ctx.tail && !fr.dropping) begin
        if (held < int'(DEPTH) - 1) begin
          bit last;
          last = it.ctx.last_data || it.ctx.last || it.carry_end;
          beats_exp.push_back('{close: 0, data: it.hard_u, marker: it.marker, sof: it.ctx.first,
                                err: last && (it.short_frame || it.carry_end), last: last,
                                wait_cycles: it.wait_cycles, tag: fr.tag,
                                nominal: w + int'(D_OUT)});
          written++;
          held++;
          fr.beats_open = !last;
        end else begin
          fr.dropping = 1'b1;
          fr.status.ofifo_overflow = 1'b1;
          overflow_now++;
          if (!fr.beats_open) begin
            // nothing of the frame left, so no closing beat
          end else if (held < int'(DEPTH)) begin
            beats_exp.push_back('{close: 1, data: '0, marker: 0, sof: 0, err: 1, last: 1,
                                  wait_cycles: 0, tag: fr.tag, nominal: w + int'(D_OUT)});
            written++;
            held++;
          end else begin
            close_pending = it.frame;
          end
          fr.beats_open = 1'b0;
        end
      end
      if (it.ctx.last || it.carry_end) done_exp.push_back(it.frame);
      frames[it.frame] = fr;
    end
  endtask

  // DRIVER AND MONITOR
  always @(posedge clk) begin
    if (quiet && (m_dec_tvalid || dec_frame_done || |events.pulse)) begin
      error("output during reset");
    end

    if (!(rst_n && !srst && checking)) overflow_last = 0;
    if (rst_n && !srst && checking) begin
      model_write(cycle);

      // Decoded beats
      if (m_dec_tvalid && offered_since < 0) offered_since = cycle;
      if (m_dec_tvalid && m_dec_tready) begin
        got_beats++;
        if (beats_exp.size() == 0) begin
          error("unexpected decoded beat");
        end else begin
          beat_t b;
          int wait_exp;
          b = beats_exp.pop_front();
          wait_exp = b.wait_cycles + offered_since - b.nominal;
          if (wait_exp > WAIT_DATA_MAX) wait_exp = WAIT_DATA_MAX;
          if (b.close) wait_exp = WAIT_CLOSE;
          else if (wait_exp == WAIT_DATA_MAX) saturated++;
          if (m_dec_tdata != b.data || m_dec_tlast != b.last || m_dec_tuser[2:0] != {b.err, b.sof, b.marker} ||
              m_dec_tuser[30:15] != TAG_W'(b.tag) || m_dec_tuser[14:3] != WAIT_W'(wait_exp)) begin
            error($sformatf("beat %0d: expected %s data %h last %0d err/sof/mrk %b%b%b wait %0d tag %h, got data %h last %0d user %b/%0d/%h",
                            got_beats, b.close ? "close" : "data", b.data, b.last, b.err, b.sof,
                            b.marker, wait_exp, b.tag, m_dec_tdata, m_dec_tlast, m_dec_tuser[2:0],
                            m_dec_tuser[14:3], m_dec_tuser[30:15]));
          end
          // A beat is first offered at its fall-through cycle or right after the beat ahead of it.
          if (offered_since != (b.nominal > last_take + 1 ? b.nominal : last_take + 1)) begin
            error($sformatf("beat %0d first offered in cycle %0d, nominal %0d, previous take %0d",
                            got_beats, offered_since, b.nominal, last_take));
          end
        end
        taken++;
        last_take = cycle;
        offered_since = -1;
      end

      // Completion records
      if (dec_frame_done) begin
        if (done_ptr >= done_exp.size()) begin
          error("unexpected completion");
        end else begin
          frame_t fr;
          pfc_status_t st;
          fr = frames[done_exp[done_ptr]];
          st = fr.status;
          st.valid = 1'b1;
          st.terminated = fr.term;
          st.frame_err = st.short_frame | st.long_frame | st.overrun | st.underrun |
              st.bank_conflict | st.ofifo_overflow;
          if (int'(dec_frame_record) != fr.record || dec_frame_status != st ||
              dec_frame_steps != 32'(fr.steps) || dec_frame_corrected != 32'(fr.corrected) ||
              dec_frame_unsat != 32'(fr.unsat)) begin
            error($sformatf("record of tag %h: expected rec %0d status %b steps %0d corr %0d unsat %0d, got %0d %b %0d %0d %0d",
                            fr.tag, fr.record, st, fr.steps, fr.corrected, fr.unsat,
                            dec_frame_record, dec_frame_status, dec_frame_steps,
                            dec_frame_corrected, dec_frame_unsat));
          end
        end
        done_ptr++;
      end
      if (events.pulse[CNT_CORRECTED]) got_corrected_total += events.corrected_amount;
      if (events.pulse[CNT_UNSAT]) got_unsat_total += events.unsat_amount;
      if (events.pulse[CNT_BANK_CONFLICT]) error("BANK_CONFLICT pulsed by pfc_dout");
      got_overflow += int'(events.pulse[CNT_OFIFO_OVF]);
      // OFIFO_OVF pulses in the cycle after the first dropped step reaches the FIFO write.
      if (int'(events.pulse[CNT_OFIFO_OVF]) != overflow_last) begin
        error($sformatf("OFIFO_OVF pulse %0d in cycle %0d, expected %0d", events.pulse[CNT_OFIFO_OVF],
                        cycle, overflow_last));
      end
      overflow_last = overflow_now;
    end

    // Inputs for the next cycle
    cycle <= cycle + 1;
    if (stall_len == 0) begin
      m_dec_tready <= ($urandom_range(99) < sink_pct);
    end else if (stall_left > 0) begin
      m_dec_tready <= 1'b0;
      stall_left = stall_left - 1;
    end else if (gap_left > 0) begin
      m_dec_tready <= 1'b1;
      gap_left = gap_left - 1;
    end else begin
      m_dec_tready <= 1'b0;
      stall_left = stall_len - 1;
      gap_left = $urandom_range(2 * stall_len + 20);
      stalls_seen++;
    end
    in_valid <= 1'b0;
    side_valid <= 1'b0;
    side_close <= 1'b0;
    in_hard_u <= 'x;
    in_hard_v <= 'x;
    side_ctx <= 'x;
    if (driving && item_ptr < items.size() && items[item_ptr].cycle == cycle + 1) begin
      item_t it;
      it = items[item_ptr];
      item_ptr <= item_ptr + 1;
      in_valid <= !it.close;
      side_valid <= !it.close;
      side_close <= it.close || it.carried;
      side_close_overrun <= it.close ? it.overrun : it.close_overrun;
      in_hard_u <= it.hard_u;
      in_hard_v <= it.hard_v;
      in_bank_conflict <= it.bank_conflict;
      side_ctx <= it.ctx;
      side_marker <= it.marker;
      side_wait <= WAIT_W'(it.wait_cycles);
      side_chan_u <= it.chan_u;
      side_chan_v <= it.chan_v;
      side_short <= it.short_frame;
      side_long <= it.long_frame;
      side_overrun <= it.overrun;
      side_underrun <= it.underrun;
    end
  end

  task automatic run_scenario(string name, int frame_count, int error_pct, int sink);
    scenario = name;
    prepare(cycle + 5, frame_count, error_pct, sink);
    finish(name);
  endtask

  task automatic prepare(int start, int frame_count, int error_pct, int sink);
    make_code();
    make_items(frame_count, error_pct, start);
    make_model_items();
    compute_unsat();
    beats_exp.delete();
    done_exp.delete();
    item_ptr = 0;
    write_ptr = 0;
    written = 0;
    taken = 0;
    close_pending = -1;
    done_ptr = 0;
    got_beats = 0;
    got_overflow = 0;
    offered_since = -1;
    last_take = -100;
    stall_left = 0;
    gap_left = $urandom_range(20);
    sink_pct = sink;
    exp_corrected_total = 0;
    got_corrected_total = 0;
    exp_unsat_total = 0;
    got_unsat_total = 0;
  endtask

  task automatic finish(string name);
    while (cycle < items[$].cycle + 40) @(posedge clk);
    sink_pct = 100;
    stall_len = 0;
    repeat (int'(DEPTH) * 4 + 40) @(posedge clk);
    if (beats_exp.size() != 0) error($sformatf("%0d decoded beats missing", beats_exp.size()));
    if (done_ptr != done_exp.size()) begin
      error($sformatf("%0d of %0d completions seen", done_ptr, done_exp.size()));
    end
    foreach (frames[f]) begin
      exp_corrected_total += frames[f].corrected;
      exp_unsat_total += frames[f].unsat;
    end
    if (got_corrected_total != exp_corrected_total || got_unsat_total != exp_unsat_total) begin
      error($sformatf("event totals corrected/unsat expected %0d/%0d, got %0d/%0d",
                      exp_corrected_total, exp_unsat_total, got_corrected_total, got_unsat_total));
    end
    begin
      int overflowed;
      overflowed = 0;
      foreach (frames[f]) overflowed += int'(frames[f].status.ofifo_overflow);
      if (overflowed != got_overflow) begin
        error($sformatf("OFIFO_OVF expected %0d, got %0d", overflowed, got_overflow));
      end
      $display("%s: %0d steps, %0d frames, %0d beats, %0d overflowed, unsat %0d, corrected %0d",
               name, items.size(), frames.size(), got_beats, overflowed, exp_unsat_total,
               exp_corrected_total);
    end
  endtask

  // A reset in mid-traffic under a throttling sink, then fresh frames whose
  // first step comes in the first cycle after the reset.
  task automatic run_reset_scenario(string name, bit hard);
    int cut;
    scenario = name;
    checking = 1'b0;
    prepare(cycle + 5, 60, 20, 40);
    cut = cycle + 60 + $urandom_range(200);
    while (cycle < cut) @(posedge clk);
    if (hard) rst_n <= 1'b0;
    else srst <= 1'b1;
    driving = 1'b0;
    repeat (2) @(posedge clk);
    quiet = 1'b1;
    repeat ($urandom_range(4)) @(posedge clk);
    prepare(cycle + 2, 60, 20, 40);
    checking = 1'b1;
    driving = 1'b1;
    @(posedge clk);
    if (hard) rst_n <= 1'b1;
    else srst <= 1'b0;
    quiet = 1'b0;
    finish(name);
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    saturated = 0;
    sink_pct = 100;
    stall_len = 0;
    item_ptr = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    run_scenario("clean_sink", 60, 0, 100);
    run_scenario("errors", 80, 30, 100);
    run_scenario("throttled", 120, 20, 45);
    run_scenario("stalled", 80, 20, 10);

    // Sink stalls of fixed length at many phases against the frames
    foreach (STALLS[i]) begin
      stall_len = STALLS[i];
      stalls_seen = 0;
      run_scenario($sformatf("stall_%0d", STALLS[i]), STALLS[i] >= 100 ? 400 : 150, 10, 100);
      if (stalls_seen < 5) error($sformatf("only %0d stalls of %0d cycles", stalls_seen, STALLS[i]));
      if (STALLS[i] >= int'(DEPTH) && got_overflow == 0) begin
        error($sformatf("no overflow under stalls of %0d cycles", STALLS[i]));
      end
    end
    // A residual error in one frame leaves no unsatisfied check in the next
    dr8_mode = 1'b1;
    run_scenario("residual_then_clean", 2, 0, 100);
    dr8_mode = 1'b0;
    if (frames[0].unsat == 0 || frames[1].unsat != 0) begin
      error($sformatf("residual_then_clean: model unsat %0d then %0d", frames[0].unsat,
                      frames[1].unsat));
    end

    run_reset_scenario("soft_reset", 1'b0);
    run_reset_scenario("hard_reset", 1'b1);

    if (saturated == 0) error("no data beat reached the wait saturation");
    $display("%0d data beats with a saturated wait", saturated);
    if (errors != 0) $fatal(1, "tb_pfc_dout: seed %0d, %0d errors", seed, errors);
    $display("PASS tb_pfc_dout");
    $finish;
  end

  initial begin
    #5000000;
    $fatal(1, "tb_pfc_dout: watchdog, seed %0d", seed);
  end

endmodule
