// Completion queue with free reservations, notes, completions, drops, aborts and pops, and two tracked entries.
module pfc_formal_cmpl_q #(
    parameter bit DEC_COUNTS = 1'b1,
    parameter int unsigned CMPL_DEPTH = 4,
    parameter bit DONE_MEETS_ABORT = 1'b0,  // let a done arrive in a cycle of the path's soft reset
    parameter int unsigned READY_BOUND = 2,  // cycles a complete head may wait for head_ready
    parameter int unsigned PULSE_BOUND = 6,  // cycles a made completion may wait for its pulse
    parameter logic [31:0] COUNT_MASK = '1,  // count bits compared in the record check
    parameter logic [15:0] TAG_MASK = '1,
    parameter int unsigned TRACKS = 2,  // tracked entries
    parameter bit CONTROL_CHECKS = 1'b1,  // occupancy, order, slots and pulses
    parameter bit RECORD_CHECKS = 1'b1,  // records of the tracked entries
    localparam pfc_pkg::pfc_cfg_t CFG = '{
        lanes: 1,
        num_proc: 1,
        m_max: 16,
        t_max: 8,
        n_pre_banks: 12,
        enc_desc_depth: 4,
        dec_desc_depth: 4,
        cmpl_depth: CMPL_DEPTH,
        llr_buf_depth: 16,
        out_fifo_depth: 64
    },
    localparam int unsigned DEPTH = CFG.cmpl_depth,
    localparam int unsigned RECORD_W = pfc_pkg::pfc_types#(CFG)::RECORD_W,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    // Count widths a frame can reach
    localparam int unsigned STEPS_W = pfc_pkg::LEN_W + 1,
    localparam int unsigned CORRECTED_W = STEPS_W + $clog2(2 * CFG.lanes),
    localparam int unsigned UNSAT_W = STEPS_W + $clog2(CFG.lanes),
    parameter type cmpl_t = pfc_pkg::pfc_types#(CFG)::cmpl_t
) (
    input logic clk,
    input logic rst_n,
    input logic abort_pending,

    input logic                      reserve_valid,
    input logic [pfc_pkg::TAG_W-1:0] reserve_tag,
    input logic                      reserve_term,
    input logic                      reserve_slot,

    input logic                                note_valid,
    input logic                 [RECORD_W-1:0] note_record,
    input pfc_pkg::pfc_status_t                note_status,
    input logic                 [        31:0] note_steps,

    input logic                                done_valid,
    input logic                 [RECORD_W-1:0] done_record,
    input pfc_pkg::pfc_status_t                done_status,
    input logic                                done_stats_valid,
    input logic                 [        31:0] done_steps,
    input logic                 [        31:0] done_corrected,
    input logic                 [        31:0] done_unsat,

    input logic                                drop_valid,
    input logic                 [RECORD_W-1:0] drop_record,
    input pfc_pkg::pfc_status_t                drop_status,

    input logic       pop,
    input logic [1:0] pick, // the reservation becomes tracked entry 0 or 1

    output logic                full,
    output logic                head_ready,
    output logic [   DEPTH-1:0] pending,        // reserved and not complete, by record
    output logic [   DEPTH-1:0] noted,          // pending and noted at least once
    output logic [RECORD_W-1:0] reserve_record
);
  import pfc_pkg::*;

  localparam int unsigned FLAGS_W = 9;  // status bits 3 to 11
  localparam int unsigned OWED_W = 4;
  localparam int unsigned READY_W = $clog2(READY_BOUND + 2);

  logic [7:0] free;
  cmpl_t head;
  logic [1:0] slot_busy;
  logic completed;

  pfc_cmpl_q #(
      .CFG       (CFG),
      .DEC_COUNTS(DEC_COUNTS)
  ) u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort_pending   (abort_pending),
      .reserve_valid   (reserve_valid),
      .reserve_tag     (reserve_tag),
      .reserve_term    (reserve_term),
      .reserve_slot    (reserve_slot),
      .reserve_record  (reserve_record),
      .full            (full),
      .free            (free),
      .note_valid      (note_valid),
      .note_record     (note_record),
      .note_status     (note_status),
      .note_steps      (note_steps),
      .done_valid      (done_valid),
      .done_record     (done_record),
      .done_status     (done_status),
      .done_stats_valid(done_stats_valid),
      .done_steps      (done_steps),
      .done_corrected  (done_corrected),
      .done_unsat      (done_unsat),
      .drop_valid      (drop_valid),
      .drop_record     (drop_record),
      .drop_status     (drop_status),
      .head            (head),
      .head_ready      (head_ready),
      .pop             (pop),
      .slot_busy       (slot_busy),
      .completed       (completed)
  );

  // SHADOW STATE BY RECORD
  logic [DEPTH-1:0] in_use;  // reserved and not popped
  logic [DEPTH-1:0] slot_of;
  logic [DEPTH-1:0][RECORD_W-1:0] order;  // records in reservation order
  logic [COUNT_W-1:0] used;
  logic [DEPTH-1:0] made_by_done;
  logic [DEPTH-1:0] made_by_drop;
  logic [DEPTH-1:0] made_by_abort;
  logic [DEPTH-1:0] made_now;
  logic [RECORD_W-1:0] oldest;

  assign oldest = order[0];

  always_comb begin
    made_by_done = '0;
    made_by_drop = '0;
    if (done_valid) made_by_done[done_record] = 1'b1;
    if (drop_valid) made_by_drop[drop_record] = 1'b1;
    made_by_abort = abort_pending ? (pending & ~made_by_done & ~made_by_drop) : '0;
    made_now = made_by_abort | made_by_done | made_by_drop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use  <= '0;
      pending <= '0;
      noted   <= '0;
      slot_of <= '0;
      order   <= '0;
      used    <= '0;
    end else begin
      logic [DEPTH-1:0][RECORD_W-1:0] next_order;
      logic [COUNT_W-1:0] next_used;
      next_order = order;
      next_used  = used;
      if (pop) begin
        in_use[oldest] <= 1'b0;
        for (int i = 0; i < DEPTH - 1; i++) next_order[i] = order[i+1];
        next_used = next_used - 1'b1;
      end
      pending <= pending & ~made_now;
      noted   <= noted & ~made_now;
      if (note_valid) noted[note_record] <= 1'b1;
      if (reserve_valid) begin
        in_use[reserve_record]  <= 1'b1;
        pending[reserve_record] <= 1'b1;
        noted[reserve_record]   <= 1'b0;
        slot_of[reserve_record] <= reserve_slot;
        next_order[next_used[RECORD_W-1:0]] = reserve_record;
        next_used = next_used + 1'b1;
      end
      order <= next_order;
      used  <= next_used;
    end
  end

  // PORT CONTRACT
  // Notes and drops come only from a path out of soft reset. A done meets
  // the soft reset only with DONE_MEETS_ABORT. Its frame's last step was
  // written before the reset started, so the record completes with the
  // done's status and counts. The counts are within the widths
  // a frame reaches, and the RAM's one write port takes either a note or a
  // done with counts in a cycle.
  logic assume_reserve;
  logic assume_note;
  logic assume_done;
  logic assume_drop;
  logic assume_pop;

  assign assume_reserve = !reserve_valid || (!full && !abort_pending);
  assign assume_note = !note_valid || (pending[note_record] && !abort_pending &&
      note_steps < 32'(1 << STEPS_W) && !(done_valid && done_record == note_record) &&
      !(done_valid && done_stats_valid));
  assign assume_done = !done_valid || (pending[done_record] && (DONE_MEETS_ABORT || !abort_pending) &&
      (!DEC_COUNTS || done_stats_valid) && done_steps < 32'(1 << STEPS_W) &&
      done_corrected < 32'(1 << CORRECTED_W) && done_unsat < 32'(1 << UNSAT_W));
  assign assume_drop = !drop_valid || (pending[drop_record] && !noted[drop_record] &&
      !abort_pending && drop_status.lost && !(done_valid && done_record == drop_record) &&
      !(note_valid && note_record == drop_record));
  assign assume_pop = !pop || head_ready;

  // RECORD COUNTS
  logic [ OWED_W-1:0] owed;  // completions made and not yet pulsed
  logic [ OWED_W-1:0] made_count;
  logic [ OWED_W-1:0] owed_cycles;
  logic [READY_W-1:0] ready_cycles;

  always_comb begin
    made_count = '0;
    for (int i = 0; i < DEPTH; i++) made_count = made_count + OWED_W'(made_now[i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
      owed_cycles <= '0;
      ready_cycles <= '0;
    end else begin
      owed <= owed + made_count - OWED_W'(completed);
      if (owed != 0 && !completed && owed_cycles <= OWED_W'(PULSE_BOUND))
        owed_cycles <= owed_cycles + 1'b1;
      else owed_cycles <= '0;
      if (used != 0 && !pending[oldest] && !head_ready && ready_cycles <= READY_W'(READY_BOUND))
        ready_cycles <= ready_cycles + 1'b1;
      else ready_cycles <= '0;
    end
  end

  logic [1:0] busy_expected;

  always_comb begin
    busy_expected = '0;
    for (int i = 0; i < DEPTH; i++) if (pending[i]) busy_expected[slot_of[i]] = 1'b1;
  end

  logic check_free;
  logic check_reserve_free;
  logic check_ready_order;
  logic check_ready_bound;
  logic check_slot_busy;
  logic check_pulse_count;
  logic check_pulse_bound;
  logic check_record_form;

  assign check_free = free == 8'(DEPTH - used) && full == (used == COUNT_W'(DEPTH));
  assign check_reserve_free = !reserve_valid || !in_use[reserve_record];
  assign check_ready_order = !head_ready || (used != 0 && !pending[oldest]);
  assign check_ready_bound = ready_cycles <= READY_W'(READY_BOUND);
  assign check_slot_busy = slot_busy == busy_expected;
  assign check_pulse_count = OWED_W'(completed) <= owed + made_count;
  assign check_pulse_bound = owed_cycles <= OWED_W'(PULSE_BOUND);
  assign check_record_form = !head_ready || (head.status.valid &&
      head.status.frame_err == |head.status[11:3]);

  // The proofs compare a few bits of each count and of the tag with one
  // tracked entry, because the words only pass through the queue and their
  // bits never mix, and the tracked entry is any the solver picks. The
  // random run compares every bit of two tracked entries.
  function automatic cmpl_t masked(cmpl_t record);
    masked = record;
    masked.steps = record.steps & COUNT_MASK;
    masked.corrected = record.corrected & COUNT_MASK;
    masked.unsat = record.unsat & COUNT_MASK;
    masked.tag = record.tag & TAG_MASK;
  endfunction

  // TRACKED ENTRIES
  // A tracker follows one reservation by its record and its place in the
  // queue, and holds the record that the specification gives it.
  logic [TRACKS-1:0] check_record;

  for (genvar track = 0; track < TRACKS; track++) begin : g_track
    logic valid;  // reserved and not popped
    logic [COUNT_W-1:0] ahead;
    logic [RECORD_W-1:0] record;
    logic [TAG_W-1:0] tag;
    logic term;
    logic complete;
    logic aborted;
    logic [FLAGS_W-1:0] flags;
    logic [31:0] steps;
    logic [31:0] corrected;
    logic [31:0] unsat;
    cmpl_t expected;
    logic at_head;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid <= 1'b0;
        ahead <= '0;
        record <= '0;
        tag <= '0;
        term <= 1'b0;
        complete <= 1'b0;
        aborted <= 1'b0;
        flags <= '0;
        steps <= '0;
        corrected <= '0;
        unsat <= '0;
      end else if (valid) begin
        if (pop) begin
          if (ahead == 0) valid <= 1'b0;
          else ahead <= ahead - 1'b1;
        end
        if (!complete) begin
          if (made_by_abort[record]) begin
            complete <= 1'b1;
            aborted  <= 1'b1;
          end else if (made_by_drop[record]) begin
            complete <= 1'b1;
            flags <= flags | drop_status[11:3];
          end else if (made_by_done[record]) begin
            complete <= 1'b1;
            flags <= flags | done_status[11:3];
            if (done_stats_valid) begin
              steps <= done_steps;
              corrected <= DEC_COUNTS ? done_corrected : '0;
              unsat <= DEC_COUNTS ? done_unsat : '0;
            end
          end else if (note_valid && note_record == record) begin
            flags <= flags | note_status[11:3];
            steps <= note_steps;
          end
        end
      end else if (reserve_valid && pick[track]) begin
        valid <= 1'b1;
        ahead <= used - COUNT_W'(pop);
        record <= reserve_record;
        tag <= reserve_tag;
        term <= reserve_term;
        complete <= 1'b0;
        aborted <= 1'b0;
        flags <= '0;
        steps <= '0;
        corrected <= '0;
        unsat <= '0;
      end
    end

    always_comb begin
      expected = '0;
      expected.tag = tag;
      expected.status.valid = 1'b1;
      expected.status.terminated = term;
      if (aborted) begin
        expected.status.aborted   = 1'b1;
        expected.status.frame_err = 1'b1;
      end else begin
        expected.status[11:3] = flags;
        expected.status.frame_err = |flags;
        expected.steps = steps;
        expected.corrected = corrected;
        expected.unsat = unsat;
      end
    end

    assign at_head = valid && ahead == 0;
    assign check_record[track] = !(at_head && head_ready) || (complete && masked(
        head
    ) == masked(
        expected
    ));
  end

  // PROPERTIES
`ifdef FORMAL
  // verilator lint_off PROCASSINIT
  // The initial value is for the solver only, which has no reset of its own.
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (assume_reserve);
    assume (assume_note);
    assume (assume_done);
    assume (assume_drop);
    assume (assume_pop);
    if (rst_n && CONTROL_CHECKS) begin
      a_free : assert (check_free);
      a_reserve_free : assert (check_reserve_free);
      a_ready_order : assert (check_ready_order);
      a_ready_bound : assert (check_ready_bound);
      a_slot_busy : assert (check_slot_busy);
      a_pulse_count : assert (check_pulse_count);
      a_pulse_bound : assert (check_pulse_bound);
      a_record_form : assert (check_record_form);
    end
    if (rst_n && RECORD_CHECKS) begin
      a_record : assert (&check_record);
    end
  end
`else
  m_reserve :
  assume property (@(posedge clk) disable iff (!rst_n) reserve_valid |-> !full && !abort_pending);
  m_note :
  assume property (@(posedge clk) disable iff (!rst_n) note_valid |-> assume_note);
  m_done :
  assume property (@(posedge clk) disable iff (!rst_n) done_valid |-> assume_done);
  m_drop :
  assume property (@(posedge clk) disable iff (!rst_n) drop_valid |-> assume_drop);
  m_pop :
  assume property (@(posedge clk) disable iff (!rst_n) pop |-> head_ready);

  a_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      free == 8'(DEPTH - used) && full == (used == COUNT_W'(DEPTH)));
  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_valid |-> !in_use[reserve_record]);
  a_ready_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_ready |-> used != 0 && !pending[oldest]);
  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ready_cycles <= READY_W'(READY_BOUND));
  a_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n) slot_busy == busy_expected);
  a_pulse_count :
  assert property (@(posedge clk) disable iff (!rst_n) completed |-> owed + made_count != 0);
  a_pulse_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owed_cycles <= OWED_W'(PULSE_BOUND));
  a_record_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_ready |-> head.status.valid && head.status.frame_err == |head.status[11:3]);
  for (genvar track = 0; track < TRACKS; track++) begin : g_check
    a_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_track[track].at_head && head_ready |-> g_track[track].complete &&
        masked(
        head
    ) == masked(
        g_track[track].expected
    ));
  end
`endif

endmodule
