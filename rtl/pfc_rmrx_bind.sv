// Frame-start comparisons with the decoder descriptor head and drop runs of pfc_rmrx.
module pfc_rmrx_bind #(
    parameter type half_t = logic,
    parameter int unsigned WINDOW = 16,  // halves
    parameter int unsigned SKIP_W = 5,
    parameter int unsigned STORED_W = 5
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic srst,

    // Unpack window and head
    input  half_t                        window_q      [WINDOW],
    input  logic  [$clog2(WINDOW+1)-1:0] window_count_q,
    input  logic                         head_valid,
    input  logic                         next_valid,
    output half_t                        window        [WINDOW],  // comparisons for this head

    // Decision of the cycle
    input logic [                 1:0] skip_count,
    input logic                        nodesc_skip,   // a frame with no descriptor is skipped
    input logic                        state_nodesc,  // dropping a frame with no descriptor
    input logic                        bind_now,
    input logic                        lost,
    input logic                        take,          // bound or lost
    input logic                        go_nodesc,
    input logic                        drop_g0,
    input logic                        drop_take,     // drop_g0 on the registered comparison alone
    input logic                        plain_drop,
    input logic                        step_ends,
    input logic                        bound_ends,    // step_ends on the frame registers alone
    input logic [                 2:0] step_halves,
    input logic [$clog2(WINDOW+1)-1:0] consume,
    input logic                        nodesc_open,   // the drop goes on past this cycle
    input logic                        bound_open,    // a bound frame runs past this cycle
    input logic [                 2:0] bound_need_v,  // of its next three steps, a cycle later
    input logic [                 2:0] bound_left,    // it expects one, two or three more steps
    input logic                        make_step,
    input logic [                 5:0] desc_need_v,   // head and next entry of the last cycle
    input logic                        chain_break,   // the next bound frame starts a run
    input logic                        head_fresh,
    input logic                        next_fresh,
    input logic [                 3:0] flight_valid,  // halves in the arrival stages
    input logic [                 3:0] flight_sof,
    input logic [                 3:0] flight_eof,
    input logic [                 7:0] flight_head,   // behind and match
    input logic [                 7:0] flight_next,
    input logic                        stored,
    input logic [        STORED_W-1:0] stored_beats,
    input logic                        stored_clear,

    // Stale beats skipped in the RAM and the frame start past the window
    input logic [SKIP_W-1:0] skip_free,  // freed in the last cycle
    input logic beyond_valid,
    input logic beyond_behind,
    input logic beyond_behind_next,

    output logic compare_ok,  // the registered comparisons found an open descriptor
    output logic compare_empty,  // they found none, so every held frame start has none
    output logic lost_ahead,
    output logic lost_second,
    output logic [$clog2(WINDOW+1)-1:0] drop_end,  // first half after the drop run
    output logic through,  // the drop runs on through a frame with no descriptor
    output logic through_open,  // and that frame goes on past the window
    output logic nodesc_cut,
    output logic nodesc_pulse
);

  localparam int unsigned WIN_W = $clog2(WINDOW + 1);

  logic head_seen_q;
  logic next_seen_q;
  logic took_q;
  logic ahead_valid;
  logic ahead_match;
  logic ahead_behind;
  logic ahead_match_next;
  logic ahead_behind_next;
  logic ahead_nodesc;
  logic ahead_nodesc_take;  // on the registered comparison alone
  logic [WIN_W-1:0] through_start;
  logic nodesc_run;  // a drop for want of a descriptor runs from nodesc_from
  logic [WIN_W-1:0] nodesc_from;
  logic nodesc_last;  // the last consumed half is counted
  logic [WIN_W+1:0] nodesc_beats;
  logic [WIN_W+2:0] nodesc_total;
  logic [WIN_W+1:0] nodesc_owed_q;
  logic srst_q;
  logic [WIN_W+1:0] reset_beats;
  logic nodesc_half_q;  // the beat of the last consumed half counted in NO_DESC
  logic [STORED_W-1:0] count_stored_beats_q;  // ahead of a frame start or a cut

  // COMPARISON AGE
  // The tag comparisons stored with the halves were made on the head and the
  // entry behind it in the previous cycle, the decision cycle of the slot
  // before. After a take that entry is the head, so its comparisons are used.
  // A descriptor takes part only when it was shown a cycle earlier still,
  // which opens it four slots after its push. An entry that a pop in the
  // previous cycle brought up from behind the two shown ones is taken as
  // open, because its age is not seen here. When the comparisons found no
  // open descriptor, every frame start held now had its comparison in that
  // slot and has none, so pfc_rmrx_buf marks it dead and a descriptor shown
  // later never binds it.
  logic head_seen_qq;
  logic next_seen_qq;
  logic took_qq;

  assign compare_ok = took_q ? (took_qq ? next_seen_q : next_seen_qq) :
      (took_qq ? next_seen_qq : head_seen_qq);
  assign compare_empty = !compare_ok;

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      window[i] = window_q[i];
      if (took_q) begin
        window[i].match  = window_q[i].match_next;
        window[i].behind = window_q[i].behind_next;
      end
      if (window_q[i].dead) begin
        window[i].match = 1'b0;
        window[i].behind = 1'b0;
        window[i].match_next = 1'b0;
        window[i].behind_next = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seen_q <= 1'b0;
      next_seen_q <= 1'b0;
      took_q <= 1'b1;
      head_seen_qq <= 1'b0;
      next_seen_qq <= 1'b0;
      took_qq <= 1'b1;
    end else if (srst) begin
      head_seen_q <= 1'b0;
      next_seen_q <= 1'b0;
      took_q <= 1'b1;
      head_seen_qq <= 1'b0;
      next_seen_qq <= 1'b0;
      took_qq <= 1'b1;
    end else begin
      head_seen_q <= head_valid;
      next_seen_q <= next_valid;
      took_q <= take;
      head_seen_qq <= head_seen_q;
      next_seen_qq <= next_seen_q;
      took_qq <= took_q;
    end
  end

  // FRAME STARTS AHEAD
  // A drop run or a search for a lost descriptor starts one to four halves
  // into the window, depending on the step of this cycle. For each start the
  // frame starts that can end the run are found on the registered window
  // alone, as one-hot vectors, so the decision only selects among them.
  localparam int unsigned STARTS = 4;

  typedef logic [WINDOW-1:0] mask_t;

  function automatic mask_t lowest(input mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic logic [WIN_W-1:0] index_of(input mask_t onehot, input logic [WIN_W-1:0] none);
    logic [WIN_W-1:0] index;
    index = '0;
    for (int i = 0; i < WINDOW; i++) begin
      if (onehot[i]) begin
        index = index | WIN_W'(i);
      end
    end
    return (onehot == '0) ? none : index;
  endfunction

  mask_t held_mask;  // halves in the window
  mask_t sof_mask;
  mask_t desc_mask;  // frame starts that meet the head or a later descriptor
  mask_t ends_mask;  // frame starts that end a run through frames with no descriptor
  mask_t ends_next_mask;  // the same behind a frame that binds now
  mask_t ends_took_mask;  // and behind one that binds in the cycle after a take
  mask_t behind_mask;
  mask_t first_hot[1:STARTS];  // first frame start from the start on
  mask_t end_hot[1:STARTS];  // the first one after it that ends the run
  mask_t next_hot[1:STARTS];  // the same behind a frame that binds now
  mask_t took_hot[1:STARTS];
  mask_t desc_hot[1:STARTS];  // the first one that meets a descriptor
  logic [WIN_W-1:0] first_index[1:STARTS];
  logic [WIN_W-1:0] end_index[1:STARTS];
  logic [WIN_W-1:0] next_index[1:STARTS];
  logic [WIN_W-1:0] took_index[1:STARTS];
  logic [WIN_W-1:0] run_first[1:STARTS];  // first half after a run that ends there
  logic [WIN_W-1:0] run_end[1:STARTS];
  logic [WIN_W-1:0] run_next[1:STARTS];
  logic [WIN_W-1:0] run_took[1:STARTS];
  half_t first_half[1:STARTS];
  logic end_behind[1:STARTS];
  logic desc_behind[1:STARTS];

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      held_mask[i] = (i < int'(window_count_q));
      sof_mask[i] = held_mask[i] && window[i].sof;
      desc_mask[i] = sof_mask[i] && (window[i].match || window[i].behind);
      ends_mask[i] = sof_mask[i] && !(compare_ok && !window[i].match && !window[i].behind);
      ends_next_mask[i] = sof_mask[i] && (window[i].match_next || window[i].behind_next);
      ends_took_mask[i] = sof_mask[i] && window[i].behind_next;
      behind_mask[i] = window[i].behind;
    end
    for (int start = 1; start <= STARTS; start++) begin
      mask_t from;
      from = sof_mask & ~mask_t'((1 << start) - 1);
      first_hot[start] = lowest(from);
      end_hot[start] = lowest(from & ~first_hot[start] & ends_mask);
      next_hot[start] = lowest(from & ~first_hot[start] & ends_next_mask);
      took_hot[start] = lowest(from & ~first_hot[start] & ends_took_mask);
      desc_hot[start] = lowest(desc_mask & ~mask_t'((1 << start) - 1));
      first_index[start] = index_of(first_hot[start], window_count_q);
      end_index[start] = index_of(end_hot[start], window_count_q);
      next_index[start] = index_of(next_hot[start], window_count_q);
      took_index[start] = index_of(took_hot[start], window_count_q);
      run_first[start] = (first_index[start] > WIN_W'(start)) ? first_index[start] : WIN_W'(start);
      run_end[start] = (end_index[start] > WIN_W'(start)) ? end_index[start] : WIN_W'(start);
      run_next[start] = (next_index[start] > WIN_W'(start)) ? next_index[start] : WIN_W'(start);
      run_took[start] = (took_index[start] > WIN_W'(start)) ? took_index[start] : WIN_W'(start);
      first_half[start] = '0;
      for (int i = 0; i < WINDOW; i++) begin
        if (first_hot[start][i]) begin
          first_half[start] = first_half[start] | window[i];
        end
      end
      end_behind[start]  = |(end_hot[start] & behind_mask);
      desc_behind[start] = |(desc_hot[start] & behind_mask);
    end
  end

  // FRAME START BEHIND THE WINDOW
  // Once a beat finds the window nearly full, the beats of a packed stream
  // pass the buffer RAM and reach the window two cycles late until the input
  // pauses. pfc_rmrx_fsq finds the first frame start past the window that can
  // still meet a descriptor, with its comparisons, so that lost descriptors
  // are taken on it in the slots the rule gives.
  logic beyond_lost;  // used only when no frame start in the window meets a descriptor

  assign beyond_lost = beyond_valid && (took_q ? beyond_behind_next : beyond_behind);

  // LOST DESCRIPTORS AHEAD
  // When this cycle takes no descriptor, the next frame start in the window
  // is already compared with the head, so skipped descriptors cost no step
  // cycle. A frame start with no descriptor takes nothing from the head, so
  // the search for a lost descriptor looks past it.
  logic [2:0] ahead_start;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    half_t ahead;  // its comparisons
    // verilator lint_on UNUSEDSIGNAL
    ahead_start = 3'(skip_count) + 3'd1;
    ahead = first_half[ahead_start];
    ahead_valid = (first_hot[ahead_start] != '0);
    ahead_match_next = ahead.match_next;
    ahead_behind_next = ahead.behind_next;
    ahead_match = ahead.match;
    ahead_behind = ahead.behind;
    lost_ahead = compare_ok && (desc_behind[ahead_start] ||
                                (desc_hot[ahead_start] == '0 && beyond_lost));
  end

  // DROP RUNS
  // Halves that follow a step ending its frame are dropped with the step up
  // to the next frame start, so a long frame's excess costs no step cycle. A
  // frame start that has no descriptor is dropped in the same way, and so
  // are the frames with no descriptor right behind it. A frame start behind
  // a frame that binds now meets the entry behind the head next. After a take
  // in the previous cycle that entry was two behind the head and not
  // compared, but tags increase along the queue, so a frame start that is not
  // behind the entry now binding has no descriptor. Any other one is left to
  // the next cycle's comparisons, because whether an entry follows is not
  // known from registers.
  always_comb begin
    ahead_nodesc_take = compare_ok && ahead_valid && !bind_now && !ahead_match && !ahead_behind;
    if (bind_now && took_q) begin
      ahead_nodesc = ahead_valid && !ahead_behind_next;
    end else if (bind_now) begin
      ahead_nodesc = ahead_valid && (!next_seen_q || (!ahead_match_next && !ahead_behind_next));
    end else begin
      ahead_nodesc = ahead_nodesc_take || (!compare_ok && ahead_valid);
    end
  end

  // A frame that binds now takes the head, so the run behind it ends at the
  // first frame start that meets the entry behind the head, as compared in
  // the previous cycle. After a take in the previous cycle it ends at the
  // first frame start behind the entry now binding.
  always_comb begin
    logic [2:0] start;
    start = step_ends ? step_halves : 3'(skip_count) + 3'd1;
    through_start = first_index[start];
    if (!ahead_nodesc) begin
      drop_end = run_first[start];
      through_open = 1'b1;
    end else if (bind_now && !took_q) begin
      drop_end = run_next[start];
      through_open = (next_hot[start] == '0);
    end else if (bind_now) begin
      drop_end = run_took[start];
      through_open = (took_hot[start] == '0);
    end else begin
      drop_end = run_end[start];
      through_open = (end_hot[start] == '0);
    end
    through = ahead_nodesc && (first_hot[start] != '0) && (step_ends || drop_g0);
    through_open = through && through_open;
  end

  // The frame start after a dropped one is compared in the same cycle, on
  // the registered comparisons alone, so that no take depends on the head of
  // this cycle.
  always_comb begin
    logic [2:0] start;
    start = bound_ends ? step_halves : 3'(skip_count) + 3'd1;
    lost_second = ahead_nodesc_take && (first_hot[start] != '0) && end_behind[start] &&
        (bound_ends || drop_take) && compare_ok && !lost;
  end

  // NO_DESC COUNT
  // A drop takes every half up to the next frame start in the window, and
  // each beat with an LLR dropped for want of a descriptor counts once.
  // Halves after a cut are dropped for the lost beat instead, up to the next
  // frame start. The halves skipped ahead of the window head and a drop run
  // behind a frame that binds now are two separate ranges.
  assign nodesc_run = go_nodesc || (state_nodesc && plain_drop) || through;
  assign nodesc_from = (go_nodesc || (state_nodesc && plain_drop)) ? WIN_W'(skip_count) :
      through_start;

  // The drop ends in a cut when a cut follows the last frame start of the
  // dropped range.
  logic [WINDOW-1:0] live_after;  // no cut since the last frame start

  always_comb begin
    logic live;
    logic [WIN_W-2:0] last_half;
    live = 1'b1;
    for (int i = 0; i < WINDOW; i++) begin
      live = (window[i].sof || live) && !window[i].cut;
      live_after[i] = live;
    end
    last_half = (WIN_W - 1)'(consume - 1'b1);
    if (nodesc_run) begin
      nodesc_cut = !live_after[last_half];
    end else if ((state_nodesc || nodesc_skip) && skip_count != '0) begin
      nodesc_cut = !live_after[(WIN_W-1)'(skip_count)-1'b1];
    end else begin
      nodesc_cut = 1'b0;
    end
  end

  // The beats are counted one cycle later, on a registered copy of the
  // window flags and of the dropped ranges, because the ranges settle late
  // in the cycle. The soft reset is delayed with them.
  logic [WINDOW-1:0] count_sof_q;
  logic [WINDOW-1:0] count_cut_q;
  logic [WINDOW-1:0] count_first_q;
  logic [ WIN_W-1:0] count_held_q;
  logic [ WIN_W-1:0] count_consume_q;
  logic [       1:0] count_skip_q;
  logic              count_skipped_q;  // the skipped halves are dropped for want of a descriptor
  logic              count_run_q;
  logic [ WIN_W-1:0] count_from_q;
  logic              count_srst_q;
  logic              count_open_q;
  logic              count_bound_q;
  logic              count_took_q;
  logic [       3:0] count_flight_valid_q;
  logic [       3:0] count_flight_sof_q;
  logic [       3:0] count_flight_eof_q;
  logic [       7:0] count_flight_head_q;
  logic [       7:0] count_flight_next_q;
  logic              count_stored_q;
  logic              count_stored_clear_q;
  logic [       1:0] count_left_q;  // the bound frame ends with its next step or the one after
  logic              count_head_fresh_q;
  logic              count_break_q;
  logic              count_next_fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_held_q <= '0;
      count_consume_q <= '0;
      count_skip_q <= '0;
      count_skipped_q <= 1'b0;
      count_run_q <= 1'b0;
      count_from_q <= '0;
      count_srst_q <= 1'b0;
      count_open_q <= 1'b0;
      count_bound_q <= 1'b0;
      count_took_q <= 1'b0;
      count_flight_valid_q <= '0;
      count_flight_sof_q <= '0;
      count_flight_eof_q <= '0;
      count_flight_head_q <= '0;
      count_flight_next_q <= '0;
      count_stored_q <= 1'b0;
      count_stored_beats_q <= '0;
      count_stored_clear_q <= 1'b0;
      count_left_q <= '0;
      count_head_fresh_q <= 1'b0;
      count_break_q <= 1'b0;
      count_next_fresh_q <= 1'b0;
    end else begin
      count_held_q <= window_count_q;
      count_consume_q <= consume;
      count_skip_q <= skip_count;
      count_skipped_q <= state_nodesc || nodesc_skip;
      count_run_q <= nodesc_run;
      count_from_q <= nodesc_from;
      count_srst_q <= srst;
      count_open_q <= nodesc_open;
      count_bound_q <= bound_open;
      count_took_q <= take;
      count_flight_valid_q <= flight_valid;
      count_flight_sof_q <= flight_sof;
      count_flight_eof_q <= flight_eof;
      count_flight_head_q <= flight_head;
      count_flight_next_q <= flight_next;
      count_stored_q <= stored;
      count_stored_beats_q <= stored_beats;
      count_stored_clear_q <= stored_clear;
      // The length of a frame that binds in this cycle is not known here, so
      // only its eof ends it in the walk.
      if (bind_now) begin
        count_left_q <= 2'b00;
      end else if (make_step) begin
        count_left_q <= bound_left[2:1];
      end else begin
        count_left_q <= bound_left[1:0];
      end
      count_head_fresh_q <= head_fresh;
      count_break_q <= chain_break;
      count_next_fresh_q <= next_fresh;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_sof_q   <= '0;
      count_cut_q   <= '0;
      count_first_q <= '0;
    end else begin
      for (int i = 0; i < WINDOW; i++) begin
        count_sof_q[i]   <= window[i].sof;
        count_cut_q[i]   <= window[i].cut;
        count_first_q[i] <= window[i].beat_first;
      end
    end
  end

  // Every half is counted as if the drop ran through it, with the frame
  // starts and cuts of the whole window. A drop range starts at the window
  // head or at a frame start, so the halves before it do not change the
  // outcome, and the counts need no scan through the range.
  logic [WINDOW-1:0] live_at;
  logic [WINDOW-1:0] included;
  logic [WINDOW-1:0] counts;  // the half counts its beat
  logic [ WIN_W-1:0] last_index;

  always_comb begin
    logic live;
    live = 1'b1;
    for (int i = 0; i < WINDOW; i++) begin
      live_at[i] = count_sof_q[i] || live;
      live = live_at[i] && !count_cut_q[i];
      included[i] = (i < int'(count_consume_q)) &&
          ((i < int'(count_skip_q) && count_skipped_q) ||
           (count_run_q && i >= int'(count_from_q)));
    end
    // The half before a second half is a first half, which counts whenever
    // it is included and live.
    for (int i = 0; i < WINDOW; i++) begin
      counts[i] = included[i] && live_at[i] &&
          (count_first_q[i] || ((i == 0) ? !nodesc_half_q : !(included[i-1] && live_at[i-1])));
    end
  end

  // Every skipped beat has an LLR of a frame with no descriptor.
  always_comb begin
    nodesc_beats = (WIN_W + 2)'(skip_free);
    for (int i = 0; i < WINDOW; i++) begin
      nodesc_beats = nodesc_beats + (WIN_W + 2)'(counts[i]);
    end
  end

  always_comb begin
    last_index = count_consume_q - 1'b1;
    nodesc_last = counts[last_index[WIN_W-2:0]] ||
        (!count_first_q[last_index[WIN_W-2:0]] &&
         ((last_index == '0) ? nodesc_half_q : counts[last_index[WIN_W-2:0]-1'b1]));
  end

  // Beats in flight at a soft reset
  // A step is decided three cycles after its slot, so a soft reset can find
  // beats in the window and the arrival stages that were dropped for want of
  // a descriptor before it started. Such a beat counts when every step ahead
  // of it has a slot before the reset. The walk gives each step the earliest
  // slot that the slot rule allows after the last decided one, given the
  // stage that holds its last half. A frame start with the head's tag binds
  // and adds its steps, and one that may meet a later descriptor stops the
  // count. Beats in the buffer RAM count up to the first frame start or cut
  // among them, which also stops the count.
  //
  // The soft reset clears the window count but not window_q, which is read
  // here in the first cycle of the reset.
  typedef enum logic [1:0] {
    REST_PLAIN,   // dropped for an end, a cut or an idle input
    REST_NODESC,
    REST_BOUND,
    REST_HELD     // behind a step whose slot is not yet due
  } rest_e;

  // Slots are counted from three cycles before the reset, the slot of the
  // step decided in its first cycle.
  localparam logic [2:0] SLOT_DUE = 3'd2;  // last slot before the reset

  // The walk is too deep for one cycle. The halves and the state it starts
  // from are captured in the first cycle of the reset, and WALK_CHUNK halves
  // are walked in each of the cycles that follow. The beats of each chunk
  // join the owed beats a cycle later.
  localparam int unsigned FLIGHT_HALVES = 4;
  localparam int unsigned WALK_HALVES = WINDOW + FLIGHT_HALVES;
  localparam int unsigned WALK_CHUNK = 4;  // halves per cycle
  localparam int unsigned WALK_STEPS = (WALK_HALVES + WALK_CHUNK - 1) / WALK_CHUNK;
  localparam int unsigned WALK_PADDED = WALK_STEPS * WALK_CHUNK;

  // A soft reset that starts while a walk runs comes at most five cycles
  // after the one being walked, so it finds at most the two beats taken
  // since then, in the window head and the arrival stages. Their halves are
  // appended behind the running walk, which by then has at most two chunks
  // left, and the walk state is replaced by theirs when they come up.
  localparam int unsigned LATE_WINDOW = 4;  // window halves such a reset can find
  localparam int unsigned LATE_FROM = WALK_PADDED - LATE_WINDOW - FLIGHT_HALVES;
  localparam int unsigned LATE_CHUNK = LATE_FROM / WALK_CHUNK;  // chunk of the first one

  typedef struct packed {
    logic present;
    logic sof;
    logic eof;
    logic cut;
    logic first;
    logic equal_head;
    logic meets_head;
    logic meets_next;
    logic stored;  // the buffer RAM is reached ahead of this half
    logic [1:0] arrival;  // slot of a step that ends in the half, at the earliest
  } rest_half_t;

  typedef struct packed {
    rest_e kind;
    logic counted;  // the beat of the last half walked counts
    logic [2:0] last_slot;
    logic [2:0] need_v;  // of the next three steps of the frame walked
    logic [1:0] ends;  // that frame ends with its next step or the one after
    logic [2:0] known;  // need_v holds these steps
    logic u_walked;  // the u half of a step that needs its v
    logic run_start;  // the next step starts a run
    logic head_taken;  // by a frame bound in the walk
    logic empty;  // the frame bound in the walk has no step yet
  } walk_t;

  logic [WIN_W-1:0] rest_count;
  logic walk_start;
  rest_half_t rest_halves[WALK_PADDED];
  walk_t walk_first;
  rest_half_t walk_halves_q[WALK_PADDED];
  walk_t walk_q;
  walk_t walk_next;
  logic [2:0] walk_bind_need_v_q;  // of a frame bound in the walk
  logic walk_bind_fresh_q;
  logic walk_stored_clear_q;
  logic [STORED_W-1:0] walk_stored_beats_q;
  logic [$clog2(WALK_STEPS+1)-1:0] walk_left_q;  // chunks still to walk
  logic [WIN_W+1:0] walk_beats_q;
  logic [WIN_W+1:0] walk_chunk_beats;
  logic walk_fresh;  // no walk runs
  logic walk_append;  // a walk runs
  logic walk_swap;  // an appended walk comes up in the next cycle
  walk_t walk_load;
  rest_half_t late_halves[LATE_WINDOW+FLIGHT_HALVES];
  logic late_valid_q[1:LATE_CHUNK];  // an appended walk starts at that chunk
  walk_t late_walk_q[1:LATE_CHUNK];
  logic [2:0] late_need_v_q[1:LATE_CHUNK];
  logic late_fresh_q[1:LATE_CHUNK];

  assign rest_count  = count_held_q - count_consume_q;
  assign walk_start  = count_srst_q && !srst_q;
  assign walk_fresh  = walk_start && (walk_left_q == '0);
  assign walk_append = walk_start && (walk_left_q != '0);
  assign walk_swap   = (walk_left_q != '0) && late_valid_q[1];

  // Snapshot of the halves
  always_comb begin
    for (int p = 0; p < WALK_PADDED; p++) begin
      rest_halves[p] = '0;
      rest_halves[p].stored = (p == WINDOW) && count_stored_q;
      if (p < WINDOW) begin
        rest_halves[p].present = (p < int'(rest_count));
        rest_halves[p].sof = window_q[p].sof;
        rest_halves[p].eof = window_q[p].eof;
        rest_halves[p].cut = window_q[p].cut;
        rest_halves[p].first = window_q[p].beat_first;
        rest_halves[p].equal_head = count_took_q ? window_q[p].match_next : window_q[p].match;
        rest_halves[p].meets_head = count_took_q ?
            (window_q[p].match_next || window_q[p].behind_next) :
            (window_q[p].match || window_q[p].behind);
        // Behind a take of the last cycle the entry after the head is not known.
        rest_halves[p].meets_next = count_took_q || window_q[p].match_next ||
            window_q[p].behind_next;
      end else if (p < WALK_HALVES) begin
        rest_halves[p].present = count_flight_valid_q[p-WINDOW];
        rest_halves[p].sof = count_flight_sof_q[p-WINDOW];
        rest_halves[p].eof = count_flight_eof_q[p-WINDOW];
        rest_halves[p].first = ((p - WINDOW) % 2 == 0);
        rest_halves[p].arrival = (p >= WINDOW + 2) ? 2'd2 : 2'd1;
        rest_halves[p].equal_head = count_took_q ?
            (count_flight_next_q[2*(p-WINDOW)+:2] == 2'b01) :
            (count_flight_head_q[2*(p-WINDOW)+:2] == 2'b01);
        rest_halves[p].meets_head = count_took_q ? (count_flight_next_q[2*(p-WINDOW)+:2] != '0) :
            (count_flight_head_q[2*(p-WINDOW)+:2] != '0);
        rest_halves[p].meets_next = count_took_q || (count_flight_next_q[2*(p-WINDOW)+:2] != '0);
      end
    end
  end

  // Starting state
  always_comb begin
    walk_first = '0;
    walk_first.kind = count_open_q ? REST_NODESC : count_bound_q ? REST_BOUND : REST_PLAIN;
    walk_first.counted = (count_consume_q == '0) ? nodesc_half_q : nodesc_last;
    walk_first.need_v = bound_need_v;
    walk_first.ends = count_left_q;
    walk_first.known = 3'b111;
    walk_first.run_start = count_break_q;
  end

  // One chunk of the walk
  always_comb begin
    walk_t walk;
    rest_half_t half;
    logic [2:0] slot;
    logic count;
    logic stub;  // u half of the first step of a frame bound in the walk

    walk = walk_q;
    walk_chunk_beats = '0;
    for (int j = 0; j < WALK_CHUNK; j++) begin
      half  = walk_halves_q[j];
      slot  = '0;
      count = 1'b0;
      stub  = 1'b0;

      // Stored beats
      if (half.stored) begin
        if (walk.kind == REST_NODESC) begin
          walk_chunk_beats = walk_chunk_beats + (WIN_W + 2)'(walk_stored_beats_q);
        end
        if (!walk_stored_clear_q || (walk.kind != REST_NODESC && walk.kind != REST_PLAIN)) begin
          walk.kind = REST_HELD;
        end
      end

      if (half.present) begin
        // Frame start
        // A bound frame that ends short breaks its chain, so the next frame
        // bound in the walk starts a run even when its descriptor is not
        // fresh. run_start carries the break until then.
        if (half.sof && walk.kind != REST_HELD) begin
          walk.u_walked  = 1'b0;
          walk.run_start = walk.run_start || (walk.kind == REST_BOUND);
          if (walk.head_taken ? !half.meets_next : !half.meets_head) begin
            walk.kind = REST_NODESC;
          end else if (!walk.head_taken && half.equal_head) begin
            walk.kind = REST_BOUND;
            walk.head_taken = 1'b1;
            walk.need_v = walk_bind_need_v_q;
            walk.ends = 2'b00;
            walk.known = 3'b111;
            walk.run_start = walk_bind_fresh_q || walk.run_start;
            walk.empty = 1'b1;
          end else begin
            walk.kind = REST_HELD;
          end
        end

        // Step of the bound frame
        // A fourth step would fall in the reset, whatever its halves. The
        // third one also does, but a cut or eof in its u half can end the
        // frame before it. A frame that ends before its first step is
        // complete takes a slot as a step would, with no allowance.
        if (walk.kind == REST_BOUND && !walk.known[0]) begin
          walk.kind = REST_HELD;
        end
        if (walk.kind == REST_BOUND) begin
          stub = walk.empty && walk.need_v[0] && !walk.u_walked;
          if (walk.u_walked || !walk.need_v[0] || (stub && (half.cut || half.eof))) begin
            slot = walk.last_slot + 3'd1;
            if (3'(half.arrival) + 3'(walk.run_start && !stub && !half.first) > slot) begin
              slot = 3'(half.arrival) + 3'(walk.run_start && !stub && !half.first);
            end
            if (slot > SLOT_DUE) begin
              walk.kind = REST_HELD;
            end else begin
              walk.kind = walk.ends[0] ? REST_PLAIN : REST_BOUND;
              walk.last_slot = slot;
            end
            walk.need_v = {1'b0, walk.need_v[2:1]};
            walk.ends = {1'b0, walk.ends[1]};
            walk.known = {1'b0, walk.known[2:1]};
            walk.run_start = 1'b0;
            walk.u_walked = 1'b0;
            walk.empty = 1'b0;
          end else begin
            walk.u_walked = 1'b1;
          end
        end

        count = (walk.kind == REST_NODESC) && (half.first || !walk.counted);
        walk_chunk_beats = walk_chunk_beats + (WIN_W + 2)'(count);
        walk.counted = count || (!half.first && walk.counted);

        if (half.cut || (half.eof && walk.kind == REST_BOUND)) begin
          walk.run_start = walk.run_start || (walk.kind == REST_BOUND);
          walk.kind = (walk.kind == REST_HELD) ? REST_HELD : REST_PLAIN;
        end
      end
    end
    walk_next = walk;
  end

  // Halves of an appended walk
  always_comb begin
    for (int p = 0; p < LATE_WINDOW + FLIGHT_HALVES; p++) begin
      late_halves[p] = (p < LATE_WINDOW) ? rest_halves[p] : rest_halves[WINDOW+p-LATE_WINDOW];
    end
  end

  assign walk_load = walk_swap ? late_walk_q[1] : walk_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= '0;
      walk_bind_need_v_q <= '0;
      walk_bind_fresh_q <= 1'b0;
      walk_stored_clear_q <= 1'b0;
      walk_stored_beats_q <= '0;
      walk_left_q <= '0;
      walk_beats_q <= '0;
    end else begin
      if (walk_fresh || walk_swap) begin
        walk_q <= walk_load;
      end else if (walk_left_q != '0) begin
        walk_q <= walk_next;
      end

      if (walk_fresh) begin
        walk_bind_need_v_q  <= count_took_q ? desc_need_v[5:3] : desc_need_v[2:0];
        walk_bind_fresh_q   <= count_took_q ? count_next_fresh_q : count_head_fresh_q;
        walk_stored_clear_q <= count_stored_clear_q;
        walk_stored_beats_q <= count_stored_beats_q;
      end else if (walk_swap) begin
        walk_bind_need_v_q <= late_need_v_q[1];
        walk_bind_fresh_q  <= late_fresh_q[1];
      end

      if (walk_start) begin
        walk_left_q <= ($clog2(WALK_STEPS + 1))'(WALK_STEPS);
      end else if (walk_left_q != '0) begin
        walk_left_q <= walk_left_q - 1'b1;
      end
      walk_beats_q <= (walk_left_q != '0) ? walk_chunk_beats : '0;
    end
  end

  // Start states of appended walks, moving with their halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 1; c <= LATE_CHUNK; c++) begin
        late_valid_q[c]  <= 1'b0;
        late_walk_q[c]   <= '0;
        late_need_v_q[c] <= '0;
        late_fresh_q[c]  <= 1'b0;
      end
    end else if (walk_left_q != '0) begin
      for (int c = 1; c < LATE_CHUNK; c++) begin
        late_valid_q[c]  <= late_valid_q[c+1];
        late_walk_q[c]   <= late_walk_q[c+1];
        late_need_v_q[c] <= late_need_v_q[c+1];
        late_fresh_q[c]  <= late_fresh_q[c+1];
      end
      late_valid_q[LATE_CHUNK]  <= walk_append;
      late_walk_q[LATE_CHUNK]   <= walk_first;
      late_need_v_q[LATE_CHUNK] <= count_took_q ? desc_need_v[5:3] : desc_need_v[2:0];
      late_fresh_q[LATE_CHUNK]  <= count_took_q ? count_next_fresh_q : count_head_fresh_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < WALK_PADDED; p++) begin
        walk_halves_q[p] <= '0;
      end
    end else if (walk_fresh) begin
      walk_halves_q <= rest_halves;
    end else if (walk_left_q != '0) begin
      for (int p = 0; p < WALK_PADDED; p++) begin
        if (walk_append && p >= LATE_FROM) begin
          walk_halves_q[p] <= late_halves[p-LATE_FROM];
        end else if (p + WALK_CHUNK < WALK_PADDED) begin
          walk_halves_q[p] <= walk_halves_q[p+WALK_CHUNK];
        end else begin
          walk_halves_q[p] <= '0;
        end
      end
    end
  end

  assign reset_beats = walk_beats_q;

  // Checks of an appended walk
  logic late_room;  // the halves it replaces are walked
  logic late_short;  // the walk would end before it

  always_comb begin
    late_room = 1'b1;
    for (int p = LATE_FROM + WALK_CHUNK; p < WALK_PADDED; p++) begin
      late_room = late_room && !walk_halves_q[p].present && !walk_halves_q[p].stored;
    end
    late_short = 1'b0;
    for (int c = 1; c <= LATE_CHUNK; c++) begin
      late_short = late_short || (late_valid_q[c] && walk_left_q <= ($clog2(WALK_STEPS + 1))'(c));
    end
  end

  assign nodesc_total = (WIN_W + 3)'(nodesc_owed_q) + (WIN_W + 3)'(nodesc_beats) +
      (WIN_W + 3)'(reset_beats);
  assign nodesc_pulse = (nodesc_total != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nodesc_half_q <= 1'b0;
      nodesc_owed_q <= '0;
      srst_q <= 1'b0;
    end else if (count_srst_q) begin
      // Beats already dropped still count after the window is flushed.
      nodesc_half_q <= 1'b0;
      nodesc_owed_q <= (WIN_W + 2)'(nodesc_total - (WIN_W + 3)'(nodesc_pulse));
      srst_q <= 1'b1;
    end else begin
      if (count_consume_q != '0) begin
        nodesc_half_q <= nodesc_last;
      end
      nodesc_owed_q <= (WIN_W + 2)'(nodesc_total - (WIN_W + 3)'(nodesc_pulse));
      srst_q <= 1'b0;
    end
  end

  // ASSERTIONS
  a_owed_room :
  assert property (@(posedge clk) disable iff (!rst_n) !nodesc_total[WIN_W+2])
  else $error("pfc_rmrx_bind: NO_DESC beats owed overflow");

  // A soft reset during a walk leaves the running walk whole and is walked
  // after it.
  a_walk_late_halves :
  assert property (@(posedge clk) disable iff (!rst_n) walk_append |->
      !count_stored_q && rest_count <= WIN_W'(LATE_WINDOW))
  else $error("pfc_rmrx_bind: soft reset during the NO_DESC walk finds too many halves");

  a_walk_late_room :
  assert property (@(posedge clk) disable iff (!rst_n) walk_append |-> !late_valid_q[LATE_CHUNK] &&
      late_room)
  else $error("pfc_rmrx_bind: appended NO_DESC walk overwrites the running one");

  a_walk_late_start :
  assert property (@(posedge clk) disable iff (!rst_n) !late_short)
  else $error("pfc_rmrx_bind: NO_DESC walk ends before an appended walk");

  a_left_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bound_left))
  else $error("pfc_rmrx_bind: bound frame steps left not one-hot");

  a_one_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !(lost && lost_second))
  else $error("pfc_rmrx_bind: two descriptor compares in one cycle");

  a_take_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) lost_ahead || lost_second |-> compare_ok)
  else $error("pfc_rmrx_bind: descriptor lost on a comparison with an older head");

endmodule
