// In-order completion queue of one path, with entries reserved at accept and completed by index.
module pfc_cmpl_q #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter bit DEC_COUNTS = 1'b1,  // keep the corrected and unsatisfied counts
    parameter type cmpl_t = pfc_pkg::pfc_types#(CFG)::cmpl_t
) (
    input logic clk,
    input logic rst_n,
    input logic abort_pending, // path soft reset, completes every pending entry

    // Reservation at descriptor accept
    input logic reserve_valid,
    input logic [pfc_pkg::TAG_W-1:0] reserve_tag,
    input logic reserve_term,
    input logic reserve_slot,
    output logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] reserve_record,
    output logic full,
    output logic [7:0] free,

    // Flags and step count noted before completion
    input logic note_valid,
    input logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] note_record,
    input pfc_pkg::pfc_status_t note_status,
    input logic [31:0] note_steps,

    // Completion with statistics
    input logic done_valid,
    input logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] done_record,
    input pfc_pkg::pfc_status_t done_status,
    input logic done_stats_valid,  // steps and counts below replace the noted ones
    input logic [31:0] done_steps,
    input logic [31:0] done_corrected,
    input logic [31:0] done_unsat,

    // Completion with status only (lost descriptors)
    input logic drop_valid,
    input logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] drop_record,
    input pfc_pkg::pfc_status_t drop_status,

    // Host side
    output cmpl_t head,
    output logic  head_ready,
    input  logic  pop,

    output logic [1:0] slot_busy,  // pending entries per slot
    output logic completed  // one pulse per record made complete
);

  localparam int unsigned DEPTH = CFG.cmpl_depth;
  localparam int unsigned RECORD_W = pfc_pkg::pfc_types#(CFG)::RECORD_W;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned BACKLOG_W = $clog2(2 * DEPTH + 1);
  localparam logic [RECORD_W-1:0] LAST_INDEX = RECORD_W'(DEPTH - 1);

  // A frame has at most 2^24 - 1 data steps and 511 tail steps, with two
  // received bits and one check per lane and step.
  localparam int unsigned STEPS_W = pfc_pkg::LEN_W + 1;
  localparam int unsigned CORRECTED_W = STEPS_W + $clog2(2 * CFG.lanes);
  localparam int unsigned UNSAT_W = STEPS_W + $clog2(CFG.lanes);
  localparam int unsigned COUNTS_W = DEC_COUNTS ? CORRECTED_W + UNSAT_W : 0;
  localparam int unsigned STATS_W = STEPS_W + COUNTS_W;

  // STORAGE
  logic [DEPTH-1:0] pending;  // reserved and not complete
  logic [DEPTH-1:0] complete;
  logic [DEPTH-1:0] entry_slot;
  logic [DEPTH-1:0] entry_term;
  logic [DEPTH-1:0] entry_counted;  // the statistics word of the entry is written
  logic [DEPTH-1:0][pfc_pkg::TAG_W-1:0] entry_tag;
  pfc_pkg::pfc_status_t [DEPTH-1:0] entry_status;

  // STATISTICS RAM
  logic stats_done;
  logic stats_write;
  logic [STEPS_W-1:0] stats_write_steps;
  logic [RECORD_W-1:0] stats_write_index;
  logic [STATS_W-1:0] stats_write_word;
  logic [RECORD_W-1:0] stats_read_index;
  logic [STATS_W-1:0] stats_read_word;
  logic bypass_valid;  // the head word was written as it was read
  logic [STATS_W-1:0] bypass_word;
  logic [STATS_W-1:0] head_word;
  logic [STEPS_W-1:0] head_steps;
  logic [31:0] head_corrected;
  logic [31:0] head_unsat;

  logic [RECORD_W-1:0] head_index;
  logic [RECORD_W-1:0] head_next;
  logic [RECORD_W-1:0] tail_index;
  logic [COUNT_W-1:0] count;
  logic [BACKLOG_W-1:0] backlog;  // completions not yet pulsed

  logic pop_accept;
  logic [DEPTH-1:0] done_hit;
  logic [DEPTH-1:0] drop_hit;
  logic [DEPTH-1:0] abort_hit;
  logic [DEPTH-1:0] completing;
  logic [BACKLOG_W-1:0] completed_now;

  assign full = (count == COUNT_W'(DEPTH));
  assign free = 8'(COUNT_W'(DEPTH) - count);
  assign reserve_record = tail_index;
  assign pop_accept = pop && head_ready;

  // Late reports for entries no longer pending are ignored, so a report racing a soft reset
  // cannot complete a record twice.
  always_comb begin
    done_hit = '0;
    drop_hit = '0;
    for (int i = 0; i < DEPTH; i++) begin
      done_hit[i] = done_valid && (done_record == RECORD_W'(i)) && pending[i];
      drop_hit[i] = drop_valid && (drop_record == RECORD_W'(i)) && pending[i] && !done_hit[i];
    end
    abort_hit = abort_pending ? (pending & ~done_hit & ~drop_hit) : '0;
  end

  assign completing = done_hit | drop_hit | abort_hit;

  always_comb begin
    completed_now = '0;
    for (int i = 0; i < DEPTH; i++) begin
      completed_now = completed_now + BACKLOG_W'(completing[i]);
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_index <= '0;
      tail_index <= '0;
      count <= '0;
      backlog <= '0;
    end else begin
      if (reserve_valid) begin
        tail_index <= (tail_index == LAST_INDEX) ? '0 : tail_index + 1'b1;
      end
      if (pop_accept) begin
        head_index <= (head_index == LAST_INDEX) ? '0 : head_index + 1'b1;
      end
      count   <= count + COUNT_W'(reserve_valid) - COUNT_W'(pop_accept);
      backlog <= backlog + completed_now - BACKLOG_W'(backlog != '0);
    end
  end

  assign completed = (backlog != '0);

  // ENTRY STATE
  // Counts are zero until an entry's word is written, so a reserve, a drop or
  // an abort clears only the entry's flag and never writes the RAM.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      complete <= '0;
      entry_slot <= '0;
      entry_term <= '0;
      entry_counted <= '0;
      entry_tag <= '0;
      entry_status <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (reserve_valid && tail_index == RECORD_W'(i)) begin
          pending[i] <= 1'b1;
          complete[i] <= 1'b0;
          entry_slot[i] <= reserve_slot;
          entry_term[i] <= reserve_term;
          entry_counted[i] <= 1'b0;
          entry_tag[i] <= reserve_tag;
          entry_status[i] <= '0;
        end else begin
          if (note_valid && note_record == RECORD_W'(i) && pending[i]) begin
            entry_status[i]  <= entry_status[i] | note_status;
            entry_counted[i] <= 1'b1;
          end
          if (done_hit[i]) begin
            pending[i] <= 1'b0;
            complete[i] <= 1'b1;
            entry_status[i] <= entry_status[i] | done_status;
            if (done_stats_valid) begin
              entry_counted[i] <= 1'b1;
            end
          end else if (drop_hit[i]) begin
            pending[i] <= 1'b0;
            complete[i] <= 1'b1;
            entry_status[i] <= drop_status;
            entry_counted[i] <= 1'b0;
          end else if (abort_hit[i]) begin
            // Flags and counts noted before the reset are discarded.
            pending[i] <= 1'b0;
            complete[i] <= 1'b1;
            entry_status[i] <= '0;
            entry_status[i].aborted <= 1'b1;
            entry_counted[i] <= 1'b0;
          end
          if (pop_accept && head_index == RECORD_W'(i)) begin
            complete[i] <= 1'b0;
          end
        end
      end
    end
  end

  // STATISTICS WORDS
  // The RAM has one write port. A path reports its steps either with a note
  // (encoder) or with its completion (decoder), never both.
  assign stats_done = done_valid && done_stats_valid;
  assign stats_write = stats_done ? pending[done_record] : (note_valid && pending[note_record]);
  assign stats_write_index = stats_done ? done_record : note_record;
  assign stats_write_steps = stats_done ? done_steps[STEPS_W-1:0] : note_steps[STEPS_W-1:0];

  if (DEC_COUNTS) begin : g_counts
    assign stats_write_word = {
      done_corrected[CORRECTED_W-1:0], done_unsat[UNSAT_W-1:0], stats_write_steps
    };
    assign head_corrected = 32'(head_word[STATS_W-1-:CORRECTED_W]);
    assign head_unsat = 32'(head_word[STEPS_W+:UNSAT_W]);
  end else begin : g_steps
    assign stats_write_word = stats_write_steps;
    assign head_corrected = '0;
    assign head_unsat = '0;
  end

  assign head_next = !pop_accept ? head_index : (head_index == LAST_INDEX) ? '0 : head_index + 1'b1;
  assign stats_read_index = head_next;

  pfc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(STATS_W),
      .READ_HOLD(1'b0)
  ) u_stats_ram (
      .clk  (clk),
      .we   (stats_write),
      .waddr(stats_write_index),
      .wdata(stats_write_word),
      .re   (1'b1),
      .raddr(stats_read_index),
      .rdata(stats_read_word)
  );

  // The RAM returns the old word when the head entry is written as it is read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid <= 1'b0;
    end else begin
      bypass_valid <= stats_write && (stats_write_index == stats_read_index);
    end
  end

  always_ff @(posedge clk) begin
    if (stats_write) begin
      bypass_word <= stats_write_word;
    end
  end

  assign head_word = !entry_counted[head_index] ? '0 : bypass_valid ? bypass_word : stats_read_word;
  assign head_steps = head_word[STEPS_W-1:0];

  // HEAD RECORD
  always_comb begin
    pfc_pkg::pfc_status_t status;
    status = entry_status[head_index];
    status.valid = 1'b1;
    status.terminated = entry_term[head_index];
    status.frame_err = status.short_frame | status.long_frame | status.term_fail |
        status.aborted | status.ofifo_overflow | status.lost | status.overrun |
        status.underrun | status.bank_conflict;
    head = '0;
    head.tag = entry_tag[head_index];
    head.status = status;
    head.steps = 32'(head_steps);
    head.corrected = head_corrected;
    head.unsat = head_unsat;
  end
  assign head_ready = (count != '0) && complete[head_index];

  always_comb begin
    slot_busy = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (pending[i]) begin
        slot_busy[entry_slot[i]] = 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_reserve_space :
  assert property (@(posedge clk) disable iff (assert_off) reserve_valid |-> !full);
  a_pop_ready :
  assert property (@(posedge clk) disable iff (assert_off) pop |-> head_ready);
  a_done_pending :
  assert property (@(posedge clk) disable iff (assert_off || abort_pending)
    done_valid |-> pending[done_record]);
  a_drop_pending :
  assert property (@(posedge clk) disable iff (assert_off || abort_pending)
    drop_valid |-> pending[drop_record]);
  a_two_reports :
  assert property (@(posedge clk) disable iff (assert_off)
    done_valid && drop_valid |-> done_record != drop_record);
  a_count_range :
  assert property (@(posedge clk) disable iff (assert_off) count <= COUNT_W'(DEPTH));
  a_one_stats_writer :
  assert property (@(posedge clk) disable iff (assert_off)
    !(done_valid && done_stats_valid && note_valid));
  a_note_steps_fit :
  assert property (@(posedge clk) disable iff (assert_off)
    note_valid |-> (64'(note_steps) >> STEPS_W) == '0);
  a_done_counts_fit :
  assert property (@(posedge clk) disable iff (assert_off)
    stats_done |-> (64'(done_steps) >> STEPS_W) == '0 &&
      (!DEC_COUNTS || ((64'(done_corrected) >> CORRECTED_W) == '0 &&
      (64'(done_unsat) >> UNSAT_W) == '0)));
  a_pending_complete :
  assert property (@(posedge clk) disable iff (assert_off) (pending & complete) == '0);
`endif

endmodule
