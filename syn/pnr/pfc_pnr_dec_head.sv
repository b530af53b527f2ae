// Layout block top for the decoder head at the place-and-route configuration.
module pfc_pnr_dec_head #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_PNR,
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t,
    parameter type link_t = pfc_dec_pkg::pfc_dec_types#(CFG)::link_t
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
    output link_t                                             out_link,
    output logic                                              out_conflict_event
);

  pfc_dec_head #(
      .CFG       (CFG),
      .llr_step_t(llr_step_t),
      .tbl_row_t (tbl_row_t),
      .tbl_code_t(tbl_code_t),
      .link_t    (link_t)
  ) u_head (
      .clk               (clk),
      .rst_n             (rst_n),
      .srst              (srst),
      .in_valid          (in_valid),
      .in_step           (in_step),
      .rd_slot           (rd_slot),
      .rd_phase          (rd_phase),
      .rd_row            (rd_row),
      .code              (code),
      .out_link          (out_link),
      .out_conflict_event(out_conflict_event)
  );

endmodule
