// Frame-start comparisons with the decoder descriptor head and drop runs of pfc_rmrx.
module pfc_rmrx_bind #(
    parameter type half_t = logic,
    parameter int unsigned WINDOW = 16  // halves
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
    input  logic  [  pfc_pkg::TAG_W-1:0] next_tag,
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
    input logic [                 1:0] arrive_plain,
    input logic                        arrive_start,
    input logic                        stored,

    output logic compare_ok,  // the registered comparisons refer to this head
    output logic lost_ahead,
    output logic lost_second,
    output logic [$clog2(WINDOW+1)-1:0] drop_run,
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
  logic [pfc_pkg::TAG_W-1:0] ahead_tag;
  logic ahead_nodesc;
  logic ahead_nodesc_take;  // on the registered comparison alone
  logic nodesc_more[WINDOW];  // a later frame start with no descriptor
  logic [WIN_W-1:0] through_start;
  logic nodesc_run;  // a drop for want of a descriptor runs from nodesc_from
  logic [WIN_W-1:0] nodesc_from;
  logic nodesc_last;  // the last consumed half is counted
  logic [WIN_W-1:0] nodesc_beats;
  logic [WIN_W+1:0] nodesc_total;
  logic [WIN_W:0] nodesc_owed_q;
  logic srst_q;
  logic [WIN_W:0] reset_beats;
  logic nodesc_half_q;  // the beat of the last consumed half counted in NO_DESC

  // COMPARISON AGE
  // The tag comparisons stored with the halves were made on the head and the
  // entry behind it in the previous cycle. After a take that entry is the
  // head, so its comparisons are used, and they do not hold when it was not
  // there yet. Nor do they after a descriptor reaches an empty queue.
  assign compare_ok = took_q ? next_seen_q : (head_seen_q == head_valid);

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      window[i] = window_q[i];
      if (took_q) begin
        window[i].match  = window_q[i].match_next;
        window[i].behind = window_q[i].behind_next;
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

  // LOST DESCRIPTORS AHEAD
  // When this cycle takes no descriptor, the next frame start in the window
  // is already compared with the head, so skipped descriptors cost no step
  // cycle. A frame start with no descriptor takes nothing from the head, so
  // the search for a lost descriptor looks past it.
  always_comb begin
    ahead_valid = 1'b0;
    ahead_match_next = 1'b0;
    ahead_tag = '0;
    ahead_behind_next = 1'b0;
    ahead_match = 1'b0;
    ahead_behind = 1'b0;
    lost_ahead = 1'b0;
    for (int i = WINDOW - 1; i > 0; i--) begin
      if (i > int'(skip_count) && i < int'(window_count_q) && window[i].sof) begin
        ahead_valid = 1'b1;
        ahead_match_next = window[i].match_next;
        ahead_tag = window[i].tag;
        ahead_behind_next = window[i].behind_next;
        ahead_match = window[i].match;
        ahead_behind = window[i].behind;
        if (window[i].match || window[i].behind) begin
          lost_ahead = compare_ok && window[i].behind;
        end
      end
    end
  end

  // DROP RUNS
  // Halves that follow a step ending its frame are dropped with the step up
  // to the next frame start, so a long frame's excess costs no step cycle. A
  // frame start that has no descriptor is dropped in the same way, and so
  // are the frames with no descriptor right behind it. A frame start behind
  // a frame that binds now meets the entry behind the head next. That entry
  // is not open yet when it was not shown in the previous cycle. After a take
  // in the previous cycle its registered comparison is not there, and the
  // drop alone is judged on its tag of this cycle, which no take sees.
  always_comb begin
    logic [pfc_pkg::TAG_W-1:0] distance;
    distance = ahead_tag - next_tag;
    ahead_nodesc_take = compare_ok && ahead_valid && !bind_now && !ahead_match && !ahead_behind;
    if (bind_now && took_q) begin
      ahead_nodesc = ahead_valid &&
          (!next_valid || ((distance != '0) && distance[pfc_pkg::TAG_W-1]));
    end else if (bind_now) begin
      ahead_nodesc = ahead_valid && (!next_seen_q || (!ahead_match_next && !ahead_behind_next));
    end else begin
      ahead_nodesc = ahead_nodesc_take || (!compare_ok && ahead_valid);
    end
  end

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      nodesc_more[i] = compare_ok && !bind_now && !window[i].match && !window[i].behind;
    end
  end

  always_comb begin
    logic open;
    open = 1'b1;
    drop_run = '0;
    through = 1'b0;
    through_start = '0;
    for (int i = 1; i < WINDOW; i++) begin
      if (i >= (step_ends ? int'(step_halves) : int'(skip_count) + 1) &&
          i < int'(window_count_q)) begin
        if (window[i].sof) begin
          if (open && !through && ahead_nodesc) begin
            through = 1'b1;
            through_start = WIN_W'(i);
          end else if (open && through && nodesc_more[i]) begin
            through = 1'b1;
          end else begin
            open = 1'b0;
          end
        end
        if (open) begin
          drop_run = drop_run + 1'b1;
        end
      end
    end
    through = through && (step_ends || drop_g0);
    through_open = through && open;
  end

  // The frame start after a dropped one is compared in the same cycle. The
  // run is traced again on the registered comparisons alone, so that no take
  // depends on the head of this cycle.
  always_comb begin
    logic open;
    logic run;
    open = 1'b1;
    run = 1'b0;
    lost_second = 1'b0;
    for (int i = 1; i < WINDOW; i++) begin
      if (i >= (bound_ends ? int'(step_halves) : int'(skip_count) + 1) &&
          i < int'(window_count_q) && window[i].sof) begin
        if (open && (run ? nodesc_more[i] : ahead_nodesc_take)) begin
          run = 1'b1;
        end else begin
          if (open && run) begin
            lost_second = window[i].behind;
          end
          open = 1'b0;
        end
      end
    end
    lost_second = lost_second && run && (bound_ends || drop_take) && compare_ok && !lost;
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

  always_comb begin
    logic live;
    logic included;
    logic beat_counted;
    live = 1'b1;
    beat_counted = nodesc_half_q;
    nodesc_beats = '0;
    nodesc_cut = 1'b0;
    nodesc_last = 1'b0;
    for (int i = 0; i < WINDOW; i++) begin
      included = (i < int'(consume)) &&
          ((i < int'(skip_count) && (state_nodesc || nodesc_skip)) ||
           (nodesc_run && i >= int'(nodesc_from)));
      if (window[i].beat_first) begin
        beat_counted = 1'b0;
      end
      if (included && window[i].sof) begin
        live = 1'b1;
        nodesc_cut = 1'b0;
      end
      if (included && live && !beat_counted) begin
        nodesc_beats = nodesc_beats + 1'b1;
        beat_counted = 1'b1;
      end
      if (included && window[i].cut) begin
        live = 1'b0;
        nodesc_cut = 1'b1;
      end
      if (i + 1 == int'(consume)) begin
        nodesc_last = beat_counted;
      end
    end
  end

  // A frame with no descriptor whose drop goes on when a soft reset starts
  // has had its beats dropped already, also those still on their way through
  // the window and the arrival stages, so they count as well.
  always_comb begin
    logic counted;
    logic rest_start;
    counted = (consume == '0) ? nodesc_half_q : nodesc_last;
    rest_start = 1'b0;
    reset_beats = '0;
    for (int i = 0; i < WINDOW; i++) begin
      if (i >= int'(consume) && i < int'(window_count_q)) begin
        if (window_q[i].beat_first) begin
          counted = 1'b0;
        end
        if (window_q[i].sof) begin
          rest_start = 1'b1;
        end
        if (!counted) begin
          reset_beats = reset_beats + 1'b1;
          counted = 1'b1;
        end
      end
    end
    reset_beats = reset_beats + (WIN_W + 1)'(arrive_plain);
    if (!srst || srst_q || !nodesc_open || rest_start || arrive_start || stored) begin
      reset_beats = '0;
    end
  end

  assign nodesc_total = (WIN_W + 2)'(nodesc_owed_q) + (WIN_W + 2)'(nodesc_beats) +
      (WIN_W + 2)'(reset_beats);
  assign nodesc_pulse = (nodesc_total != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nodesc_half_q <= 1'b0;
      nodesc_owed_q <= '0;
      srst_q <= 1'b0;
    end else if (srst) begin
      // Beats already dropped still count after the window is flushed.
      nodesc_half_q <= 1'b0;
      nodesc_owed_q <= (WIN_W + 1)'(nodesc_total - (WIN_W + 2)'(nodesc_pulse));
      srst_q <= 1'b1;
    end else begin
      if (consume != '0) begin
        nodesc_half_q <= nodesc_last;
      end
      nodesc_owed_q <= (WIN_W + 1)'(nodesc_total - (WIN_W + 2)'(nodesc_pulse));
      srst_q <= 1'b0;
    end
  end

  // ASSERTIONS
  a_one_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !(lost && lost_second))
  else $error("pfc_rmrx_bind: two descriptor compares in one cycle");

  a_take_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) lost_ahead || lost_second |-> compare_ok)
  else $error("pfc_rmrx_bind: descriptor lost on a comparison with an older head");

endmodule
