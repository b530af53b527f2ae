// Step counter that builds the per-step context of one path from its frame descriptors.
module pfc_step_ctx #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t,
    parameter type ctx_t = pfc_pkg::pfc_types#(CFG)::ctx_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // path soft reset

    // Chain settings, sampled at each fresh load
    input logic [pfc_pkg::pfc_types#(CFG)::PROC_W-1:0] cfg_active,
    input logic [                  pfc_pkg::OFS_W-1:0] cfg_offset,

    // Frame load, taken when load_valid and (load_ready or load_skip)
    input logic load_valid,
    input logic load_skip,  // advance the chain over the frame, issue no step
    output logic load_ready,  // no step pending, or the last one is taken or cut now
    input desc_t load_desc,
    input logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] load_record,
    input logic load_fresh,
    input logic [pfc_pkg::pfc_types#(CFG)::T_W-1:0] load_period_len,  // T of the frame's slot
    input logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] load_len_mod,  // length mod T
    input logic [pfc_pkg::PERIOD_W-1:0] load_len_periods,  // floor(length / T) mod 128
    input logic [pfc_pkg::TAIL_W-1:0] load_tail,  // tau(load_end_phase), ignored unless terminated
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] load_end_phase,  // phase after the data

    // Current step
    output logic step_valid,
    output ctx_t step_ctx,
    input  logic step_take,
    input  logic step_cut,    // end the frame before the current step, which is not issued

    // Current step as it will be in the next cycle
    output logic next_valid,
    output logic next_tail,
    output logic next_last_data,
    output logic next_last
);

  localparam int unsigned PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W;
  localparam int unsigned T_W = pfc_pkg::pfc_types#(CFG)::T_W;
  localparam int unsigned M_W = pfc_pkg::pfc_types#(CFG)::M_W;
  localparam int unsigned PROC_W = pfc_pkg::pfc_types#(CFG)::PROC_W;
  localparam int unsigned RECORD_W = pfc_pkg::pfc_types#(CFG)::RECORD_W;
  localparam int unsigned PERIOD_W = pfc_pkg::PERIOD_W;
  localparam int unsigned LEN_W = pfc_pkg::LEN_W;
  localparam int unsigned TAIL_W = pfc_pkg::TAIL_W;
  localparam int unsigned TAG_W = pfc_pkg::TAG_W;
  localparam logic [M_W-1:0] SINCE_MAX = M_W'(CFG.m_max);

  // CHAIN POSITION
  logic [PHASE_W-1:0] chain_phase;  // first step after the last loaded frame's data
  logic [PERIOD_W-1:0] chain_period;
  logic break_pending;  // steps went missing since the last issued one
  logic run_broken;  // the running chain restarted its count after missing steps
  logic [PROC_W-1:0] chain_active;
  logic [pfc_pkg::OFS_W-1:0] chain_offset;

  // CURRENT STEP
  logic cur_valid;
  logic [TAG_W-1:0] cur_tag;
  logic [RECORD_W-1:0] cur_record;
  logic cur_slot;
  pfc_pkg::pfc_rate_e cur_rate;
  logic cur_term;
  logic [1:0] cur_punct;
  logic [PHASE_W-1:0] cur_phase;
  logic [PHASE_W-1:0] cur_last_phase;  // T - 1 of the frame's slot
  logic [PERIOD_W-1:0] cur_period;
  logic [M_W-1:0] cur_since;  // also the count of the next step while idle
  logic cur_fresh;
  logic cur_first;
  logic cur_tail;
  logic [LEN_W-1:0] data_left;  // data steps left, current included
  logic [TAIL_W-1:0] tail_left;  // tail steps left, current included once in the tail
  logic data_one;
  logic tail_zero;
  logic tail_one;

  logic start_valid;
  logic skip_valid;
  logic frame_done;
  logic [PHASE_W-1:0] start_phase;
  logic [PERIOD_W-1:0] start_period;
  logic [PHASE_W:0] end_phase_sum;
  logic end_wrap;
  logic [PHASE_W-1:0] end_phase;
  logic [PERIOD_W-1:0] end_period;
  logic [TAIL_W-1:0] start_tail;
  logic start_broken;
  logic cur_last_data;
  logic cur_last;
  logic phase_wrap;
  logic valid_next;
  logic tail_next;
  logic data_one_next;
  logic tail_zero_next;
  logic tail_one_next;

  // LOAD ARITHMETIC
  assign cur_last_data = !cur_tail && data_one;
  assign cur_last = cur_tail ? tail_one : (data_one && tail_zero);
  assign frame_done = cur_valid && ((step_take && cur_last) || step_cut);
  assign load_ready = !cur_valid || frame_done;
  assign start_valid = load_valid && !load_skip && load_ready;
  assign skip_valid = load_valid && load_skip;

  assign start_phase = load_fresh ? '0 : chain_phase;
  assign start_period = load_fresh ? '0 : chain_period;
  assign end_phase_sum = {1'b0, start_phase} + {1'b0, load_len_mod};
  assign end_wrap = end_phase_sum >= (PHASE_W + 1)'(load_period_len);
  assign end_phase = end_wrap ? PHASE_W'(end_phase_sum - (PHASE_W + 1)'(load_period_len))
                              : PHASE_W'(end_phase_sum);
  assign end_period = start_period + load_len_periods + PERIOD_W'(end_wrap);
  assign load_end_phase = end_phase;
  assign start_tail = load_desc.term ? load_tail : '0;
  assign start_broken = !load_fresh && (break_pending || step_cut);

  // CHAIN STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_phase <= '0;
      chain_period <= '0;
      break_pending <= 1'b0;
      run_broken <= 1'b0;
      chain_active <= '0;
      chain_offset <= '0;
    end else if (clear) begin
      chain_phase <= '0;
      chain_period <= '0;
      break_pending <= 1'b0;
      run_broken <= 1'b0;
    end else begin
      if (start_valid || skip_valid) begin
        chain_phase  <= end_phase;
        chain_period <= end_period;
        if (load_fresh) begin
          chain_active <= cfg_active;
          chain_offset <= cfg_offset;
        end
      end

      if (skip_valid) begin
        break_pending <= 1'b1;
      end else if (start_valid) begin
        break_pending <= 1'b0;
        run_broken <= start_broken;
      end else if (cur_valid && step_cut) begin
        break_pending <= 1'b1;
      end
    end
  end

  // STEP COUNTERS
  assign phase_wrap = (cur_phase == cur_last_phase);

  // STEP FLAGS
  always_comb begin
    valid_next = cur_valid;
    tail_next = cur_tail;
    data_one_next = data_one;
    tail_zero_next = tail_zero;
    tail_one_next = tail_one;
    if (clear) begin
      valid_next = 1'b0;
      tail_next  = 1'b0;
    end else if (start_valid) begin
      valid_next = 1'b1;
      tail_next = 1'b0;
      data_one_next = (load_desc.length == LEN_W'(1));
      tail_zero_next = (start_tail == '0);
      tail_one_next = (start_tail == TAIL_W'(1));
    end else if (cur_valid && step_cut) begin
      valid_next = 1'b0;
    end else if (cur_valid && step_take) begin
      valid_next = !cur_last;
      if (cur_tail) tail_one_next = (tail_left == TAIL_W'(2));
      else if (data_one) tail_next = 1'b1;
      else data_one_next = (data_left == LEN_W'(2));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur_tail  <= 1'b0;
      data_one  <= 1'b0;
      tail_zero <= 1'b1;
      tail_one  <= 1'b0;
    end else begin
      cur_valid <= valid_next;
      cur_tail  <= tail_next;
      data_one  <= data_one_next;
      tail_zero <= tail_zero_next;
      tail_one  <= tail_one_next;
    end
  end

  assign next_valid = valid_next;
  assign next_tail = tail_next;
  assign next_last_data = !tail_next && data_one_next;
  assign next_last = tail_next ? tail_one_next : (data_one_next && tail_zero_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_first <= 1'b0;
      cur_fresh <= 1'b0;
      cur_since <= '0;
      cur_tag <= '0;
      cur_record <= '0;
      cur_slot <= 1'b0;
      cur_rate <= pfc_pkg::RATE_1_2;
      cur_term <= 1'b0;
      cur_punct <= '0;
      cur_phase <= '0;
      cur_last_phase <= '0;
      cur_period <= '0;
      data_left <= '0;
      tail_left <= '0;
    end else if (clear) begin
      cur_first <= 1'b0;
      cur_fresh <= 1'b0;
      cur_since <= '0;
    end else if (start_valid) begin
      cur_first <= 1'b1;
      cur_fresh <= load_fresh;
      if (load_fresh || start_broken) begin
        cur_since <= '0;
      end else if (cur_valid && step_take && cur_since != SINCE_MAX) begin
        cur_since <= cur_since + 1'b1;
      end
      cur_tag <= load_desc.tag;
      cur_record <= load_record;
      cur_slot <= load_desc.slot;
      cur_rate <= load_desc.rate;
      cur_term <= load_desc.term;
      cur_punct <= '0;
      cur_phase <= start_phase;
      cur_last_phase <= PHASE_W'(load_period_len - 1'b1);
      cur_period <= start_period;
      data_left <= load_desc.length;
      tail_left <= start_tail;
    end else if (cur_valid && step_take && !step_cut) begin
      cur_first <= 1'b0;
      cur_fresh <= 1'b0;
      if (cur_since != SINCE_MAX) begin
        cur_since <= cur_since + 1'b1;
      end
      cur_punct  <= (cur_punct == 2'(cur_rate)) ? 2'd0 : cur_punct + 2'd1;
      cur_phase  <= phase_wrap ? '0 : cur_phase + 1'b1;
      cur_period <= phase_wrap ? cur_period + 1'b1 : cur_period;
      if (cur_tail) begin
        tail_left <= tail_left - 1'b1;
      end else if (!data_one) begin
        data_left <= data_left - 1'b1;
      end
    end
  end

  // CONTEXT
  always_comb begin
    step_ctx = '0;
    step_ctx.tag = cur_tag;
    step_ctx.record = cur_record;
    step_ctx.slot = cur_slot;
    step_ctx.rate = cur_rate;
    step_ctx.punct_index = cur_punct;
    step_ctx.phase = cur_phase;
    step_ctx.period = cur_period;
    step_ctx.since = cur_since;
    step_ctx.active = chain_active;
    step_ctx.offset = chain_offset;
    step_ctx.erase = run_broken && (cur_since != SINCE_MAX);
    step_ctx.fresh = cur_fresh;
    step_ctx.first = cur_first;
    step_ctx.last_data = cur_last_data;
    step_ctx.last = cur_last;
    step_ctx.tail = cur_tail;
    step_ctx.term = cur_term;
  end
  assign step_valid = cur_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_take_valid :
  assert property (@(posedge clk) disable iff (assert_off) step_take |-> cur_valid);
  a_cut_valid :
  assert property (@(posedge clk) disable iff (assert_off) step_cut |-> cur_valid && !step_take);
  a_load_length :
  assert property (@(posedge clk) disable iff (assert_off) load_valid |-> load_desc.length != '0);
  a_load_len_mod :
  assert property (@(posedge clk) disable iff (assert_off)
    load_valid |-> (T_W + 1)'(load_len_mod) < (T_W + 1)'(load_period_len));
  a_tail_count :
  assert property (@(posedge clk) disable iff (assert_off) cur_valid && cur_tail |-> tail_left != '0);
  a_phase_range :
  assert property (@(posedge clk) disable iff (assert_off) cur_valid |-> cur_phase <= cur_last_phase);
`endif

endmodule
