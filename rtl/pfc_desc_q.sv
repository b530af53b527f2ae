// Descriptor queue of one path, holding each entry until its length remainder is known.
module pfc_desc_q #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter int unsigned DEPTH = 8,
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Push side
    input logic push_valid,
    input desc_t push_desc,
    input logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] push_record,
    input logic push_fresh,
    input logic [pfc_pkg::pfc_types#(CFG)::T_W-1:0] push_period_len,
    input logic [pfc_pkg::pfc_types#(CFG)::PROC_W-1:0] push_active,
    input logic [pfc_pkg::OFS_W-1:0] push_offset,
    output logic full,
    output logic [7:0] level,  // accepted and not started

    // Head
    output logic head_valid,
    output desc_t head_desc,
    output logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] head_record,
    output logic head_fresh,
    output logic [pfc_pkg::pfc_types#(CFG)::T_W-1:0] head_period_len,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] head_len_mod,
    output logic [pfc_pkg::PERIOD_W-1:0] head_len_periods,
    output logic [pfc_pkg::pfc_types#(CFG)::PROC_W-1:0] head_active,
    output logic [pfc_pkg::OFS_W-1:0] head_offset,

    // Entry behind the head
    output logic next_valid,
    output desc_t next_desc,
    output logic next_fresh,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] next_len_mod,

    input logic pop,
    input logic start  // a popped frame issued its first step or bound
);

  localparam int unsigned RECORD_W = pfc_pkg::pfc_types#(CFG)::RECORD_W;
  localparam int unsigned T_W = pfc_pkg::pfc_types#(CFG)::T_W;
  localparam int unsigned PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W;
  localparam int unsigned PERIOD_W = pfc_pkg::PERIOD_W;
  localparam int unsigned PROC_W = pfc_pkg::pfc_types#(CFG)::PROC_W;
  localparam int unsigned OFS_W = pfc_pkg::OFS_W;
  localparam int unsigned INDEX_W = pfc_pkg::clog2_min1(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);

  // STORAGE
  desc_t [DEPTH-1:0] entry_desc;
  logic [DEPTH-1:0][RECORD_W-1:0] entry_record;
  logic [DEPTH-1:0] entry_fresh;
  logic [DEPTH-1:0][T_W-1:0] entry_period_len;
  logic [DEPTH-1:0][PHASE_W-1:0] entry_len_mod;
  logic [DEPTH-1:0][PERIOD_W-1:0] entry_len_periods;
  logic [DEPTH-1:0][PROC_W-1:0] entry_active;
  logic [DEPTH-1:0][OFS_W-1:0] entry_offset;
  logic [DEPTH-1:0] entry_ready;  // remainder written back

  logic [INDEX_W-1:0] head_index;
  logic [INDEX_W-1:0] tail_index;
  logic [COUNT_W-1:0] count;  // entries held here
  logic [COUNT_W-1:0] unstarted;  // entries held plus popped frames not yet started

  logic mod_valid;
  logic [INDEX_W-1:0] mod_index;
  logic [PHASE_W-1:0] mod_len_mod;
  logic [PERIOD_W-1:0] mod_len_periods;
  logic push_accept;
  logic pop_accept;
  logic [INDEX_W-1:0] head_index_next;
  logic [COUNT_W-1:0] count_next;
  logic head_push;  // a push lands on the next head
  logic head_mod;  // the remainder of the next head comes back
  logic [INDEX_W-1:0] next_index_next;
  logic next_push;
  logic next_mod;

  // A popped frame keeps its place until it starts. The host then sees prefetched frames as
  // queued, and the entries held never exceed the depth.
  assign full = (unstarted == COUNT_W'(DEPTH));
  assign level = 8'(unstarted);
  assign push_accept = push_valid && !full;
  assign pop_accept = pop && head_valid;

  // REMAINDER
  pfc_len_mod #(
      .CFG(CFG),
      .INDEX_W(INDEX_W)
  ) u_len_mod (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(push_accept),
      .in_length(push_desc.length),
      .in_period_len(push_period_len),
      .in_index(tail_index),
      .out_valid(mod_valid),
      .out_index(mod_index),
      .out_len_mod(mod_len_mod),
      .out_len_periods(mod_len_periods)
  );

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_index <= '0;
      tail_index <= '0;
      count <= '0;
      unstarted <= '0;
    end else if (clear) begin
      head_index <= '0;
      tail_index <= '0;
      count <= '0;
      unstarted <= '0;
    end else begin
      if (push_accept) begin
        tail_index <= (tail_index == LAST_INDEX) ? '0 : tail_index + 1'b1;
      end
      if (pop_accept) begin
        head_index <= (head_index == LAST_INDEX) ? '0 : head_index + 1'b1;
      end
      count <= count_next;
      unstarted <= unstarted + COUNT_W'(push_accept) - COUNT_W'(start);
    end
  end

  // ENTRIES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_ready <= '0;
    end else if (clear) begin
      entry_ready <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push_accept && tail_index == INDEX_W'(i)) begin
          entry_ready[i] <= 1'b0;
        end else if (mod_valid && mod_index == INDEX_W'(i)) begin
          entry_ready[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push_accept && tail_index == INDEX_W'(i)) begin
        entry_desc[i] <= push_desc;
        entry_record[i] <= push_record;
        entry_fresh[i] <= push_fresh;
        entry_period_len[i] <= push_period_len;
        entry_active[i] <= push_active;
        entry_offset[i] <= push_offset;
      end
      if (mod_valid && mod_index == INDEX_W'(i)) begin
        entry_len_mod[i] <= mod_len_mod;
        entry_len_periods[i] <= mod_len_periods;
      end
    end
  end

  // HEAD
  // The head is shown from registers loaded with the next state of the
  // queue, so that no index mux lies between the queue and the compares of
  // the LLR input.
  assign head_index_next = !pop_accept ? head_index :
      (head_index == LAST_INDEX) ? '0 : head_index + 1'b1;
  assign count_next = count + COUNT_W'(push_accept) - COUNT_W'(pop_accept);
  assign head_push = push_accept && (tail_index == head_index_next);
  assign head_mod = mod_valid && (mod_index == head_index_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (clear) begin
      head_valid <= 1'b0;
    end else begin
      head_valid <= (count_next != '0) && !head_push && (head_mod || entry_ready[head_index_next]);
    end
  end

  always_ff @(posedge clk) begin
    if (head_push) begin
      head_desc <= push_desc;
      head_record <= push_record;
      head_fresh <= push_fresh;
      head_period_len <= push_period_len;
      head_active <= push_active;
      head_offset <= push_offset;
    end else begin
      head_desc <= entry_desc[head_index_next];
      head_record <= entry_record[head_index_next];
      head_fresh <= entry_fresh[head_index_next];
      head_period_len <= entry_period_len[head_index_next];
      head_active <= entry_active[head_index_next];
      head_offset <= entry_offset[head_index_next];
    end
    if (head_mod) begin
      head_len_mod <= mod_len_mod;
      head_len_periods <= mod_len_periods;
    end else begin
      head_len_mod <= entry_len_mod[head_index_next];
      head_len_periods <= entry_len_periods[head_index_next];
    end
  end

  // ENTRY BEHIND THE HEAD
  assign next_index_next = (head_index_next == LAST_INDEX) ? '0 : head_index_next + 1'b1;
  assign next_push = push_accept && (tail_index == next_index_next);
  assign next_mod = mod_valid && (mod_index == next_index_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (clear) begin
      next_valid <= 1'b0;
    end else begin
      next_valid <= (count_next > COUNT_W'(1)) && !next_push &&
          (next_mod || entry_ready[next_index_next]);
    end
  end

  always_ff @(posedge clk) begin
    if (next_push) begin
      next_desc  <= push_desc;
      next_fresh <= push_fresh;
    end else begin
      next_desc  <= entry_desc[next_index_next];
      next_fresh <= entry_fresh[next_index_next];
    end
    if (next_mod) begin
      next_len_mod <= mod_len_mod;
    end else begin
      next_len_mod <= entry_len_mod[next_index_next];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_no_overflow :
  assert property (@(posedge clk) disable iff (assert_off) push_valid |-> !full);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (assert_off) pop |-> head_valid);
  a_count_range :
  assert property (@(posedge clk) disable iff (assert_off) count <= COUNT_W'(DEPTH));
  a_unstarted_covers_held :
  assert property (@(posedge clk) disable iff (assert_off) count <= unstarted);
  a_start_after_pop :
  assert property (@(posedge clk) disable iff (assert_off || clear)
    start && !pop_accept |-> unstarted > count);
  // A remainder comes back only for an entry still waiting in the queue.
  a_mod_target :
  assert property (@(posedge clk) disable iff (assert_off || clear)
    mod_valid |-> !entry_ready[mod_index]);
`endif

endmodule
