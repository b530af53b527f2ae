// Output stages of pfc_rmrx: slot rule, wait, gaps and the step register.
module pfc_rmrx_issue #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type issue_t = logic,
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter int unsigned TIME_W = pfc_pkg::WAIT_W + 1,
    parameter int unsigned INDEX_W = 6
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic srst,
    input logic [TIME_W-1:0] cycle,

    // Decision of the cycle
    input logic in_step,
    input logic in_close,
    input logic in_run_start,  // the step's steps-since-start count is 0
    input logic in_half0,  // that LLR is in half 0 of its beat
    input logic in_entered,  // and its half entered the window in the last cycle
    output logic in_due,  // the step may take this slot
    input issue_t in_issue,
    input logic drop_beat,
    input logic nodesc_pulse,

    // Half store read, data one cycle later
    output logic store_read,
    output logic store_read_v,
    output logic [INDEX_W-1:0] store_read_index,
    input logic [CFG.lanes*pfc_pkg::LLR_W-1:0] store_llr_u,
    input logic [CFG.lanes*pfc_pkg::LLR_W-1:0] store_llr_v,
    input logic store_marker,
    input logic [TIME_W-1:0] store_arrival,  // of the half with the step's last LLR

    // Steps toward pfc_dec_core and pfc_time
    output logic      out_valid,
    output llr_step_t out_step,
    output logic      out_close,
    output logic      out_close_overrun,
    output logic      out_short,
    output logic      out_long,
    output logic      out_overrun,
    output logic      out_underrun,

    output pfc_pkg::pfc_events_t events
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LLR_W = pfc_pkg::LLR_W;
  localparam int unsigned WAIT_W = pfc_pkg::WAIT_W;
  // Slot to the step leaving the output register
  localparam int unsigned PIPE_DELAY = pfc_pkg::D_RX - 1;
  localparam logic [LLR_W-1:0] LLR_MIN = {1'b1, {(LLR_W - 1) {1'b0}}};
  localparam logic [LLR_W-1:0] LLR_MIN_SAT = {1'b1, {(LLR_W - 2) {1'b0}}, 1'b1};

  // A half that came through the bypass is decided three cycles after its
  // beat, and every other half later, so the slot age of a run start falls
  // short of its need only on a half 1 just entered. The flag replaces the
  // age compare on the decision path.
  assign in_due = !in_run_start || in_half0 || !in_entered;

  // STAGE B REGISTERS
  logic   b_valid;
  logic   b_close;
  logic   b_step;  // before the soft reset gate
  logic   b_srst;
  logic   b_run_start;
  logic   b_half0;
  issue_t b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_close <= 1'b0;
      b_step  <= 1'b0;
      b_srst  <= 1'b0;
    end else begin
      b_valid <= in_step && !srst;
      b_close <= in_close && !srst;
      b_step  <= in_step;
      b_srst  <= srst;
    end
  end

  always_ff @(posedge clk) begin
    b <= in_issue;
    b_run_start <= in_run_start;
    b_half0 <= in_half0;
  end

  // STAGE C: HALF STORE READ
  assign store_read = b_valid;
  assign store_read_v = b.need_v;
  assign store_read_index = b.index;

  logic   c_valid;
  logic   c_close;
  logic   c_step;
  logic   c_srst;
  logic   c_run_start;
  logic   c_half0;
  // verilator lint_off UNUSEDSIGNAL
  issue_t c;  // the index was read a stage earlier
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
      c_close <= 1'b0;
      c_step  <= 1'b0;
      c_srst  <= 1'b0;
    end else begin
      c_valid <= b_valid && !srst;
      c_close <= b_close && !srst;
      c_step  <= b_step;
      c_srst  <= b_srst;
    end
  end

  always_ff @(posedge clk) begin
    c <= b;
    c_run_start <= b_run_start;
    c_half0 <= b_half0;
  end

  // SLOT RULE
  // A run start takes the slot after its place in the stream, which is one
  // cycle before its beat when the step ends in half 0, because packing held
  // that beat back. The wait is counted from the nominal slot, which a run
  // takes over from the step before it unless its own place comes later. The
  // arrival cycle comes from the half store, so the rule runs two cycles
  // after the decision on the decision's steps and soft reset, delayed alike.
  localparam logic [TIME_W-1:0] PACK = TIME_W'(1);  // packing allowance P
  localparam logic [TIME_W-1:0] DECIDE_DELAY = TIME_W'(3);  // beat taken to its decision cycle
  localparam logic [TIME_W-1:0] READ_DELAY = TIME_W'(2);  // decision to this stage

  logic [TIME_W-1:0] slot_age;  // slot minus the arrival of the step's last LLR
  logic [TIME_W-1:0] run_need;  // least slot age of a run start
  logic [TIME_W-1:0] run_wait;  // slot minus p(k) - P
  logic [TIME_W-1:0] nominal_lag_q;  // slot minus the nominal slot of the last step
  logic [TIME_W-1:0] lag_wait;
  logic [TIME_W-1:0] step_wait;

  assign slot_age  = cycle - store_arrival - DECIDE_DELAY - READ_DELAY;
  assign run_need  = PACK - TIME_W'(c_half0);
  assign run_wait  = slot_age - run_need;
  assign lag_wait  = nominal_lag_q - 1'b1;
  assign step_wait = (c_run_start && (run_wait < lag_wait)) ? run_wait : lag_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nominal_lag_q <= '1;
    end else if (c_srst) begin
      nominal_lag_q <= '1;
    end else if (c_step) begin
      nominal_lag_q <= step_wait + 1'b1;
    end else if (nominal_lag_q != '1) begin
      nominal_lag_q <= nominal_lag_q + 1'b1;
    end
  end

  // WAIT AND GAPS
  // A gap counts only inside a run of steps, so never before a step whose
  // count restarts at a fresh start or after missing steps.
  logic              c_last;
  logic              c_short;
  logic              c_long;
  logic              c_underrun;
  logic [WAIT_W-1:0] c_wait;

  always_comb begin
    c_last = c.last;
    c_short = c.short_frame;
    c_long = c.long_frame;
    c_wait = step_wait[TIME_W-1] ? '1 : WAIT_W'(step_wait);
    c_underrun = c_valid && (c.since != '0) && !out_valid;
  end

  // SHORT FRAME COUNT
  // A close carried on a first step that is itself short ends two frames in
  // one cycle, and both count in it.
  logic short_own;
  logic short_carried;

  assign short_own = (c_valid || c_close) && c_short;
  assign short_carried = c_valid && c_close;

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
      out_valid <= c_valid && !srst;
      out_close <= c_close && !srst;
      out_close_overrun <= c_close && c.close_overrun && !srst;
      out_short <= (c_valid || c_close) && c_short && !srst;
      out_long <= c_valid && c_long && !srst;
      out_overrun <= (c_valid ? (c_short && c.cut) : (c_close && c.close_overrun)) && !srst;
      out_underrun <= c_underrun && !srst;
      events <= '0;
      events.pulse[pfc_pkg::CNT_OVERRUN] <= drop_beat;
      events.pulse[pfc_pkg::CNT_NO_DESC] <= nodesc_pulse;
      events.pulse[pfc_pkg::CNT_UNDERRUN] <= c_underrun && !srst;
      events.pulse[pfc_pkg::CNT_DEC_SHORT] <= (short_own || short_carried) && !srst;
      events.dec_short_two <= short_own && short_carried && !srst;
      events.pulse[pfc_pkg::CNT_DEC_LONG] <= c_valid && c_long && !srst;
    end
  end

  always_ff @(posedge clk) begin
    out_step.marker <= store_marker;
    out_step.wait_cycles <= c_wait;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [LLR_W-1:0] u_llr;
      logic [LLR_W-1:0] v_llr;
      u_llr = store_llr_u[lane*LLR_W+:LLR_W];
      v_llr = c.need_v ? store_llr_v[lane*LLR_W+:LLR_W] : '0;
      out_step.llr_u[lane] <= (u_llr == LLR_MIN) ? LLR_MIN_SAT : u_llr;
      out_step.llr_v[lane] <= (v_llr == LLR_MIN) ? LLR_MIN_SAT : v_llr;
    end
    out_step.ctx <= '0;
    out_step.ctx.tag <= c.tag;
    out_step.ctx.record <= c.record;
    out_step.ctx.slot <= c.slot;
    out_step.ctx.rate <= c.rate;
    out_step.ctx.punct_index <= c.punct;
    out_step.ctx.phase <= c.phase;
    out_step.ctx.period <= c.period;
    out_step.ctx.since <= c.since;
    out_step.ctx.active <= c.active;
    out_step.ctx.offset <= c.offset;
    out_step.ctx.erase <= c.erase;
    out_step.ctx.fresh <= c.fresh;
    out_step.ctx.first <= c.first;
    out_step.ctx.last_data <= c.last_data;
    out_step.ctx.last <= c_last;
    out_step.ctx.tail <= c.tail;
    out_step.ctx.term <= c.term;
  end

  // ASSERTIONS
  a_due_age :
  assert property (@(posedge clk) disable iff (!rst_n) c_step && !c_srst && c_run_start |->
      slot_age >= run_need)
  else $error("pfc_rmrx_issue: run start issued before its slot");

  a_short_two :
  assert property (@(posedge clk) disable iff (!rst_n) events.dec_short_two |->
      events.pulse[pfc_pkg::CNT_DEC_SHORT])
  else $error("pfc_rmrx: second short count without the first");

  // The stages from the slot to the output register are fixed at six.
  initial begin
    assert (PIPE_DELAY == 6)
    else $fatal(1, "pfc_rmrx: D_RX %0d, the pipeline has 6 stages after the allowance", PIPE_DELAY);
  end

endmodule
