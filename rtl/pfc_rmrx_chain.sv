// Chain position and tail length of the decoder descriptor head for pfc_rmrx.
module pfc_rmrx_chain #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic srst,

    // Descriptor head
    input logic head_valid,
    input logic head_slot,
    input logic head_fresh,
    input logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] head_len_mod,
    input logic [pfc_pkg::PERIOD_W-1:0] head_len_periods,
    input logic next_valid,
    input logic next_slot,
    input logic next_fresh,
    input logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] next_len_mod,
    input logic [1:0][$clog2(CFG.t_max+1)-1:0] period_len,
    input logic head_bind,
    input logic head_take,  // bound or lost

    // Tail length from the table port, one cycle after the address
    output logic                                         rd_slot,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    input  logic [                  pfc_pkg::TAIL_W-1:0] rd_tail,

    // Toward the decision
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] start_phase,
    output logic [pfc_pkg::PERIOD_W-1:0] start_period,
    output logic [pfc_pkg::TAIL_W-1:0] head_tail,  // of the head, once its comparisons hold
    output logic [pfc_pkg::TAIL_W-1:0] tail_now  // of the bound frame
);

  localparam int unsigned PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W;
  localparam int unsigned PERIOD_W = pfc_pkg::PERIOD_W;
  localparam int unsigned TAIL_W = pfc_pkg::TAIL_W;

  logic [ PHASE_W-1:0] chain_phase_q;  // start of the frame after the last taken one
  logic [PERIOD_W-1:0] chain_period_q;
  logic [  TAIL_W-1:0] tail_len_q;
  logic                head_seen_q;
  logic                next_seen_q;
  logic                took_q;
  logic                row_next_q;  // the row of this cycle belongs to the entry behind the head
  logic [  TAIL_W-1:0] head_tail_q;
  logic                head_row_ok;  // the head's tail length is known
  logic [   PHASE_W:0] end_sum;
  logic                end_wrap;
  logic [ PHASE_W-1:0] end_phase;
  logic [PERIOD_W-1:0] end_period;
  logic [ PHASE_W-1:0] next_start;
  logic [   PHASE_W:0] next_sum;
  logic                next_wrap;
  logic [ PHASE_W-1:0] next_end;

  // CHAIN POSITION
  assign start_phase = head_fresh ? '0 : chain_phase_q;
  assign start_period = head_fresh ? '0 : chain_period_q;
  assign end_sum = {1'b0, start_phase} + {1'b0, head_len_mod};
  assign end_wrap = end_sum >= (PHASE_W + 1)'(period_len[head_slot]);
  assign end_phase = end_wrap ? PHASE_W'(end_sum - (PHASE_W + 1)'(period_len[head_slot])) :
      PHASE_W'(end_sum);
  assign end_period = start_period + head_len_periods + PERIOD_W'(end_wrap);

  // The entry behind the head starts where the head ends, unless it is fresh.
  assign next_start = next_fresh ? '0 : end_phase;
  assign next_sum = {1'b0, next_start} + {1'b0, next_len_mod};
  assign next_wrap = next_sum >= (PHASE_W + 1)'(period_len[next_slot]);
  assign next_end = next_wrap ? PHASE_W'(next_sum - (PHASE_W + 1)'(period_len[next_slot])) :
      PHASE_W'(next_sum);

  // TAIL LENGTH
  // A row arrives a cycle after its read. Once the head's row is known, the
  // row of the entry behind it is read, so that a take in this cycle leaves
  // the tail length of the new head ready for a bind in the next one.
  assign head_row_ok = took_q ? (row_next_q && next_seen_q) : head_seen_q;
  assign head_tail = (took_q == row_next_q) ? rd_tail : head_tail_q;
  assign rd_slot = head_row_ok ? next_slot : head_slot;
  assign rd_phase = head_row_ok ? next_end : end_phase;
  assign tail_now = tail_len_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_phase_q <= '0;
      chain_period_q <= '0;
      tail_len_q <= '0;
      head_seen_q <= 1'b0;
      next_seen_q <= 1'b0;
      took_q <= 1'b1;
      row_next_q <= 1'b0;
      head_tail_q <= '0;
    end else if (srst) begin
      chain_phase_q <= '0;
      chain_period_q <= '0;
      head_seen_q <= 1'b0;
      next_seen_q <= 1'b0;
      took_q <= 1'b1;
      row_next_q <= 1'b0;
    end else begin
      head_seen_q <= head_valid;
      next_seen_q <= next_valid;
      took_q <= head_take;
      row_next_q <= head_row_ok;
      head_tail_q <= head_tail;
      if (head_bind) begin
        tail_len_q <= head_tail;
      end
      if (head_take) begin
        chain_phase_q  <= end_phase;
        chain_period_q <= end_period;
      end
    end
  end

  // ASSERTIONS
  a_known_take :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(head_take))
  else $error("pfc_rmrx_chain: unknown take");

  a_row_ready :
  assert property (@(posedge clk) disable iff (!rst_n) head_bind |-> head_row_ok)
  else $error("pfc_rmrx_chain: bound before the head's table row was read");

endmodule
