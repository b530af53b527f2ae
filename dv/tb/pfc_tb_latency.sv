// Decoded-out latency of every step and marker against its nominal slot, from the LLR stream and the host writes.
module pfc_tb_latency #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [                   15:0] s_axil_awaddr,
    input logic                           s_axil_awvalid,
    input logic                           s_axil_awready,
    input logic [                   31:0] s_axil_wdata,
    input logic [                    3:0] s_axil_wstrb,
    input logic                           s_axil_wvalid,
    input logic                           s_axil_wready,
    input logic [                    1:0] s_axil_bresp,
    input logic                           s_axil_bvalid,
    input logic                           s_axil_bready,
    input logic [                   15:0] s_axil_araddr,
    input logic                           s_axil_arvalid,
    input logic                           s_axil_arready,
    input logic [                   31:0] s_axil_rdata,
    input logic [                    1:0] s_axil_rresp,
    input logic                           s_axil_rvalid,
    input logic                           s_axil_rready,
    input logic                           rx_llr_tvalid,
    input logic [ pfc_pkg::PK_USER_W-1:0] rx_llr_tuser,
    input logic [          CFG.lanes-1:0] m_dec_tdata,
    input logic [pfc_pkg::DEC_USER_W-1:0] m_dec_tuser,
    input logic                           m_dec_tlast,
    input logic                           m_dec_tvalid,
    input logic                           m_dec_tready
);
  import pfc_pkg::*;

  localparam longint P = 1;  // packing allowance
  localparam longint LAT_DEC_PORT = longint'(D_RX) + longint'(dec_latency(CFG)) + longint'(D_OUT);
  localparam longint WAIT_CLOSING = (1 << WAIT_W) - 1;
  localparam longint WAIT_SATURATED = WAIT_CLOSING - 1;  // delay is a lower bound
  // A step waits for its slot at most as long as the LLR buffer can hold the
  // steps ahead of it, two per beat, plus a slot per frame start. After this
  // many idle cycles the previous step's nominal slot lies behind the place
  // of the next frame's first step, so a fresh frame's first step gets
  // n = p + P exactly.
  localparam longint IDLE_MIN = 4 * longint'(CFG.llr_buf_depth) + 8;
  localparam int MAX_FRAMES = 64;

  // Descriptor binding
  localparam longint OPEN_AFTER = 3;  // a push at edge e is seen from the comparison of slot e + 3
  // A frame start is compared no later than the slot of its first step, and
  // lost descriptors can hold that slot back by one slot each.
  localparam longint COMPARE_LAG = IDLE_MIN + longint'(CFG.dec_desc_depth);
  localparam int unsigned HALF_TAGS = 1 << (TAG_W - 1);

  localparam logic [15:0] CTRL_ADDR = 16'h010;
  localparam logic [15:0] DEC_DESC_LEN_ADDR = 16'h220;
  localparam logic [15:0] DEC_DESC_PUSH_ADDR = 16'h224;
  localparam logic [15:0] DEC_CMPL_W0_ADDR = 16'h230;
  localparam logic [15:0] DEC_CMPL_W1_ADDR = 16'h234;
  localparam logic [15:0] DEC_CMPL_POP_ADDR = 16'h240;
  localparam int STATUS_VALID = 0;
  localparam int STATUS_SHORT = 3;
  localparam int STATUS_ABORTED = 6;
  localparam int unsigned RECORDS_KEPT = 64;
  localparam logic [15:0] TBL_ADDR_ADDR = 16'h300;
  localparam logic [15:0] TBL_DATA_ADDR = 16'h304;
  localparam logic [15:0] TBL_PARAM = 16'h000;
  localparam logic [15:0] TBL_PUNCT = 16'h001;
  localparam logic [15:0] TBL_TAIL = 16'h102;
  localparam logic [15:0] TBL_LAST_TAIL = TBL_TAIL + 16'(4 * (CFG.t_max - 1));

  typedef struct {
    int unsigned seq;  // order of acceptance
    longint pushed;  // edge at which the push executed
    logic [TAG_W-1:0] tag;
    logic [LEN_W-1:0] length;
    logic [1:0] rate;
    logic slot;
    bit fresh;
    bit term;
    longint tail;  // tail steps, -1 when the tables were not seen
  } desc_rec_t;

  // First step of a frame after a decoded frame, checked once the records
  // from the decoded frame's to its own have been popped
  typedef struct {
    int unsigned before_seq;  // descriptor of the decoded frame
    int unsigned seq;
    longint before_first;  // nominal slot of that frame's first step
    longint beat_cycle;
    longint got;
    longint first_place;
    bit fresh;
  } link_check_t;

  typedef struct {
    bit readable;  // read before its pop and not aborted
    logic [31:0] status;
    longint steps;
  } record_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    longint first_cycle;
    bit known;  // bound, whatever slot its comparisons take
    bit unsure;  // bound or not depending on the slot of its comparisons
    bit walked;  // split with desc, the one descriptor it can bind
    bit anchored;  // fresh and after IDLE_MIN idle cycles, or first step after a reset
    desc_rec_t desc;
    longint serial;  // key of the frame's markers in marked
    longint first_place;  // p(0) of the first complete step
    int unsigned places;  // complete steps
    int unsigned markers;  // started steps
  } llr_frame_t;

  // Markers are kept apart from the frame records, keyed by frame serial and
  // step, because a queue inside a queued struct is copied on every access
  // and makes a frame of 2^24 steps quadratic.
  bit marked[longint];
  longint frame_serial;
  llr_frame_t frames[$];
  longint retired_serial;  // frames before it can no longer be decoded

  initial frame_serial = 0;

  function automatic longint marker_key(longint serial, int unsigned step);
    return (serial << 32) | longint'(step);
  endfunction

  longint cycle;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // HOST WRITES AND READS
  logic [15:0] aw_queue[$];
  longint aw_edges[$];
  logic [35:0] w_queue[$];
  longint w_edges[$];
  logic [15:0] ar_queue[$];
  logic dec_srst;
  logic [LEN_W-1:0] dec_len;
  logic [15:0] tbl_index;
  logic tbl_slot;
  logic [1:0][15:0] punct;
  int unsigned period[2];  // 0 until PARAM is written after a reset
  longint tail_steps[2][CFG.t_max];  // -1 until written after a reset
  int unsigned desc_count;
  bit last_term;  // previous accepted decoder descriptor was terminated
  longint chain_steps;  // steps of the open chain before the next descriptor

  // DESCRIPTOR QUEUE
  // The decoder input takes descriptors off the head in push order, so the
  // queue is the accepted descriptors from the head on. A push close to a
  // frame start can be seen or missed depending on the slot in which the
  // start is compared, so the head is kept as the set of its possible
  // sequence numbers, and a frame start whose outcome differs between them
  // stays unsure.
  typedef struct {
    longint serial;
    logic [TAG_W-1:0] tag;
    longint first_cycle;
  } reached_end_t;

  desc_rec_t open_descs[$];
  int unsigned queue_base;  // sequence number of open_descs[0]
  bit heads[int unsigned];
  reached_end_t reached_end[$];  // frame starts that ran out of pushed descriptors
  // With no take since the last reset, the comparisons of a frame start run
  // from slot c - 1 on with no earlier take to hold them ("Step slots"), so a
  // descriptor pushed too late for its slot is missed for sure.
  localparam longint NO_TAKE = -2;
  localparam longint TAKE_UNKNOWN = -1;
  longint take_serial;  // frame start whose bind is the last take, or one of the two above
  desc_rec_t pushed_descs[int unsigned];  // by sequence number, the last RECORDS_KEPT
  int unsigned count_unsure_starts;
  int unsigned count_resolved_starts;

  // The last frame start, while unsure, is walked again once the slot of the
  // take before it is known from a decoded beat with no wait.
  longint resolve_serial;
  longint resolve_take;
  bit resolve_heads[int unsigned];

  // DECODER RECORDS
  // An overrun can drop beats in a frame's tail without any mark at decoded
  // out, so the steps the block received are taken from the step count of
  // the frame's record. The trace checker holds every record against the
  // reference model.
  int unsigned head_seq;  // descriptor of the head record
  bit head_read_w0;
  bit head_read_w1;
  logic [31:0] head_w0;
  logic [31:0] head_w1;
  link_check_t link_checks[$];
  record_t popped[int unsigned];

  logic check_link;
  longint link_beat_cycle;
  longint link_got;
  longint link_expected;

  int unsigned count_link_checked;
  int unsigned count_link_unread;  // a record not read before its pop, aborted or left
  int unsigned count_link_hidden;  // a frame with steps but no decoded beat between
  int unsigned count_link_between;  // such frames placed from their own frame start

  // A write executes at the first edge after its address and data are taken
  // at which fewer than two earlier responses wait, a response taken at that
  // edge still counting. It is applied in the cycle after that edge, ahead of
  // the beats, once its response has been taken, and a push keeps the edge as
  // its date. A write whose response is held past that cycle is applied late,
  // which leaves the frame starts in between unsure (see late_push).
  typedef struct {
    logic [15:0] address;
    logic [35:0] write;
    longint executed;
  } executed_t;

  executed_t executed_writes[$];
  logic [1:0] b_responses[$];  // taken, in order, ahead of their writes
  int unsigned b_waiting;
  logic r_busy;

  // Date that a push applied from now on can have at the earliest
  function automatic longint earliest_push();
    foreach (executed_writes[i]) begin
      if (executed_writes[i].address == DEC_DESC_PUSH_ADDR) return executed_writes[i].executed;
    end
    return cycle;
  endfunction

  function automatic int unsigned tag_distance(logic [TAG_W-1:0] frame_tag,
                                               logic [TAG_W-1:0] desc_tag);
    logic [TAG_W-1:0] distance;
    distance = frame_tag - desc_tag;
    return int'(distance);
  endfunction

  // The phase runs on through a chain's continuous frames, so the tail of a
  // terminated frame is looked up at the chain's step count, not its own.
  function automatic longint tail_length(logic slot, longint steps);
    if (period[slot] < 2 || period[slot] > CFG.t_max) return -1;
    return tail_steps[slot][int'(steps%longint'(period[slot]))];
  endfunction

  task automatic queue_flush();
    take_serial = NO_TAKE;
    resolve_serial = -1;
    open_descs.delete();
    queue_base = desc_count;
    heads.delete();
    heads[desc_count] = 1'b1;
    reached_end.delete();
  endtask

  function automatic int frame_index(longint serial);
    if (frames.size() == 0 || serial < frames[0].serial || serial > frames[$].serial) return -1;
    return int'(serial - frames[0].serial);
  endfunction

  function automatic void merge_outcome(inout longint outcome, inout bit have_outcome,
                                        inout bit agreed, input longint result);
    if (have_outcome && outcome != result) agreed = 1'b0;
    if (!have_outcome) outcome = result;
    have_outcome = 1'b1;
  endfunction

  // Every possible head is walked with the rule of the input. A descriptor
  // pushed too late for the earliest slot of its comparison may be missed,
  // so the walk adds that outcome and goes on as if it were seen.
  task automatic bind_frame(inout llr_frame_t frame);
    bit next_heads[int unsigned];
    longint outcome;
    bit have_outcome;
    bit agreed;
    bit at_end;
    bit exact;
    bit late;
    bit took;
    bit bound_seqs[int unsigned];
    int unsigned lowest;
    outcome = -1;
    have_outcome = 1'b0;
    agreed = 1'b1;
    at_end = 1'b0;
    exact = take_serial == NO_TAKE;
    took = 1'b0;
    resolve_serial = frame.serial;
    resolve_take = take_serial;
    resolve_heads = heads;
    while (reached_end.size() != 0 &&
           reached_end[0].first_cycle + COMPARE_LAG < earliest_push() + OPEN_AFTER) begin
      void'(reached_end.pop_front());
    end

    foreach (heads[head]) begin
      for (int unsigned k = 0;; k++) begin
        int unsigned seq;
        int unsigned distance;
        desc_rec_t   desc;
        seq = head + k;
        if (seq >= desc_count) begin
          merge_outcome(outcome, have_outcome, agreed, -1);
          next_heads[seq] = 1'b1;
          at_end = 1'b1;
          break;
        end
        desc = open_descs[seq-queue_base];
        distance = tag_distance(frame.tag, desc.tag);
        late = desc.pushed + OPEN_AFTER > frame.first_cycle - 1 + longint'(k);
        if (distance >= HALF_TAGS || late) begin
          merge_outcome(outcome, have_outcome, agreed, -1);
          next_heads[seq] = 1'b1;
        end
        if (distance >= HALF_TAGS || (exact && late)) break;
        took = 1'b1;
        if (distance == 0) begin
          merge_outcome(outcome, have_outcome, agreed, longint'(seq));
          bound_seqs[seq]   = 1'b1;
          next_heads[seq+1] = 1'b1;
          break;
        end
      end
    end

    frame.known  = agreed && outcome >= 0;
    frame.unsure = !agreed;
    frame.walked = bound_seqs.size() == 1;
    if (frame.walked) begin
      int unsigned seq;
      void'(bound_seqs.first(seq));
      frame.desc = open_descs[seq-queue_base];
    end
    if (frame.unsure) count_unsure_starts++;
    if (took) take_serial = frame.known ? frame.serial : TAKE_UNKNOWN;
    if (at_end && !exact)
      reached_end.push_back('{serial: frame.serial, tag: frame.tag,
                            first_cycle: frame.first_cycle});
    heads  = next_heads;

    // Drop the descriptors behind every possible head
    lowest = desc_count;
    foreach (heads[head]) if (head < lowest) lowest = head;
    while (queue_base < lowest) begin
      void'(open_descs.pop_front());
      queue_base++;
    end
  endtask

  // A push can still reach a frame start that ran out of descriptors when
  // that start waits for its slot. Such a start becomes unsure when the new
  // descriptor would bind it or be lost on it. Its halves have passed, so it
  // cannot be walked with the new descriptor.
  task automatic late_push(desc_rec_t desc);
    reached_end_t keep[$];
    bit taken;
    taken = 1'b0;
    foreach (reached_end[i]) begin
      int index;
      int unsigned distance;
      if (reached_end[i].first_cycle + COMPARE_LAG < desc.pushed + OPEN_AFTER) continue;
      distance = tag_distance(reached_end[i].tag, desc.tag);
      if (distance >= HALF_TAGS) continue;
      taken = 1'b1;
      if (reached_end[i].serial != resolve_serial) resolve_serial = -1;
      index = frame_index(reached_end[i].serial);
      if (index >= 0 && !frames[index].unsure) begin
        frames[index].unsure = 1'b1;
        count_unsure_starts++;
      end
      if (index >= 0 && distance == 0) frames[index].walked = 1'b0;
      if (distance != 0) keep.push_back(reached_end[i]);
    end
    reached_end = keep;
    if (taken) begin
      heads[desc.seq+1] = 1'b1;
      take_serial = TAKE_UNKNOWN;
    end
  endtask

  // One head and a known first comparison slot give one outcome. A frame
  // start that runs out of descriptors is settled only when a push from now
  // on would come too late for its last comparison.
  function automatic bit walk_from(logic [TAG_W-1:0] tag, int unsigned head, longint first_slot,
                                   output longint outcome, output int unsigned next_head);
    outcome   = -1;
    next_head = head;
    for (int unsigned k = 0;; k++) begin
      int unsigned seq;
      int unsigned distance;
      seq = head + k;
      next_head = seq;
      if (seq >= desc_count) return earliest_push() + OPEN_AFTER > first_slot + longint'(k);
      if (!pushed_descs.exists(seq)) return 1'b0;
      distance = tag_distance(tag, pushed_descs[seq].tag);
      if (distance >= HALF_TAGS || pushed_descs[seq].pushed + OPEN_AFTER > first_slot + longint'(k))
        return 1'b1;
      if (distance == 0) begin
        outcome   = longint'(seq);
        next_head = seq + 1;
        return 1'b1;
      end
    end
  endfunction

  // A beat with no wait had neither a late slot nor a FIFO wait ("Decoded
  // out"), so the bind of its frame, the take before the last frame start,
  // was made in slot n.
  task automatic resolve_start(longint serial, longint slot);
    int last;
    int unsigned head;
    int unsigned next_head;
    longint outcome;
    longint first_slot;
    last = frames.size() - 1;
    if (last < 0 || resolve_serial != frames[last].serial || resolve_take != serial ||
        !frames[last].unsure || resolve_heads.size() != 1)
      return;
    void'(resolve_heads.first(head));
    first_slot = slot > frames[last].first_cycle - 1 ? slot : frames[last].first_cycle - 1;
    if (!walk_from(frames[last].tag, head, first_slot, outcome, next_head)) return;
    if (next_head < queue_base) return;
    if (outcome >= 0 && !(frames[last].walked && longint'(frames[last].desc.seq) == outcome))
      return;

    frames[last].unsure = 1'b0;
    frames[last].known  = outcome >= 0;
    heads.delete();
    heads[next_head] = 1'b1;
    foreach (reached_end[i]) begin
      if (reached_end[i].serial == frames[last].serial) begin
        reached_end.delete(i);
        break;
      end
    end
    if (outcome >= 0) take_serial = frames[last].serial;
    else if (next_head != head) take_serial = TAKE_UNKNOWN;
    else take_serial = resolve_take;
    resolve_serial = -1;
    count_unsure_starts--;
    count_resolved_starts++;
  endtask

  task automatic host_reset();
    aw_queue.delete();
    aw_edges.delete();
    w_queue.delete();
    w_edges.delete();
    ar_queue.delete();
    executed_writes.delete();
    b_responses.delete();
    b_waiting = 0;
    dec_srst = 1'b0;
    last_term = 1'b1;
    chain_steps = 0;
    period = '{0, 0};
    foreach (tail_steps[slot, phase]) tail_steps[slot][phase] = -1;
    queue_flush();
    head_seq = desc_count;
    head_read_w0 = 1'b0;
    head_read_w1 = 1'b0;
    count_link_unread += link_checks.size();
    link_checks.delete();
    popped.delete();
  endtask

  task automatic record_pop();
    record_t record;
    record.readable = head_read_w0 && head_read_w1 && head_w0[STATUS_VALID] &&
        !head_w0[STATUS_ABORTED];
    record.status = head_w0;
    record.steps = longint'(head_w1);
    popped[head_seq] = record;
    if (popped.exists(head_seq - RECORDS_KEPT)) popped.delete(head_seq - RECORDS_KEPT);
    head_seq++;
    head_read_w0 = 1'b0;
    head_read_w1 = 1'b0;
  endtask

  // One waiting check a cycle is settled. The last step of the decoded frame
  // is the one before, because lost frames and frames with no complete step
  // leave n unchanged. Each of them breaks the chain, and so does a short
  // frame, so the next step starts a run. A frame between with steps but no
  // decoded beat (dropped whole by an output overflow) is placed from its own
  // frame start and record.
  task automatic settle_link();
    link_check_t pending;
    longint previous_step;
    bit broken;  // the chain broke before the next frame
    if (link_checks.size() == 0 || link_checks[0].seq > head_seq) return;
    pending = link_checks.pop_front();
    previous_step = 0;
    broken = 1'b0;
    for (int unsigned seq = pending.before_seq; seq < pending.seq; seq++) begin
      int index;
      if (!popped.exists(seq) || !popped[seq].readable) begin
        count_link_unread++;
        return;
      end
      if (seq == pending.before_seq) begin
        previous_step = pending.before_first + popped[seq].steps - 1;
      end else if (popped[seq].steps != 0) begin
        index = bound_frame(seq);
        if (index < 0 || frames[index].places == 0) begin
          count_link_hidden++;
          return;
        end
        previous_step = run_slot(frames[index].desc.fresh || broken, frames[index].first_place,
                                 previous_step) + popped[seq].steps - 1;
        count_link_between++;
      end
      broken = popped[seq].steps == 0 || popped[seq].status[STATUS_SHORT];
    end
    check_link <= 1'b1;
    link_beat_cycle <= pending.beat_cycle;
    link_got <= pending.got;
    link_expected <= run_slot(pending.fresh || broken, pending.first_place, previous_step);
    count_link_checked++;
  endtask

  function automatic longint run_slot(bit run_start, longint place, longint previous_step);
    return run_start && place + P > previous_step + 1 ? place + P : previous_step + 1;
  endfunction

  function automatic int bound_frame(int unsigned seq);
    foreach (frames[i]) begin
      if (frames[i].known && !frames[i].unsure && frames[i].desc.seq == seq) return i;
    end
    return -1;
  endfunction

  task automatic host_cycle();
    bit read_done;
    logic [15:0] read_address;
    if (s_axil_awvalid && s_axil_awready) begin
      aw_queue.push_back(s_axil_awaddr);
      aw_edges.push_back(cycle);
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_queue.push_back({s_axil_wstrb, s_axil_wdata});
      w_edges.push_back(cycle);
    end
    if (s_axil_arvalid && s_axil_arready) ar_queue.push_back(s_axil_araddr);

    // Execution and response order of the write channel
    if (aw_queue.size() != 0 && w_queue.size() != 0 && aw_edges[0] < cycle && w_edges[0] < cycle &&
        b_waiting < 2) begin
      executed_writes.push_back('{address: aw_queue.pop_front(), write: w_queue.pop_front(),
                                executed: cycle});
      void'(aw_edges.pop_front());
      void'(w_edges.pop_front());
      b_waiting++;
    end
    if (s_axil_bvalid && s_axil_bready) begin
      b_responses.push_back(s_axil_bresp);
      b_waiting--;
    end

    // A read returns the value before a write that takes effect at its edge
    read_done = s_axil_rvalid && !r_busy && ar_queue.size() != 0;
    if (read_done) begin
      bit okay;
      read_address = ar_queue.pop_front();
      okay = s_axil_rresp == 2'd0;
      if (okay && read_address == DEC_CMPL_W0_ADDR) begin
        head_w0 = s_axil_rdata;
        head_read_w0 = 1'b1;
      end
      if (okay && read_address == DEC_CMPL_W1_ADDR) begin
        head_w1 = s_axil_rdata;
        head_read_w1 = 1'b1;
      end
    end

    while (executed_writes.size() != 0 && executed_writes[0].executed < cycle &&
           b_responses.size() != 0) begin
      logic [15:0] address;
      logic [35:0] write;
      longint executed;
      bit okay;
      address = executed_writes[0].address;
      write = executed_writes[0].write;
      executed = executed_writes[0].executed;
      void'(executed_writes.pop_front());
      okay = b_responses.pop_front() == 2'd0;
      if (okay && address == CTRL_ADDR) begin
        dec_srst = write[1];
        if (write[1]) begin
          last_term   = 1'b1;
          chain_steps = 0;
          queue_flush();
          retired_serial = frame_serial;
        end
      end
      if (okay && address == DEC_DESC_LEN_ADDR) dec_len = write[LEN_W-1:0];
      if (okay && address == DEC_DESC_PUSH_ADDR) begin
        desc_rec_t desc;
        desc.seq = desc_count;
        desc.pushed = executed;
        desc.tag = write[31:16];
        desc.length = dec_len;
        desc.rate = write[2:1];
        desc.slot = write[0];
        desc.fresh = last_term;
        desc.term = write[3];
        if (desc.fresh) chain_steps = 0;
        desc.tail = desc.term ? tail_length(desc.slot, chain_steps + longint'(desc.length)) : 0;
        chain_steps += longint'(desc.length);
        open_descs.push_back(desc);
        pushed_descs[desc.seq] = desc;
        if (pushed_descs.exists(desc.seq - RECORDS_KEPT))
          pushed_descs.delete(desc.seq - RECORDS_KEPT);
        desc_count++;
        last_term = write[3];
        late_push(desc);
      end
      if (okay && address == DEC_CMPL_POP_ADDR) record_pop();
      if (okay && address == TBL_ADDR_ADDR) begin
        tbl_index = write[15:0];
        tbl_slot  = write[16];
      end
      if (address == TBL_DATA_ADDR && write[35:32] == 4'hF) begin
        if (okay && tbl_index == TBL_PARAM) period[tbl_slot] = int'(write[14:8]);
        if (okay && tbl_index == TBL_PUNCT) punct[tbl_slot] = write[15:0];
        if (okay && tbl_index >= TBL_TAIL && tbl_index <= TBL_LAST_TAIL && tbl_index[1:0] == 2'd2)
          tail_steps[tbl_slot][(tbl_index-TBL_TAIL)/4] = longint'(write[8:0]);
        tbl_index = tbl_index + 1'b1;
      end
    end
    if (read_done && read_address == TBL_DATA_ADDR) tbl_index = tbl_index + 1'b1;
  endtask

  // LLR FRAMES
  // Each frame start opens a record. The walk splits the halves into steps
  // with the bound descriptor's puncture pattern and keeps the place p(i)
  // and the marker of every step.
  bit llr_in_frame;
  bit llr_no_step;  // no step received since the last reset
  bit llr_started;  // a frame start since the last reset
  int unsigned llr_step;
  int unsigned llr_half;
  longint last_llr_cycle;

  function automatic bit v_sent(llr_frame_t frame, int unsigned step);
    logic [3:0] pattern;
    pattern = punct[frame.desc.slot][4*frame.desc.rate+:4];
    return pattern[step%(int'(frame.desc.rate)+1)];
  endfunction

  // Frames with no descriptor and frames with no complete step leave n alone,
  // so the first step after a reset is placed at p + P behind any of them.
  function automatic bit may_have_steps(llr_frame_t frame);
    if (frame.unsure || (frame.known && frame.places != 0)) return 1'b1;
    foreach (reached_end[i]) if (reached_end[i].serial == frame.serial) return 1'b1;
    return 1'b0;
  endfunction

  task automatic llr_reset();
    frames.delete();
    retired_serial = frame_serial;
    llr_no_step = 1'b1;
    llr_started = 1'b0;
    llr_in_frame = 1'b0;
    last_llr_cycle = -IDLE_MIN - 1;
  endtask

  task automatic llr_cycle();
    if (dec_srst) begin
      llr_no_step = 1'b1;
      llr_started = 1'b0;
      llr_in_frame = 1'b0;
      last_llr_cycle = -IDLE_MIN - 1;
    end else if (rx_llr_tvalid) begin
      int halves;
      halves = rx_llr_tuser[0] ? 1 : 2;
      for (int h = 0; h < halves; h++) begin
        if (rx_llr_tuser[1+h]) begin
          llr_frame_t frame;
          frame.tag = h == 0 ? rx_llr_tuser[22:7] : rx_llr_tuser[38:23];
          frame.first_cycle = cycle;
          frame.serial = frame_serial;
          frame.first_place = 0;
          frame.places = 0;
          frame.markers = 0;
          frame_serial++;
          bind_frame(frame);
          if (llr_started && may_have_steps(frames[$])) llr_no_step = 1'b0;
          frame.anchored = frame.walked && (llr_no_step ||
              (frame.desc.fresh && h == 0 && cycle - last_llr_cycle > IDLE_MIN));
          llr_started = 1'b1;
          frames.push_back(frame);
          if (frames.size() > MAX_FRAMES) void'(frames.pop_front());
          llr_in_frame = 1'b1;
          llr_step = 0;
          llr_half = 0;
        end
        if (llr_in_frame && frames[$].walked) begin
          llr_frame_t current;
          current = frames[$];
          if (llr_half == 0) begin
            if (rx_llr_tuser[5+h]) marked[marker_key(current.serial, current.markers)] = 1'b1;
            current.markers++;
          end
          llr_half++;
          if (llr_half == 1 + int'(v_sent(current, llr_step))) begin
            if (current.places == 0) current.first_place = h == 0 ? cycle - 1 : cycle;
            current.places++;
            llr_step++;
            llr_half = 0;
          end
          frames[$] = current;
        end
        if (rx_llr_tuser[3+h]) llr_in_frame = 1'b0;
      end
      last_llr_cycle = cycle;
    end
  endtask

  // DECODED BEATS
  // A beat is checked when it is first offered. Its nominal slot follows
  // from the specification's delay: n = offer - wait - LAT_DEC_PORT + P.
  // A saturated wait only bounds n from above, and a closing beat carries
  // no step.
  logic beat_held;
  bit dec_open;
  bit dec_known;
  int dec_frame;  // index into frames, -1 when not found
  longint dec_serial;
  longint last_dec_stall;
  int unsigned count_unsure_frames;  // decoded frames whose frame start is not determined
  int unsigned dec_step;
  bit dec_first_known;  // false after a saturated first beat
  longint dec_first;
  longint dec_last;
  bit dec_have_last;
  bit prev_known;  // first nominal slot and descriptor of the frame before
  bit prev_complete;
  desc_rec_t prev_desc;
  longint prev_serial;
  longint prev_first;
  longint prev_last;

  // Checks of the current edge, registered for the concurrent assertions
  logic check_step;
  logic check_anchor;
  logic check_chain;
  logic check_placed;
  logic check_bound;
  logic check_order;
  logic check_marker;
  logic check_closing;
  longint got_nominal;
  longint expected_nominal;
  longint order_floor;
  logic got_marker;
  logic expected_marker;
  logic closing_fields;

  int unsigned count_frames;
  int unsigned count_steps;
  int unsigned count_anchored_frames;
  int unsigned count_chained;
  int unsigned count_placed;  // run starts placed past the frame before at its longest
  int unsigned count_bounded;  // saturated waits held against their step
  int unsigned count_closing;
  int unsigned count_unchecked;  // beats whose step has no known slot
  int unsigned count_markers;

  // Frames are decoded in the order they bind, so a decoded frame belongs to
  // the oldest frame start not yet retired that can have bound a descriptor
  // of its tag and has a complete step. An unsure start is taken only when
  // no other start of the tag follows it and it can bind one descriptor
  // only. A bound start is not taken when another start of the tag follows
  // a stall at decoded out, because an output overflow can drop a frame
  // whole.
  function automatic int find_frame(logic [TAG_W-1:0] tag, longint offer, output bit undecided);
    int found;
    bit second;
    found  = -1;
    second = 1'b0;
    foreach (frames[i]) begin
      if (frames[i].serial < retired_serial || frames[i].tag != tag) continue;
      if (!frames[i].unsure && !(frames[i].known && frames[i].places != 0)) continue;
      if (frames[i].first_cycle > offer - LAT_DEC_PORT + 1) break;
      if (found >= 0) begin
        second = 1'b1;
        break;
      end
      found = i;
    end
    undecided = 1'b0;
    if (found < 0) return -1;
    if (frames[found].unsure)
      undecided = second || !frames[found].walked || frames[found].places == 0;
    else undecided = second && last_dec_stall >= frames[found].first_cycle;
    return undecided ? -1 : found;
  endfunction

  // A run start gets max(p + P, n + 1). With only stepless frames between,
  // n + 1 lies at or below the first step of the frame before plus its length
  // and full tail, even after an overrun cut that frame, so p + P at or past
  // that bound places the start without a record. A continuous frame right
  // behind lands on the bound whenever p + P equals it.
  function automatic bit placed_after_previous(llr_frame_t frame, output longint expected);
    longint bound;
    expected = frame.first_place + P;
    if (prev_desc.tail < 0 || frame.desc.seq <= prev_desc.seq) return 1'b0;
    for (longint serial = prev_serial + 1; serial < frame.serial; serial++) begin
      int index;
      index = frame_index(serial);
      if (index < 0 || may_have_steps(frames[index])) return 1'b0;
    end
    bound = prev_first + longint'(prev_desc.length) + prev_desc.tail;
    if (frame.desc.fresh || frame.desc.seq != prev_desc.seq + 1) return expected >= bound;
    return expected == bound;
  endfunction

  task automatic end_frame(bit complete);
    prev_known = dec_open && dec_known && dec_first_known;
    prev_complete = complete && prev_known && dec_have_last &&
        dec_step + 1 == int'(frames[dec_frame].desc.length);
    if (dec_known) begin
      prev_desc   = frames[dec_frame].desc;
      prev_serial = dec_serial;
    end
    prev_first = dec_first;
    prev_last  = dec_last;
    dec_open   = 1'b0;
  endtask

  task automatic dec_beat();
    longint wait_cycles;
    longint nominal;
    longint expected;
    bit have_expected;
    bit waiting;  // checked when the records before it are popped
    bit saturated;
    bit err;
    bit sof;
    wait_cycles = longint'(m_dec_tuser[14:3]);
    err = m_dec_tuser[2];
    sof = m_dec_tuser[1];

    // Frames can leave the record list while decoded
    if (dec_open && dec_known) begin
      dec_frame = frame_index(dec_serial);
      dec_known = dec_frame >= 0;
    end

    // Closing beat
    if (wait_cycles == WAIT_CLOSING) begin
      check_closing  <= 1'b1;
      closing_fields <= m_dec_tlast && err && !sof && !m_dec_tuser[0] && m_dec_tdata == '0;
      count_closing++;
      end_frame(1'b0);
      return;
    end

    saturated = wait_cycles == WAIT_SATURATED;
    nominal = cycle - wait_cycles - LAT_DEC_PORT + P;
    have_expected = 1'b0;
    waiting = 1'b0;
    expected = 0;
    got_nominal <= nominal;

    // First step of a frame
    if (sof) begin
      bit undecided;
      bit placed;
      longint placed_expected;
      if (dec_open) prev_known = 1'b0;
      dec_frame = find_frame(m_dec_tuser[30:15], cycle, undecided);
      dec_known = dec_frame >= 0;
      if (undecided) count_unsure_frames++;
      if (dec_known) begin
        dec_serial = frames[dec_frame].serial;
        retired_serial = dec_serial + 1;
        if (wait_cycles == 0) resolve_start(dec_serial, nominal);
      end
      dec_open = 1'b1;
      dec_step = 0;
      count_frames++;
      placed = dec_known && prev_known && int'(frames[dec_frame].places) != 0 &&
          placed_after_previous(frames[dec_frame], placed_expected);

      if (dec_have_last && !saturated) begin
        check_order <= 1'b1;
        order_floor <= dec_last + 1;
      end
      if (dec_known && frames[dec_frame].anchored && int'(frames[dec_frame].places) != 0) begin
        have_expected = 1'b1;
        expected = frames[dec_frame].first_place + P;
        if (!saturated) check_anchor <= 1'b1;
        count_anchored_frames++;
      end else if (dec_known && prev_complete && !prev_desc.term &&
                   int'(frames[dec_frame].places) != 0 &&
                   frames[dec_frame].desc.seq == prev_desc.seq + 1) begin
        // A fresh frame starts a run
        have_expected = 1'b1;
        expected = frames[dec_frame].desc.fresh &&
            frames[dec_frame].first_place + P > prev_last + 1 ?
            frames[dec_frame].first_place + P : prev_last + 1;
        if (!saturated) check_chain <= 1'b1;
        count_chained++;
      end else if (placed) begin
        have_expected = 1'b1;
        expected = placed_expected;
        if (!saturated) check_placed <= 1'b1;
        count_placed++;
      end else if (dec_known && prev_known && !saturated && int'(frames[dec_frame].places) != 0 &&
                   frames[dec_frame].desc.seq > prev_desc.seq) begin
        link_check_t pending;
        pending.before_seq = prev_desc.seq;
        pending.seq = frames[dec_frame].desc.seq;
        pending.before_first = prev_first;
        pending.beat_cycle = cycle;
        pending.got = nominal;
        pending.first_place = frames[dec_frame].first_place;
        pending.fresh = frames[dec_frame].desc.fresh;
        link_checks.push_back(pending);
        waiting = 1'b1;
      end
      dec_first_known = !saturated;
      dec_first = nominal;

      // Later steps, one slot apart
    end else if (dec_open) begin
      dec_step++;
      if (dec_first_known) begin
        have_expected = 1'b1;
        expected = dec_first + longint'(dec_step);
        if (!saturated) check_step <= 1'b1;
        count_steps++;
      end else if (!saturated) begin
        dec_first_known = 1'b1;
        dec_first = nominal - longint'(dec_step);
      end
    end

    // A saturated wait means a delay of at least LAT_DEC_PORT + 4094
    if (saturated && have_expected) begin
      check_bound <= 1'b1;
      count_bounded++;
    end
    if (have_expected) expected_nominal <= expected;
    else if (!waiting) count_unchecked++;

    if (dec_open && dec_known && dec_step < int'(frames[dec_frame].markers)) begin
      check_marker <= 1'b1;
      got_marker <= m_dec_tuser[0];
      expected_marker <= marked.exists(marker_key(frames[dec_frame].serial, dec_step));
      count_markers += int'(m_dec_tuser[0]);
    end

    dec_have_last = !saturated || (dec_open && dec_first_known);
    dec_last = !saturated ? nominal : dec_first + longint'(dec_step);
    if (m_dec_tlast) end_frame(!err);
  endtask

  // verilator lint_off BLKSEQ
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_reset();
      llr_reset();
      r_busy <= 1'b0;
      beat_held <= 1'b0;
      last_dec_stall = -1;
      dec_open = 1'b0;
      dec_have_last = 1'b0;
      prev_known = 1'b0;
      prev_complete = 1'b0;
      check_step    <= 1'b0;
      check_anchor  <= 1'b0;
      check_chain   <= 1'b0;
      check_placed  <= 1'b0;
      check_link    <= 1'b0;
      check_bound   <= 1'b0;
      check_order   <= 1'b0;
      check_marker  <= 1'b0;
      check_closing <= 1'b0;
    end else begin
      check_step    <= 1'b0;
      check_anchor  <= 1'b0;
      check_chain   <= 1'b0;
      check_placed  <= 1'b0;
      check_link    <= 1'b0;
      check_bound   <= 1'b0;
      check_order   <= 1'b0;
      check_marker  <= 1'b0;
      check_closing <= 1'b0;
      host_cycle();
      llr_cycle();
      if (m_dec_tvalid && !m_dec_tready) last_dec_stall = cycle;
      r_busy    <= s_axil_rvalid && !s_axil_rready;
      beat_held <= m_dec_tvalid && !m_dec_tready;
      if (dec_srst) begin
        dec_open = 1'b0;
        dec_have_last = 1'b0;
        prev_known = 1'b0;
        prev_complete = 1'b0;
      end else if (m_dec_tvalid && !beat_held) begin
        dec_beat();
      end
      settle_link();
    end
  end

  // verilator lint_on BLKSEQ

  // PROPERTIES
  a_dec_step_slot :
  assert property (@(posedge clk) disable iff (!rst_n) check_step |-> got_nominal == expected_nominal)
  else
    $error(
        "pfc_tb_latency: beat of cycle %0d has nominal slot %0d, expected %0d",
        cycle - 1,
        got_nominal,
        expected_nominal
    );
  a_dec_fresh_slot :
  assert property (@(posedge clk) disable iff (!rst_n) check_anchor |-> got_nominal == expected_nominal)
  else
    $error(
        "pfc_tb_latency: beat of cycle %0d has nominal slot %0d, expected %0d",
        cycle - 1,
        got_nominal,
        expected_nominal
    );
  a_dec_chain_slot :
  assert property (@(posedge clk) disable iff (!rst_n) check_chain |-> got_nominal == expected_nominal)
  else
    $error(
        "pfc_tb_latency: beat of cycle %0d has nominal slot %0d, expected %0d",
        cycle - 1,
        got_nominal,
        expected_nominal
    );
  a_dec_placed_slot :
  assert property (@(posedge clk) disable iff (!rst_n) check_placed |-> got_nominal == expected_nominal)
  else
    $error(
        "pfc_tb_latency: frame start of cycle %0d has nominal slot %0d, expected %0d past the longest frame before",
        cycle - 1,
        got_nominal,
        expected_nominal
    );
  a_dec_link_slot :
  assert property (@(posedge clk) disable iff (!rst_n) check_link |-> link_got == link_expected)
  else
    $error(
        "pfc_tb_latency: frame start of cycle %0d has nominal slot %0d, expected %0d from the record of the frame before",
        link_beat_cycle,
        link_got,
        link_expected
    );
  a_dec_saturated_slot :
  assert property (@(posedge clk) disable iff (!rst_n) check_bound |-> expected_nominal <= got_nominal)
  else
    $error(
        "pfc_tb_latency: beat of cycle %0d reports a saturated wait, but its step at nominal slot %0d is not that late",
        cycle - 1,
        expected_nominal
    );
  a_dec_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) check_order |-> got_nominal >= order_floor)
  else
    $error(
        "pfc_tb_latency: frame start of cycle %0d has nominal slot %0d, below %0d",
        cycle - 1,
        got_nominal,
        order_floor
    );
  a_dec_marker_step :
  assert property (@(posedge clk) disable iff (!rst_n) check_marker |-> got_marker == expected_marker)
  else
    $error(
        "pfc_tb_latency: beat of cycle %0d has marker %0b, its step %0b",
        cycle - 1,
        got_marker,
        expected_marker
    );
  a_dec_closing_beat :
  assert property (@(posedge clk) disable iff (!rst_n) check_closing |-> closing_fields)
  else
    $error(
        "pfc_tb_latency: closing beat of cycle %0d is not TLAST and err with no data, marker or sof",
        cycle - 1
    );

  final begin
    count_link_unread += link_checks.size();
    $display(
        "pfc_tb_latency: %0d frames, %0d anchored at their first step, %0d after a continuous frame, %0d placed past the longest frame before, %0d checked on the record of the frame before (%0d records not read, %0d with a frame of no decoded beat between, %0d such frames placed from their own start), %0d further steps one slot apart, %0d saturated waits bounded, %0d markers on their steps, %0d closing beats, %0d beats with no known slot (%0d decoded frames whose frame start is not determined, %0d frame starts whose binding depends on the slot of their comparison, %0d more settled once that slot was known)",
        count_frames, count_anchored_frames, count_chained, count_placed, count_link_checked,
        count_link_unread, count_link_hidden, count_link_between, count_steps, count_bounded,
        count_markers, count_closing, count_unchecked, count_unsure_frames, count_unsure_starts,
        count_resolved_starts);
  end

endmodule

bind pfc_top pfc_tb_latency #(
    .CFG(CFG)
) latency (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .rx_llr_tvalid (rx_llr_tvalid),
    .rx_llr_tuser  (rx_llr_tuser),
    .m_dec_tdata   (m_dec_tdata),
    .m_dec_tuser   (m_dec_tuser),
    .m_dec_tlast   (m_dec_tlast),
    .m_dec_tvalid  (m_dec_tvalid),
    .m_dec_tready  (m_dec_tready)
);
