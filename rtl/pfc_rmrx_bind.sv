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
    input half_t                        window_q      [WINDOW],
    input logic  [$clog2(WINDOW+1)-1:0] window_count_q,
    input logic                         head_valid,
    input logic  [  pfc_pkg::TAG_W-1:0] head_tag,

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
  localparam int unsigned TAG_W = pfc_pkg::TAG_W;

  logic             head_seen_q;
  logic             took_q;
  logic             ahead_valid;
  logic [TAG_W-1:0] ahead_tag;
  logic             ahead_match;
  logic             ahead_behind;
  logic             ahead_nodesc;
  logic             ahead_nodesc_take;  // on the registered comparison alone
  logic [WIN_W-1:0] through_start;
  logic [WIN_W-1:0] nodesc_low;
  logic [WIN_W-1:0] nodesc_high;
  logic [WIN_W-1:0] nodesc_beats;
  logic [  WIN_W:0] nodesc_total;
  logic [WIN_W-1:0] nodesc_owed_q;
  logic             nodesc_half_q;  // the beat of the last consumed half counted in NO_DESC

  // COMPARISON AGE
  // The tag comparisons stored with the halves were made on the head of the
  // previous cycle, so they do not hold in the cycle after a take or after a
  // descriptor reaches an empty queue.
  assign compare_ok = !took_q && (head_seen_q == head_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seen_q <= 1'b0;
      took_q <= 1'b1;
    end else if (srst) begin
      head_seen_q <= 1'b0;
      took_q <= 1'b1;
    end else begin
      head_seen_q <= head_valid;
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
    ahead_tag = '0;
    ahead_match = 1'b0;
    ahead_behind = 1'b0;
    lost_ahead = 1'b0;
    for (int i = WINDOW - 1; i > 0; i--) begin
      if (i > int'(skip_count) && i < int'(window_count_q) && window_q[i].sof) begin
        ahead_valid = 1'b1;
        ahead_tag = window_q[i].tag;
        ahead_match = window_q[i].match;
        ahead_behind = window_q[i].behind;
        if (window_q[i].match || window_q[i].behind) begin
          lost_ahead = compare_ok && window_q[i].behind;
        end
      end
    end
  end

  // DROP RUNS
  // Halves that follow a step ending its frame are dropped with the step up
  // to the next frame start, so a long frame's excess costs no step cycle. A
  // frame start that has no descriptor is dropped in the same way when the
  // head is not taken in this cycle. Only a take waits for the registered
  // comparison, so this one is made on the head of this cycle.
  always_comb begin
    logic [TAG_W-1:0] distance;
    distance = ahead_tag - head_tag;
    ahead_nodesc_take = compare_ok && ahead_valid && !bind_now && !ahead_match && !ahead_behind;
    ahead_nodesc = ahead_nodesc_take || (!compare_ok && ahead_valid && !bind_now &&
        (!head_valid || ((distance != '0) && distance[TAG_W-1])));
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
        if (window_q[i].sof) begin
          if (open && !through && ahead_nodesc) begin
            through = 1'b1;
            through_start = WIN_W'(i);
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
          i < int'(window_count_q) && window_q[i].sof) begin
        if (open && !run && ahead_nodesc_take) begin
          run = 1'b1;
        end else begin
          if (open && run) begin
            lost_second = window_q[i].behind;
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
  // Halves after a cut are dropped for the lost beat instead.
  assign nodesc_low = (state_nodesc || nodesc_skip) ? '0 :
      (through && !go_nodesc) ? through_start : WIN_W'(skip_count);
  assign nodesc_high = (go_nodesc || (state_nodesc && plain_drop) || through) ? consume :
      (state_nodesc || nodesc_skip) ? WIN_W'(skip_count) : '0;

  always_comb begin
    logic live;
    live = 1'b1;
    nodesc_beats = '0;
    nodesc_cut = 1'b0;
    for (int i = 0; i < WINDOW; i++) begin
      if (i >= int'(nodesc_low) && i < int'(nodesc_high)) begin
        if (live && (window_q[i].beat_first ||
                     (i == int'(nodesc_low) && !(i == 0 && nodesc_half_q)))) begin
          nodesc_beats = nodesc_beats + 1'b1;
        end
        if (window_q[i].cut) begin
          live = 1'b0;
          nodesc_cut = 1'b1;
        end
      end
    end
  end

  assign nodesc_total = (WIN_W + 1)'(nodesc_owed_q) + (WIN_W + 1)'(nodesc_beats);
  assign nodesc_pulse = (nodesc_total != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nodesc_half_q <= 1'b0;
      nodesc_owed_q <= '0;
    end else if (srst) begin
      nodesc_half_q <= 1'b0;
      nodesc_owed_q <= '0;
    end else begin
      if (consume != '0) begin
        nodesc_half_q <= (nodesc_high == consume) && (nodesc_high > nodesc_low) && !nodesc_cut;
      end
      nodesc_owed_q <= WIN_W'(nodesc_total - (WIN_W + 1)'(nodesc_pulse));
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
