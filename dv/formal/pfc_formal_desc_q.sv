// Descriptor queue with a free push, pop and start side and two tracked entries.
module pfc_formal_desc_q #(
    localparam int unsigned LEN_W_MASK = pfc_pkg::LEN_W,
    localparam int unsigned TAG_W_MASK = pfc_pkg::TAG_W,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned VIEW_BOUND = 5,  // cycles an entry may wait for the head or next view
    parameter bit CHECK_MOD = 1'b1,  // check the length remainder and period count
    parameter logic [LEN_W_MASK-1:0] LENGTH_MASK = '1,  // length and tag bits compared in the entry check
    parameter logic [TAG_W_MASK-1:0] TAG_MASK = '1,
    parameter int unsigned TRACKS = 2,  // tracked entries
    parameter bit CONTROL_CHECKS = 1'b1,  // occupancy and views present
    parameter bit ENTRY_CHECKS = 1'b1,  // view bounds and tracked entries
    localparam pfc_pkg::pfc_cfg_t CFG = '{
        lanes: 1,
        num_proc: 1,
        m_max: 16,
        t_max: 8,
        n_pre_banks: 12,
        enc_desc_depth: DEPTH,
        dec_desc_depth: DEPTH,
        cmpl_depth: 4,
        llr_buf_depth: 16,
        out_fifo_depth: 64
    },
    localparam int unsigned RECORD_W = pfc_pkg::pfc_types#(CFG)::RECORD_W,
    localparam int unsigned T_W = pfc_pkg::pfc_types#(CFG)::T_W,
    localparam int unsigned PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W,
    localparam int unsigned PROC_W = pfc_pkg::pfc_types#(CFG)::PROC_W,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                       push_valid,
    input desc_t                      push_desc,
    input logic  [      RECORD_W-1:0] push_record,
    input logic                       push_fresh,
    input logic  [           T_W-1:0] push_period_len,
    input logic  [        PROC_W-1:0] push_active,
    input logic  [pfc_pkg::OFS_W-1:0] push_offset,
    input logic                       pop,
    input logic                       start,
    input logic  [               1:0] pick,             // the push becomes tracked entry 0 or 1

    output logic               full,
    output logic               head_valid,
    output logic [COUNT_W-1:0] queued,      // pushed and not popped
    output logic [COUNT_W-1:0] unstarted    // popped and not started
);
  import pfc_pkg::*;

  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned VIEW_WAIT_W = $clog2(VIEW_BOUND + 2);

  logic [LEVEL_W-1:0] level;
  desc_t head_desc;
  logic [RECORD_W-1:0] head_record;
  logic head_fresh;
  logic [T_W-1:0] head_period_len;
  logic [PHASE_W-1:0] head_len_mod;
  logic [PERIOD_W-1:0] head_len_periods;
  logic [PROC_W-1:0] head_active;
  logic [OFS_W-1:0] head_offset;
  logic next_valid;
  desc_t next_desc;
  logic next_fresh;
  logic [PHASE_W-1:0] next_len_mod;

  pfc_desc_q #(
      .CFG  (CFG),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .push_valid      (push_valid),
      .push_desc       (push_desc),
      .push_record     (push_record),
      .push_fresh      (push_fresh),
      .push_period_len (push_period_len),
      .push_active     (push_active),
      .push_offset     (push_offset),
      .full            (full),
      .level           (level),
      .head_valid      (head_valid),
      .head_desc       (head_desc),
      .head_record     (head_record),
      .head_fresh      (head_fresh),
      .head_period_len (head_period_len),
      .head_len_mod    (head_len_mod),
      .head_len_periods(head_len_periods),
      .head_active     (head_active),
      .head_offset     (head_offset),
      .next_valid      (next_valid),
      .next_desc       (next_desc),
      .next_fresh      (next_fresh),
      .next_len_mod    (next_len_mod),
      .pop             (pop),
      .start           (start)
  );

  // PORT CONTRACT
  logic assume_push;
  logic assume_pop;
  logic assume_start;
  logic assume_period;

  assign assume_push = !push_valid || (!full && !clear);
  assign assume_pop = !pop || (head_valid && !clear);
  assign assume_start = !start || (!clear && (unstarted != 0 || pop));
  assign assume_period = !push_valid || (push_period_len >= T_W'(2) && push_period_len <= T_W'(CFG.t_max));

  // OCCUPANCY
  logic [VIEW_WAIT_W-1:0] head_wait_cycles;
  logic [VIEW_WAIT_W-1:0] next_wait_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= '0;
      unstarted <= '0;
      head_wait_cycles <= '0;
      next_wait_cycles <= '0;
    end else if (clear) begin
      queued <= '0;
      unstarted <= '0;
      head_wait_cycles <= '0;
      next_wait_cycles <= '0;
    end else begin
      queued <= queued + COUNT_W'(push_valid) - COUNT_W'(pop);
      unstarted <= unstarted + COUNT_W'(pop) - COUNT_W'(start);
      if (queued != 0 && !head_valid && head_wait_cycles <= VIEW_WAIT_W'(VIEW_BOUND))
        head_wait_cycles <= head_wait_cycles + 1'b1;
      else head_wait_cycles <= '0;
      if (queued >= 2 && !next_valid && !pop && next_wait_cycles <= VIEW_WAIT_W'(VIEW_BOUND))
        next_wait_cycles <= next_wait_cycles + 1'b1;
      else next_wait_cycles <= '0;
    end
  end

  logic check_level;
  logic check_full;
  logic check_head_present;
  logic check_next_present;
  logic check_head_bound;
  logic check_next_bound;

  assign check_level = LEVEL_W'(queued) + LEVEL_W'(unstarted) == level;
  assign check_full = full == (level >= LEVEL_W'(DEPTH)) && level <= LEVEL_W'(DEPTH);
  assign check_head_present = !head_valid || queued != 0;
  assign check_next_present = !next_valid || (queued >= 2 && head_valid);
  assign check_head_bound = head_wait_cycles <= VIEW_WAIT_W'(VIEW_BOUND);
  assign check_next_bound = next_wait_cycles <= VIEW_WAIT_W'(VIEW_BOUND);

  // The unbounded proof compares a few bits of the length and the tag with
  // one tracked entry, because the fields only pass through the queue and
  // their bits never mix, and the tracked entry is any the solver picks.
  // The bounded proof and the random run compare every bit.
  function automatic desc_t masked(desc_t value);
    masked = value;
    masked.length = value.length & LENGTH_MASK;
    masked.tag = value.tag & TAG_MASK;
  endfunction

  // TRACKED ENTRIES
  // Each tracker follows one pushed entry by its place in the queue, so the
  // check of the head and next views against it covers loss, duplication
  // and reordering for every entry the solver picks.
  logic [TRACKS-1:0] check_head_entry;
  logic [TRACKS-1:0] check_next_entry;
  logic [TRACKS-1:0] check_head_mod;
  logic [TRACKS-1:0] check_next_mod;

  for (genvar track = 0; track < TRACKS; track++) begin : g_track
    logic in_queue;
    logic [COUNT_W-1:0] ahead;
    desc_t desc;
    logic [RECORD_W-1:0] record;
    logic fresh;
    logic [T_W-1:0] period_len;
    logic [PROC_W-1:0] active;
    logic [OFS_W-1:0] offset;
    logic [LEN_W-1:0] len_mod;
    logic [LEN_W-1:0] len_periods;
    logic at_head;
    logic at_next;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_queue <= 1'b0;
        ahead <= '0;
        desc <= '0;
        record <= '0;
        fresh <= 1'b0;
        period_len <= T_W'(2);
        active <= '0;
        offset <= '0;
      end else if (clear) begin
        in_queue <= 1'b0;
        ahead <= '0;
      end else if (in_queue) begin
        if (pop) begin
          if (ahead == 0) in_queue <= 1'b0;
          else ahead <= ahead - 1'b1;
        end
      end else if (push_valid && pick[track]) begin
        in_queue <= 1'b1;
        ahead <= queued - COUNT_W'(pop);
        desc <= push_desc;
        record <= push_record;
        fresh <= push_fresh;
        period_len <= push_period_len;
        active <= push_active;
        offset <= push_offset;
      end
    end

    assign len_mod = desc.length % LEN_W'(period_len);
    assign len_periods = desc.length / LEN_W'(period_len);
    assign at_head = in_queue && ahead == 0 && head_valid;
    assign at_next = in_queue && ahead == 1 && next_valid;

    assign check_head_entry[track] = !at_head || (masked(
        head_desc
    ) == masked(
        desc
    ) && head_record == record && head_fresh == fresh && head_period_len == period_len &&
        head_active == active && head_offset == offset);
    assign check_next_entry[track] = !at_next || (masked(
        next_desc
    ) == masked(
        desc
    ) && next_fresh == fresh);
    assign check_head_mod[track] = !CHECK_MOD || !at_head ||
        (LEN_W'(head_len_mod) == len_mod && head_len_periods == len_periods[PERIOD_W-1:0]);
    assign check_next_mod[track] = !CHECK_MOD || !at_next || LEN_W'(next_len_mod) == len_mod;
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
    assume (assume_push);
    assume (assume_pop);
    assume (assume_start);
    assume (assume_period);
    if (rst_n && CONTROL_CHECKS) begin
      a_level : assert (check_level);
      a_full : assert (check_full);
      a_head_present : assert (check_head_present);
      a_next_present : assert (check_next_present);
    end
    if (rst_n && ENTRY_CHECKS) begin
      a_head_bound : assert (check_head_bound);
      a_next_bound : assert (check_next_bound);
      a_head_entry : assert (&check_head_entry);
      a_next_entry : assert (&check_next_entry);
      a_head_mod : assert (&check_head_mod);
      a_next_mod : assert (&check_next_mod);
    end
  end
`else
  m_push :
  assume property (@(posedge clk) disable iff (!rst_n) push_valid |-> !full && !clear);
  m_pop :
  assume property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid && !clear);
  m_start :
  assume property (@(posedge clk) disable iff (!rst_n) start |-> !clear && (unstarted != 0 || pop));
  m_period :
  assume property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> push_period_len inside {[2 : CFG.t_max]});

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) level == LEVEL_W'(queued) + LEVEL_W'(unstarted));
  a_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      level <= LEVEL_W'(DEPTH) && (full == (level == LEVEL_W'(DEPTH))));
  a_head_present :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> queued != 0);
  a_next_present :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid |-> head_valid && queued >= 2);
  a_head_bound :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait_cycles <= VIEW_WAIT_W'(VIEW_BOUND));
  a_next_bound :
  assert property (@(posedge clk) disable iff (!rst_n) next_wait_cycles <= VIEW_WAIT_W'(VIEW_BOUND));
  for (genvar track = 0; track < TRACKS; track++) begin : g_check
    a_head_entry :
    assert property (@(posedge clk) disable iff (!rst_n) g_track[track].at_head |-> masked(
        head_desc
    ) == masked(
        g_track[track].desc
    ) && head_record == g_track[track].record && head_fresh == g_track[track].fresh &&
        head_period_len == g_track[track].period_len && head_active == g_track[track].active &&
        head_offset == g_track[track].offset);
    a_next_entry :
    assert property (@(posedge clk) disable iff (!rst_n) g_track[track].at_next |-> masked(
        next_desc
    ) == masked(
        g_track[track].desc
    ) && next_fresh == g_track[track].fresh);
    a_head_mod :
    assert property (@(posedge clk) disable iff (!rst_n)
        CHECK_MOD && g_track[track].at_head |-> LEN_W'(head_len_mod) == g_track[track].len_mod &&
        head_len_periods == g_track[track].len_periods[PERIOD_W-1:0]);
    a_next_mod :
    assert property (@(posedge clk) disable iff (!rst_n)
        CHECK_MOD && g_track[track].at_next |-> LEN_W'(next_len_mod) == g_track[track].len_mod);
  end
`endif

endmodule
