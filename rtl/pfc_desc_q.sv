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

  // The field struct takes its widths from CFG itself, because a local
  // struct sized through pfc_types does not build in Verilator 5.052.
  localparam int unsigned RECORD_W = pfc_pkg::clog2_min1(CFG.cmpl_depth);
  localparam int unsigned T_W = $clog2(CFG.t_max + 1);
  localparam int unsigned PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W;
  localparam int unsigned PERIOD_W = pfc_pkg::PERIOD_W;
  localparam int unsigned PROC_W = $clog2(CFG.num_proc + 1);
  localparam int unsigned OFS_W = pfc_pkg::OFS_W;
  localparam int unsigned INDEX_W = pfc_pkg::clog2_min1(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);

  // The default build would keep the entries in flops under the wrapper's
  // own threshold, so every macro build takes tiles from 512 bits.
`ifdef PFC_ASAP7_MACROS
  localparam int unsigned MACRO_MIN_BITS = 512;
`else
  localparam int unsigned MACRO_MIN_BITS = 0;
`endif

  // STORAGE
  // Fields known at the push sit in RAM. The remainder comes back later and
  // is kept in flops with the ready flags.
  localparam int unsigned DESC_W = pfc_pkg::TAG_W + pfc_pkg::LEN_W + 2 + $bits(pfc_pkg::pfc_rate_e);

  typedef struct packed {
    logic [DESC_W-1:0]   desc;
    logic [RECORD_W-1:0] record;
    logic                fresh;
    logic [T_W-1:0]      period_len;
    logic [PROC_W-1:0]   active;
    logic [OFS_W-1:0]    offset;
  } fields_t;

  localparam int unsigned FIELDS_W = $bits(fields_t);

  logic [DEPTH-1:0][PHASE_W-1:0] entry_len_mod;
  logic [DEPTH-1:0][PERIOD_W-1:0] entry_len_periods;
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
  fields_t push_fields;
  fields_t head_fields;
  fields_t next_fields;
  fields_t read_fields;
  logic [INDEX_W-1:0] read_index;
  logic [FIELDS_W-1:0] ram_word;
  logic read_bypass_q;
  fields_t read_bypass_fields;

  function automatic logic [INDEX_W-1:0] advance(input logic [INDEX_W-1:0] index,
                                                 input int unsigned by);
    logic [INDEX_W-1:0] result;
    result = index;
    for (int unsigned i = 0; i < by; i++) begin
      result = (result == LAST_INDEX) ? '0 : result + 1'b1;
    end
    return result;
  endfunction

  // A popped frame keeps its place until it starts. The host then sees prefetched frames as
  // queued, and the entries held never exceed the depth.
  assign full = (unstarted == COUNT_W'(DEPTH));
  assign level = 8'(unstarted);
  assign push_accept = push_valid && !full;
  assign pop_accept = pop && head_valid;

  // REMAINDER
  // The divider's last stage ends in the entry, head and next registers, so
  // the mod_ signals must not pass through another register.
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
      if (mod_valid && mod_index == INDEX_W'(i)) begin
        entry_len_mod[i] <= mod_len_mod;
        entry_len_periods[i] <= mod_len_periods;
      end
    end
  end

  assign push_fields = '{
          desc: push_desc,
          record: push_record,
          fresh: push_fresh,
          period_len: push_period_len,
          active: push_active,
          offset: push_offset
      };

  // The RAM reads two entries behind the head of the next cycle, so that a
  // pop can refill the entry behind the head from it.
  assign read_index = pop_accept ? advance(head_index, 3) : advance(head_index, 2);

  pfc_ram_1r1w #(
      .DEPTH         (DEPTH),
      .WIDTH         (FIELDS_W),
      .MACRO_MIN_BITS(MACRO_MIN_BITS),
      .READ_HOLD     (1'b0)
  ) u_ram (
      .clk  (clk),
      .we   (push_accept && !clear),
      .waddr(tail_index),
      .wdata(push_fields),
      .re   (1'b1),
      .raddr(read_index),
      .rdata(ram_word)
  );

  // A push into the word being read is forwarded, because the register
  // file tiles do not define a read of a word written at the same edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bypass_q <= 1'b0;
    end else begin
      read_bypass_q <= push_accept && (tail_index == read_index);
    end
  end

  always_ff @(posedge clk) begin
    if (push_accept) begin
      read_bypass_fields <= push_fields;
    end
  end

  assign read_fields = read_bypass_q ? read_bypass_fields : fields_t'(ram_word);

  // HEAD
  // The head and the entry behind it are shown from registers loaded with
  // the next state of the queue, so that no index mux lies between the
  // queue and the compares of the LLR input.
  assign head_index_next = pop_accept ? advance(head_index, 1) : head_index;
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
      head_fields <= push_fields;
    end else if (pop_accept) begin
      head_fields <= next_fields;
    end
    if (head_mod) begin
      head_len_mod <= mod_len_mod;
      head_len_periods <= mod_len_periods;
    end else begin
      head_len_mod <= entry_len_mod[head_index_next];
      head_len_periods <= entry_len_periods[head_index_next];
    end
  end

  assign head_desc = head_fields.desc;
  assign head_record = head_fields.record;
  assign head_fresh = head_fields.fresh;
  assign head_period_len = head_fields.period_len;
  assign head_active = head_fields.active;
  assign head_offset = head_fields.offset;

  // ENTRY BEHIND THE HEAD
  assign next_index_next = advance(head_index_next, 1);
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
      next_fields <= push_fields;
    end else if (pop_accept) begin
      next_fields <= read_fields;
    end
    if (next_mod) begin
      next_len_mod <= mod_len_mod;
    end else begin
      next_len_mod <= entry_len_mod[next_index_next];
    end
  end

  assign next_desc  = next_fields.desc;
  assign next_fresh = next_fields.fresh;

  // ASSERTIONS
  initial begin
    assert ($bits(push_desc) == DESC_W)
    else $fatal(1, "pfc_desc_q: descriptor of %0d bits, expected %0d", $bits(push_desc), DESC_W);
  end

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
