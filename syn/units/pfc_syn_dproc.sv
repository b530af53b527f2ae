// Synthesis top for one decoder processor with the core's link type.
module pfc_syn_dproc #(
`ifdef PFC_ASAP7_LAYOUT
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_PNR,
`else
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
`endif
    parameter type ctl_t = pfc_dec_pkg::pfc_dec_types#(CFG)::ctl_t,
    parameter type link_t = pfc_dec_pkg::pfc_dec_types#(CFG)::link_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  srst,
    input  link_t in_link,
    output link_t out_link
);

  pfc_dproc #(
      .CFG   (CFG),
      .INDEX (0),
      .ctl_t (ctl_t),
      .link_t(link_t)
  ) u_dproc (
      .clk     (clk),
      .rst_n   (rst_n),
      .srst    (srst),
      .in_link (in_link),
      .out_link(out_link)
  );

endmodule
