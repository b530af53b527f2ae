// Layout block top for pfc_rmtx at the place-and-route configuration.
module pfc_pnr_rmtx #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_PNR,
    parameter type code_step_t = pfc_pkg::pfc_types#(CFG)::code_step_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t
) (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic srst_next,

    input  logic       in_valid,
    output logic       in_ready,
    input  code_step_t in_step,

    input tbl_code_t [1:0] code,

    output logic [       2*CFG.lanes-1:0] m_coded_tdata,
    output logic [pfc_pkg::PK_USER_W-1:0] m_coded_tuser,
    output logic                          m_coded_tlast,
    output logic                          m_coded_tvalid,
    input  logic                          m_coded_tready,

    output logic enc_frame_done,
    output logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] enc_frame_record,
    output logic enc_frame_term_fail
);

  pfc_rmtx #(
      .CFG(CFG),
      .code_step_t(code_step_t),
      .tbl_code_t(tbl_code_t)
  ) u_rmtx (
      .clk(clk),
      .rst_n(rst_n),
      .srst(srst),
      .srst_next(srst_next),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_step(in_step),
      .code(code),
      .m_coded_tdata(m_coded_tdata),
      .m_coded_tuser(m_coded_tuser),
      .m_coded_tlast(m_coded_tlast),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tready(m_coded_tready),
      .enc_frame_done(enc_frame_done),
      .enc_frame_record(enc_frame_record),
      .enc_frame_term_fail(enc_frame_term_fail)
  );

endmodule
