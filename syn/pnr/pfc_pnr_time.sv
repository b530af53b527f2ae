// Layout block top for pfc_time at the place-and-route configuration.
module pfc_pnr_time #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_PNR,
    parameter type ctx_t = pfc_pkg::pfc_types#(CFG)::ctx_t,
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter type lane_bits_t = pfc_pkg::pfc_types#(CFG)::lane_bits_t,
    parameter int unsigned DELAY = pfc_pkg::dec_latency(CFG) - pfc_pkg::L_TAIL
) (
    input logic clk,
    input logic rst_n,
    input logic srst,

    input logic      in_valid,
    input llr_step_t in_step,
    input logic      in_close,
    input logic      in_close_overrun,
    input logic      in_short,
    input logic      in_long,
    input logic      in_overrun,
    input logic      in_underrun,

    output logic                             out_valid,
    output ctx_t                             out_ctx,
    output logic                             out_marker,
    output logic       [pfc_pkg::WAIT_W-1:0] out_wait,
    output lane_bits_t                       out_chan_u,
    output lane_bits_t                       out_chan_v,
    output logic                             out_close,
    output logic                             out_close_overrun,
    output logic                             out_short,
    output logic                             out_long,
    output logic                             out_overrun,
    output logic                             out_underrun
);

  pfc_time #(
      .CFG(CFG),
      .ctx_t(ctx_t),
      .llr_step_t(llr_step_t),
      .lane_bits_t(lane_bits_t),
      .DELAY(DELAY)
  ) u_time (
      .clk(clk),
      .rst_n(rst_n),
      .srst(srst),
      .in_valid(in_valid),
      .in_step(in_step),
      .in_close(in_close),
      .in_close_overrun(in_close_overrun),
      .in_short(in_short),
      .in_long(in_long),
      .in_overrun(in_overrun),
      .in_underrun(in_underrun),
      .out_valid(out_valid),
      .out_ctx(out_ctx),
      .out_marker(out_marker),
      .out_wait(out_wait),
      .out_chan_u(out_chan_u),
      .out_chan_v(out_chan_v),
      .out_close(out_close),
      .out_close_overrun(out_close_overrun),
      .out_short(out_short),
      .out_long(out_long),
      .out_overrun(out_overrun),
      .out_underrun(out_underrun)
  );

endmodule
