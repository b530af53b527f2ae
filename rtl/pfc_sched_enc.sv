// Encoder-side scheduler that binds descriptors to the information stream and issues one step per cycle.
module pfc_sched_enc #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t,
    parameter type ctx_t = pfc_pkg::pfc_types#(CFG)::ctx_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type enc_step_t = pfc_pkg::pfc_types#(CFG)::enc_step_t
) (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic srst_next, // srst in the next cycle

    // Descriptor queue head
    input logic head_valid,
    input desc_t head_desc,
    input logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] head_record,
    input logic head_fresh,
    input logic [pfc_pkg::pfc_types#(CFG)::T_W-1:0] head_period_len,
    input logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] head_len_mod,
    input logic [pfc_pkg::PERIOD_W-1:0] head_len_periods,
    output logic head_pop,
    output logic frame_start,  // first step of a popped frame issued

    // Table read port
    output logic tbl_rd_slot,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] tbl_rd_phase,
    // verilator lint_off UNUSEDSIGNAL
    input tbl_row_t tbl_rd_row,  // only the tail length is read on this port
    // verilator lint_on UNUSEDSIGNAL

    // Information in
    input  logic [CFG.lanes-1:0] s_info_tdata,
    input  logic                 s_info_tuser,
    input  logic                 s_info_tlast,
    input  logic                 s_info_tvalid,
    output logic                 s_info_tready,

    // Open frame toward the PRBS source
    output logic open_valid,
    output logic open_first,
    output logic open_last,
    output logic [pfc_pkg::TAG_W-1:0] open_tag,
    output logic open_drop,

    // Steps toward the encoder
    output logic enc_step_valid,
    output enc_step_t enc_step,
    input logic enc_step_ready,

    // Frame flags toward the completion queue
    output logic note_valid,
    output logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] note_record,
    output pfc_pkg::pfc_status_t note_status,
    output logic [31:0] note_steps,
    output logic event_short,
    output logic event_long
);

  localparam int unsigned RECORD_W = pfc_pkg::pfc_types#(CFG)::RECORD_W;
  localparam int unsigned T_W = pfc_pkg::pfc_types#(CFG)::T_W;
  localparam int unsigned PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W;
  localparam int unsigned PERIOD_W = pfc_pkg::PERIOD_W;
  localparam int unsigned TAIL_W = pfc_pkg::TAIL_W;

  // PLAN STAGE
  // The plan stage keeps its own chain phase so that the tail of a frame is read from the
  // table before the frame reaches the step counter.
  logic plan_valid;
  desc_t plan_desc;
  logic [RECORD_W-1:0] plan_record;
  logic plan_fresh;
  logic [T_W-1:0] plan_period_len;
  logic [PHASE_W-1:0] plan_len_mod;
  logic [PERIOD_W-1:0] plan_len_periods;
  logic [PHASE_W-1:0] plan_end_phase;
  logic [PHASE_W-1:0] plan_chain_phase;

  // ROW STAGE
  logic row_valid;
  logic row_arrived;  // the table row for this entry is on tbl_rd_row now
  desc_t row_desc;
  logic [RECORD_W-1:0] row_record;
  logic row_fresh;
  logic [T_W-1:0] row_period_len;
  logic [PHASE_W-1:0] row_len_mod;
  logic [PERIOD_W-1:0] row_len_periods;
  logic [PHASE_W-1:0] row_end_phase;
  logic [TAIL_W-1:0] row_tail_held;
  logic [TAIL_W-1:0] row_tail;

  // STEP COUNTER
  logic ctx_valid;
  ctx_t ctx;
  logic ctx_take;
  logic ctx_load_ready;
  logic [PHASE_W-1:0] ctx_end_phase;
  logic [31:0] frame_steps;

  // INPUT BINDING
  logic fill_mode;  // the frame's input ended early, remaining data steps are zero
  logic drop_mode;  // beats are discarded up to and including TLAST
  logic mid_frame;  // the last beat taken was not a TLAST

  // INPUT REGISTER
  logic beat_valid;  // beat taken last cycle, bound to the current step
  logic [CFG.lanes-1:0] beat_data;
  logic beat_user;
  logic beat_last;
  logic info_ready;
  logic open_ready;

  // OPEN FRAME
  logic open_row;  // a beat taken now binds to the first step of the row entry

  // OUTPUT BUFFER
  localparam int unsigned OUT_DEPTH = 3;
  localparam logic [1:0] OUT_FULL = 2'(OUT_DEPTH);
  enc_step_t [OUT_DEPTH-1:0] out_entry;
  logic [1:0] out_count;
  logic [1:0] out_place;  // entry that a step issued now is written to
  logic out_drain;

  // NEXT CYCLE
  logic step_next_valid;
  logic step_next_tail;
  logic step_next_last_data;
  logic step_next_last;
  logic row_valid_next;
  logic fill_next;
  logic drop_next;
  logic beat_valid_next;
  logic beat_last_next;
  logic [1:0] out_count_next;
  logic need_beat_next;
  logic issue_ok_next;
  logic bound_next;
  logic take_next;
  logic short_next;
  logic long_next;
  logic want_beat_next;
  logic room_next;

  logic plan_load;
  logic plan_advance;
  logic row_advance;
  logic [PHASE_W-1:0] plan_start_phase;
  logic [PHASE_W:0] plan_end_sum;
  logic [PHASE_W-1:0] plan_end_next;
  logic issue_ok;
  logic need_beat;
  logic beat_bound;
  logic drop_now;
  logic beat;
  logic short_now;
  logic long_now;
  logic last_data_now;
  enc_step_t new_step;

  // PLAN
  assign row_advance = row_valid && ctx_load_ready;
  assign plan_advance = plan_valid && (!row_valid || row_advance);
  assign plan_load = head_valid && (!plan_valid || plan_advance) && !srst;
  assign head_pop = plan_load;

  assign plan_start_phase = head_fresh ? '0 : plan_chain_phase;
  assign plan_end_sum = {1'b0, plan_start_phase} + {1'b0, head_len_mod};
  assign plan_end_next = (plan_end_sum >= (PHASE_W + 1)'(head_period_len)) ?
      PHASE_W'(plan_end_sum - (PHASE_W + 1)'(head_period_len)) : PHASE_W'(plan_end_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid <= 1'b0;
      plan_chain_phase <= '0;
      plan_desc <= '0;
      plan_record <= '0;
      plan_fresh <= 1'b0;
      plan_period_len <= '0;
      plan_len_mod <= '0;
      plan_len_periods <= '0;
      plan_end_phase <= '0;
    end else if (srst) begin
      plan_valid <= 1'b0;
      plan_chain_phase <= '0;
    end else begin
      if (plan_load) begin
        plan_valid <= 1'b1;
        plan_chain_phase <= plan_end_next;
        plan_desc <= head_desc;
        plan_record <= head_record;
        plan_fresh <= head_fresh;
        plan_period_len <= head_period_len;
        plan_len_mod <= head_len_mod;
        plan_len_periods <= head_len_periods;
        plan_end_phase <= plan_end_next;
      end else if (plan_advance) begin
        plan_valid <= 1'b0;
      end
    end
  end

  assign tbl_rd_slot  = plan_desc.slot;
  assign tbl_rd_phase = plan_end_phase;

  // ROW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
      row_arrived <= 1'b0;
      row_desc <= '0;
      row_record <= '0;
      row_fresh <= 1'b0;
      row_period_len <= '0;
      row_len_mod <= '0;
      row_len_periods <= '0;
      row_end_phase <= '0;
      row_tail_held <= '0;
    end else if (srst) begin
      row_valid   <= 1'b0;
      row_arrived <= 1'b0;
    end else begin
      if (plan_advance) begin
        row_valid <= 1'b1;
        row_arrived <= 1'b1;
        row_desc <= plan_desc;
        row_record <= plan_record;
        row_fresh <= plan_fresh;
        row_period_len <= plan_period_len;
        row_len_mod <= plan_len_mod;
        row_len_periods <= plan_len_periods;
        row_end_phase <= plan_end_phase;
      end else if (row_advance) begin
        row_valid   <= 1'b0;
        row_arrived <= 1'b0;
      end else if (row_arrived) begin
        row_arrived   <= 1'b0;
        row_tail_held <= tbl_rd_row.tail;
      end
    end
  end

  assign row_tail = row_arrived ? tbl_rd_row.tail : row_tail_held;

  // STEP COUNTER
  pfc_step_ctx #(
      .CFG(CFG)
  ) u_step_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .clear(srst),
      .cfg_active('0),
      .cfg_offset('0),
      .load_valid(row_valid),
      .load_skip(1'b0),
      .load_ready(ctx_load_ready),
      .load_desc(row_desc),
      .load_record(row_record),
      .load_fresh(row_fresh),
      .load_period_len(row_period_len),
      .load_len_mod(row_len_mod),
      .load_len_periods(row_len_periods),
      .load_tail(row_tail),
      .load_end_phase(ctx_end_phase),
      .step_valid(ctx_valid),
      .step_ctx(ctx),
      .step_take(ctx_take),
      .step_cut(1'b0),
      .next_valid(step_next_valid),
      .next_tail(step_next_tail),
      .next_last_data(step_next_last_data),
      .next_last(step_next_last)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_steps <= '0;
    end else if (row_advance) begin
      frame_steps <= 32'(row_desc.length) + (row_desc.term ? 32'(row_tail) : 32'd0);
    end
  end

  // STEP ISSUE
  assign issue_ok = ctx_valid && (out_count != OUT_FULL) && !srst;
  assign need_beat = !ctx.tail && !fill_mode;
  assign beat_bound = issue_ok && need_beat && beat_valid;
  assign ctx_take = issue_ok && (!need_beat || beat_valid);

  assign short_now = beat_bound && beat_last && !ctx.last_data;
  assign long_now = beat_bound && !beat_last && ctx.last_data;
  assign last_data_now = ctx_take && !ctx.tail && ctx.last_data;
  assign frame_start = ctx_take && ctx.first;

  // OPEN FRAME
  // The open frame describes the step that a beat taken in this cycle binds to, which is
  // issued a cycle later, so the PRBS source can set TLAST and the seed ahead of the bind.
  assign open_row = ctx_take ? ctx.last : !ctx_valid;
  assign open_valid = open_ready;
  assign open_first = open_row || (!ctx_take && ctx.first);
  assign open_tag = open_row ? row_desc.tag : ctx.tag;
  assign open_last = step_next_last_data;
  assign open_drop = drop_mode && !srst;

  assign drop_now = drop_mode || long_now;
  assign beat = s_info_tvalid && info_ready;

  always_comb begin
    new_step = '0;
    new_step.ctx = ctx;
    new_step.marker = beat_bound && beat_user;
    new_step.u = beat_bound ? beat_data : '0;
  end

  // NEXT CYCLE
  // Info TREADY is a register, so the issue rules are evaluated one cycle ahead
  // on the next state of the step counter, the binding flags and the buffer.
  assign row_valid_next = !srst && (plan_advance || (row_valid && !row_advance));
  assign fill_next = !srst && !last_data_now && (short_now || fill_mode);
  assign drop_next = srst ? (drop_mode || mid_frame) :
      !(beat && drop_now && s_info_tlast) && (long_now || drop_mode);
  assign beat_valid_next = !srst && ((beat && !drop_now) || (beat_valid && !beat_bound));
  assign beat_last_next = (beat && !drop_now) ? s_info_tlast : beat_last;
  assign out_count_next = srst ? '0 : out_count - 2'(out_drain) + 2'(ctx_take);

  assign need_beat_next = !step_next_tail && !fill_next;
  assign issue_ok_next = step_next_valid && (out_count_next != OUT_FULL) && !srst_next;
  assign bound_next = issue_ok_next && need_beat_next && beat_valid_next;
  assign take_next = issue_ok_next && (!need_beat_next || beat_valid_next);
  assign short_next = bound_next && beat_last_next && !step_next_last_data;
  assign long_next = bound_next && !beat_last_next && step_next_last_data;

  always_comb begin
    if (!take_next) want_beat_next = step_next_valid ? need_beat_next : row_valid_next;
    else if (step_next_last) want_beat_next = row_valid_next;
    else if (step_next_last_data || step_next_tail) want_beat_next = 1'b0;
    else want_beat_next = !fill_next && !short_next;
  end

  // A beat is taken only if the buffer is sure to have room for its step in the
  // cycle after, even if the encoder takes nothing meanwhile. It is refused when
  // the step would wait behind older ones with the encoder running, to keep LAT_ENC.
  assign room_next = (out_count_next < 2'd2) || (out_count_next == 2'd2 && !take_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_ready <= 1'b0;
      open_ready <= 1'b0;
    end else begin
      info_ready <= !srst_next && (drop_next || long_next || (want_beat_next && room_next));
      open_ready <= !srst_next && want_beat_next;
    end
  end

  assign s_info_tready = info_ready;

  // INPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else if (srst) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= (beat && !drop_now) || (beat_valid && !beat_bound);
    end
  end

  always_ff @(posedge clk) begin
    if (beat && !drop_now) begin
      beat_data <= s_info_tdata;
      beat_user <= s_info_tuser;
      beat_last <= s_info_tlast;
    end
  end

  // BINDING STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_mode <= 1'b0;
      drop_mode <= 1'b0;
      mid_frame <= 1'b0;
    end else if (srst) begin
      fill_mode <= 1'b0;
      drop_mode <= drop_mode || mid_frame;
    end else begin
      if (beat) begin
        mid_frame <= !s_info_tlast;
      end

      if (last_data_now) begin
        fill_mode <= 1'b0;
      end else if (short_now) begin
        fill_mode <= 1'b1;
      end

      if (beat && drop_now && s_info_tlast) begin
        drop_mode <= 1'b0;
      end else if (long_now) begin
        drop_mode <= 1'b1;
      end
    end
  end

  // FRAME FLAGS
  always_comb begin
    note_status = '0;
    note_status.short_frame = fill_mode;
    note_status.long_frame = long_now;
  end
  assign note_valid = last_data_now;
  assign note_record = ctx.record;
  assign note_steps = frame_steps;
  assign event_short = last_data_now && fill_mode;
  assign event_long = long_now;

  // OUTPUT BUFFER
  assign enc_step_valid = (out_count != '0);
  assign enc_step = out_entry[0];
  assign out_drain = enc_step_valid && enc_step_ready;
  assign out_place = out_count - 2'(out_drain);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count <= '0;
    end else begin
      out_count <= out_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_entry <= '0;
    end else begin
      for (int entry = 0; entry < OUT_DEPTH; entry++) begin
        if (ctx_take && out_place == 2'(entry)) begin
          out_entry[entry] <= new_step;
        end else if (out_drain && entry + 1 < OUT_DEPTH) begin
          out_entry[entry] <= out_entry[entry+1];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_step_stable :
  assert property (@(posedge clk) disable iff (assert_off || srst)
    enc_step_valid && !enc_step_ready |=> enc_step_valid && $stable(
      enc_step
  ));
  a_no_take_when_full :
  assert property (@(posedge clk) disable iff (assert_off) ctx_take |-> out_count != OUT_FULL);
  a_beat_binds :
  assert property (@(posedge clk) disable iff (assert_off || srst) beat_valid |-> beat_bound);
  a_plan_matches_counter :
  assert property (@(posedge clk) disable iff (assert_off || srst)
    row_advance |-> ctx_end_phase == row_end_phase);
  a_ready_in_reset :
  assert property (@(posedge clk) disable iff (assert_off) srst |-> !s_info_tready);
  a_beat_meets_data_step :
  assert property (@(posedge clk) disable iff (assert_off || srst)
    beat_valid |-> ctx_valid && need_beat);
  a_no_beat_in_tail :
  assert property (@(posedge clk) disable iff (assert_off || srst)
    s_info_tready && !drop_now |=> ctx_valid && !ctx.tail && !fill_mode);
  // Issue rules in the cycle they apply to, against the registered ready
  logic want_beat_now;
  logic room_now;

  always_comb begin
    if (!ctx_take) want_beat_now = ctx_valid ? need_beat : row_valid;
    else if (ctx.last) want_beat_now = row_valid;
    else if (ctx.last_data || ctx.tail) want_beat_now = 1'b0;
    else want_beat_now = !fill_mode && !short_now;
  end
  assign room_now = (out_count < 2'd2) || (out_count == 2'd2 && !ctx_take);

  a_ready_ahead :
  assert property (@(posedge clk) disable iff (assert_off)
    s_info_tready == (!srst && (drop_now || (want_beat_now && room_now))));
  a_open_ahead :
  assert property (@(posedge clk) disable iff (assert_off) open_valid == (!srst && want_beat_now));
  a_single_flag :
  assert property (@(posedge clk) disable iff (assert_off) !(short_now && long_now));
`endif

endmodule
