// Syndrome former that runs the encoder's transposed core on decided bits.
module pfc_synd #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type lane_bits_t = pfc_pkg::pfc_types#(CFG)::lane_bits_t
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic srst,

    input logic in_valid,
    input logic in_clear,  // first step of a chain, earlier bits are zero
    input lane_bits_t in_u,
    input lane_bits_t in_v,
    input logic [3:0][$clog2(CFG.m_max)-1:0] in_fwd,  // fa, fb1, fb2, fb3 of the step's phase
    input logic [$clog2(CFG.m_max+1)-1:0] in_m,

    output logic       out_valid,
    output lane_bits_t out_synd    // check of the step is unsatisfied
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned M_MAX = CFG.m_max;
  localparam int unsigned M_W = $clog2(CFG.m_max + 1);

  typedef logic [M_MAX-1:0] state_t;

  // Bit (offset - 1), where the parity is due after the shift
  function automatic state_t position_mask(input logic [M_W-1:0] offset);
    logic [M_MAX:0] one_hot;
    one_hot = (M_MAX + 1)'(1) << offset;
    return state_t'(one_hot >> 1);
  endfunction

  state_t [LANES-1:0] parity_q;
  state_t             mask_u;
  state_t             mask_v;

  // POSITION MASKS
  assign mask_u = position_mask(
      M_W'(in_fwd[1])
  ) ^ position_mask(
      M_W'(in_fwd[2])
  ) ^ position_mask(
      M_W'(in_fwd[3])
  );
  assign mask_v = position_mask(M_W'(in_fwd[0])) ^ position_mask(in_m);

  // PARTIAL PARITIES
  // The parities are data and need no reset, because every chain starts with
  // in_clear and the check output is only taken with out_valid.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        state_t base;
        base = in_clear ? '0 : parity_q[lane];
        parity_q[lane] <= (base >> 1) ^ (in_u[lane] ? mask_u : '0) ^ (in_v[lane] ? mask_v : '0);
        out_synd[lane] <= base[0] ^ in_v[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid && !srst;
    end
  end

  // ASSERTIONS
  a_memory_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_m >= M_W'(4) && in_m <= M_W'(M_MAX))
  else $error("pfc_synd: code memory %0d out of range", in_m);

  a_offsets_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_fwd[0] != '0 && in_fwd[1] != '0 && in_fwd[2] != '0 && in_fwd[3] != '0)
  else $error("pfc_synd: zero forward offset");

endmodule
