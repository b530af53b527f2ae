// Layout block top for pfc_dec_core at the place-and-route configuration.
module pfc_pnr_dec_core #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_PNR,
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         srst,
    input  logic                                                         in_valid,
    input  llr_step_t                                                    in_step,
    output logic                                                         rd_slot,
    output logic                 [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    input  tbl_row_t                                                     rd_row,
    input  tbl_code_t            [                                  1:0] code,
    output logic                                                         out_valid,
    output logic                 [                        CFG.lanes-1:0] out_hard_u,
    output logic                 [                        CFG.lanes-1:0] out_hard_v,
    output logic                                                         out_bank_conflict,
    output pfc_pkg::pfc_events_t                                         events
);

  pfc_dec_core #(
      .CFG(CFG),
      .llr_step_t(llr_step_t),
      .tbl_row_t(tbl_row_t),
      .tbl_code_t(tbl_code_t)
  ) u_dec_core (
      .clk(clk),
      .rst_n(rst_n),
      .srst(srst),
      .in_valid(in_valid),
      .in_step(in_step),
      .rd_slot(rd_slot),
      .rd_phase(rd_phase),
      .rd_row(rd_row),
      .code(code),
      .out_valid(out_valid),
      .out_hard_u(out_hard_u),
      .out_hard_v(out_hard_v),
      .out_bank_conflict(out_bank_conflict),
      .events(events)
  );

endmodule
