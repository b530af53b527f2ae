// Synthesis top for the noise generator at the layout build's lane count.
module pfc_syn_gng #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_PNR
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         enable,
    input  logic                         seed_load,
    input  logic [           31:0]       seed,
    input  logic [           15:0]       scale,
    output logic                         noise_valid,
    output logic [2*CFG.lanes-1:0][15:0] noise
);

  pfc_gng #(
      .CFG(CFG)
  ) u_gng (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (enable),
      .seed_load  (seed_load),
      .seed       (seed),
      .scale      (scale),
      .noise_valid(noise_valid),
      .noise      (noise)
  );

endmodule
