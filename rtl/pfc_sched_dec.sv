// Decoder-side descriptor and completion queues with the head and the entry behind it shown to the LLR input.
module pfc_sched_dec #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t,
    parameter type cmpl_t = pfc_pkg::pfc_types#(CFG)::cmpl_t
) (
    input logic clk,
    input logic rst_n,
    input logic srst,

    // Accepted descriptor
    input logic push_valid,
    input desc_t push_desc,
    input logic push_fresh,
    input logic [pfc_pkg::pfc_types#(CFG)::T_W-1:0] push_period_len,
    input logic [pfc_pkg::pfc_types#(CFG)::PROC_W-1:0] cfg_active,  // DEC_CFG, sampled at a fresh accept
    input logic [pfc_pkg::OFS_W-1:0] cfg_offset,
    output logic desc_full,
    output logic cmpl_full,
    output logic [7:0] desc_level,
    output logic [7:0] cmpl_free,

    // Head toward pfc_rmrx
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

    // Completion from pfc_dout
    input logic dec_frame_done,
    input logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] dec_frame_record,
    input pfc_pkg::pfc_status_t dec_frame_status,
    input logic [31:0] dec_frame_steps,
    input logic [31:0] dec_frame_corrected,
    input logic [31:0] dec_frame_unsat,

    // Host side
    output cmpl_t cmpl_head,
    output logic  cmpl_ready,
    input  logic  cmpl_pop,

    output logic [1:0] slot_busy,
    output logic event_done,
    output logic event_lost
);

  localparam int unsigned RECORD_W = pfc_pkg::pfc_types#(CFG)::RECORD_W;
  localparam int unsigned T_W = pfc_pkg::pfc_types#(CFG)::T_W;
  localparam int unsigned PROC_W = pfc_pkg::pfc_types#(CFG)::PROC_W;
  localparam int unsigned OFS_W = pfc_pkg::OFS_W;

  logic [RECORD_W-1:0] reserve_record;
  logic [PROC_W-1:0] chain_active;  // values of the last accepted descriptor
  logic [OFS_W-1:0] chain_offset;
  logic [PROC_W-1:0] push_active;
  logic [OFS_W-1:0] push_offset;
  // verilator lint_off UNUSEDSIGNAL
  logic [T_W-1:0] head_period_len;  // pfc_rmrx reads T from the slot's code parameters
  // verilator lint_on UNUSEDSIGNAL
  logic lost_now;
  pfc_pkg::pfc_status_t lost_status;

  // CHAIN SETTINGS
  assign push_active = push_fresh ? cfg_active : chain_active;
  assign push_offset = push_fresh ? cfg_offset : chain_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_active <= PROC_W'(CFG.num_proc);
      chain_offset <= OFS_W'(1);
    end else if (push_valid) begin
      chain_active <= push_active;
      chain_offset <= push_offset;
    end
  end

  // DESCRIPTOR QUEUE
  pfc_desc_q #(
      .CFG  (CFG),
      .DEPTH(CFG.dec_desc_depth)
  ) u_desc_q (
      .clk(clk),
      .rst_n(rst_n),
      .clear(srst),
      .push_valid(push_valid),
      .push_desc(push_desc),
      .push_record(reserve_record),
      .push_fresh(push_fresh),
      .push_period_len(push_period_len),
      .push_active(push_active),
      .push_offset(push_offset),
      .full(desc_full),
      .level(desc_level),
      .head_valid(dec_head_valid),
      .head_desc(dec_head),
      .head_record(dec_head_record),
      .head_fresh(dec_head_fresh),
      .head_period_len(head_period_len),
      .head_len_mod(dec_head_len_mod),
      .head_len_periods(dec_head_len_periods),
      .head_active(dec_head_active),
      .head_offset(dec_head_offset),
      .next_valid(dec_next_valid),
      .next_desc(dec_next),
      .next_fresh(dec_next_fresh),
      .next_len_mod(dec_next_len_mod),
      .pop(dec_head_bind || dec_head_lost),
      .start(dec_head_bind || dec_head_lost)
  );

  // COMPLETIONS
  assign lost_now = dec_head_lost && dec_head_valid;

  always_comb begin
    lost_status = '0;
    lost_status.lost = 1'b1;
  end

  pfc_cmpl_q #(
      .CFG(CFG)
  ) u_cmpl_q (
      .clk(clk),
      .rst_n(rst_n),
      .abort_pending(srst),
      .reserve_valid(push_valid),
      .reserve_tag(push_desc.tag),
      .reserve_term(push_desc.term),
      .reserve_slot(push_desc.slot),
      .reserve_record(reserve_record),
      .full(cmpl_full),
      .free(cmpl_free),
      .note_valid(1'b0),
      .note_record('0),
      .note_status('0),
      .note_steps('0),
      .done_valid(dec_frame_done),
      .done_record(dec_frame_record),
      .done_status(dec_frame_status),
      .done_stats_valid(1'b1),
      .done_steps(dec_frame_steps),
      .done_corrected(dec_frame_corrected),
      .done_unsat(dec_frame_unsat),
      .drop_valid(lost_now),
      .drop_record(dec_head_record),
      .drop_status(lost_status),
      .head(cmpl_head),
      .head_ready(cmpl_ready),
      .pop(cmpl_pop),
      .slot_busy(slot_busy),
      .completed(event_done)
  );

  assign event_lost = lost_now;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_bind_or_lost :
  assert property (@(posedge clk) disable iff (assert_off) !(dec_head_bind && dec_head_lost));
  a_bind_valid :
  assert property (@(posedge clk) disable iff (assert_off || srst)
    dec_head_bind || dec_head_lost |-> dec_head_valid);
  a_no_push_in_reset :
  assert property (@(posedge clk) disable iff (assert_off) srst |-> !push_valid);
`endif

endmodule
