// Layout block top for one decoder processor at the place-and-route configuration.
module pfc_pnr_dproc #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_PNR,
    parameter type ctl_t = pfc_dec_pkg::pfc_dec_types#(CFG)::ctl_t,
    parameter type link_t = pfc_dec_pkg::pfc_dec_types#(CFG)::link_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  srst,
    input  link_t in_link,
    output link_t out_link
);

  // Processor 0 is placed. Processor 1 differs from it only in the constant
  // of its activity compare, so the same routed block stands for both.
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
