// Decoder core at a small build with free step, table and code inputs.
module pfc_formal_banks #(
    parameter int unsigned NUM_PROC = 1,
    localparam pfc_pkg::pfc_cfg_t CFG = '{
        lanes: 1,
        num_proc: NUM_PROC,
        m_max: 16,
        t_max: 8,
        n_pre_banks: 12,
        enc_desc_depth: 8,
        dec_desc_depth: 8,
        cmpl_depth: 16,
        llr_buf_depth: 16,
        out_fifo_depth: 64
    },
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t
) (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic in_valid,
    input llr_step_t in_step,
    input tbl_row_t rd_row,
    input tbl_code_t [1:0] code,
    output logic rd_slot,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    output logic out_valid,
    output logic [CFG.lanes-1:0] out_hard_u,
    output logic [CFG.lanes-1:0] out_hard_v,
    output logic out_bank_conflict,
    output pfc_pkg::pfc_events_t events
);

  // The table row is a free input in every cycle, so the proof covers any
  // table contents and any change of them between steps.
  pfc_dec_core #(
      .CFG(CFG)
  ) u_core (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .in_valid         (in_valid),
      .in_step          (in_step),
      .rd_slot          (rd_slot),
      .rd_phase         (rd_phase),
      .rd_row           (rd_row),
      .code             (code),
      .out_valid        (out_valid),
      .out_hard_u       (out_hard_u),
      .out_hard_v       (out_hard_v),
      .out_bank_conflict(out_bank_conflict),
      .events           (events)
  );

  // RESET AT START
  // verilator lint_off PROCASSINIT
  // The initial value is for the solver only, which has no reset of its own.
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

endmodule
