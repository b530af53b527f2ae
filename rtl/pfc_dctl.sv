// Shared decoder controller: builds the control word of every entering step.
module pfc_dctl #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t,
    parameter type ctl_t = logic
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic srst,
    input logic in_valid,
    // verilator lint_off UNUSEDSIGNAL
    input llr_step_t in_step,  // context fields only
    output logic rd_slot,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    input tbl_row_t rd_row,  // delays and bank map only
    input tbl_code_t [1:0] code,
    // verilator lint_on UNUSEDSIGNAL
    output ctl_t out_ctl,
    output logic out_conflict_event
);

  import pfc_pkg::*;
  import pfc_dec_pkg::*;

  localparam int unsigned M_MAX = CFG.m_max;
  localparam int unsigned IDX_W = $clog2(M_MAX);
  localparam int unsigned M_W = $clog2(M_MAX + 1);
  localparam int unsigned PROC_W = $clog2(CFG.num_proc + 1);
  localparam int unsigned COUNT_W = $clog2(M_MAX + 1);

  // A result meets its bit only if the check entered at most m_max cycles
  // after the bit. Results of the last BYPASS_DEPTH cycles of that window
  // are too late for the post store and go to the VNU bypass.
  localparam int unsigned REACH_WINDOW = M_MAX;
  localparam int unsigned STORE_WINDOW = M_MAX - BYPASS_DEPTH;

  typedef logic [IDX_W-1:0] index_t;

  // ENTRY TRACKING
  logic [M_MAX-1:0] history_q;  // bit k: a step entered k+1 cycles ago
  logic [COUNT_W-1:0] reach_count_q;
  logic [COUNT_W-1:0] store_count_q;
  index_t seq_q;

  // STAGE 1
  logic valid1_q;
  logic slot1_q;
  logic [PERIOD_W-1:0] period1_q;
  logic [M_W-1:0] since1_q;
  logic [PROC_W-1:0] active1_q;
  logic [OFS_W-1:0] offset1_q;
  logic erase1_q;
  index_t seq1_q;
  logic [COUNT_W-1:0] reach1_q;
  logic [COUNT_W-1:0] store1_q;

  // STAGE 2
  logic valid2_q;
  logic [PROC_W-1:0] active2_q;
  logic [OFS_W-1:0] offset2_q;
  logic erase2_q;
  index_t seq2_q;
  index_t dm_addr2_q;
  logic [NUM_PRE-1:0][BANK_W-1:0] bank2_q;
  index_t [NUM_PRE-1:0] addr2_q;
  logic [NUM_PRE-1:0] drop2_q;
  index_t [NUM_POST-1:0] target2_q;
  logic [NUM_POST-1:0] masked2_q;
  logic [NUM_POST-1:0] reach2_q;
  logic [NUM_POST-1:0] early2_q;

  logic [M_W-1:0] code_m;
  logic [NUM_POST-1:0][M_W-1:0] edge_delay;
  index_t [NUM_PRE-1:0] access_addr;
  logic [NUM_PRE-1:0] access_drop;
  ctl_t ctl_d;
  ctl_t ctl3_q;
  logic valid3_q;

  // TABLE READ
  assign rd_slot  = in_step.ctx.slot;
  assign rd_phase = in_step.ctx.phase;

  // ENTRY WINDOWS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q     <= '0;
      reach_count_q <= '0;
      store_count_q <= '0;
      seq_q         <= '0;
    end else if (srst) begin
      history_q     <= '0;
      reach_count_q <= '0;
      store_count_q <= '0;
      seq_q         <= '0;
    end else begin
      history_q     <= {history_q[M_MAX-2:0], in_valid};
      reach_count_q <= reach_count_q + COUNT_W'(in_valid) - COUNT_W'(history_q[REACH_WINDOW-1]);
      store_count_q <= store_count_q + COUNT_W'(in_valid) - COUNT_W'(history_q[STORE_WINDOW-1]);
      if (in_valid) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  // STAGE 1 REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= in_valid && !srst;
    end
  end

  always_ff @(posedge clk) begin
    slot1_q   <= in_step.ctx.slot;
    period1_q <= in_step.ctx.period;
    since1_q  <= in_step.ctx.since;
    active1_q <= in_step.ctx.active;
    offset1_q <= in_step.ctx.offset;
    erase1_q  <= in_step.ctx.erase;
    seq1_q    <= seq_q;
    reach1_q  <= reach_count_q;
    store1_q  <= store_count_q;
  end

  // ADDRESSES, MASKS AND WINDOWS
  assign code_m = M_W'(code[slot1_q].m);
  assign edge_delay[0] = code_m;
  for (genvar edge_g = 1; edge_g < NUM_POST; edge_g++) begin : g_delay
    assign edge_delay[edge_g] = M_W'(rd_row.delay[edge_g-1]);
  end

  always_comb begin
    for (int access = 0; access < NUM_PRE; access ++) begin
      logic [PERIOD_W-1:0] window_mask;
      window_mask = PERIOD_W'((8'd1 << rd_row.bankmap[access].log2_w) - 8'd1);
      access_addr[access] = IDX_W'(rd_row.bankmap[access].base)
          + IDX_W'((period1_q - rd_row.bankmap[access].q) & window_mask);
    end
  end

  // BANK CONFLICTS
  // The higher-numbered of two accesses to one bank is dropped, whatever
  // the masks of the step, so a table decides the outcome on its own.
  always_comb begin
    for (int access = 0; access < NUM_PRE; access ++) begin
      access_drop[access] = 1'b0;
      for (int earlier = 0; earlier < access; earlier++) begin
        if (rd_row.bankmap[earlier].bank == rd_row.bankmap[access].bank) begin
          access_drop[access] = 1'b1;
        end
      end
    end
  end

  // STAGE 2 REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q && !srst;
    end
  end

  always_ff @(posedge clk) begin
    active2_q  <= active1_q;
    offset2_q  <= offset1_q;
    erase2_q   <= erase1_q;
    seq2_q     <= seq1_q;
    dm_addr2_q <= seq1_q - IDX_W'(code_m);
    addr2_q    <= access_addr;
    drop2_q    <= access_drop;
    for (int access = 0; access < NUM_PRE; access ++) begin
      bank2_q[access] <= rd_row.bankmap[access].bank;
    end
    for (int edge_i = 0; edge_i < NUM_POST; edge_i++) begin
      target2_q[edge_i] <= seq1_q - IDX_W'(edge_delay[edge_i]);
      masked2_q[edge_i] <= edge_delay[edge_i] > since1_q;
      reach2_q[edge_i]  <= COUNT_W'(edge_delay[edge_i]) <= reach1_q;
      early2_q[edge_i]  <= COUNT_W'(edge_delay[edge_i]) <= store1_q;
    end
  end

  // CONTROL WORD
  // A masked edge needs no read, so a drop of that read changes nothing.
  // An unmasked edge whose read was dropped counts as an erasure.
  always_comb begin
    ctl_d          = '0;
    ctl_d.valid    = valid2_q;
    ctl_d.conflict = |drop2_q;
    ctl_d.active   = active2_q;
    ctl_d.offset   = offset2_q;
    ctl_d.seq      = seq2_q;
    ctl_d.dm_addr  = dm_addr2_q;
    for (int access = 0; access < NUM_PRE; access ++) begin
      ctl_d.pre[access].bank = bank2_q[access];
      ctl_d.pre[access].addr = addr2_q[access];
      ctl_d.pre[access].en   = !drop2_q[access];
    end
    for (int edge_i = 0; edge_i < NUM_POST; edge_i++) begin
      logic dropped;
      logic usable;
      dropped                     = (edge_i > 0) && drop2_q[NUM_PRE_EDGES+edge_i-1];
      usable                      = !masked2_q[edge_i] && !dropped;
      ctl_d.edges[edge_i].target  = target2_q[edge_i];
      ctl_d.edges[edge_i].sub     = !usable;
      ctl_d.edges[edge_i].sub_pos = masked2_q[edge_i] && !erase2_q;
      ctl_d.edges[edge_i].store   = usable && early2_q[edge_i];
      ctl_d.edges[edge_i].bypass  = usable && reach2_q[edge_i] && !early2_q[edge_i];
      if (edge_i > 0) begin
        ctl_d.pre[NUM_PRE_EDGES+edge_i-1].en = usable;
      end
    end
  end

  // STAGE 3 REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid3_q           <= 1'b0;
      out_conflict_event <= 1'b0;
    end else begin
      valid3_q           <= ctl_d.valid && !srst;
      out_conflict_event <= ctl_d.valid && ctl_d.conflict && !srst;
    end
  end

  always_ff @(posedge clk) begin
    ctl3_q <= ctl_d;
  end

  always_comb begin
    out_ctl       = ctl3_q;
    out_ctl.valid = valid3_q;
  end

  // ASSERTIONS
  // Simulation only. The proof flow reads the one-expression bank
  // assertions of pfc_bank and cannot parse these.
`ifndef FORMAL
  a_reach_count :
  assert property (@(posedge clk) disable iff (!rst_n) reach_count_q <= COUNT_W'(REACH_WINDOW));

  a_store_within_reach :
  assert property (@(posedge clk) disable iff (!rst_n) store_count_q <= reach_count_q);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_ctl.valid));

  for (genvar edge_g = 0; edge_g < NUM_POST; edge_g++) begin : g_edge_check
    a_store_or_bypass :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_ctl.valid |-> !(out_ctl.edges[edge_g].store && out_ctl.edges[edge_g].bypass));
  end

  a_conflict_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_conflict_event |-> out_ctl.valid && out_ctl.conflict);
`endif

endmodule
