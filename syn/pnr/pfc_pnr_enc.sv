// Layout block top for pfc_enc at the place-and-route configuration.
module pfc_pnr_enc #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_PNR,
    parameter type enc_step_t = pfc_pkg::pfc_types#(CFG)::enc_step_t,
    parameter type code_step_t = pfc_pkg::pfc_types#(CFG)::code_step_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t
) (
    input logic clk,
    input logic rst_n,
    input logic srst,

    input  logic      in_valid,
    output logic      in_ready,
    input  enc_step_t in_step,

    output logic       out_valid,
    input  logic       out_ready,
    output code_step_t out_step,

    output logic rd_slot,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    input tbl_row_t rd_row,
    input tbl_code_t [1:0] code,

    output pfc_pkg::pfc_events_t events
);

  pfc_enc #(
      .CFG(CFG),
      .enc_step_t(enc_step_t),
      .code_step_t(code_step_t),
      .tbl_row_t(tbl_row_t),
      .tbl_code_t(tbl_code_t)
  ) u_enc (
      .clk(clk),
      .rst_n(rst_n),
      .srst(srst),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_step(in_step),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_step(out_step),
      .rd_slot(rd_slot),
      .rd_phase(rd_phase),
      .rd_row(rd_row),
      .code(code),
      .events(events)
  );

endmodule
