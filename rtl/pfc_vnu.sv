// Variable node update of one bit per lane, messages formed directly from lambda.
module pfc_vnu #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input  logic [CFG.lanes-1:0][pfc_pkg::LLR_W-1:0]                     lambda,
    input  logic [          2:0][     CFG.lanes-1:0][pfc_pkg::MSG_W-1:0] c2v,
    output logic [          2:0][     CFG.lanes-1:0][pfc_pkg::MSG_W-1:0] v2c,
    output logic [CFG.lanes-1:0]                                         hard
);

  import pfc_pkg::*;

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned SUM_W = MSG_W + 3;
  localparam int signed SAT_MAX = 127;

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic logic [MSG_W-1:0] saturate(input sum_t value);
    if (value > sum_t'(SAT_MAX)) return MSG_W'(SAT_MAX);
    if (value < -sum_t'(SAT_MAX)) return MSG_W'(-SAT_MAX);
    return value[MSG_W-1:0];
  endfunction

  // Each outgoing message is its own three-input sum, so no message waits
  // for the posterior; the posterior beside them gives only the decision.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sum_t lam;
      sum_t [2:0] c;
      sum_t posterior;
      lam = sum_t'(signed'(lambda[lane]));
      for (int edge_i = 0; edge_i < 3; edge_i++) begin
        c[edge_i] = sum_t'(signed'(c2v[edge_i][lane]));
      end
      v2c[0][lane] = saturate(lam + c[1] + c[2]);
      v2c[1][lane] = saturate(lam + c[0] + c[2]);
      v2c[2][lane] = saturate(lam + c[0] + c[1]);
      posterior = lam + c[0] + c[1] + c[2];
      hard[lane] = posterior[SUM_W-1];
    end
  end

endmodule
