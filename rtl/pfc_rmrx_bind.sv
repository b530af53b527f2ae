// Frame-start comparisons with the decoder descriptor head and drop runs of pfc_rmrx.
module pfc_rmrx_bind #(
    parameter type half_t = logic,
    parameter int unsigned WINDOW = 16,  // halves
    parameter int unsigned SKIP_W = 5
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
  logic ahead_nodesc;
  logic ahead_nodesc_take;  // on the registered comparison alone
  logic [WIN_W-1:0] through_start;
  logic nodesc_run;  // a drop for want of a descriptor runs from nodesc_from
  logic [WIN_W-1:0] nodesc_from;
  logic nodesc_last;  // the last consumed half is counted
  logic [WIN_W+1:0] nodesc_beats;
  logic [WIN_W+2:0] nodesc_total;
  logic [WIN_W+1:0] nodesc_owed_q;
  logic nodesc_half_q;  // the beat of the last consumed half counted in NO_DESC

  // COMPARISON AGE
  // The tag comparisons stored with the halves were made on the head and the
  // entry behind it in the previous cycle, the decision cycle of the slot
  // before. After a take that entry is the head, so its comparisons are used.
  // A descriptor pushed at edge e shows at the queue head from edge e + 5,
  // which opens it for the comparisons of slot e + 3. When the
  // comparisons found no descriptor, every frame start held now had its
  // comparison in that slot and has none, so pfc_rmrx_buf marks it dead and a
  // descriptor shown later never binds it.
  assign compare_ok = took_q ? next_seen_q : head_seen_q;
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
    end else if (srst) begin
      head_seen_q <= 1'b0;
      next_seen_q <= 1'b0;
      took_q <= 1'b1;
    end else begin
      head_seen_q <= head_valid;
      next_seen_q <= next_valid;
      took_q <= take;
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
  mask_t ends_bind_mask;  // the same behind a frame that binds now
  mask_t behind_mask;
  mask_t first_hot[1:STARTS];  // first frame start from the start on
  mask_t end_hot[1:STARTS];  // the first one after it that ends the run
  mask_t bind_hot[1:STARTS];  // the same behind a frame that binds now
  mask_t desc_hot[1:STARTS];  // the first one that meets a descriptor
  logic [WIN_W-1:0] first_index[1:STARTS];
  logic [WIN_W-1:0] end_index[1:STARTS];
  logic [WIN_W-1:0] bind_index[1:STARTS];
  logic [WIN_W-1:0] run_first[1:STARTS];  // first half after a run that ends there
  logic [WIN_W-1:0] run_end[1:STARTS];
  logic [WIN_W-1:0] run_bind[1:STARTS];
  half_t first_half[1:STARTS];
  logic end_behind[1:STARTS];
  logic desc_behind[1:STARTS];

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      held_mask[i] = (i < int'(window_count_q));
      sof_mask[i] = held_mask[i] && window[i].sof;
      desc_mask[i] = sof_mask[i] && (window[i].match || window[i].behind);
      ends_mask[i] = sof_mask[i] && !(compare_ok && !window[i].match && !window[i].behind);
      ends_bind_mask[i] = sof_mask[i] && window[i].behind;
      behind_mask[i] = window[i].behind;
    end
    for (int start = 1; start <= STARTS; start++) begin
      mask_t from;
      from = sof_mask & ~mask_t'((1 << start) - 1);
      first_hot[start] = lowest(from);
      end_hot[start] = lowest(from & ~first_hot[start] & ends_mask);
      bind_hot[start] = lowest(from & ~first_hot[start] & ends_bind_mask);
      desc_hot[start] = lowest(desc_mask & ~mask_t'((1 << start) - 1));
      first_index[start] = index_of(first_hot[start], window_count_q);
      end_index[start] = index_of(end_hot[start], window_count_q);
      bind_index[start] = index_of(bind_hot[start], window_count_q);
      run_first[start] = (first_index[start] > WIN_W'(start)) ? first_index[start] : WIN_W'(start);
      run_end[start] = (end_index[start] > WIN_W'(start)) ? end_index[start] : WIN_W'(start);
      run_bind[start] = (bind_index[start] > WIN_W'(start)) ? bind_index[start] : WIN_W'(start);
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
  // a frame that binds now has its first comparison in this slot, against the
  // entry behind the binding one. Pushed tags increase, so one that is not
  // behind the binding descriptor has none and is dropped now. Any other one
  // is left to the next cycle, which acts on that comparison.
  always_comb begin
    ahead_nodesc_take = compare_ok && ahead_valid && !bind_now && !ahead_match && !ahead_behind;
    if (bind_now) begin
      ahead_nodesc = ahead_valid && !ahead_behind;
    end else begin
      ahead_nodesc = ahead_nodesc_take || (!compare_ok && ahead_valid);
    end
  end

  // A frame that binds now takes the head, so the run behind it ends at the
  // first frame start behind the binding descriptor.
  always_comb begin
    logic [2:0] start;
    start = step_ends ? step_halves : 3'(skip_count) + 3'd1;
    through_start = first_index[start];
    if (!ahead_nodesc) begin
      drop_end = run_first[start];
      through_open = 1'b1;
    end else if (bind_now) begin
      drop_end = run_bind[start];
      through_open = (bind_hot[start] == '0);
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
  logic [ WIN_W-1:0] count_consume_q;
  logic [       1:0] count_skip_q;
  logic              count_skipped_q;  // the skipped halves are dropped for want of a descriptor
  logic              count_run_q;
  logic [ WIN_W-1:0] count_from_q;
  logic              count_srst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_consume_q <= '0;
      count_skip_q <= '0;
      count_skipped_q <= 1'b0;
      count_run_q <= 1'b0;
      count_from_q <= '0;
      count_srst_q <= 1'b0;
    end else begin
      count_consume_q <= consume;
      count_skip_q <= skip_count;
      count_skipped_q <= state_nodesc || nodesc_skip;
      count_run_q <= nodesc_run;
      count_from_q <= nodesc_from;
      count_srst_q <= srst;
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

  // Every skipped beat has an LLR of a frame with no descriptor. Halves that
  // a decision in a soft reset consumes are flushed, so they count nowhere.
  always_comb begin
    nodesc_beats = (WIN_W + 2)'(skip_free);
    for (int i = 0; i < WINDOW; i++) begin
      nodesc_beats = nodesc_beats + (WIN_W + 2)'(counts[i]);
    end
    if (count_srst_q) begin
      nodesc_beats = '0;
    end
  end

  always_comb begin
    last_index = count_consume_q - 1'b1;
    nodesc_last = counts[last_index[WIN_W-2:0]] ||
        (!count_first_q[last_index[WIN_W-2:0]] &&
         ((last_index == '0) ? nodesc_half_q : counts[last_index[WIN_W-2:0]-1'b1]));
  end

  assign nodesc_total = (WIN_W + 3)'(nodesc_owed_q) + (WIN_W + 3)'(nodesc_beats);
  assign nodesc_pulse = (nodesc_total != '0);

  // Beats dropped before a soft reset still count after it, one a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nodesc_half_q <= 1'b0;
      nodesc_owed_q <= '0;
    end else begin
      if (count_srst_q) begin
        nodesc_half_q <= 1'b0;
      end else if (count_consume_q != '0) begin
        nodesc_half_q <= nodesc_last;
      end
      nodesc_owed_q <= (WIN_W + 2)'(nodesc_total - (WIN_W + 3)'(nodesc_pulse));
    end
  end

  // ASSERTIONS
  a_owed_room :
  assert property (@(posedge clk) disable iff (!rst_n) !nodesc_total[WIN_W+2])
  else $error("pfc_rmrx_bind: NO_DESC beats owed overflow");

  a_one_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !(lost && lost_second))
  else $error("pfc_rmrx_bind: two descriptor compares in one cycle");

  a_take_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) lost_ahead || lost_second |-> compare_ok)
  else $error("pfc_rmrx_bind: descriptor lost on a comparison with an older head");

endmodule
