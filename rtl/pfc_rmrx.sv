// LLR unpacker and depuncturer that binds frames to descriptors and issues steps on their slots.
module pfc_rmrx #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t,
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic srst,

    // LLR in
    input logic [2*CFG.lanes*pfc_pkg::LLR_W-1:0] s_llr_tdata,
    input logic [        pfc_pkg::PK_USER_W-1:0] s_llr_tuser,
    // verilator lint_off UNUSEDSIGNAL
    input logic                                  s_llr_tlast,  // the eof bits carry the same
    // verilator lint_on UNUSEDSIGNAL
    input logic                                  s_llr_tvalid,

    // Oldest open decoder descriptor
    input logic dec_head_valid,
    input desc_t dec_head,
    input logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] dec_head_record,
    input logic dec_head_fresh,
    input logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] dec_head_len_mod,
    input logic [pfc_pkg::PERIOD_W-1:0] dec_head_len_periods,
    input logic [pfc_pkg::pfc_types#(CFG)::PROC_W-1:0] dec_head_active,
    input logic [pfc_pkg::OFS_W-1:0] dec_head_offset,
    output logic dec_head_bind,
    output logic dec_head_lost,

    // Table read port, row one cycle after the address
    output logic rd_slot,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    // verilator lint_off UNUSEDSIGNAL
    input tbl_row_t rd_row,  // only the tail length
    input tbl_code_t [1:0] code,  // T and the puncture patterns
    // verilator lint_on UNUSEDSIGNAL

    // Steps toward pfc_dec_core and pfc_time
    output logic out_valid,
    output llr_step_t out_step,
    output logic out_close,  // alone: the frame of out_step ends, with a step: the one before
    output logic out_close_overrun,  // the closed frame lost a beat
    output logic out_short,
    output logic out_long,
    output logic out_overrun,
    output logic out_underrun,

    output pfc_pkg::pfc_events_t events
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LLR_W = pfc_pkg::LLR_W;
  localparam int unsigned HALF_W = LANES * LLR_W;
  localparam int unsigned BUF_DEPTH = CFG.llr_buf_depth;
  localparam int unsigned WINDOW = 12;  // halves
  localparam int unsigned WIN_W = $clog2(WINDOW + 1);
  // Beats that wait for their drop decision need room beyond the held ones.
  localparam int unsigned RAM_DEPTH = BUF_DEPTH + 4;
  localparam int unsigned RAM_PTR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_LEVEL_W = $clog2(RAM_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(RAM_DEPTH + WINDOW + 4) + 1;
  localparam int unsigned TAG_W = pfc_pkg::TAG_W;
  localparam int unsigned LEN_W = pfc_pkg::LEN_W;
  localparam int unsigned TAIL_W = pfc_pkg::TAIL_W;
  localparam int unsigned WAIT_W = pfc_pkg::WAIT_W;
  localparam int unsigned TIME_W = WAIT_W + 1;
  localparam int unsigned PERIOD_W = pfc_pkg::PERIOD_W;
  localparam int unsigned PHASE_W = pfc_pkg::clog2_min1(CFG.t_max);
  localparam int unsigned T_W = $clog2(CFG.t_max + 1);
  localparam int unsigned M_W = $clog2(CFG.m_max + 1);
  localparam int unsigned PROC_W = $clog2(CFG.num_proc + 1);
  localparam int unsigned RECORD_W = pfc_pkg::clog2_min1(CFG.cmpl_depth);
  localparam logic [M_W-1:0] SINCE_MAX = M_W'(CFG.m_max);
  // Beat on the port to the step leaving the output register, with no backlog
  localparam int unsigned PIPE_DELAY = 5;
  localparam logic [LLR_W-1:0] LLR_MIN = {1'b1, {(LLR_W - 1) {1'b0}}};
  localparam logic [LLR_W-1:0] LLR_MIN_SAT = {1'b1, {(LLR_W - 2) {1'b0}}, 1'b1};

  // Packed-stream TUSER, bit 0 (partial) last
  typedef struct packed {
    logic [TAG_W-1:0] tag1;
    logic [TAG_W-1:0] tag0;
    logic [1:0]       mrk;
    logic [1:0]       eof;
    logic [1:0]       sof;
    logic             partial;
  } pk_user_t;

  typedef struct packed {
    pk_user_t          user;
    logic [TIME_W-1:0] arrival;
    logic              cut;      // a later beat of the stream was dropped
  } beat_ctrl_t;

  typedef struct packed {
    logic [HALF_W-1:0] llr;
    logic              sof;
    logic              eof;
    logic              mrk;
    logic [TAG_W-1:0]  tag;
    logic [TIME_W-1:0] arrival;
    logic              cut;
    logic              beat_first;  // half 0 of its beat
    logic              beat_last;   // the beat has no later half
  } half_t;

  typedef struct packed {
    logic [2*HALF_W-1:0] data;
    beat_ctrl_t          ctrl;
  } beat_t;

  typedef enum logic [1:0] {
    ST_IDLE,    // dropping up to the next frame start
    ST_NODESC,  // dropping a frame that found no descriptor
    ST_BOUND    // steps of a bound frame
  } state_e;

  // CYCLE COUNT
  logic [TIME_W-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // ARRIVAL STAGES
  // A beat is stored two cycles after it is taken, once the decisions that
  // tell whether the buffer can hold it are made.
  beat_t arrive_q      [2];
  logic  arrive_valid_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid_q[0] <= 1'b0;
      arrive_valid_q[1] <= 1'b0;
    end else begin
      arrive_valid_q[0] <= s_llr_tvalid && !srst;
      arrive_valid_q[1] <= arrive_valid_q[0] && !srst;
    end
  end

  always_ff @(posedge clk) begin
    arrive_q[0] <= '{
        data: s_llr_tdata,
        ctrl: '{user: pk_user_t'(s_llr_tuser), arrival: cycle_q, cut: 1'b0}
    };
    arrive_q[1] <= arrive_q[0];
  end

  // BUFFER AND WINDOW SIGNALS
  beat_ctrl_t                   buf_ctrl_q                                           [RAM_DEPTH];
  logic       [  RAM_PTR_W-1:0] buf_wr_q;
  logic       [  RAM_PTR_W-1:0] buf_rd_q;
  logic       [RAM_LEVEL_W-1:0] buf_level_q;
  logic                         buf_write;
  logic                         buf_read;
  logic       [   2*HALF_W-1:0] buf_rdata;
  beat_ctrl_t                   read_ctrl_q;
  logic                         read_pending_q;
  logic                         bypass;
  logic       [RAM_LEVEL_W-1:0] ram_sof_q;  // stored beats with a frame start
  logic                         read_sof;

  half_t                        window_q                                             [   WINDOW];
  half_t                        window_next                                          [   WINDOW];
  logic       [      WIN_W-1:0] window_count_q;
  logic       [      WIN_W-1:0] consume;
  logic       [            2:0] append_count;
  half_t                        append_half                                          [        4];
  half_t                        read_half                                            [        2];
  half_t                        bypass_half                                          [        2];
  logic       [            1:0] read_count;
  logic       [            1:0] bypass_count;
  logic       [      WIN_W+1:0] window_need;
  half_t                        h0;
  // verilator lint_off UNUSEDSIGNAL
  half_t                        h1;  // a v half, its marker and tag are not read
  half_t                        h2;
  half_t                        h3;
  half_t                        h4;
  // verilator lint_on UNUSEDSIGNAL
  logic                         h0_valid;
  logic                         h1_valid;
  logic                         h2_valid;
  logic                         h3_valid;
  logic                         h4_valid;

  // OCCUPANCY
  // A beat is held until all its halves are consumed, and a step is consumed
  // three cycles after its slot. The drop decision for a beat taken in cycle
  // c is made in cycle c + 2 against the accepted beats before it less those
  // consumed by the end of that cycle, which are the beats held in cycle c.
  logic       [    COUNT_W-1:0] accepted_q;
  logic       [    COUNT_W-1:0] finished_q;
  logic       [    COUNT_W-1:0] finished_next;
  logic       [    COUNT_W-1:0] held;
  logic       [      WIN_W-1:0] finished_now;
  logic                         decide;
  logic                         dead_q;  // a beat was dropped, no frame start since
  logic                         arrive_sof;
  logic                         accept;
  logic                         drop_beat;
  logic       [  RAM_PTR_W-1:0] prev_idx_q;  // buffer word of the last accepted beat
  logic                         prev_unread_q;  // it is still in the buffer
  logic                         prev_pending_q;  // it is being read into the window
  logic                         cut_ram;
  logic                         cut_read;
  logic                         cut_pending;
  logic                         cut_window;

  always_comb begin
    finished_now = '0;
    for (int i = 0; i < WINDOW; i++) begin
      if (i < int'(consume) && window_q[i].beat_last) begin
        finished_now = finished_now + 1'b1;
      end
    end
  end

  assign finished_next = finished_q + COUNT_W'(finished_now);
  assign held = accepted_q - finished_next;
  // Beats after a dropped one are discarded here up to the next frame start,
  // so that they are never held.
  assign arrive_sof = arrive_q[1].ctrl.user.sof[0] ||
      (arrive_q[1].ctrl.user.sof[1] && !arrive_q[1].ctrl.user.partial);
  assign decide = arrive_valid_q[1] && !srst;
  assign drop_beat = decide && (held >= COUNT_W'(BUF_DEPTH));
  assign accept = decide && !drop_beat && (!dead_q || arrive_sof);

  // A dropped beat ends the frame at the last accepted beat, which is still
  // held and so cannot have left the window.
  assign cut_read = drop_beat && prev_unread_q && buf_read && (buf_rd_q == prev_idx_q);
  assign cut_ram = drop_beat && prev_unread_q && !cut_read;
  assign cut_pending = drop_beat && prev_pending_q;
  assign cut_window = drop_beat && !prev_unread_q && !prev_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
      finished_q <= '0;
      prev_idx_q <= '0;
      prev_unread_q <= 1'b0;
      prev_pending_q <= 1'b0;
      dead_q <= 1'b1;
    end else if (srst) begin
      accepted_q <= '0;
      finished_q <= '0;
      prev_unread_q <= 1'b0;
      prev_pending_q <= 1'b0;
      dead_q <= 1'b1;
    end else begin
      finished_q <= finished_next;
      if (drop_beat) begin
        dead_q <= 1'b1;
      end else if (accept) begin
        dead_q <= 1'b0;
      end
      prev_pending_q <= 1'b0;
      if (accept) begin
        accepted_q <= accepted_q + 1'b1;
        prev_idx_q <= buf_wr_q;
        prev_unread_q <= buf_write;
      end else if (prev_unread_q && buf_read && (buf_rd_q == prev_idx_q)) begin
        prev_unread_q  <= 1'b0;
        prev_pending_q <= 1'b1;
      end
    end
  end

  // INPUT BUFFER
  // A read or a bypass is started only when its halves fit even if nothing
  // is consumed meanwhile, so the window never overflows.
  assign window_need = (WIN_W + 2)'(window_count_q) + (read_pending_q ? 'd2 : 'd0) + 'd2;
  assign buf_read = !srst && (buf_level_q != '0) && (window_need <= (WIN_W + 2)'(WINDOW));
  assign bypass = accept && (buf_level_q == '0) && (window_need <= (WIN_W + 2)'(WINDOW));
  assign buf_write = accept && !bypass;
  assign read_sof = buf_read && (buf_ctrl_q[buf_rd_q].user.sof[0] ||
      (buf_ctrl_q[buf_rd_q].user.sof[1] && !buf_ctrl_q[buf_rd_q].user.partial));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_q <= '0;
      buf_rd_q <= '0;
      buf_level_q <= '0;
      read_pending_q <= 1'b0;
      ram_sof_q <= '0;
    end else if (srst) begin
      buf_wr_q <= '0;
      buf_rd_q <= '0;
      buf_level_q <= '0;
      read_pending_q <= 1'b0;
      ram_sof_q <= '0;
    end else begin
      if (buf_write) begin
        buf_wr_q <= (buf_wr_q == RAM_PTR_W'(RAM_DEPTH - 1)) ? '0 : buf_wr_q + 1'b1;
      end
      ram_sof_q <= ram_sof_q + RAM_LEVEL_W'(buf_write && arrive_sof) - RAM_LEVEL_W'(read_sof);
      if (buf_read) begin
        buf_rd_q <= (buf_rd_q == RAM_PTR_W'(RAM_DEPTH - 1)) ? '0 : buf_rd_q + 1'b1;
      end
      buf_level_q <= buf_level_q + RAM_LEVEL_W'(buf_write) - RAM_LEVEL_W'(buf_read);
      read_pending_q <= buf_read;
    end
  end

  always_ff @(posedge clk) begin
    if (buf_write) begin
      buf_ctrl_q[buf_wr_q] <= arrive_q[1].ctrl;
    end
    if (cut_ram) begin
      buf_ctrl_q[prev_idx_q].cut <= 1'b1;
    end
    if (buf_read) begin
      read_ctrl_q <= buf_ctrl_q[buf_rd_q];
      read_ctrl_q.cut <= buf_ctrl_q[buf_rd_q].cut || cut_read;
    end
  end

  pfc_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(2 * HALF_W)
  ) u_buffer (
      .clk  (clk),
      .we   (buf_write),
      .waddr(buf_wr_q),
      .wdata(arrive_q[1].data),
      .re   (buf_read),
      .raddr(buf_rd_q),
      .rdata(buf_rdata)
  );

  // UNPACK WINDOW
  function automatic half_t make_half(input logic [2*HALF_W-1:0] data, input beat_ctrl_t ctrl,
                                      input logic cut, input logic second);
    half_t half;
    half.llr = second ? data[2*HALF_W-1:HALF_W] : data[HALF_W-1:0];
    half.sof = ctrl.user.sof[second];
    half.eof = ctrl.user.eof[second];
    half.mrk = ctrl.user.mrk[second];
    half.tag = second ? ctrl.user.tag1 : ctrl.user.tag0;
    half.arrival = ctrl.arrival;
    half.cut = (ctrl.cut || cut) && (second || ctrl.user.partial);
    half.beat_first = !second;
    half.beat_last = second || ctrl.user.partial;
    return half;
  endfunction

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      read_half[k]   = make_half(buf_rdata, read_ctrl_q, cut_pending, k[0]);
      bypass_half[k] = make_half(arrive_q[1].data, arrive_q[1].ctrl, 1'b0, k[0]);
    end
    read_count = !read_pending_q ? 2'd0 : read_ctrl_q.user.partial ? 2'd1 : 2'd2;
    bypass_count = !bypass ? 2'd0 : arrive_q[1].ctrl.user.partial ? 2'd1 : 2'd2;
    append_count = 3'(read_count) + 3'(bypass_count);
    // Read halves first, then bypass halves
    append_half[0] = (read_count != 2'd0) ? read_half[0] : bypass_half[0];
    append_half[1] = (read_count == 2'd2) ? read_half[1] :
        (read_count == 2'd1) ? bypass_half[0] : bypass_half[1];
    append_half[2] = (read_count == 2'd2) ? bypass_half[0] : bypass_half[1];
    append_half[3] = bypass_half[1];
  end

  assign h0 = window_q[0];
  assign h1 = window_q[1];
  assign h2 = window_q[2];
  assign h3 = window_q[3];
  assign h0_valid = (window_count_q != '0);
  assign h1_valid = (window_count_q > WIN_W'(1));
  assign h2_valid = (window_count_q > WIN_W'(2));
  assign h3_valid = (window_count_q > WIN_W'(3));
  assign h4 = window_q[4];
  assign h4_valid = (window_count_q > WIN_W'(4));

  always_comb begin
    int kept;
    kept = int'(window_count_q) - int'(consume);
    for (int slot = 0; slot < WINDOW; slot++) begin
      window_next[slot] = window_q[slot];
      for (int from = slot; from < WINDOW; from ++) begin
        if (slot < kept && from == slot + int'(consume)) begin
          window_next[slot] = window_q[from];
        end
      end
      for (int k = 0; k < 4; k++) begin
        if (slot >= kept && slot == kept + k && k < int'(append_count)) begin
          window_next[slot] = append_half[k];
        end
      end
      if (cut_window && slot == kept - 1) begin
        window_next[slot].cut = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
    end else if (srst) begin
      window_count_q <= '0;
    end else begin
      window_count_q <= window_count_q - WIN_W'(consume) + WIN_W'(append_count);
    end
  end

  always_ff @(posedge clk) begin
    window_q <= window_next;
  end

  // FRAME AND CHAIN STATE
  state_e state_q;
  logic [TAG_W-1:0] frame_tag_q;
  logic [RECORD_W-1:0] frame_record_q;
  logic frame_slot_q;
  pfc_pkg::pfc_rate_e frame_rate_q;
  logic frame_term_q;
  logic frame_first_q;
  logic frame_fresh_q;
  logic [LEN_W-1:0] data_left_q;
  logic [TAIL_W-1:0] tail_count_q;
  logic [TAIL_W-1:0] tail_len_q;
  logic bound_last_q;  // the frame was bound in the previous cycle
  logic [1:0] punct_q;
  logic [PHASE_W-1:0] phase_q;
  logic [PERIOD_W-1:0] period_q;
  logic [M_W-1:0] since_q;
  logic erase_q;
  logic broken_q;  // steps went missing since the last issued one
  logic lost_break_q;  // a descriptor was skipped since the last bind
  logic [PHASE_W-1:0] chain_phase_q;  // start of the frame after the last consumed one
  logic [PERIOD_W-1:0] chain_period_q;
  logic [PROC_W-1:0] frame_active_q;
  logic [pfc_pkg::OFS_W-1:0] frame_offset_q;
  logic nodesc_half_q;  // the beat of the last consumed half counted in NO_DESC

  // STEP DECISION
  logic tag_equal;
  logic tag_behind;
  logic bind_now;
  logic lost;
  logic lost_any;
  logic consume_desc;
  logic [PHASE_W-1:0] start_phase;
  logic [PERIOD_W-1:0] start_period;
  logic [PHASE_W:0] end_sum;
  logic end_wrap;
  logic [PHASE_W-1:0] end_phase;
  logic [PERIOD_W-1:0] end_period;
  logic [TAIL_W-1:0] tail_now;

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
  logic need_v;
  logic make_step;
  logic make_close;
  logic step_end_half;
  logic step_reveal;
  logic next_need_v;
  logic next_sof;
  logic next_eof;
  logic next_first;
  logic next_valid;
  logic step_cut;
  logic step_exp_last;
  logic step_pending;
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
  logic step_ends;
  logic [2:0] step_halves;
  logic [WIN_W-1:0] excess;
  logic ahead_nodesc;
  logic through;  // the drop runs on through a frame with no descriptor
  logic [WIN_W-1:0] through_start;
  logic through_open;  // and that frame goes on past the window
  logic second_valid;
  logic [TAG_W-1:0] second_tag;
  logic lost_second;
  logic [1:0] skip_count;
  logic close_prev;  // the running frame ends before this cycle's frame start
  logic bound;
  logic skip;
  // verilator lint_off UNUSEDSIGNAL
  half_t g0;  // first half after a skipped one
  half_t g1;
  half_t g2;
  // verilator lint_on UNUSEDSIGNAL
  logic g0_valid;
  logic g1_valid;
  logic g2_valid;
  logic go_idle;
  logic go_nodesc;
  logic drop_g0;  // with the halves after it up to the next frame start
  logic [WIN_W-1:0] drop_run;
  logic plain_drop;
  logic [WIN_W-1:0] nodesc_low;
  logic [WIN_W-1:0] nodesc_high;
  logic [WIN_W-1:0] nodesc_beats;
  logic nodesc_cut;
  logic [WIN_W:0] nodesc_total;
  logic [WIN_W-1:0] nodesc_owed_q;
  logic nodesc_pulse;
  logic ahead_valid;
  logic [TAG_W-1:0] ahead_tag;
  logic lost_ahead;
  logic window_sof;
  logic pending_sof;
  logic [TAG_W-1:0] arrive_tag;
  logic lost_arrival;
  logic step_broken;
  logic [M_W-1:0] step_since;
  logic step_erase;

  assign tail_now = bound_last_q ? rd_row.tail : tail_len_q;

  // Frame state seen by the decision
  // A frame that has all its steps counts as ended, and a lone half that
  // ends a beat before a frame start in the same beat is dropped in the same
  // cycle, so neither costs a step cycle. A running frame cut by a frame
  // start is closed on the new frame's first step.
  assign frame_full = (state_q == ST_BOUND) && (data_left_q == '0) && (tail_count_q == tail_now);
  assign running = (state_q == ST_BOUND) && !frame_full;
  assign run_need_v = code[frame_slot_q].punct[frame_rate_q][punct_q];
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
  assign skip_count = end_at_u2 ? 2'd2 : 2'(skip);
  assign g0 = end_at_u2 ? h2 : skip ? h1 : h0;
  assign g1 = end_at_u2 ? h3 : skip ? h2 : h1;
  assign g2 = end_at_u2 ? h4 : skip ? h3 : h2;
  assign g0_valid = h0_valid;
  assign g1_valid = end_at_u2 ? h3_valid : skip ? h2_valid : h1_valid;
  assign g2_valid = end_at_u2 ? h4_valid : skip ? h3_valid : h2_valid;

  // Lost descriptors ahead
  // When this cycle takes no descriptor, the next frame start in the window
  // is already compared with the head, so skipped descriptors cost no step
  // cycle.
  always_comb begin
    ahead_valid = 1'b0;
    ahead_tag   = '0;
    for (int i = WINDOW - 1; i > 0; i--) begin
      if (i > int'(skip_count) && i < int'(window_count_q) && window_q[i].sof) begin
        ahead_valid = 1'b1;
        ahead_tag   = window_q[i].tag;
      end
    end
  end

  assign lost_ahead = ahead_valid && dec_head_valid && (ahead_tag != dec_head.tag) &&
      !(TAG_W'(ahead_tag - dec_head.tag) >= TAG_W'(1 << (TAG_W - 1)));

  // A frame start that is taken with no other one ahead of it is compared
  // as soon as its beat is accepted, one cycle before it reaches the window.
  always_comb begin
    window_sof = 1'b0;
    for (int i = 0; i < WINDOW; i++) begin
      if (i < int'(window_count_q) && window_q[i].sof && !(i == int'(skip_count) && go_nodesc)) begin
        window_sof = 1'b1;
      end
    end
  end

  assign pending_sof = read_pending_q && (read_ctrl_q.user.sof[0] ||
      (read_ctrl_q.user.sof[1] && !read_ctrl_q.user.partial));
  assign arrive_tag = arrive_q[1].ctrl.user.sof[0] ? arrive_q[1].ctrl.user.tag0 :
      arrive_q[1].ctrl.user.tag1;
  assign lost_arrival = accept && arrive_sof && !window_sof && !pending_sof && !bind_now && !lost &&
      (ram_sof_q == '0) && dec_head_valid && (arrive_tag != dec_head.tag) &&
      !(TAG_W'(arrive_tag - dec_head.tag) >= TAG_W'(1 << (TAG_W - 1)));
  assign lost_any = lost || lost_arrival || lost_second;

  assign tag_equal = (g0.tag == dec_head.tag);
  assign tag_behind = !tag_equal && !(TAG_W'(g0.tag - dec_head.tag) >= TAG_W'(1 << (TAG_W - 1)));

  // Chain position of the head descriptor
  assign start_phase = dec_head_fresh ? '0 : chain_phase_q;
  assign start_period = dec_head_fresh ? '0 : chain_period_q;
  assign end_sum = {1'b0, start_phase} + {1'b0, dec_head_len_mod};
  assign end_wrap = end_sum >= (PHASE_W + 1)'(code[dec_head.slot].t);
  assign end_phase = end_wrap ? PHASE_W'(end_sum - (PHASE_W + 1)'(code[dec_head.slot].t))
                              : PHASE_W'(end_sum);
  assign end_period = start_period + dec_head_len_periods + PERIOD_W'(end_wrap);
  assign rd_slot = dec_head.slot;
  assign rd_phase = end_phase;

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
      f_fresh = dec_head_fresh;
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
    f_period_len = code[f_slot].t;

    if (g0_valid) begin
      if (bound) begin
        try_step = 1'b1;
      end else if (g0.sof) begin
        if (dec_head_valid && tag_equal) begin
          try_step = 1'b1;
        end else if (dec_head_valid && tag_behind) begin
          lost = 1'b1;
        end else begin
          drop_g0   = 1'b1;
          go_nodesc = 1'b1;
        end
      end else begin
        drop_g0 = 1'b1;
      end
    end

    // Step assembly
    need_v = code[f_slot].punct[f_rate][f_punct];
    if (try_step) begin
      if (need_v && (g0.eof || g0.cut || (g1_valid && g1.sof))) begin
        // The u half has no v, so the frame ends at its previous step.
        bind_now = !bound;
        make_close = 1'b1;
        drop_g0 = 1'b1;
        go_idle = 1'b1;
      end else if (!need_v || g1_valid) begin
        bind_now  = !bound;
        make_step = 1'b1;
      end
    end

    // Only a first step can carry the close, anything else closes alone
    if (close_prev && !make_step) begin
      bind_now = 1'b0;
      lost = 1'b0;
      make_close = 1'b1;
      go_idle = 1'b1;
      go_nodesc = 1'b0;
      drop_g0 = 1'b0;
    end

    // The frame start at the head of the window is settled first
    if (g0_valid && (!g0.sof || go_nodesc) && !close_prev && lost_ahead) begin
      lost = 1'b1;
    end

  end

  // Dropped halves
  // A drop takes every half up to the next frame start in the window, and
  // each beat with an LLR dropped for want of a descriptor counts once.
  assign plain_drop = drop_g0 && !g0.sof;
  assign nodesc_low = (state_q == ST_NODESC) ? '0 : (through && !go_nodesc) ? through_start :
      WIN_W'(skip_count);
  assign nodesc_high = (go_nodesc || (state_q == ST_NODESC && plain_drop) || through) ? consume :
      (state_q == ST_NODESC) ? WIN_W'(skip_count) : '0;

  // Halves after a cut are dropped for the lost beat, not for want of a
  // descriptor.
  always_comb begin
    logic live;
    live = 1'b1;
    nodesc_beats = '0;
    nodesc_cut = 1'b0;
    for (int i = 0; i < WINDOW; i++) begin
      if (i >= int'(nodesc_low) && i < int'(nodesc_high)) begin
        if (live && (window_q[i].beat_first || (i == int'(nodesc_low) &&
                                                 !(i == 0 && nodesc_half_q)))) begin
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

  assign step_end_half = need_v ? (g1.eof || g1.cut) : (g0.eof || g0.cut);

  // Same-beat lookahead
  // The half after the step is read only when it shares the step's beat.
  // A frame start there, or an end on a u half that needs its v, ends the
  // frame at this step, so the step carries the end instead of a close.
  assign next_sof = need_v ? g2.sof : g1.sof;
  assign next_eof = need_v ? g2.eof : g1.eof;
  assign next_first = need_v ? g2.beat_first : g1.beat_first;
  assign next_valid = need_v ? g2_valid : g1_valid;
  assign next_need_v = code[f_slot].punct[f_rate][(f_punct==2'(f_rate))?2'd0 : f_punct+2'd1];
  assign step_reveal = next_valid && !next_first && !step_end_half &&
      (next_sof || (next_eof && next_need_v));
  assign step_cut = need_v ? g1.cut : g0.cut;
  assign step_is_data = (f_data_left != '0);
  assign step_pending = step_is_data && (f_data_left == LEN_W'(1)) && f_term && bind_now;
  assign step_exp_last = step_is_data ?
      ((f_data_left == LEN_W'(1)) && (!f_term || (!bind_now && tail_now == '0))) :
      ((f_tail_count + 1'b1) == tail_now);
  assign step_last = step_exp_last || ((step_end_half || step_reveal) && !step_pending);
  // A cut after the expected last step leaves the frame long.
  assign step_long = step_exp_last && !(need_v ? g1.eof : g0.eof);
  assign step_short = !step_exp_last && (step_end_half || step_reveal) && !step_pending;
  assign step_broken = broken_q || (bind_now && lost_break_q) || close_prev;
  assign step_since = (f_fresh && f_first) ? '0 : step_broken ? '0 : since_q;
  assign step_erase = (f_fresh && f_first) ? 1'b0 : step_broken ? 1'b1 : erase_q;

  // Excess after a frame end
  // Halves that follow a step ending its frame are dropped with the step up
  // to the next frame start, so a long frame's excess costs no step cycle.
  assign step_ends = make_step && (step_last || (step_pending && (step_end_half || step_reveal)));
  assign step_halves = 3'(skip_count) + (need_v ? 3'd2 : 3'd1);
  // A frame start that has no descriptor is dropped in the same way when
  // the head is not taken in this cycle.
  assign ahead_nodesc = ahead_valid && !bind_now && (!dec_head_valid ||
      ((ahead_tag != dec_head.tag) && (TAG_W'(ahead_tag - dec_head.tag) >= TAG_W'(1 << (TAG_W - 1)))));

  always_comb begin
    logic open;
    open = 1'b1;
    excess = '0;
    drop_run = '0;
    through = 1'b0;
    through_start = '0;
    second_valid = 1'b0;
    second_tag = '0;
    for (int i = 1; i < WINDOW; i++) begin
      if (i >= (step_ends ? int'(step_halves) : int'(skip_count) + 1) && i < int'(window_count_q)) begin
        if (window_q[i].sof) begin
          if (open && !through && ahead_nodesc) begin
            through = 1'b1;
            through_start = WIN_W'(i);
          end else begin
            if (open && through) begin
              second_valid = 1'b1;
              second_tag   = window_q[i].tag;
            end
            open = 1'b0;
          end
        end
        if (open) begin
          excess   = excess + 1'b1;
          drop_run = drop_run + 1'b1;
        end
      end
    end
    through = through && (step_ends || drop_g0);
    through_open = through && open;
  end

  // The frame start after a dropped one is compared in the same cycle.
  assign lost_second = through && second_valid && dec_head_valid && (second_tag != dec_head.tag) &&
      !(TAG_W'(second_tag - dec_head.tag) >= TAG_W'(1 << (TAG_W - 1)));

  assign consume = step_ends ? WIN_W'(step_halves) + excess :
      WIN_W'(skip_count) + (drop_g0 ? WIN_W'(1) + drop_run : (make_step && !need_v) ? WIN_W'(1) :
      make_step ? WIN_W'(2) : WIN_W'(0));
  assign consume_desc = bind_now || lost_any;
  assign dec_head_bind = bind_now && !srst;
  assign dec_head_lost = lost_any && !srst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      frame_first_q <= 1'b0;
      frame_fresh_q <= 1'b0;
      data_left_q <= '0;
      tail_count_q <= '0;
      tail_len_q <= '0;
      bound_last_q <= 1'b0;
      punct_q <= '0;
      phase_q <= '0;
      period_q <= '0;
      since_q <= '0;
      erase_q <= 1'b0;
      broken_q <= 1'b0;
      lost_break_q <= 1'b0;
      chain_phase_q <= '0;
      chain_period_q <= '0;
      frame_active_q <= '0;
      frame_offset_q <= '0;
      nodesc_half_q <= 1'b0;
      nodesc_owed_q <= '0;
      frame_tag_q <= '0;
      frame_record_q <= '0;
      frame_slot_q <= 1'b0;
      frame_rate_q <= pfc_pkg::RATE_1_2;
      frame_term_q <= 1'b0;
    end else if (srst) begin
      state_q <= ST_IDLE;
      bound_last_q <= 1'b0;
      broken_q <= 1'b0;
      lost_break_q <= 1'b0;
      since_q <= '0;
      erase_q <= 1'b0;
      chain_phase_q <= '0;
      chain_period_q <= '0;
      nodesc_half_q <= 1'b0;
      nodesc_owed_q <= '0;
    end else begin
      bound_last_q <= bind_now;
      if (bound_last_q) begin
        tail_len_q <= rd_row.tail;
      end

      // Descriptor taken or skipped
      if (consume_desc) begin
        chain_phase_q  <= end_phase;
        chain_period_q <= end_period;
      end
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
        if (dec_head_fresh) begin
          broken_q <= 1'b0;
        end
      end

      // Step counters
      if (make_step) begin
        frame_first_q <= 1'b0;
        frame_fresh_q <= 1'b0;
        punct_q <= (f_punct == 2'(f_rate)) ? 2'd0 : f_punct + 2'd1;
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
        frame_fresh_q <= dec_head_fresh;
      end

      if (through) begin
        state_q <= (through_open && !nodesc_cut) ? ST_NODESC : ST_IDLE;
      end else if (step_ends || go_idle) begin
        state_q <= ST_IDLE;
      end else if (bind_now) begin
        state_q <= ST_BOUND;
      end else if (go_nodesc) begin
        state_q <= nodesc_cut ? ST_IDLE : ST_NODESC;
      end else if (frame_full || (plain_drop && nodesc_cut)) begin
        state_q <= ST_IDLE;
      end
      if ((make_step && step_short) || make_close) begin
        broken_q <= 1'b1;
      end

      if (consume != '0) begin
        nodesc_half_q <= (nodesc_high == consume) && (nodesc_high > nodesc_low) && !nodesc_cut;
      end
      nodesc_owed_q <= WIN_W'(nodesc_total - (WIN_W + 1)'(nodesc_pulse));
    end
  end

  // STAGE B REGISTERS
  logic                                    b_valid;
  logic                                    b_close;
  logic                                    b_pending;
  logic                                    b_end_half;
  logic                                    b_reveal;
  logic                                    b_cut;
  logic                                    b_close_overrun;
  logic                                    b_last;
  logic                                    b_short;
  logic                                    b_long;
  logic                                    b_last_data;
  logic                                    b_tail;
  logic                                    b_need_v;
  logic                                    b_marker;
  logic                                    b_fresh;
  logic                                    b_first;
  logic                                    b_erase;
  logic               [           M_W-1:0] b_since;
  logic               [        TIME_W-1:0] b_arrival;
  logic               [        HALF_W-1:0] b_llr_u;
  logic               [        HALF_W-1:0] b_llr_v;
  logic               [         TAG_W-1:0] b_tag;
  logic               [      RECORD_W-1:0] b_record;
  logic                                    b_slot;
  pfc_pkg::pfc_rate_e                      b_rate;
  logic                                    b_term;
  logic               [               1:0] b_punct;
  logic               [       PHASE_W-1:0] b_phase;
  logic               [      PERIOD_W-1:0] b_period;
  logic               [        PROC_W-1:0] b_active;
  logic               [pfc_pkg::OFS_W-1:0] b_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid   <= 1'b0;
      b_close   <= 1'b0;
      b_pending <= 1'b0;
    end else begin
      b_valid   <= make_step && !srst;
      b_close   <= (make_close || (make_step && close_prev)) && !srst;
      b_pending <= make_step && step_pending && !srst;
    end
  end

  always_ff @(posedge clk) begin
    b_end_half <= step_end_half;
    b_reveal <= step_reveal;
    b_cut <= step_cut && !(need_v ? g1.eof : g0.eof);
    b_close_overrun <= close_prev ? ((end_at_u || end_at_u2) && h0.cut && !h0.eof) :
        (g0.cut && !g0.eof);
    b_last <= step_last;
    b_short <= step_short || make_close;
    b_long <= step_long;
    b_last_data <= step_is_data && (f_data_left == LEN_W'(1));
    b_tail <= !step_is_data;
    b_need_v <= need_v;
    b_marker <= g0.mrk;
    b_fresh <= f_fresh && f_first;
    b_first <= f_first;
    b_erase <= step_erase && (step_since != SINCE_MAX);
    b_since <= step_since;
    b_arrival <= need_v ? g1.arrival : g0.arrival;
    b_llr_u <= g0.llr;
    b_llr_v <= g1.llr;
    b_tag <= (bound || (close_prev && !make_step)) ? frame_tag_q : dec_head.tag;
    b_record <= (bound || (close_prev && !make_step)) ? frame_record_q : dec_head_record;
    b_slot <= f_slot;
    b_rate <= f_rate;
    b_term <= (close_prev && !make_step) ? frame_term_q : f_term;
    b_punct <= f_punct;
    b_phase <= f_phase;
    b_period <= f_period;
    b_active <= bind_now ? dec_head_active : frame_active_q;
    b_offset <= bind_now ? dec_head_offset : frame_offset_q;
  end

  // STAGE C: TAIL PATCH, WAIT AND GAPS
  // A gap counts only inside a run of steps, so never before a step whose
  // count restarts at a fresh start or after missing steps.
  // A one-step terminated frame learns its tail length one cycle after it
  // binds, so its last and long flags are settled here.
  logic              c_last;
  logic              c_short;
  logic              c_long;
  logic              c_underrun;
  logic [TIME_W-1:0] c_age;
  logic [WAIT_W-1:0] c_wait;

  always_comb begin
    c_last  = b_last;
    c_short = b_short;
    c_long  = b_long;
    if (b_pending) begin
      if (b_end_half) begin
        c_last  = 1'b1;
        c_short = (tail_now != '0);
      end else if (b_reveal) begin
        c_last  = 1'b1;
        c_short = (tail_now != '0);
        c_long  = (tail_now == '0);
      end else begin
        c_last = (tail_now == '0);
        c_long = (tail_now == '0);
      end
    end
    c_age = cycle_q - b_arrival - TIME_W'(PIPE_DELAY - 1);
    c_wait = c_age[TIME_W-1] ? '1 : WAIT_W'(c_age);
    c_underrun = b_valid && (b_since != '0) && !out_valid;
  end

  // SHORT FRAME COUNT
  // A close carried on a first step that is itself short ends two frames in
  // one cycle, so the second count is owed to a later cycle.
  logic [1:0] short_owed_q;
  logic [2:0] short_total;
  logic       short_pulse;

  assign short_total = 3'(short_owed_q) + 3'((b_valid || b_close) && c_short) +
      3'(b_valid && b_close);
  assign short_pulse = (short_total != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_owed_q <= '0;
    end else if (srst) begin
      short_owed_q <= '0;
    end else begin
      short_owed_q <= 2'(short_total - 3'(short_pulse));
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_close <= 1'b0;
      out_close_overrun <= 1'b0;
      out_short <= 1'b0;
      out_long <= 1'b0;
      out_overrun <= 1'b0;
      out_underrun <= 1'b0;
      events <= '0;
    end else begin
      out_valid <= b_valid && !srst;
      out_close <= b_close && !srst;
      out_close_overrun <= b_close && b_close_overrun && !srst;
      out_short <= (b_valid || b_close) && c_short && !srst;
      out_long <= b_valid && c_long && !srst;
      out_overrun <= (b_valid ? (c_short && b_cut) : (b_close && b_close_overrun)) && !srst;
      out_underrun <= c_underrun && !srst;
      events <= '0;
      events.pulse[pfc_pkg::CNT_OVERRUN] <= drop_beat;
      events.pulse[pfc_pkg::CNT_NO_DESC] <= nodesc_pulse && !srst;
      events.pulse[pfc_pkg::CNT_UNDERRUN] <= c_underrun && !srst;
      events.pulse[pfc_pkg::CNT_DEC_SHORT] <= short_pulse && !srst;
      events.pulse[pfc_pkg::CNT_DEC_LONG] <= b_valid && c_long && !srst;
    end
  end

  always_ff @(posedge clk) begin
    out_step.marker <= b_marker;
    out_step.wait_cycles <= c_wait;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [LLR_W-1:0] u_llr;
      logic [LLR_W-1:0] v_llr;
      u_llr = b_llr_u[lane*LLR_W+:LLR_W];
      v_llr = b_need_v ? b_llr_v[lane*LLR_W+:LLR_W] : '0;
      out_step.llr_u[lane] <= (u_llr == LLR_MIN) ? LLR_MIN_SAT : u_llr;
      out_step.llr_v[lane] <= (v_llr == LLR_MIN) ? LLR_MIN_SAT : v_llr;
    end
    out_step.ctx <= '0;
    out_step.ctx.tag <= b_tag;
    out_step.ctx.record <= b_record;
    out_step.ctx.slot <= b_slot;
    out_step.ctx.rate <= b_rate;
    out_step.ctx.punct_index <= b_punct;
    out_step.ctx.phase <= b_phase;
    out_step.ctx.period <= b_period;
    out_step.ctx.since <= b_since;
    out_step.ctx.active <= b_active;
    out_step.ctx.offset <= b_offset;
    out_step.ctx.erase <= b_erase;
    out_step.ctx.fresh <= b_fresh;
    out_step.ctx.first <= b_first;
    out_step.ctx.last_data <= b_last_data;
    out_step.ctx.last <= c_last;
    out_step.ctx.tail <= b_tail;
    out_step.ctx.term <= b_term;
  end

  // ASSERTIONS
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) buf_write |-> buf_level_q < RAM_LEVEL_W'(RAM_DEPTH))
  else $error("pfc_rmrx: write into a full LLR buffer");

  a_cut_target :
  assert property (@(posedge clk) disable iff (!rst_n) cut_window |-> window_count_q > WIN_W'(consume))
  else $error("pfc_rmrx: dropped beat with no held beat before it");

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) window_count_q <= WIN_W'(WINDOW))
  else $error("pfc_rmrx: window overflow");

  a_consume_bound :
  assert property (@(posedge clk) disable iff (!rst_n) WIN_W'(consume) <= window_count_q)
  else $error("pfc_rmrx: consumed more halves than held");

  a_bind_head :
  assert property (@(posedge clk) disable iff (!rst_n) dec_head_bind || dec_head_lost |->
      dec_head_valid)
  else $error("pfc_rmrx: descriptor taken with none open");

  a_one_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(lost) + 32'(lost_arrival) + 32'(lost_second) <= 1)
  else $error("pfc_rmrx: two descriptor compares in one cycle");

  a_one_desc_action :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_head_bind && dec_head_lost))
  else $error("pfc_rmrx: bind_now and lost together");

  a_close_first_step :
  assert property (@(posedge clk) disable iff (!rst_n) out_close && out_valid |-> out_step.ctx.first)
  else $error("pfc_rmrx: close carried on a step that does not start a frame");

  a_short_owed :
  assert property (@(posedge clk) disable iff (!rst_n) short_total <= 3'd3)
  else $error("pfc_rmrx: short frame count overflow");

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {out_valid, out_close, dec_head_bind, dec_head_lost, events.pulse}
  ))
  else $error("pfc_rmrx: unknown control output");

endmodule
