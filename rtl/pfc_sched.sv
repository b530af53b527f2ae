// Frame scheduler with the descriptor and completion queues of both paths.
module pfc_sched #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t,
    parameter type cmpl_t = pfc_pkg::pfc_types#(CFG)::cmpl_t,
    parameter type ctx_t = pfc_pkg::pfc_types#(CFG)::ctx_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t,
    parameter type enc_step_t = pfc_pkg::pfc_types#(CFG)::enc_step_t
) (
    input logic clk,
    input logic rst_n,
    input logic enc_srst,
    input logic enc_srst_next,  // enc_srst in the next cycle
    input logic dec_srst,
    input logic [pfc_pkg::pfc_types#(CFG)::PROC_W-1:0] dec_cfg_active,
    input logic [pfc_pkg::OFS_W-1:0] dec_cfg_offset,

    // Descriptor push and completion pop from pfc_regs
    input logic desc_push_valid,
    input logic desc_push_path,  // 0 encoder, 1 decoder
    input desc_t desc_push,
    output logic desc_push_ok,
    input logic cmpl_pop_valid,
    input logic cmpl_pop_path,
    output cmpl_t enc_cmpl_head,
    output logic enc_cmpl_ready,
    output cmpl_t dec_cmpl_head,
    output logic dec_cmpl_ready,
    output logic [7:0] enc_desc_level,
    output logic [7:0] dec_desc_level,
    output logic [7:0] enc_cmpl_free,
    output logic [7:0] dec_cmpl_free,

    // Slots
    input logic [1:0] slot_valid,
    input tbl_code_t [1:0] slot_code,
    output logic [1:0] slot_busy,

    // Table read port 0
    output logic tbl_rd_slot,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] tbl_rd_phase,
    input tbl_row_t tbl_rd_row,

    // Information in
    input  logic [CFG.lanes-1:0] s_info_tdata,
    input  logic                 s_info_tuser,
    input  logic                 s_info_tlast,
    input  logic                 s_info_tvalid,
    output logic                 s_info_tready,

    // Open encoder frame toward the PRBS source
    output logic                      info_open_valid,
    output logic                      info_open_first,
    output logic                      info_open_last,
    output logic [pfc_pkg::TAG_W-1:0] info_open_tag,
    output logic                      info_open_drop,

    // Encoder steps and completions
    output logic enc_step_valid,
    output enc_step_t enc_step,
    input logic enc_step_ready,
    input logic enc_frame_done,
    input logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] enc_frame_record,
    input logic enc_frame_term_fail,

    // Decoder head toward pfc_rmrx
    output logic dec_head_valid,
    output desc_t dec_head,
    output logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] dec_head_record,
    output logic dec_head_fresh,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] dec_head_len_mod,
    output logic [pfc_pkg::PERIOD_W-1:0] dec_head_len_periods,
    output logic [pfc_pkg::pfc_types#(CFG)::PROC_W-1:0] dec_head_active,
    output logic [pfc_pkg::OFS_W-1:0] dec_head_offset,
    output logic dec_next_valid,
    output desc_t dec_next,
    output logic dec_next_fresh,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] dec_next_len_mod,
    input logic dec_head_bind,
    input logic dec_head_lost,

    // Decoder completions from pfc_dout
    input logic dec_frame_done,
    input logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] dec_frame_record,
    input pfc_pkg::pfc_status_t dec_frame_status,
    input logic [31:0] dec_frame_steps,
    input logic [31:0] dec_frame_corrected,
    input logic [31:0] dec_frame_unsat,

    output pfc_pkg::pfc_events_t events
);

  localparam int unsigned RECORD_W = pfc_pkg::pfc_types#(CFG)::RECORD_W;
  localparam int unsigned T_W = pfc_pkg::pfc_types#(CFG)::T_W;
  localparam int unsigned PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W;
  localparam int unsigned PERIOD_W = pfc_pkg::PERIOD_W;
  localparam int unsigned PROC_W = pfc_pkg::pfc_types#(CFG)::PROC_W;
  localparam int unsigned OFS_W = pfc_pkg::OFS_W;

  // CHAIN STATE
  logic [1:0] chain_open;  // last accepted descriptor of the path was continuous
  logic [1:0] chain_slot;

  // DECODER TAG ORDER
  logic dec_tag_known;  // a decoder descriptor was accepted since the last reset
  logic [pfc_pkg::TAG_W-1:0] dec_tag_last;
  logic [pfc_pkg::TAG_W-1:0] dec_tag_ahead;
  logic tag_ok;

  logic path_srst;
  logic path_desc_full;
  logic path_cmpl_full;
  logic chain_ok;
  logic push_enc;
  logic push_dec;
  logic push_fresh;
  logic [T_W-1:0] push_period_len;

  logic enc_desc_full;
  logic enc_cmpl_full;
  logic dec_desc_full;
  logic dec_cmpl_full;
  logic [RECORD_W-1:0] enc_reserve_record;
  logic [1:0] enc_slot_busy;
  logic [1:0] dec_slot_busy;

  logic enc_head_valid;
  desc_t enc_head;
  logic [RECORD_W-1:0] enc_head_record;
  logic enc_head_fresh;
  logic [T_W-1:0] enc_head_period_len;
  logic [PHASE_W-1:0] enc_head_len_mod;
  logic [PERIOD_W-1:0] enc_head_len_periods;
  logic enc_head_pop;
  logic enc_frame_start;
  // verilator lint_off UNUSEDSIGNAL
  logic [PROC_W-1:0] enc_head_active;  // the encoder has no processor count or offset
  logic [OFS_W-1:0] enc_head_offset;
  // verilator lint_on UNUSEDSIGNAL

  logic enc_note_valid;
  logic [RECORD_W-1:0] enc_note_record;
  pfc_pkg::pfc_status_t enc_note_status;
  logic [31:0] enc_note_steps;
  pfc_pkg::pfc_status_t enc_done_status;

  logic enc_event_done;
  logic enc_event_short;
  logic enc_event_long;
  logic dec_event_done;
  logic dec_event_lost;

  // ACCEPT RULES
  assign path_srst = desc_push_path ? dec_srst : enc_srst;
  assign path_desc_full = desc_push_path ? dec_desc_full : enc_desc_full;
  assign path_cmpl_full = desc_push_path ? dec_cmpl_full : enc_cmpl_full;
  assign chain_ok = !chain_open[desc_push_path] || (chain_slot[desc_push_path] == desc_push.slot);

  // A decoder tag must be 1 to 32767 ahead of the last accepted one, modulo 2^16. The frame-start
  // store of the LLR input relies on this order for its stale flags.
  assign dec_tag_ahead = desc_push.tag - dec_tag_last;
  assign tag_ok = !desc_push_path || !dec_tag_known ||
      (dec_tag_ahead != '0 && !dec_tag_ahead[pfc_pkg::TAG_W-1]);

  assign desc_push_ok = !path_srst && !path_desc_full && !path_cmpl_full &&
      slot_valid[desc_push.slot] && chain_ok && (desc_push.length != '0) && tag_ok;

  assign push_enc = desc_push_valid && desc_push_ok && !desc_push_path;
  assign push_dec = desc_push_valid && desc_push_ok && desc_push_path;
  assign push_fresh = !chain_open[desc_push_path];
  assign push_period_len = slot_code[desc_push.slot].t;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_open <= '0;
      chain_slot <= '0;
    end else begin
      for (int path = 0; path < 2; path++) begin
        if ((path == 0) ? enc_srst : dec_srst) begin
          chain_open[path] <= 1'b0;
        end else if (desc_push_valid && desc_push_ok && desc_push_path == 1'(path)) begin
          chain_open[path] <= !desc_push.term;
          chain_slot[path] <= desc_push.slot;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_tag_known <= 1'b0;
      dec_tag_last  <= '0;
    end else if (dec_srst) begin
      dec_tag_known <= 1'b0;
    end else if (push_dec) begin
      dec_tag_known <= 1'b1;
      dec_tag_last  <= desc_push.tag;
    end
  end

  // ENCODER QUEUES
  pfc_desc_q #(
      .CFG  (CFG),
      .DEPTH(CFG.enc_desc_depth)
  ) u_enc_desc_q (
      .clk(clk),
      .rst_n(rst_n),
      .clear(enc_srst),
      .push_valid(push_enc),
      .push_desc(desc_push),
      .push_record(enc_reserve_record),
      .push_fresh(push_fresh),
      .push_period_len(push_period_len),
      .push_active('0),
      .push_offset('0),
      .full(enc_desc_full),
      .level(enc_desc_level),
      .head_valid(enc_head_valid),
      .head_desc(enc_head),
      .head_record(enc_head_record),
      .head_fresh(enc_head_fresh),
      .head_period_len(enc_head_period_len),
      .head_len_mod(enc_head_len_mod),
      .head_len_periods(enc_head_len_periods),
      .head_active(enc_head_active),
      .head_offset(enc_head_offset),
      // verilator lint_off PINCONNECTEMPTY
      // The encoder takes one descriptor at a time and leaves the entry behind the head unread.
      .next_valid(),
      .next_desc(),
      .next_fresh(),
      .next_len_mod(),
      // verilator lint_on PINCONNECTEMPTY
      .pop(enc_head_pop),
      .start(enc_frame_start)
  );

  always_comb begin
    enc_done_status = '0;
    enc_done_status.term_fail = enc_frame_term_fail;
  end

  pfc_cmpl_q #(
      .CFG(CFG),
      .DEC_COUNTS(1'b0)
  ) u_enc_cmpl_q (
      .clk(clk),
      .rst_n(rst_n),
      .abort_pending(enc_srst),
      .reserve_valid(push_enc),
      .reserve_tag(desc_push.tag),
      .reserve_term(desc_push.term),
      .reserve_slot(desc_push.slot),
      .reserve_record(enc_reserve_record),
      .full(enc_cmpl_full),
      .free(enc_cmpl_free),
      .note_valid(enc_note_valid),
      .note_record(enc_note_record),
      .note_status(enc_note_status),
      .note_steps(enc_note_steps),
      .done_valid(enc_frame_done),
      .done_record(enc_frame_record),
      .done_status(enc_done_status),
      .done_stats_valid(1'b0),
      .done_steps('0),
      .done_corrected('0),
      .done_unsat('0),
      .drop_valid(1'b0),
      .drop_record('0),
      .drop_status('0),
      .head(enc_cmpl_head),
      .head_ready(enc_cmpl_ready),
      .pop(cmpl_pop_valid && !cmpl_pop_path),
      .slot_busy(enc_slot_busy),
      .completed(enc_event_done)
  );

  // ENCODER STEPS
  pfc_sched_enc #(
      .CFG(CFG)
  ) u_sched_enc (
      .clk(clk),
      .rst_n(rst_n),
      .srst(enc_srst),
      .srst_next(enc_srst_next),
      .head_valid(enc_head_valid),
      .head_desc(enc_head),
      .head_record(enc_head_record),
      .head_fresh(enc_head_fresh),
      .head_period_len(enc_head_period_len),
      .head_len_mod(enc_head_len_mod),
      .head_len_periods(enc_head_len_periods),
      .head_pop(enc_head_pop),
      .frame_start(enc_frame_start),
      .tbl_rd_slot(tbl_rd_slot),
      .tbl_rd_phase(tbl_rd_phase),
      .tbl_rd_row(tbl_rd_row),
      .s_info_tdata(s_info_tdata),
      .s_info_tuser(s_info_tuser),
      .s_info_tlast(s_info_tlast),
      .s_info_tvalid(s_info_tvalid),
      .s_info_tready(s_info_tready),
      .open_valid(info_open_valid),
      .open_first(info_open_first),
      .open_last(info_open_last),
      .open_tag(info_open_tag),
      .open_drop(info_open_drop),
      .enc_step_valid(enc_step_valid),
      .enc_step(enc_step),
      .enc_step_ready(enc_step_ready),
      .note_valid(enc_note_valid),
      .note_record(enc_note_record),
      .note_status(enc_note_status),
      .note_steps(enc_note_steps),
      .event_short(enc_event_short),
      .event_long(enc_event_long)
  );

  // DECODER QUEUES
  pfc_sched_dec #(
      .CFG(CFG)
  ) u_sched_dec (
      .clk(clk),
      .rst_n(rst_n),
      .srst(dec_srst),
      .push_valid(push_dec),
      .push_desc(desc_push),
      .push_fresh(push_fresh),
      .push_period_len(push_period_len),
      .cfg_active(dec_cfg_active),
      .cfg_offset(dec_cfg_offset),
      .desc_full(dec_desc_full),
      .cmpl_full(dec_cmpl_full),
      .desc_level(dec_desc_level),
      .cmpl_free(dec_cmpl_free),
      .dec_head_valid(dec_head_valid),
      .dec_head(dec_head),
      .dec_head_record(dec_head_record),
      .dec_head_fresh(dec_head_fresh),
      .dec_head_len_mod(dec_head_len_mod),
      .dec_head_len_periods(dec_head_len_periods),
      .dec_head_active(dec_head_active),
      .dec_head_offset(dec_head_offset),
      .dec_next_valid(dec_next_valid),
      .dec_next(dec_next),
      .dec_next_fresh(dec_next_fresh),
      .dec_next_len_mod(dec_next_len_mod),
      .dec_head_bind(dec_head_bind),
      .dec_head_lost(dec_head_lost),
      .dec_frame_done(dec_frame_done),
      .dec_frame_record(dec_frame_record),
      .dec_frame_status(dec_frame_status),
      .dec_frame_steps(dec_frame_steps),
      .dec_frame_corrected(dec_frame_corrected),
      .dec_frame_unsat(dec_frame_unsat),
      .cmpl_head(dec_cmpl_head),
      .cmpl_ready(dec_cmpl_ready),
      .cmpl_pop(cmpl_pop_valid && cmpl_pop_path),
      .slot_busy(dec_slot_busy),
      .event_done(dec_event_done),
      .event_lost(dec_event_lost)
  );

  // SLOT USE
  always_comb begin
    slot_busy = enc_slot_busy | dec_slot_busy;
    for (int path = 0; path < 2; path++) begin
      if (chain_open[path]) begin
        slot_busy[chain_slot[path]] = 1'b1;
      end
    end
  end

  // EVENTS
  always_comb begin
    events = '0;
    events.pulse[pfc_pkg::CNT_ENC_FRAMES] = enc_event_done;
    events.pulse[pfc_pkg::CNT_DEC_FRAMES] = dec_event_done;
    events.pulse[pfc_pkg::CNT_ENC_SHORT] = enc_event_short;
    events.pulse[pfc_pkg::CNT_ENC_LONG] = enc_event_long;
    events.pulse[pfc_pkg::CNT_DEC_LOST] = dec_event_lost;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_push_ok_rules :
  assert property (@(posedge clk) disable iff (assert_off)
    desc_push_valid && desc_push_ok |-> slot_valid[desc_push.slot] && desc_push.length != '0);
  a_dec_tag_order :
  assert property (@(posedge clk) disable iff (assert_off)
    push_dec && dec_tag_known |-> dec_tag_ahead != '0 && !dec_tag_ahead[pfc_pkg::TAG_W-1]);
  // A slot named by an accepted descriptor stays locked while the descriptor waits.
  a_push_locks_slot :
  assert property (@(posedge clk) disable iff (assert_off || enc_srst || dec_srst)
    desc_push_valid && desc_push_ok |=> slot_busy[$past(
      desc_push.slot
  )]);
`endif

endmodule
