// Restoring divider that gives a frame length modulo the code period and its period count.
module pfc_len_mod #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter int unsigned INDEX_W = 3,  // caller's handle, returned with the result
    parameter int unsigned BITS_PER_STAGE = 4  // quotient bits resolved per stage
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic in_valid,
    input logic [pfc_pkg::LEN_W-1:0] in_length,
    input logic [pfc_pkg::pfc_types#(CFG)::T_W-1:0] in_period_len,
    input logic [INDEX_W-1:0] in_index,

    output logic out_valid,
    output logic [INDEX_W-1:0] out_index,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] out_len_mod,
    output logic [pfc_pkg::PERIOD_W-1:0] out_len_periods  // floor(length / T) mod 128
);

  localparam int unsigned LEN_W = pfc_pkg::LEN_W;
  localparam int unsigned T_W = pfc_pkg::pfc_types#(CFG)::T_W;
  localparam int unsigned PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W;
  localparam int unsigned PERIOD_W = pfc_pkg::PERIOD_W;
  localparam int unsigned STAGES = (LEN_W + BITS_PER_STAGE - 1) / BITS_PER_STAGE;
  localparam int unsigned PAD_W = STAGES * BITS_PER_STAGE;
  localparam int unsigned REM_W = T_W + 1;  // a shifted partial remainder is below 2T

  // STAGE REGISTERS
  // The last stage has no register. The caller must load its result into
  // registers of its own, which saves a cycle between a push and its
  // remainder.
  logic stage_valid[STAGES];
  logic [INDEX_W-1:0] stage_index[STAGES];
  logic [T_W-1:0] stage_period_len[STAGES];
  logic [PAD_W-1:0] stage_dividend[STAGES];  // unresolved bits, most significant first
  logic [REM_W-1:0] stage_rem[STAGES];
  logic [PERIOD_W-1:0] stage_quot[STAGES];
  logic [REM_W-1:0] last_rem;
  logic [T_W-1:0] last_period_len;

  assign stage_valid[0] = in_valid;
  assign stage_index[0] = in_index;
  assign stage_period_len[0] = in_period_len;
  assign stage_dividend[0] = PAD_W'(in_length);
  assign stage_rem[0] = '0;
  assign stage_quot[0] = '0;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic [REM_W-1:0] rem_next;
    logic [PERIOD_W-1:0] quot_next;

    // One compare-subtract per quotient bit
    always_comb begin
      logic [REM_W-1:0] shifted;
      rem_next  = stage_rem[s];
      quot_next = stage_quot[s];
      for (int b = 0; b < BITS_PER_STAGE; b++) begin
        shifted = {rem_next[REM_W-2:0], stage_dividend[s][PAD_W-1-b]};
        if (shifted >= REM_W'(stage_period_len[s])) begin
          rem_next  = shifted - REM_W'(stage_period_len[s]);
          quot_next = {quot_next[PERIOD_W-2:0], 1'b1};
        end else begin
          rem_next  = shifted;
          quot_next = {quot_next[PERIOD_W-2:0], 1'b0};
        end
      end
    end

    if (s + 1 < STAGES) begin : g_register
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_valid[s+1] <= 1'b0;
        end else begin
          stage_valid[s+1] <= stage_valid[s] && !clear;
        end
      end

      always_ff @(posedge clk) begin
        stage_index[s+1] <= stage_index[s];
        stage_period_len[s+1] <= stage_period_len[s];
        stage_dividend[s+1] <= stage_dividend[s] << BITS_PER_STAGE;
        stage_rem[s+1] <= rem_next;
        stage_quot[s+1] <= quot_next;
      end
    end else begin : g_last
      assign out_valid = stage_valid[s];
      assign out_index = stage_index[s];
      assign last_rem = rem_next;
      assign last_period_len = stage_period_len[s];
      assign out_len_periods = quot_next;
    end
  end

  assign out_len_mod = PHASE_W'(last_rem);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_period_len :
  assert property (@(posedge clk) disable iff (assert_off) in_valid |-> in_period_len >= T_W'(2));
  a_rem_range :
  assert property (@(posedge clk) disable iff (assert_off)
    out_valid |-> last_rem < REM_W'(last_period_len));
`endif

endmodule
