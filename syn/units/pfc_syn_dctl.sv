// Synthesis top for the shared decoder controller with the core's control word.
module pfc_syn_dctl #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t,
    parameter type ctl_t = pfc_dec_pkg::pfc_dec_types#(CFG)::ctl_t
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              srst,
    input  logic                                              in_valid,
    input  llr_step_t                                         in_step,
    output logic                                              rd_slot,
    output logic      [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    input  tbl_row_t                                          rd_row,
    input  tbl_code_t [                                  1:0] code,
    output ctl_t                                              out_ctl,
    output logic                                              out_conflict_event
);

  pfc_dctl #(
      .CFG       (CFG),
      .llr_step_t(llr_step_t),
      .tbl_row_t (tbl_row_t),
      .tbl_code_t(tbl_code_t),
      .ctl_t     (ctl_t)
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
      .out_ctl           (out_ctl),
      .out_conflict_event(out_conflict_event)
  );

endmodule
