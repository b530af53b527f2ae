// Layout block top for pfc_dout at the place-and-route configuration.
module pfc_pnr_dout #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_PNR,
    parameter type ctx_t = pfc_pkg::pfc_types#(CFG)::ctx_t,
    parameter type lane_bits_t = pfc_pkg::pfc_types#(CFG)::lane_bits_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t
) (
    input logic clk,
    input logic rst_n,
    input logic srst,

    input logic       in_valid,
    input lane_bits_t in_hard_u,
    input lane_bits_t in_hard_v,
    input logic       in_bank_conflict,

    input logic side_valid,
    input ctx_t side_ctx,
    input logic side_marker,
    input logic [pfc_pkg::WAIT_W-1:0] side_wait,
    input lane_bits_t side_chan_u,
    input lane_bits_t side_chan_v,
    input logic side_close,
    input logic side_close_overrun,
    input logic side_short,
    input logic side_long,
    input logic side_overrun,
    input logic side_underrun,

    output logic rd_slot,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    input tbl_row_t rd_row,
    input tbl_code_t [1:0] code,

    output lane_bits_t                           m_dec_tdata,
    output logic       [pfc_pkg::DEC_USER_W-1:0] m_dec_tuser,
    output logic                                 m_dec_tlast,
    output logic                                 m_dec_tvalid,
    input  logic                                 m_dec_tready,

    output logic dec_frame_done,
    output logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] dec_frame_record,
    output pfc_pkg::pfc_status_t dec_frame_status,
    output logic [31:0] dec_frame_steps,
    output logic [31:0] dec_frame_corrected,
    output logic [31:0] dec_frame_unsat,

    output pfc_pkg::pfc_events_t events
);

  pfc_dout #(
      .CFG(CFG),
      .ctx_t(ctx_t),
      .lane_bits_t(lane_bits_t),
      .tbl_row_t(tbl_row_t),
      .tbl_code_t(tbl_code_t)
  ) u_dout (
      .clk(clk),
      .rst_n(rst_n),
      .srst(srst),
      .in_valid(in_valid),
      .in_hard_u(in_hard_u),
      .in_hard_v(in_hard_v),
      .in_bank_conflict(in_bank_conflict),
      .side_valid(side_valid),
      .side_ctx(side_ctx),
      .side_marker(side_marker),
      .side_wait(side_wait),
      .side_chan_u(side_chan_u),
      .side_chan_v(side_chan_v),
      .side_close(side_close),
      .side_close_overrun(side_close_overrun),
      .side_short(side_short),
      .side_long(side_long),
      .side_overrun(side_overrun),
      .side_underrun(side_underrun),
      .rd_slot(rd_slot),
      .rd_phase(rd_phase),
      .rd_row(rd_row),
      .code(code),
      .m_dec_tdata(m_dec_tdata),
      .m_dec_tuser(m_dec_tuser),
      .m_dec_tlast(m_dec_tlast),
      .m_dec_tvalid(m_dec_tvalid),
      .m_dec_tready(m_dec_tready),
      .dec_frame_done(dec_frame_done),
      .dec_frame_record(dec_frame_record),
      .dec_frame_status(dec_frame_status),
      .dec_frame_steps(dec_frame_steps),
      .dec_frame_corrected(dec_frame_corrected),
      .dec_frame_unsat(dec_frame_unsat),
      .events(events)
  );

endmodule
