// Layout build of pfc_top at the reduced place-and-route configuration.
module pfc_top_layout #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_PNR
) (
    input logic clk,
    input logic rst_n,

    // Host
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic        irq,

    // Information in
    input  logic [CFG.lanes-1:0] s_info_tdata,
    input  logic                 s_info_tuser,
    input  logic                 s_info_tlast,
    input  logic                 s_info_tvalid,
    output logic                 s_info_tready,

    // Coded out
    output logic [       2*CFG.lanes-1:0] m_coded_tdata,
    output logic [pfc_pkg::PK_USER_W-1:0] m_coded_tuser,
    output logic                          m_coded_tlast,
    output logic                          m_coded_tvalid,
    input  logic                          m_coded_tready,

    // LLR in
    input logic [2*CFG.lanes*pfc_pkg::LLR_W-1:0] s_llr_tdata,
    input logic [        pfc_pkg::PK_USER_W-1:0] s_llr_tuser,
    input logic                                  s_llr_tlast,
    input logic                                  s_llr_tvalid,

    // Decoded out
    output logic [          CFG.lanes-1:0] m_dec_tdata,
    output logic [pfc_pkg::DEC_USER_W-1:0] m_dec_tuser,
    output logic                           m_dec_tlast,
    output logic                           m_dec_tvalid,
    input  logic                           m_dec_tready
);

  pfc_top #(
      .CFG(CFG)
  ) u_top (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .s_info_tdata(s_info_tdata),
      .s_info_tuser(s_info_tuser),
      .s_info_tlast(s_info_tlast),
      .s_info_tvalid(s_info_tvalid),
      .s_info_tready(s_info_tready),
      .m_coded_tdata(m_coded_tdata),
      .m_coded_tuser(m_coded_tuser),
      .m_coded_tlast(m_coded_tlast),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tready(m_coded_tready),
      .s_llr_tdata(s_llr_tdata),
      .s_llr_tuser(s_llr_tuser),
      .s_llr_tlast(s_llr_tlast),
      .s_llr_tvalid(s_llr_tvalid),
      .m_dec_tdata(m_dec_tdata),
      .m_dec_tuser(m_dec_tuser),
      .m_dec_tlast(m_dec_tlast),
      .m_dec_tvalid(m_dec_tvalid),
      .m_dec_tready(m_dec_tready)
  );

endmodule
