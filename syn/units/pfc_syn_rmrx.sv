// Synthesis top for the LLR input at the layout or the default configuration.
module pfc_syn_rmrx #(
`ifdef PFC_ASAP7_LAYOUT
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_PNR,
`else
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
`endif
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t,
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          srst,
    input  logic                 [        2*CFG.lanes*pfc_pkg::LLR_W-1:0] s_llr_tdata,
    input  logic                 [                pfc_pkg::PK_USER_W-1:0] s_llr_tuser,
    input  logic                                                          s_llr_tlast,
    input  logic                                                          s_llr_tvalid,
    input  logic                                                          dec_head_valid,
    input  desc_t                                                         dec_head,
    input  logic                 [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] dec_head_record,
    input  logic                                                          dec_head_fresh,
    input  logic                 [ pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] dec_head_len_mod,
    input  logic                 [                 pfc_pkg::PERIOD_W-1:0] dec_head_len_periods,
    input  logic                 [  pfc_pkg::pfc_types#(CFG)::PROC_W-1:0] dec_head_active,
    input  logic                 [                    pfc_pkg::OFS_W-1:0] dec_head_offset,
    output logic                                                          dec_head_bind,
    output logic                                                          dec_head_lost,
    input  logic                                                          dec_next_valid,
    input  desc_t                                                         dec_next,
    input  logic                                                          dec_next_fresh,
    input  logic                 [ pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] dec_next_len_mod,
    output logic                                                          rd_slot,
    output logic                 [ pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    input  tbl_row_t                                                      rd_row,
    input  tbl_code_t            [                                   1:0] code,
    output logic                                                          out_valid,
    output llr_step_t                                                     out_step,
    output logic                                                          out_close,
    output logic                                                          out_close_overrun,
    output logic                                                          out_short,
    output logic                                                          out_long,
    output logic                                                          out_overrun,
    output logic                                                          out_underrun,
    output pfc_pkg::pfc_events_t                                          events
);

  pfc_rmrx #(
      .CFG(CFG)
  ) u_rmrx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .srst                (srst),
      .s_llr_tdata         (s_llr_tdata),
      .s_llr_tuser         (s_llr_tuser),
      .s_llr_tlast         (s_llr_tlast),
      .s_llr_tvalid        (s_llr_tvalid),
      .dec_head_valid      (dec_head_valid),
      .dec_head            (dec_head),
      .dec_head_record     (dec_head_record),
      .dec_head_fresh      (dec_head_fresh),
      .dec_head_len_mod    (dec_head_len_mod),
      .dec_head_len_periods(dec_head_len_periods),
      .dec_head_active     (dec_head_active),
      .dec_head_offset     (dec_head_offset),
      .dec_head_bind       (dec_head_bind),
      .dec_head_lost       (dec_head_lost),
      .dec_next_valid      (dec_next_valid),
      .dec_next            (dec_next),
      .dec_next_fresh      (dec_next_fresh),
      .dec_next_len_mod    (dec_next_len_mod),
      .rd_slot             (rd_slot),
      .rd_phase            (rd_phase),
      .rd_row              (rd_row),
      .code                (code),
      .out_valid           (out_valid),
      .out_step            (out_step),
      .out_close           (out_close),
      .out_close_overrun   (out_close_overrun),
      .out_short           (out_short),
      .out_long            (out_long),
      .out_overrun         (out_overrun),
      .out_underrun        (out_underrun),
      .events              (events)
  );

endmodule
