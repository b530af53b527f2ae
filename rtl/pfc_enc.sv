// Transposed LDPC-CC encoder for all lanes, with one-hot phase and tail termination.
module pfc_enc #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type enc_step_t = pfc_pkg::pfc_types#(CFG)::enc_step_t,
    parameter type code_step_t = pfc_pkg::pfc_types#(CFG)::code_step_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t
) (
    input logic clk,
    input logic rst_n,
    input logic srst,

    // Steps from the scheduler
    input  logic      in_valid,
    output logic      in_ready,
    input  enc_step_t in_step,

    // Coded steps to the puncturer
    output logic       out_valid,
    input  logic       out_ready,
    output code_step_t out_step,

    // Table read port, row one cycle after the address
    output logic rd_slot,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    // verilator lint_off UNUSEDSIGNAL
    input tbl_row_t rd_row,  // the encoder needs only the forward offsets and the mask
    input tbl_code_t [1:0] code,  // puncture patterns belong to the puncturer
    // verilator lint_on UNUSEDSIGNAL

    output pfc_pkg::pfc_events_t events
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned M_MAX = CFG.m_max;
  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W;
  localparam int unsigned T_W = pfc_pkg::pfc_types#(CFG)::T_W;
  localparam int unsigned M_W = pfc_pkg::pfc_types#(CFG)::M_W;

  typedef logic [M_MAX-1:0] state_t;
  typedef logic [T_MAX-1:0] ring_t;

  // Bit (offset - 1), so that a partial parity lands where it is due after the shift
  function automatic state_t position_mask(input logic [M_W-1:0] offset);
    logic [M_MAX:0] one_hot;
    one_hot = (M_MAX + 1)'(1) << offset;
    return state_t'(one_hot >> 1);
  endfunction

  function automatic ring_t last_phase_mask(input logic [T_W-1:0] period);
    logic [T_MAX:0] one_hot;
    one_hot = (T_MAX + 1)'(1) << period;
    return ring_t'(one_hot >> 1);
  endfunction

  function automatic logic [PHASE_W-1:0] ring_index(input ring_t ring);
    logic [PHASE_W-1:0] index;
    index = '0;
    for (int unsigned phase = 0; phase < T_MAX; phase++) begin
      if (ring[phase]) index = index | PHASE_W'(phase);
    end
    return index;
  endfunction

  // PIPELINE STATE
  logic                              s1_valid;  // step waiting for its table row
  enc_step_t                         s1_step;
  logic                              s2_valid;
  code_step_t                        s2_step;
  logic                              s2_check;  // last step of a terminated frame
  ring_t                             phase_ring;  // one-hot phase of the newest step
  logic       [LANES-1:0][M_MAX-1:0] parity_state;  // state after the step in s2
  logic                              term_fail_pulse;

  logic                              take;
  logic                              s1_go;
  ring_t                             ring_next;
  logic                              ring_at_end;  // newest step is at phase T-1

  // HANDSHAKES
  assign s1_go = s1_valid && (!s2_valid || out_ready);
  assign in_ready = !srst && (!s1_valid || s1_go);
  assign take = in_valid && in_ready;
  assign out_valid = s2_valid && !srst;

  // PHASE RING
  always_comb begin
    if (in_step.ctx.fresh) ring_next = T_MAX'(1);
    else if (ring_at_end) ring_next = T_MAX'(1);
    else ring_next = phase_ring << 1;
  end

  // The row must meet its step in s1, so the address follows whatever s1 holds next cycle.
  assign rd_slot  = take ? in_step.ctx.slot : s1_step.ctx.slot;
  assign rd_phase = ring_index(take ? ring_next : phase_ring);

  // The wrap is decided one step ahead to keep the slot lookup off the read address path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_ring  <= T_MAX'(1);
      ring_at_end <= 1'b0;
    end else if (srst) begin
      phase_ring  <= T_MAX'(1);
      ring_at_end <= 1'b0;
    end else if (take) begin
      phase_ring  <= ring_next;
      ring_at_end <= |(ring_next & last_phase_mask(code[in_step.ctx.slot].t));
    end
  end

  // STAGE 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (srst) s1_valid <= 1'b0;
    else if (in_ready) s1_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (take) s1_step <= in_step;
  end

  // PARITY UPDATE
  logic   [  M_W-1:0]            step_memory;
  logic   [  T_W-1:0]            step_period;
  state_t                        info_positions;
  state_t                        code_positions;
  logic   [LANES-1:0][M_MAX-1:0] state_now;
  logic   [LANES-1:0][M_MAX-1:0] state_next;
  logic   [LANES-1:0]            info_bit;
  logic   [LANES-1:0]            code_bit;

  assign step_memory = code[s1_step.ctx.slot].m;
  assign step_period = code[s1_step.ctx.slot].t;

  always_comb begin
    info_positions = position_mask(M_W'(rd_row.fwd[1])) | position_mask(M_W'(rd_row.fwd[2])) |
        position_mask(M_W'(rd_row.fwd[3]));
    code_positions = position_mask(M_W'(rd_row.fwd[0])) | position_mask(step_memory);
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      state_now[lane] = s1_step.ctx.fresh ? '0 : parity_state[lane];
      code_bit[lane]  = state_now[lane][0];
      if (s1_step.ctx.tail) info_bit[lane] = ^(state_now[lane] & rd_row.tmask);
      else info_bit[lane] = s1_step.u[lane];
      state_next[lane] = (state_now[lane] >> 1) ^ ({M_MAX{info_bit[lane]}} & info_positions)
          ^ ({M_MAX{code_bit[lane]}} & code_positions);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_go) parity_state <= state_next;
  end

  // STAGE 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid <= 1'b0;
    else if (srst) s2_valid <= 1'b0;
    else if (!s2_valid || out_ready) s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_go) begin
      s2_step.ctx <= s1_step.ctx;
      s2_step.marker <= s1_step.marker;
      s2_step.term_fail <= 1'b0;
      s2_step.u <= info_bit;
      s2_step.v <= code_bit;
      s2_check <= s1_step.ctx.last && s1_step.ctx.term;
    end
  end

  // Parity state still holds the state after the step in s2, because only s1_go changes it.
  always_comb begin
    out_step = s2_step;
    out_step.term_fail = s2_check && (|parity_state);
  end

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) term_fail_pulse <= 1'b0;
    else term_fail_pulse <= out_valid && out_ready && out_step.term_fail;
  end

  always_comb begin
    events = '0;
    events.pulse[pfc_pkg::CNT_TERM_FAIL] = term_fail_pulse;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  logic assert_off_srst;
  assign assert_off = !rst_n;
  assign assert_off_srst = !rst_n || srst;

  logic started;  // a chain has begun since reset
  logic chain_slot;
  logic [PHASE_W-1:0] ring_phase;
  enc_step_t in_step_last;
  code_step_t out_step_last;

  assign ring_phase = ring_index(phase_ring);

  always_ff @(posedge clk) begin
    in_step_last  <= in_step;
    out_step_last <= out_step;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      chain_slot <= 1'b0;
    end else if (srst) begin
      started <= 1'b0;
    end else if (take) begin
      started <= 1'b1;
      chain_slot <= in_step.ctx.slot;
    end
  end

  a_in_stable :
  assert property (@(posedge clk) disable iff (assert_off_srst)
      in_valid && !in_ready |=> in_valid && in_step == in_step_last)
  else $error("pfc_enc: input step changed while stalled");

  a_out_stable :
  assert property (@(posedge clk) disable iff (assert_off_srst)
      out_valid && !out_ready |=> out_valid && out_step == out_step_last)
  else $error("pfc_enc: output step changed while stalled");

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (assert_off) srst |-> !in_ready && !out_valid)
  else $error("pfc_enc: transfer offered in soft reset");

  a_ring_onehot :
  assert property (@(posedge clk) disable iff (assert_off) $onehot(phase_ring))
  else $error("pfc_enc: phase ring lost its one-hot state");

  a_ring_matches_ctx :
  assert property (@(posedge clk) disable iff (assert_off_srst)
      s1_valid |-> s1_step.ctx.phase == ring_phase)
  else $error("pfc_enc: step phase %0d, ring %0d", s1_step.ctx.phase, ring_phase);

  a_phase_in_period :
  assert property (@(posedge clk) disable iff (assert_off_srst)
      s1_valid |-> T_W'(s1_step.ctx.phase) < step_period)
  else $error("pfc_enc: phase %0d beyond the period", s1_step.ctx.phase);

  a_first_is_fresh :
  assert property (@(posedge clk) disable iff (assert_off_srst)
      take && !started |-> in_step.ctx.fresh)
  else $error("pfc_enc: first step after reset is not fresh");

  a_chain_one_slot :
  assert property (@(posedge clk) disable iff (assert_off_srst)
      take && started && !in_step.ctx.fresh |-> in_step.ctx.slot == chain_slot)
  else $error("pfc_enc: slot changed inside a chain");

  a_tail_has_no_data :
  assert property (@(posedge clk) disable iff (assert_off_srst)
      take && in_step.ctx.tail |-> in_step.u == '0 && in_step.ctx.term && !in_step.ctx.fresh)
  else $error("pfc_enc: malformed tail step");
`endif

endmodule
