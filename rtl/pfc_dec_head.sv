// Decoder head: shared controller and the link into processor 0.
module pfc_dec_head #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t,
    parameter type link_t = logic
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic srst,
    input logic in_valid,
    input llr_step_t in_step,
    output logic rd_slot,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    input tbl_row_t rd_row,
    input tbl_code_t [1:0] code,
    output link_t out_link,
    output logic out_conflict_event
);

  import pfc_pkg::*;
  import pfc_dec_pkg::*;

  localparam int unsigned LANES = CFG.lanes;

  typedef pfc_dec_types#(CFG)::ctl_t ctl_t;
  typedef logic [LANES-1:0][LLR_W-1:0] lane_llr_t;

  // The controller takes three cycles, and the head registers the link
  // of processor 0 in the fourth.
  localparam int unsigned HEAD_LLR_STAGES = L_HEAD - 1;

  ctl_t head_ctl;
  lane_llr_t [HEAD_LLR_STAGES-1:0] llr_u_q;
  lane_llr_t [HEAD_LLR_STAGES-1:0] llr_v_q;
  link_t head_link_d;
  link_t head_link_q;
  logic head_valid_q;

  // CONTROLLER
  // The step and table types are left at their defaults, which are the
  // same pfc_types structs. Verilator 5.052 fails to elaborate a type
  // parameter handed on from a type parameter.
  pfc_dctl #(
      .CFG  (CFG),
      .ctl_t(ctl_t)
  ) u_dctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .srst              (srst),
      .in_valid          (in_valid),
      .in_step           (in_step),
      .rd_slot           (rd_slot),
      .rd_phase          (rd_phase),
      .rd_row            (rd_row),
      .code              (code),
      .out_ctl           (head_ctl),
      .out_conflict_event(out_conflict_event)
  );

  // HEAD
  always_ff @(posedge clk) begin
    llr_u_q[0] <= in_step.llr_u;
    llr_v_q[0] <= in_step.llr_v;
    for (int stage = 1; stage < HEAD_LLR_STAGES; stage++) begin
      llr_u_q[stage] <= llr_u_q[stage-1];
      llr_v_q[stage] <= llr_v_q[stage-1];
    end
  end

  // All three messages of a bit start as its channel LLR.
  always_comb begin
    head_link_d          = '0;
    head_link_d.ctl      = head_ctl;
    head_link_d.lambda_u = llr_u_q[HEAD_LLR_STAGES-1];
    head_link_d.lambda_v = llr_v_q[HEAD_LLR_STAGES-1];
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MSG_W-1:0] msg_u;
      logic [MSG_W-1:0] msg_v;
      msg_u = MSG_W'(signed'(llr_u_q[HEAD_LLR_STAGES-1][lane]));
      msg_v = MSG_W'(signed'(llr_v_q[HEAD_LLR_STAGES-1][lane]));
      head_link_d.hard_u[lane] = msg_u[MSG_W-1];
      head_link_d.hard_v[lane] = msg_v[MSG_W-1];
      head_link_d.msg[MSG_D0][lane] = msg_v;
      head_link_d.msg[MSG_DM][lane] = msg_v;
      head_link_d.msg[MSG_DA][lane] = msg_v;
      head_link_d.msg[MSG_U1][lane] = msg_u;
      head_link_d.msg[MSG_U2][lane] = msg_u;
      head_link_d.msg[MSG_U3][lane] = msg_u;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_ctl.valid && !srst;
    end
  end

  always_ff @(posedge clk) begin
    head_link_q <= head_link_d;
  end

  always_comb begin
    out_link           = head_link_q;
    out_link.ctl.valid = head_valid_q;
  end

  // ASSERTIONS
`ifndef FORMAL
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      in_valid |-> ##L_HEAD out_link.ctl.valid);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_link.ctl.valid));
`endif

endmodule
