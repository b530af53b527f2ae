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

    // Entry behind the head, which a take in this cycle makes the next head
    input logic dec_next_valid,
    // verilator lint_off UNUSEDSIGNAL
    input desc_t dec_next,  // tag, slot and rate
    // verilator lint_on UNUSEDSIGNAL
    input logic dec_next_fresh,
    input logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] dec_next_len_mod,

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
  // A beat that finds the window nearly full goes through the buffer RAM and
  // reaches the window two cycles late, so the window must hold a backlog and
  // a frame being dropped at the same time.
  localparam int unsigned WINDOW = 16;  // halves
  localparam int unsigned WIN_W = $clog2(WINDOW + 1);
  // The half store holds the 16 beats of the buffer, the halves that wait
  // in the window beyond them and the halves of the steps being read.
  localparam int unsigned HALVES = 64;
  localparam int unsigned INDEX_W = $clog2(HALVES);
  localparam int unsigned SKIP_W = $clog2(CFG.llr_buf_depth + 5);  // beats skipped in the RAM
  localparam int unsigned TAG_W = pfc_pkg::TAG_W;
  localparam int unsigned TAIL_W = pfc_pkg::TAIL_W;
  localparam int unsigned WAIT_W = pfc_pkg::WAIT_W;
  localparam int unsigned TIME_W = WAIT_W + 1;
  localparam int unsigned PERIOD_W = pfc_pkg::PERIOD_W;
  localparam int unsigned PHASE_W = pfc_pkg::clog2_min1(CFG.t_max);
  localparam int unsigned M_W = $clog2(CFG.m_max + 1);
  localparam int unsigned PROC_W = $clog2(CFG.num_proc + 1);
  localparam int unsigned RECORD_W = pfc_pkg::clog2_min1(CFG.cmpl_depth);

  typedef struct packed {
    logic [INDEX_W-1:0] index;        // in the half store
    logic               sof;
    logic               eof;
    logic [TAG_W-1:0]   tag;
    logic               cut;
    logic               beat_first;   // half 0 of its beat
    logic               beat_last;    // the beat has no later half
    logic               entered;      // came through the bypass in the last cycle
    logic               match;        // tag equals the head of the previous cycle
    logic               behind;       // the head of the previous cycle was lost
    logic               match_next;   // the same for the entry behind that head
    logic               behind_next;
    logic [SKIP_W-1:0]  skipped;      // stale beats skipped in the RAM after this half
    logic               dead;         // its frame start found no open descriptor
  } half_t;

  // Decision of one cycle toward the output stages
  typedef struct packed {
    logic                      cut;
    logic                      close_overrun;
    logic                      last;
    logic                      short_frame;
    logic                      long_frame;
    logic                      last_data;
    logic                      tail;
    logic                      need_v;
    logic                      fresh;
    logic                      first;
    logic                      erase;
    logic [M_W-1:0]            since;
    logic [INDEX_W-1:0]        index;          // of the u half, v follows it
    logic [TAG_W-1:0]          tag;
    logic [RECORD_W-1:0]       record;
    logic                      slot;
    pfc_pkg::pfc_rate_e        rate;
    logic                      term;
    logic [1:0]                punct;
    logic [PHASE_W-1:0]        phase;
    logic [PERIOD_W-1:0]       period;
    logic [PROC_W-1:0]         active;
    logic [pfc_pkg::OFS_W-1:0] offset;
  } issue_t;

  // CYCLE COUNT
  logic [TIME_W-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // BUFFER AND WINDOW
  half_t window_q[WINDOW];
  half_t window[WINDOW];  // with the comparisons of the present head
  logic [WIN_W-1:0] window_count_q;
  logic [WIN_W-1:0] consume;
  logic drop_beat;
  logic [SKIP_W-1:0] skip_free;
  logic ahead_valid;
  logic ahead_behind;
  logic ahead_behind_next;
  logic compare_empty;  // the comparisons acted on found no open descriptor
  logic bind_one_half;  // a bind of the first window half alone, and a drop run from half 1
  logic store_write;
  logic store_partial;
  logic [INDEX_W-1:0] store_index;
  logic [2*HALF_W-1:0] store_llr;
  logic [1:0] store_mrk;
  logic [TIME_W-1:0] store_arrival;

  pfc_rmrx_buf #(
      .CFG(CFG),
      .half_t(half_t),
      .WINDOW(WINDOW),
      .TIME_W(TIME_W),
      .HALVES(HALVES)
  ) u_buf (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .cycle            (cycle_q),
      .s_llr_tdata      (s_llr_tdata),
      .s_llr_tuser      (s_llr_tuser),
      .s_llr_tvalid     (s_llr_tvalid),
      .window_q         (window_q),
      .window_count_q   (window_count_q),
      .consume          (consume),
      .bind_one_half    (bind_one_half),
      .drop_beat        (drop_beat),
      .store_write      (store_write),
      .store_partial    (store_partial),
      .store_index      (store_index),
      .store_llr        (store_llr),
      .store_mrk        (store_mrk),
      .store_arrival    (store_arrival),
      .skip_free        (skip_free),
      .ahead_valid      (ahead_valid),
      .ahead_behind     (ahead_behind),
      .ahead_behind_next(ahead_behind_next),
      .compare_empty    (compare_empty),
      .head_valid       (dec_head_valid),
      .head_tag         (dec_head.tag),
      .next_valid       (dec_next_valid),
      .next_tag         (dec_next.tag)
  );

  // STEP DECISION
  logic bind_now;
  logic lost;
  logic lost_any;
  logic take;
  logic [1:0] skip_count;
  logic nodesc_skip;
  logic state_nodesc;
  logic go_nodesc;
  logic drop_g0;
  logic drop_take;
  logic plain_drop;
  logic step_ends;
  logic bound_ends;
  logic [2:0] step_halves;
  logic make_step;
  logic step_close;
  logic run_start;
  logic step_due;
  issue_t issue;
  // verilator lint_off UNUSEDSIGNAL
  half_t g0;  // window head of the step, for the issue stage
  half_t g1;
  logic need_v;
  // verilator lint_on UNUSEDSIGNAL
  logic [PHASE_W-1:0] start_phase;
  logic [PERIOD_W-1:0] start_period;
  logic [TAIL_W-1:0] tail_now;
  logic [TAIL_W-1:0] head_tail;
  logic compare_ok;  // the registered tag comparisons found an open descriptor
  logic lost_ahead;
  logic lost_second;
  logic [WIN_W-1:0] drop_end;
  logic through;  // the drop runs on through a frame with no descriptor
  logic through_open;  // and that frame goes on past the window
  logic nodesc_cut;
  logic nodesc_pulse;
  pfc_pkg::pfc_events_t issue_events;

  pfc_rmrx_step #(
      .CFG(CFG),
      .half_t(half_t),
      .issue_t(issue_t),
      .WINDOW(WINDOW)
  ) u_step (
      .clk            (clk),
      .rst_n          (rst_n),
      .srst           (srst),
      .window         (window),
      .window_count_q (window_count_q),
      .dec_head       (dec_head),
      .dec_next       (dec_next),
      .code           (code),
      .dec_head_record(dec_head_record),
      .dec_head_fresh (dec_head_fresh),
      .dec_next_fresh (dec_next_fresh),
      .dec_head_active(dec_head_active),
      .dec_head_offset(dec_head_offset),
      .start_phase    (start_phase),
      .start_period   (start_period),
      .head_tail      (head_tail),
      .tail_now       (tail_now),
      .compare_ok     (compare_ok),
      .lost_ahead     (lost_ahead),
      .lost_second    (lost_second),
      .drop_end       (drop_end),
      .through        (through),
      .through_open   (through_open),
      .nodesc_cut     (nodesc_cut),
      .bind_now       (bind_now),
      .lost           (lost),
      .lost_any       (lost_any),
      .take           (take),
      .skip_count     (skip_count),
      .nodesc_skip    (nodesc_skip),
      .state_nodesc   (state_nodesc),
      .go_nodesc      (go_nodesc),
      .drop_g0        (drop_g0),
      .drop_take      (drop_take),
      .plain_drop     (plain_drop),
      .step_ends      (step_ends),
      .bound_ends     (bound_ends),
      .step_halves    (step_halves),
      .consume        (consume),
      .make_step      (make_step),
      .step_close     (step_close),
      .run_start      (run_start),
      .step_due       (step_due),
      .issue          (issue),
      .g0             (g0),
      .g1             (g1),
      .need_v         (need_v)
  );

  assign bind_one_half = bind_now && through && (skip_count == 2'd0) && window_q[1].sof;

  assign dec_head_bind = bind_now && !srst;
  assign dec_head_lost = lost_any && !srst;

  // Chain position of the head descriptor
  pfc_rmrx_chain #(
      .CFG(CFG)
  ) u_chain (
      .clk             (clk),
      .rst_n           (rst_n),
      .srst            (srst),
      .head_valid      (dec_head_valid),
      .head_slot       (dec_head.slot),
      .head_fresh      (dec_head_fresh),
      .head_len_mod    (dec_head_len_mod),
      .head_len_periods(dec_head_len_periods),
      .next_valid      (dec_next_valid),
      .next_slot       (dec_next.slot),
      .next_fresh      (dec_next_fresh),
      .next_len_mod    (dec_next_len_mod),
      .period_len      ({code[1].t, code[0].t}),
      .head_bind       (bind_now),
      .head_take       (take),
      .rd_slot         (rd_slot),
      .rd_phase        (rd_phase),
      .rd_tail         (rd_row.tail),
      .start_phase     (start_phase),
      .start_period    (start_period),
      .head_tail       (head_tail),
      .tail_now        (tail_now)
  );

  pfc_rmrx_bind #(
      .half_t(half_t),
      .WINDOW(WINDOW),
      .SKIP_W(SKIP_W)
  ) u_bind (
      .clk               (clk),
      .rst_n             (rst_n),
      .srst              (srst),
      .window_q          (window_q),
      .window_count_q    (window_count_q),
      .head_valid        (dec_head_valid),
      .next_valid        (dec_next_valid),
      .window            (window),
      .skip_count        (skip_count),
      .nodesc_skip       (nodesc_skip),
      .state_nodesc      (state_nodesc),
      .bind_now          (bind_now),
      .lost              (lost),
      .take              (take),
      .go_nodesc         (go_nodesc),
      .drop_g0           (drop_g0),
      .drop_take         (drop_take),
      .plain_drop        (plain_drop),
      .step_ends         (step_ends),
      .bound_ends        (bound_ends),
      .step_halves       (step_halves),
      .consume           (consume),
      .skip_free         (skip_free),
      .beyond_valid      (ahead_valid),
      .beyond_behind     (ahead_behind),
      .beyond_behind_next(ahead_behind_next),
      .compare_ok        (compare_ok),
      .compare_empty     (compare_empty),
      .lost_ahead        (lost_ahead),
      .lost_second       (lost_second),
      .drop_end          (drop_end),
      .through           (through),
      .through_open      (through_open),
      .nodesc_cut        (nodesc_cut),
      .nodesc_pulse      (nodesc_pulse)
  );

  // HALF STORE
  logic store_read;
  logic store_read_v;
  logic [INDEX_W-1:0] store_read_index;
  logic [HALF_W-1:0] store_llr_u;
  logic [HALF_W-1:0] store_llr_v;
  logic store_marker;
  logic [TIME_W-1:0] store_step_arrival;

  pfc_rmrx_store #(
      .CFG   (CFG),
      .HALVES(HALVES),
      .TIME_W(TIME_W)
  ) u_store (
      .clk          (clk),
      .write        (store_write),
      .write_partial(store_partial),
      .write_index  (store_index),
      .write_llr    (store_llr),
      .write_mrk    (store_mrk),
      .write_arrival(store_arrival),
      .read         (store_read),
      .read_v       (store_read_v),
      .read_index   (store_read_index),
      .llr_u        (store_llr_u),
      .llr_v        (store_llr_v),
      .mrk          (store_marker),
      .arrival      (store_step_arrival)
  );

  pfc_rmrx_issue #(
      .CFG(CFG),
      .issue_t(issue_t),
      .TIME_W(TIME_W),
      .INDEX_W(INDEX_W)
  ) u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .cycle            (cycle_q),
      .in_run_start     (run_start),
      .in_half0         (need_v ? g1.beat_first : g0.beat_first),
      .in_entered       (need_v ? g1.entered : g0.entered),
      .in_due           (step_due),
      .in_step          (make_step),
      .in_close         (step_close),
      .in_issue         (issue),
      .drop_beat        (drop_beat),
      .nodesc_pulse     (1'b0),
      .store_read       (store_read),
      .store_read_v     (store_read_v),
      .store_read_index (store_read_index),
      .store_llr_u      (store_llr_u),
      .store_llr_v      (store_llr_v),
      .store_marker     (store_marker),
      .store_arrival    (store_step_arrival),
      .out_valid        (out_valid),
      .out_step         (out_step),
      .out_close        (out_close),
      .out_close_overrun(out_close_overrun),
      .out_short        (out_short),
      .out_long         (out_long),
      .out_overrun      (out_overrun),
      .out_underrun     (out_underrun),
      .events           (issue_events)
  );

  // NO_DESC leaves here rather than through the issue stage, whose events stop
  // in a soft reset, because a beat dropped before the reset still counts.
  logic nodesc_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nodesc_event_q <= 1'b0;
    end else begin
      nodesc_event_q <= nodesc_pulse;
    end
  end

  always_comb begin
    events = issue_events;
    events.pulse[pfc_pkg::CNT_NO_DESC] = nodesc_event_q;
  end

  // ASSERTIONS
  a_bind_head :
  assert property (@(posedge clk) disable iff (!rst_n) dec_head_bind || dec_head_lost |->
      dec_head_valid)
  else $error("pfc_rmrx: descriptor taken with none open");

  a_one_desc_action :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_head_bind && dec_head_lost))
  else $error("pfc_rmrx: bind_now and lost together");

  a_close_first_step :
  assert property (@(posedge clk) disable iff (!rst_n) out_close && out_valid |-> out_step.ctx.first)
  else $error("pfc_rmrx: close carried on a step that does not start a frame");

  a_step_halves :
  assert property (@(posedge clk) disable iff (!rst_n) make_step && need_v |->
      g1.index == g0.index + 1'b1)
  else $error("pfc_rmrx: u and v of a step are not successive halves");

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {out_valid, out_close, dec_head_bind, dec_head_lost, events.pulse}
  ))
  else $error("pfc_rmrx: unknown control output");

endmodule
