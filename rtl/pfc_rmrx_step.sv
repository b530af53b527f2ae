// Step decision of pfc_rmrx: frame state, binding, step assembly and drops at the head of the window.
module pfc_rmrx_step #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t,
    parameter type half_t = logic,
    parameter type issue_t = logic,
    parameter int unsigned WINDOW = 16  // halves
) (
    input logic clk,
    input logic rst_n,
    input logic srst,

    // Unpack window, with the comparisons for the present head
    input half_t window[WINDOW],
    input logic [$clog2(WINDOW+1)-1:0] window_count_q,

    // Descriptor head and code parameters
    // verilator lint_off UNUSEDSIGNAL
    input desc_t dec_head,
    input desc_t dec_next,  // slot and rate
    input tbl_code_t [1:0] code,  // T and the puncture patterns
    // verilator lint_on UNUSEDSIGNAL
    input logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] dec_head_record,
    input logic dec_head_fresh,
    input logic dec_next_fresh,
    input logic [pfc_pkg::pfc_types#(CFG)::PROC_W-1:0] dec_head_active,
    input logic [pfc_pkg::OFS_W-1:0] dec_head_offset,

    // Chain position of the head
    input logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] start_phase,
    input logic [pfc_pkg::PERIOD_W-1:0] start_period,
    input logic [pfc_pkg::TAIL_W-1:0] head_tail,
    input logic [pfc_pkg::TAIL_W-1:0] tail_now,

    // Comparisons and drop runs
    input logic compare_ok,
    input logic lost_ahead,
    input logic lost_second,
    input logic [$clog2(WINDOW+1)-1:0] drop_end,  // first half after the drop run
    input logic through,
    input logic through_open,
    input logic nodesc_cut,

    // Decision of the cycle
    output logic bind_now,
    output logic lost,
    output logic lost_any,
    output logic take,  // bound or lost
    output logic [1:0] skip_count,
    output logic nodesc_skip,
    output logic state_nodesc,
    output logic go_nodesc,
    output logic drop_g0,
    output logic drop_take,
    output logic plain_drop,
    output logic step_ends,
    output logic bound_ends,
    output logic [2:0] step_halves,
    output logic [$clog2(WINDOW+1)-1:0] consume,

    // Step toward pfc_rmrx_issue
    output logic make_step,
    output logic step_close,
    output logic run_start,
    input logic step_due,
    output issue_t issue,
    // verilator lint_off UNUSEDSIGNAL
    output half_t g0,  // first half after a skipped one
    output half_t g1,
    // verilator lint_on UNUSEDSIGNAL
    output logic need_v
);

  localparam int unsigned WIN_W = $clog2(WINDOW + 1);
  localparam int unsigned TAG_W = pfc_pkg::TAG_W;
  localparam int unsigned LEN_W = pfc_pkg::LEN_W;
  localparam int unsigned TAIL_W = pfc_pkg::TAIL_W;
  localparam int unsigned PERIOD_W = pfc_pkg::PERIOD_W;
  localparam int unsigned PHASE_W = pfc_pkg::clog2_min1(CFG.t_max);
  localparam int unsigned T_W = $clog2(CFG.t_max + 1);
  localparam int unsigned M_W = $clog2(CFG.m_max + 1);
  localparam int unsigned PROC_W = $clog2(CFG.num_proc + 1);
  localparam int unsigned RECORD_W = pfc_pkg::clog2_min1(CFG.cmpl_depth);
  localparam logic [M_W-1:0] SINCE_MAX = M_W'(CFG.m_max);

  typedef enum logic [1:0] {
    ST_IDLE,    // dropping up to the next frame start
    ST_NODESC,  // dropping a frame that found no descriptor
    ST_BOUND    // steps of a bound frame
  } state_e;

  // WINDOW HEAD
  half_t h0;
  // verilator lint_off UNUSEDSIGNAL
  half_t h1;  // a v half, its marker and tag are not read
  half_t h2;
  half_t h3;
  half_t h4;
  // verilator lint_on UNUSEDSIGNAL
  logic  h0_valid;
  logic  h1_valid;
  logic  h2_valid;
  logic  h3_valid;
  logic  h4_valid;

  assign h0 = window[0];
  assign h1 = window[1];
  assign h2 = window[2];
  assign h3 = window[3];
  assign h0_valid = (window_count_q != '0);
  assign h1_valid = (window_count_q > WIN_W'(1));
  assign h2_valid = (window_count_q > WIN_W'(2));
  assign h3_valid = (window_count_q > WIN_W'(3));
  assign h4 = window[4];
  assign h4_valid = (window_count_q > WIN_W'(4));

  // FRAME AND CHAIN STATE
  state_e state_q;
  state_e state_next;
  logic [TAG_W-1:0] frame_tag_q;
  logic [RECORD_W-1:0] frame_record_q;
  logic frame_slot_q;
  pfc_pkg::pfc_rate_e frame_rate_q;
  logic frame_term_q;
  logic frame_first_q;
  logic frame_fresh_q;
  logic [LEN_W-1:0] data_left_q;
  logic [TAIL_W-1:0] tail_count_q;
  logic [1:0] punct_q;
  logic [PHASE_W-1:0] phase_q;
  logic [PERIOD_W-1:0] period_q;
  logic [M_W-1:0] since_q;
  logic erase_q;
  logic broken_q;  // steps went missing since the last issued one
  logic lost_break_q;  // a descriptor was skipped since the last bind
  logic [PROC_W-1:0] frame_active_q;
  logic [pfc_pkg::OFS_W-1:0] frame_offset_q;

  // STEP DECISION
  logic tag_equal;
  logic tag_behind;

  logic f_slot;
  pfc_pkg::pfc_rate_e f_rate;
  logic f_term;
  logic [LEN_W-1:0] f_data_left;
  logic [TAIL_W-1:0] f_tail_count;
  logic [1:0] f_punct;
  logic [PHASE_W-1:0] f_phase;
  logic [PERIOD_W-1:0] f_period;
  logic f_first;
  logic f_fresh;
  logic [T_W-1:0] f_period_len;

  logic try_step;
  logic make_close;
  logic step_end_half;
  logic step_reveal;
  logic next_need_v;
  logic next_sof;
  logic next_eof;
  logic next_cut;
  logic after_sof;  // a frame start follows the next half
  logic reveal_cut;
  logic next_valid;
  logic step_cut;
  logic step_exp_last;
  logic record_is_data;
  logic record_exp_last;
  logic step_last;
  logic step_short;
  logic step_long;
  logic step_is_data;
  logic frame_full;
  logic running;  // a bound frame still expects steps
  logic run_need_v;
  logic end_at_sof;
  logic end_at_u;
  logic end_at_u2;
  logic h0_nodesc;
  logic nodesc_skip1;
  logic nodesc_skip2;
  logic skip2;
  logic bound_exp_last;
  logic close_prev;  // the running frame ends before this cycle's frame start
  logic bound;
  logic skip;
  // verilator lint_off UNUSEDSIGNAL
  half_t g2;
  half_t g3;
  // verilator lint_on UNUSEDSIGNAL
  logic g0_valid;
  logic g1_valid;
  logic g2_valid;
  logic g3_valid;
  logic go_idle;
  logic go_nodesc_take;  // the same on the registered comparison alone
  logic stale_nodesc;
  logic step_broken;
  logic [M_W-1:0] step_since;
  logic step_erase;

  // NEED-V AHEAD
  // The puncture bits of the bound frame's present and next step, and of
  // the first three steps of the head and of the entry behind it, are
  // registered, so that no table read lies on the consume path. A take
  // makes the entry behind the head the new head, whose bits then come from
  // the entry's register.
  function automatic logic [1:0] punct_after(input logic [1:0] punct,
                                             input pfc_pkg::pfc_rate_e rate);
    return (punct == 2'(rate)) ? 2'd0 : punct + 2'd1;
  endfunction

  function automatic logic [2:0] first_need_v(input logic slot, input pfc_pkg::pfc_rate_e rate,
                                              input tbl_code_t [1:0] codes);
    logic [2:0] result;
    logic [1:0] punct;
    punct = '0;
    for (int k = 0; k < 3; k++) begin
      result[k] = codes[slot].punct[rate][punct];
      punct = punct_after(punct, rate);
    end
    return result;
  endfunction

  logic [1:0] bound_need_v_q;  // present and next step of the bound frame
  logic [2:0] head_need_v_q;
  logic [2:0] next_need_v_q;
  logic took_q;
  logic [2:0] head_need_v;
  logic [1:0] punct_later;  // the step after the next one
  logic bound_later_need_v;
  logic [T_W-1:0] bound_period_len_q;
  logic [T_W-1:0] head_period_len_q;
  logic [T_W-1:0] next_period_len_q;
  logic [T_W-1:0] head_period_len;
  logic head_fresh_q;
  logic next_fresh_q;
  logic head_fresh;  // decides the run start, which the slot check reads

  assign head_need_v = took_q ? next_need_v_q : head_need_v_q;
  assign head_fresh = took_q ? next_fresh_q : head_fresh_q;
  assign head_period_len = took_q ? next_period_len_q : head_period_len_q;
  assign punct_later = punct_after(punct_after(punct_q, frame_rate_q), frame_rate_q);
  assign bound_later_need_v = code[frame_slot_q].punct[frame_rate_q][punct_later];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_need_v_q <= '0;
      next_need_v_q <= '0;
      took_q <= 1'b1;
      bound_need_v_q <= '0;
      bound_period_len_q <= '0;
      head_period_len_q <= '0;
      next_period_len_q <= '0;
      head_fresh_q <= 1'b0;
      next_fresh_q <= 1'b0;
    end else begin
      head_fresh_q <= dec_head_fresh;
      next_fresh_q <= dec_next_fresh;
      head_need_v_q <= first_need_v(dec_head.slot, dec_head.rate, code);
      next_need_v_q <= first_need_v(dec_next.slot, dec_next.rate, code);
      head_period_len_q <= code[dec_head.slot].t;
      next_period_len_q <= code[dec_next.slot].t;
      took_q <= take || srst;
      if (bind_now) begin
        bound_period_len_q <= head_period_len;
      end
      if (make_step && !bound) begin
        bound_need_v_q <= head_need_v[2:1];
      end else if (make_step) begin
        bound_need_v_q <= {bound_later_need_v, bound_need_v_q[1]};
      end else if (bind_now) begin
        bound_need_v_q <= head_need_v[1:0];
      end
    end
  end

  // FRAME END AHEAD
  // The counter comparisons that the decision reads are kept as flags beside
  // the counters and updated from candidates worked out on the registers.
  // The head's length flags follow a take like the need-v bits.
  function automatic logic [1:0] tail_flags(input logic [TAIL_W-1:0] count,
                                            input logic [TAIL_W-1:0] length);
    return {(count + 1'b1) == length, count == length};
  endfunction

  logic left_zero_q;  // data_left_q == 0
  logic left_one_q;  // data_left_q == 1
  logic tail_zero_q;  // tail_now == 0
  logic tail_one_q;  // tail_now == 1
  logic tail_next_q;  // tail_count_q + 1 == tail_now
  logic tail_full_q;  // tail_count_q == tail_now
  logic head_len_one_q;
  logic next_len_one_q;
  logic head_has_data_q;
  logic next_has_data_q;
  logic head_len_one;
  logic head_has_data;
  logic [TAIL_W-1:0] tail_len_next;
  logic [1:0] flags_data_step;  // {next, full} after a data step
  logic [1:0] flags_head_tail;  // after a tail step that binds the head
  logic [1:0] flags_bound_tail;  // after a tail step of the bound frame
  logic [1:0] flags_hold;  // with no step

  assign head_len_one = took_q ? next_len_one_q : head_len_one_q;
  assign head_has_data = took_q ? next_has_data_q : head_has_data_q;
  assign tail_len_next = bind_now ? head_tail : tail_now;
  assign flags_data_step = tail_flags('0, tail_len_next);
  assign flags_head_tail = tail_flags(TAIL_W'(1), tail_len_next);
  assign flags_bound_tail = tail_flags(tail_count_q + 1'b1, tail_len_next);
  assign flags_hold = tail_flags(tail_count_q, tail_len_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_zero_q <= 1'b1;
      left_one_q <= 1'b0;
      tail_zero_q <= 1'b1;
      tail_one_q <= 1'b0;
      tail_next_q <= 1'b0;
      tail_full_q <= 1'b1;
      head_len_one_q <= 1'b0;
      next_len_one_q <= 1'b0;
      head_has_data_q <= 1'b0;
      next_has_data_q <= 1'b0;
    end else begin
      head_len_one_q  <= (dec_head.length == LEN_W'(1));
      next_len_one_q  <= (dec_next.length == LEN_W'(1));
      head_has_data_q <= (dec_head.length != '0);
      next_has_data_q <= (dec_next.length != '0);
      if (!srst) begin
        tail_zero_q <= (tail_len_next == '0);
        tail_one_q  <= (tail_len_next == TAIL_W'(1));
        if (make_step && step_is_data) begin
          left_zero_q <= bound ? left_one_q : head_len_one;
          left_one_q <= bound ? (data_left_q == LEN_W'(2)) : (dec_head.length == LEN_W'(2));
          {tail_next_q, tail_full_q} <= flags_data_step;
        end else if (make_step) begin
          left_zero_q <= 1'b1;
          left_one_q <= 1'b0;
          {tail_next_q, tail_full_q} <= bound ? flags_bound_tail : flags_head_tail;
        end else begin
          {tail_next_q, tail_full_q} <= flags_hold;
        end
      end
    end
  end

  // Frame state seen by the decision
  // A frame that has all its steps counts as ended, and a lone half that
  // ends a beat before a frame start in the same beat is dropped in the same
  // cycle, so neither costs a step cycle. A running frame cut by a frame
  // start is closed on the new frame's first step.
  assign frame_full = (state_q == ST_BOUND) && left_zero_q && tail_full_q;
  assign running = (state_q == ST_BOUND) && !frame_full;
  assign run_need_v = bound_need_v_q[0];
  assign end_at_sof = running && h0_valid && h0.sof;
  assign end_at_u = running && h0_valid && !h0.sof && run_need_v && h1_valid && h1.sof;
  // The half after an ended u can be the dropped rest of a beat that
  // carries the next frame start.
  assign end_at_u2 = running && h0_valid && !h0.sof && run_need_v && (h0.eof || h0.cut) &&
      h1_valid && !h1.sof && h1.beat_first && h2_valid && h2.sof && !h2.beat_first;
  assign close_prev = end_at_sof || end_at_u || end_at_u2;
  assign bound = running && !close_prev;
  assign skip = (!running && h0_valid && !h0.sof && h1_valid && !h1.beat_first && h1.sof) ||
      end_at_u;
  // A frame of one or two halves with no descriptor before the next frame
  // start is dropped in the same cycle, since its compare takes no
  // descriptor.
  assign h0_nodesc = compare_ok && !h0.match && !h0.behind;
  assign nodesc_skip1 = h0_valid && h0.sof && h0_nodesc && h1_valid && h1.sof;
  assign nodesc_skip2 = h0_valid && h0.sof && h0_nodesc && h1_valid && !h1.sof && h2_valid &&
      h2.sof;
  assign skip2 = end_at_u2 || nodesc_skip2;
  assign skip_count = skip2 ? 2'd2 : 2'(skip || nodesc_skip1);
  assign g0 = skip2 ? h2 : (skip_count == 2'd1) ? h1 : h0;
  assign g1 = skip2 ? h3 : (skip_count == 2'd1) ? h2 : h1;
  assign g2 = skip2 ? h4 : (skip_count == 2'd1) ? h3 : h2;
  assign g3 = skip2 ? window[5] : (skip_count == 2'd1) ? h4 : h3;
  assign g0_valid = h0_valid;
  assign g1_valid = skip2 ? h3_valid : (skip_count == 2'd1) ? h2_valid : h1_valid;
  assign g2_valid = skip2 ? h4_valid : (skip_count == 2'd1) ? h3_valid : h2_valid;
  assign g3_valid = skip2 ? (window_count_q > WIN_W'(5)) : (skip_count == 2'd1) ? h4_valid :
      h3_valid;

  assign lost_any = lost || lost_second;

  // The registered comparisons fail to hold only when the head was not
  // shown in the previous cycle. Such a descriptor is not yet open, so the
  // frame start has none.
  assign stale_nodesc = !compare_ok;
  assign go_nodesc_take = g0_valid && !bound && g0.sof && compare_ok && !g0.match && !g0.behind;
  assign tag_equal = compare_ok && g0.match;
  assign tag_behind = compare_ok && g0.behind;

  always_comb begin
    bind_now = 1'b0;
    lost = 1'b0;
    try_step = 1'b0;
    make_step = 1'b0;
    make_close = 1'b0;
    go_idle = 1'b0;
    go_nodesc = 1'b0;
    drop_g0 = 1'b0;
    need_v = 1'b0;

    // Frame of the step, from the head when it binds in this cycle
    if (!bound) begin
      f_slot = dec_head.slot;
      f_rate = dec_head.rate;
      f_term = dec_head.term;
      f_data_left = dec_head.length;
      f_tail_count = '0;
      f_punct = '0;
      f_phase = start_phase;
      f_period = start_period;
      f_first = 1'b1;
      f_fresh = head_fresh;
    end else begin
      f_slot = frame_slot_q;
      f_rate = frame_rate_q;
      f_term = frame_term_q;
      f_data_left = data_left_q;
      f_tail_count = tail_count_q;
      f_punct = punct_q;
      f_phase = phase_q;
      f_period = period_q;
      f_first = frame_first_q;
      f_fresh = frame_fresh_q;
    end
    f_period_len = bound ? bound_period_len_q : head_period_len;

    if (g0_valid) begin
      if (bound) begin
        try_step = 1'b1;
      end else if (g0.sof) begin
        if (tag_equal) begin
          try_step = 1'b1;
        end else if (tag_behind) begin
          lost = 1'b1;
        end else if ((compare_ok && !g0.match && !g0.behind) || stale_nodesc) begin
          drop_g0   = 1'b1;
          go_nodesc = 1'b1;
        end
      end else begin
        drop_g0 = 1'b1;
      end
    end

    // Step assembly
    need_v = bound ? bound_need_v_q[0] : head_need_v[0];
    if (try_step) begin
      if (need_v && (g0.eof || g0.cut || (g1_valid && g1.sof))) begin
        // The u half has no v, so the frame ends at its previous step.
        bind_now = !bound;
        make_close = 1'b1;
        drop_g0 = 1'b1;
        go_idle = 1'b1;
      end else if ((!need_v || g1_valid) && step_due) begin
        bind_now  = !bound;
        make_step = 1'b1;
      end
    end

    // Only a first step can carry the close, anything else closes alone.
    // A descriptor compare with no step can still go with the lone close.
    if (close_prev && !make_step) begin
      bind_now = 1'b0;
      make_close = 1'b1;
      go_idle = !go_nodesc;
      drop_g0 = go_nodesc;
    end

    // The frame start at the head of the window is settled first. A lone
    // close is no take, so a lost descriptor ahead is taken beside it.
    if (g0_valid && (!g0.sof || go_nodesc_take) && lost_ahead) begin
      lost = 1'b1;
    end

  end

  // Frame state after this cycle
  always_comb begin
    state_next = state_q;
    if (through) begin
      state_next = (through_open && !nodesc_cut) ? ST_NODESC : ST_IDLE;
    end else if (step_ends || go_idle) begin
      state_next = ST_IDLE;
    end else if (bind_now) begin
      state_next = ST_BOUND;
    end else if (go_nodesc) begin
      state_next = nodesc_cut ? ST_IDLE : ST_NODESC;
    end else if (frame_full || (plain_drop && nodesc_cut)) begin
      state_next = ST_IDLE;
    end
  end

  // Dropped halves
  assign plain_drop = drop_g0 && !g0.sof;
  assign drop_take = (close_prev && !make_step) ? go_nodesc_take :
      ((g0_valid && !bound && (!g0.sof || go_nodesc_take)) ||
       (try_step && need_v && (g0.eof || g0.cut || (g1_valid && g1.sof))));

  assign step_end_half = need_v ? (g1.eof || g1.cut) : (g0.eof || g0.cut);

  // Lookahead
  // A frame start in the half after the step, or an end or a cut on a u half
  // there that needs its v, ends the frame at this step, so the step carries
  // the end instead of a close. The half is there when its beat came no
  // later than the step's slot.
  assign next_sof = need_v ? g2.sof : g1.sof;
  assign next_eof = need_v ? g2.eof : g1.eof;
  assign next_cut = need_v ? g2.cut : g1.cut;
  assign next_valid = need_v ? g2_valid : g1_valid;
  assign next_need_v = bound ? bound_need_v_q[1] : head_need_v[1];
  assign after_sof = need_v ? (g3_valid && g3.sof) : (g2_valid && g2.sof);
  assign step_reveal = next_valid && !step_end_half &&
      (next_sof || ((next_eof || next_cut || after_sof) && next_need_v));
  assign reveal_cut = step_reveal && !next_sof && !next_eof && next_cut;
  assign step_cut = need_v ? g1.cut : g0.cut;
  assign step_is_data = bound ? !left_zero_q : head_has_data;
  assign step_exp_last = step_is_data ?
      ((bound ? left_one_q : head_len_one) &&
       (!f_term || (bind_now ? (head_tail == '0) : tail_zero_q))) :
      (bound ? tail_next_q : tail_one_q);
  assign step_last = step_exp_last || step_end_half || step_reveal;

  // The record of a close that no step carries takes the same predicate
  // from the head's own fields, which the flags above do not follow.
  assign record_is_data = (f_data_left != '0);
  assign record_exp_last = record_is_data ?
      ((f_data_left == LEN_W'(1)) &&
       (!f_term || (bind_now ? (head_tail == '0) : (tail_now == '0)))) :
      ((f_tail_count + 1'b1) == tail_now);
  // A cut after the expected last step leaves the frame long.
  assign step_long = step_exp_last && !(need_v ? g1.eof : g0.eof);
  assign step_short = !step_exp_last && (step_end_half || step_reveal);
  assign step_broken = broken_q || (!bound && lost_break_q) || close_prev;
  assign run_start = (f_fresh && f_first) || step_broken;
  assign step_since = (f_fresh && f_first) ? '0 : step_broken ? '0 : since_q;
  assign step_erase = (f_fresh && f_first) ? 1'b0 : step_broken ? 1'b1 : erase_q;

  // Excess after a frame end
  assign step_ends = make_step && step_last;

  // The same for a frame bound before this cycle. A descriptor compare that
  // looks past the step's frame end uses this one, so that the head length
  // never reaches a take.
  assign bound_exp_last = !left_zero_q ? (left_one_q && (!frame_term_q || tail_zero_q)) :
      tail_next_q;
  assign bound_ends = bound && make_step && (bound_exp_last || step_end_half || step_reveal);
  assign step_halves = 3'(skip_count) + (need_v ? 3'd2 : 3'd1);
  assign consume = (step_ends || drop_g0) ? drop_end :
      WIN_W'(skip_count) + ((make_step && !need_v) ? WIN_W'(1) : make_step ? WIN_W'(2) : WIN_W'(0));
  assign take = bind_now || lost_any;
  assign nodesc_skip = nodesc_skip1 || nodesc_skip2;
  assign state_nodesc = (state_q == ST_NODESC);
  assign step_close = make_close || (make_step && close_prev);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      frame_first_q <= 1'b0;
      frame_fresh_q <= 1'b0;
      data_left_q <= '0;
      tail_count_q <= '0;
      punct_q <= '0;
      phase_q <= '0;
      period_q <= '0;
      since_q <= '0;
      erase_q <= 1'b0;
      broken_q <= 1'b0;
      lost_break_q <= 1'b0;
      frame_active_q <= '0;
      frame_offset_q <= '0;
      frame_tag_q <= '0;
      frame_record_q <= '0;
      frame_slot_q <= 1'b0;
      frame_rate_q <= pfc_pkg::RATE_1_2;
      frame_term_q <= 1'b0;
    end else if (srst) begin
      state_q <= ST_IDLE;
      broken_q <= 1'b0;
      lost_break_q <= 1'b0;
      since_q <= '0;
      erase_q <= 1'b0;
    end else begin
      // Descriptor taken or skipped
      if (lost_any) begin
        lost_break_q <= 1'b1;
      end

      if (bind_now) begin
        frame_tag_q <= dec_head.tag;
        frame_record_q <= dec_head_record;
        frame_slot_q <= dec_head.slot;
        frame_rate_q <= dec_head.rate;
        frame_term_q <= dec_head.term;
        frame_active_q <= dec_head_active;
        frame_offset_q <= dec_head_offset;
        lost_break_q <= 1'b0;
        if (head_fresh) begin
          broken_q <= 1'b0;
        end
      end

      // Step counters
      if (make_step) begin
        frame_first_q <= 1'b0;
        frame_fresh_q <= 1'b0;
        punct_q <= punct_after(f_punct, f_rate);
        phase_q <= (T_W'(f_phase) + 1'b1 == f_period_len) ? '0 : f_phase + 1'b1;
        period_q <= (T_W'(f_phase) + 1'b1 == f_period_len) ? f_period + 1'b1 : f_period;
        since_q <= (step_since == SINCE_MAX) ? step_since : step_since + 1'b1;
        erase_q <= step_erase && (step_since + 1'b1 != SINCE_MAX);
        broken_q <= 1'b0;
        if (step_is_data) begin
          data_left_q  <= f_data_left - 1'b1;
          tail_count_q <= '0;
        end else begin
          data_left_q  <= '0;
          tail_count_q <= f_tail_count + 1'b1;
        end
      end else if (bind_now) begin
        frame_first_q <= 1'b1;
        frame_fresh_q <= head_fresh;
      end

      state_q <= state_next;
      if ((make_step && step_short) || make_close) begin
        broken_q <= 1'b1;
      end

    end
  end

  // STEP RECORD

  always_comb begin
    issue.cut = (step_cut && !(need_v ? g1.eof : g0.eof)) || reveal_cut;
    issue.close_overrun = close_prev ? ((end_at_u || end_at_u2) && h0.cut && !h0.eof) :
        (g0.cut && !g0.eof);
    issue.last = record_exp_last || step_end_half || step_reveal;
    issue.short_frame = step_short || make_close;
    issue.long_frame = step_long;
    issue.last_data = record_is_data && (f_data_left == LEN_W'(1));
    issue.tail = !record_is_data;
    issue.need_v = need_v;
    issue.fresh = f_fresh && f_first;
    issue.first = f_first;
    issue.erase = step_erase && (step_since != SINCE_MAX);
    issue.since = step_since;
    issue.index = g0.index;
    issue.tag = (bound || (close_prev && !make_step)) ? frame_tag_q : dec_head.tag;
    issue.record = (bound || (close_prev && !make_step)) ? frame_record_q : dec_head_record;
    issue.slot = f_slot;
    issue.rate = f_rate;
    issue.term = (close_prev && !make_step) ? frame_term_q : f_term;
    issue.punct = f_punct;
    issue.phase = f_phase;
    issue.period = f_period;
    issue.active = bind_now ? dec_head_active : frame_active_q;
    issue.offset = bind_now ? dec_head_offset : frame_offset_q;
  end

  // ASSERTIONS
  logic [1:0] table_bound_need_v;
  logic [2:0] table_head_need_v;

  assign table_bound_need_v[0] = code[frame_slot_q].punct[frame_rate_q][punct_q];
  assign table_bound_need_v[1] = code[frame_slot_q].punct[frame_rate_q][punct_after(
      punct_q, frame_rate_q
  )];
  assign table_head_need_v = first_need_v(dec_head.slot, dec_head.rate, code);

  a_need_v_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == ST_BOUND) |->
      bound_need_v_q == table_bound_need_v)
  else $error("pfc_rmrx_step: registered need-v bits differ from the table");

  a_head_need_v :
  assert property (@(posedge clk) disable iff (!rst_n) bind_now |->
      head_need_v == table_head_need_v)
  else $error("pfc_rmrx_step: registered need-v bits of the head differ from the table");

  a_head_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) bind_now |-> head_fresh == dec_head_fresh)
  else $error("pfc_rmrx_step: registered fresh bit of the head differs from the head");

  a_end_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      {left_zero_q, left_one_q, tail_zero_q, tail_one_q, tail_next_q, tail_full_q} ==
      {data_left_q == '0, data_left_q == LEN_W'(1), tail_now == '0, tail_now == TAIL_W'(1),
       (tail_count_q + 1'b1) == tail_now, tail_count_q == tail_now})
  else $error("pfc_rmrx_step: frame end flags differ from the counters");

  a_step_last :
  assert property (@(posedge clk) disable iff (!rst_n) make_step |->
      step_is_data == record_is_data && step_exp_last == record_exp_last)
  else $error("pfc_rmrx_step: registered end predicate differs from the counters");

  a_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n) make_step |-> bound || bind_now)
  else $error("pfc_rmrx_step: step of no frame");

endmodule
