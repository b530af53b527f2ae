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
  logic ready_next;  // the step after this cycle takes a beat

  // OPEN FRAME
  logic [pfc_pkg::LEN_W-1:0] data_left;  // data steps left in the frame, current step included
  logic open_row;  // a beat taken now binds to the first step of the row entry

  // OUTPUT BUFFER
  logic out_valid;
  enc_step_t out_step;
  logic skid_valid;
  enc_step_t skid_step;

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
  logic out_taken;
  logic skid_next;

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
      .step_cut(1'b0)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_steps <= '0;
    end else if (row_advance) begin
      frame_steps <= 32'(row_desc.length) + (row_desc.term ? 32'(row_tail) : 32'd0);
    end
  end

  // STEP ISSUE
  // A beat is taken into the input register and bound in the next cycle, so
  // info TVALID never reaches the step counter. TREADY is raised only when
  // the step after this cycle is a data step of an open frame, which keeps
  // beats from being taken ahead of their descriptor or in a tail.
  assign issue_ok = ctx_valid && !skid_valid && !srst;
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_left <= '0;
    end else if (row_advance) begin
      data_left <= row_desc.length;
    end else if (ctx_take && !ctx.tail) begin
      data_left <= data_left - 1'b1;
    end
  end

  assign open_row   = ctx_take ? ctx.last : !ctx_valid;
  assign open_valid = ready_next && (!beat_valid || beat_bound) && !srst;
  assign open_first = open_row || (!ctx_take && ctx.first);
  assign open_tag   = open_row ? row_desc.tag : ctx.tag;
  always_comb begin
    if (open_row) open_last = row_desc.length == pfc_pkg::LEN_W'(1);
    else if (ctx_take) open_last = data_left == pfc_pkg::LEN_W'(2);
    else open_last = ctx.last_data;
  end
  assign open_drop = drop_mode && !srst;

  always_comb begin
    if (!ctx_take) ready_next = ctx_valid ? need_beat : row_valid;
    else if (ctx.last) ready_next = row_valid;
    else if (ctx.last_data || ctx.tail) ready_next = 1'b0;
    else ready_next = !fill_mode && !short_now;
  end

  assign drop_now = drop_mode || long_now;
  // A beat is also refused while the step buffer fills, so that a beat taken
  // after a coded-out stall always binds in the next cycle and keeps LAT_ENC.
  assign skid_next = out_valid && !out_taken && (skid_valid || ctx_take);
  assign s_info_tready = !srst && (drop_now || (ready_next && (!beat_valid || beat_bound) && !skid_next));
  assign beat = s_info_tvalid && s_info_tready;

  always_comb begin
    new_step = '0;
    new_step.ctx = ctx;
    new_step.marker = beat_bound && beat_user;
    new_step.u = beat_bound ? beat_data : '0;
  end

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
  assign note_valid  = last_data_now;
  assign note_record = ctx.record;
  assign note_steps  = frame_steps;
  assign event_short = last_data_now && fill_mode;
  assign event_long  = long_now;

  // OUTPUT BUFFER
  assign out_taken   = out_valid && enc_step_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
      out_step   <= '0;
      skid_step  <= '0;
    end else if (srst) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (!out_valid || out_taken) begin
        if (skid_valid) begin
          out_step   <= skid_step;
          skid_valid <= 1'b0;
          out_valid  <= 1'b1;
        end else begin
          out_step  <= new_step;
          out_valid <= ctx_take;
        end
      end else if (ctx_take) begin
        skid_step  <= new_step;
        skid_valid <= 1'b1;
      end
    end
  end

  assign enc_step_valid = out_valid;
  assign enc_step = out_step;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_step_stable :
  assert property (@(posedge clk) disable iff (assert_off || srst)
    enc_step_valid && !enc_step_ready |=> enc_step_valid && $stable(
      enc_step
  ));
  a_no_take_with_skid :
  assert property (@(posedge clk) disable iff (assert_off) ctx_take |-> !skid_valid);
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
  a_single_flag :
  assert property (@(posedge clk) disable iff (assert_off) !(short_now && long_now));
`endif

endmodule
