// Puncturer and packer of coded steps onto the 2L-bit coded stream.
module pfc_rmtx #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type code_step_t = pfc_pkg::pfc_types#(CFG)::code_step_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t
) (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic srst_next, // srst in the next cycle

    // Coded steps from the encoder
    input  logic       in_valid,
    output logic       in_ready,
    input  code_step_t in_step,

    // verilator lint_off UNUSEDSIGNAL
    input tbl_code_t [1:0] code,  // only the puncture patterns are needed here
    // verilator lint_on UNUSEDSIGNAL

    // Coded out
    output logic [       2*CFG.lanes-1:0] m_coded_tdata,
    output logic [pfc_pkg::PK_USER_W-1:0] m_coded_tuser,
    output logic                          m_coded_tlast,
    output logic                          m_coded_tvalid,
    input  logic                          m_coded_tready,

    // Frame completion toward the scheduler
    output logic enc_frame_done,
    output logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] enc_frame_record,
    output logic enc_frame_term_fail
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned TAG_W = pfc_pkg::TAG_W;
  localparam int unsigned RECORD_W = pfc_pkg::pfc_types#(CFG)::RECORD_W;
  localparam int unsigned DONE_DEPTH = 4;  // two frame ends per beat, one pulse per cycle
  localparam int unsigned DONE_PTR_W = $clog2(DONE_DEPTH);
  localparam int unsigned DONE_COUNT_W = DONE_PTR_W + 1;

  typedef struct packed {
    logic [LANES-1:0]    data;
    logic                sof;
    logic                eof;
    logic                mrk;
    logic [TAG_W-1:0]    tag;        // zero unless sof
    logic [RECORD_W-1:0] record;     // meaningful with eof
    logic                term_fail;  // meaningful with eof
  } half_t;

  typedef struct packed {
    logic [RECORD_W-1:0] record;
    logic                term_fail;
  } done_t;

  // PUNCTURE
  logic  [3:0] pattern;
  logic        send_code;
  half_t       info_half;
  half_t       code_half;

  assign pattern   = code[in_step.ctx.slot].punct[in_step.ctx.rate];
  assign send_code = pattern[in_step.ctx.punct_index];

  always_comb begin
    info_half.data = in_step.u;
    info_half.sof = in_step.ctx.first;
    info_half.eof = in_step.ctx.last && !send_code;
    info_half.mrk = in_step.marker;
    info_half.tag = in_step.ctx.first ? in_step.ctx.tag : '0;
    info_half.record = in_step.ctx.record;
    info_half.term_fail = in_step.ctx.last && in_step.term_fail;

    code_half = '0;
    code_half.data = in_step.v;
    code_half.eof = in_step.ctx.last;
    code_half.record = in_step.ctx.record;
    code_half.term_fail = in_step.ctx.last && in_step.term_fail;
  end

  // PACKER STATE
  logic  hold_valid;  // half 0 of the next beat is filled
  half_t hold_half;
  logic  beat_valid;
  logic  beat_partial;
  logic  beat_tlast;
  half_t beat_low;
  half_t beat_high;
  logic  skid_valid;  // beat packed while coded out stalled
  logic  skid_partial;
  half_t skid_low;
  half_t skid_high;

  logic  beat_free;
  logic  beat_taken;
  logic  take;
  logic  flush;
  logic  load_beat;
  half_t next_low;
  half_t next_high;

  // HANDSHAKES
  // Steps are taken and half beats flushed on the skid flag alone, so coded
  // TREADY reaches only the port and skid registers. A half beat flushed during
  // a stall waits in the skid entry.
  assign beat_free = !beat_valid || m_coded_tready;
  assign in_ready = !srst && !skid_valid;
  assign take = in_valid && in_ready;
  assign flush = !srst && !skid_valid && !in_valid && hold_valid;
  assign load_beat = (take && (hold_valid || send_code)) || flush;
  assign beat_taken = m_coded_tvalid && m_coded_tready;

  // BEAT ASSEMBLY
  always_comb begin
    if (hold_valid) begin
      next_low  = hold_half;
      next_high = take ? info_half : '0;
    end else begin
      next_low  = info_half;
      next_high = code_half;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      beat_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (srst) begin
      hold_valid <= 1'b0;
      beat_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (take) hold_valid <= hold_valid ? send_code : !send_code;
      else if (flush) hold_valid <= 1'b0;
      if (srst_next) beat_valid <= 1'b0;
      else if (beat_free) beat_valid <= load_beat || skid_valid;
      if (beat_free) skid_valid <= 1'b0;
      else if (load_beat) skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) hold_half <= hold_valid ? code_half : info_half;
  end

  // The beat is reset with its valid, so that TUSER and TLAST are known at the port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_low <= '0;
      beat_high <= '0;
      beat_partial <= 1'b0;
      beat_tlast <= 1'b0;
    end else if (beat_free && load_beat) begin
      beat_low <= next_low;
      beat_high <= next_high;
      beat_partial <= !take;
      beat_tlast <= next_low.eof || next_high.eof;
    end else if (beat_free && skid_valid) begin
      beat_low <= skid_low;
      beat_high <= skid_high;
      beat_partial <= skid_partial;
      beat_tlast <= skid_low.eof || skid_high.eof;
    end
  end

  always_ff @(posedge clk) begin
    if (!beat_free && load_beat) begin
      skid_low <= next_low;
      skid_high <= next_high;
      skid_partial <= !take;
    end
  end

  // CODED OUT
  // Every port output is a register output. The soft reset is seen a cycle
  // ahead so that TVALID is already low in its first cycle.
  assign m_coded_tvalid = beat_valid;
  assign m_coded_tdata  = {beat_high.data, beat_low.data};
  assign m_coded_tlast  = beat_tlast;

  always_comb begin
    m_coded_tuser = '0;
    m_coded_tuser[0] = beat_partial;
    m_coded_tuser[2:1] = {beat_high.sof, beat_low.sof};
    m_coded_tuser[4:3] = {beat_high.eof, beat_low.eof};
    m_coded_tuser[6:5] = {beat_high.mrk, beat_low.mrk};
    m_coded_tuser[7+:TAG_W] = beat_low.tag;
    m_coded_tuser[7+TAG_W+:TAG_W] = beat_high.tag;
  end

  // FRAME COMPLETIONS
  // The taken beat is registered before it reaches the queue counters. An
  // entry that meets an empty queue is passed straight through, so a record
  // still completes in the cycle after its last beat is taken.
  done_t [  DONE_DEPTH-1:0] done_entry;
  logic  [  DONE_PTR_W-1:0] done_write;
  logic  [  DONE_PTR_W-1:0] done_read;
  logic  [DONE_COUNT_W-1:0] done_count;
  logic                     taken_low_eof;
  logic                     taken_high_eof;
  done_t                    taken_low;
  done_t                    taken_high;
  logic                     push_low;
  logic                     push_high;
  logic                     pop;
  done_t                    done_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_low_eof  <= 1'b0;
      taken_high_eof <= 1'b0;
    end else begin
      taken_low_eof  <= beat_taken && beat_low.eof;
      taken_high_eof <= beat_taken && beat_high.eof;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_taken) begin
      taken_low.record <= beat_low.record;
      taken_low.term_fail <= beat_low.term_fail;
      taken_high.record <= beat_high.record;
      taken_high.term_fail <= beat_high.term_fail;
    end
  end

  assign push_low = taken_low_eof;
  assign push_high = taken_high_eof;
  assign pop = (done_count != '0) || push_low || push_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_write <= '0;
      done_read  <= '0;
      done_count <= '0;
    end else if (srst) begin
      done_write <= '0;
      done_read  <= '0;
      done_count <= '0;
    end else begin
      done_write <= done_write + DONE_PTR_W'(push_low) + DONE_PTR_W'(push_high);
      done_read <= done_read + DONE_PTR_W'(pop);
      done_count <= done_count + DONE_COUNT_W'(push_low) + DONE_COUNT_W'(push_high)
          - DONE_COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_low) begin
      done_entry[done_write] <= taken_low;
    end
    if (push_high) begin
      done_entry[done_write+DONE_PTR_W'(push_low)] <= taken_high;
    end
  end

  always_comb begin
    if (done_count != '0) done_head = done_entry[done_read];
    else if (push_low) done_head = taken_low;
    else done_head = taken_high;
  end

  // The completion due in the first cycle of a soft reset still goes out, because that record is
  // kept. No beat is taken in a soft reset, so none is due in its later cycles.
  assign enc_frame_done = pop;
  assign enc_frame_record = done_head.record;
  assign enc_frame_term_fail = done_head.term_fail;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  logic assert_off_srst;
  assign assert_off = !rst_n;
  assign assert_off_srst = !rst_n || srst;

  code_step_t in_step_last;
  logic [2*LANES+pfc_pkg::PK_USER_W:0] beat_last;

  always_ff @(posedge clk) begin
    in_step_last <= in_step;
    beat_last <= {m_coded_tdata, m_coded_tuser, m_coded_tlast};
  end

  a_in_stable :
  assert property (@(posedge clk) disable iff (assert_off_srst)
      in_valid && !in_ready |=> in_valid && in_step == in_step_last)
  else $error("pfc_rmtx: input step changed while stalled");

  a_out_stable :
  assert property (@(posedge clk) disable iff (assert_off_srst)
      m_coded_tvalid && !m_coded_tready |=> m_coded_tvalid
      && {m_coded_tdata, m_coded_tuser, m_coded_tlast} == beat_last)
  else $error("pfc_rmtx: coded beat changed while stalled");

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (assert_off) srst |-> !in_ready && !m_coded_tvalid)
  else $error("pfc_rmtx: transfer offered in soft reset");

  a_reset_done_first :
  assert property (@(posedge clk) disable iff (assert_off) srst && $past(srst) |-> !enc_frame_done)
  else $error("pfc_rmtx: completion after the first cycle of a soft reset");

  a_step_per_cycle :
  assert property (@(posedge clk) disable iff (assert_off_srst) m_coded_tready |=> in_ready)
  else $error("pfc_rmtx: step refused after coded TREADY was high");

  a_skid_only_stalled :
  assert property (@(posedge clk) disable iff (assert_off_srst) skid_valid |-> beat_valid)
  else $error("pfc_rmtx: skid entry ahead of the port beat");

  a_flush_when_idle :
  assert property (@(posedge clk) disable iff (assert_off_srst || srst_next)
      hold_valid && beat_free && !skid_valid && !in_valid |=> m_coded_tvalid && m_coded_tuser[0])
  else $error("pfc_rmtx: half-filled beat not flushed while idle");

  a_flush_in_stall :
  assert property (@(posedge clk) disable iff (assert_off_srst)
      hold_valid && !skid_valid && !in_valid |=> !hold_valid)
  else $error("pfc_rmtx: half-filled beat held back with no next step");

  a_tlast_is_eof :
  assert property (@(posedge clk) disable iff (assert_off)
      m_coded_tvalid |-> m_coded_tlast == |m_coded_tuser[4:3])
  else $error("pfc_rmtx: TLAST differs from eof");

  a_partial_empty_high :
  assert property (@(posedge clk) disable iff (assert_off)
      m_coded_tvalid && m_coded_tuser[0] |-> m_coded_tdata[2*LANES-1:LANES] == '0
      && m_coded_tuser[2*TAG_W+6:7+TAG_W] == '0 && !m_coded_tuser[6] && !m_coded_tuser[4]
      && !m_coded_tuser[2])
  else $error("pfc_rmtx: partial beat carries half 1");

  a_tag_only_at_sof :
  assert property (@(posedge clk) disable iff (assert_off)
      m_coded_tvalid |-> (m_coded_tuser[1] || m_coded_tuser[7+:TAG_W] == '0)
      && (m_coded_tuser[2] || m_coded_tuser[7+TAG_W+:TAG_W] == '0))
  else $error("pfc_rmtx: tag outside a frame start");

  a_done_room :
  assert property (@(posedge clk) disable iff (assert_off_srst)
      done_count + DONE_COUNT_W'(push_low) + DONE_COUNT_W'(push_high) - DONE_COUNT_W'(pop)
      <= DONE_COUNT_W'(DONE_DEPTH))
  else $error("pfc_rmtx: completion queue overflow");
`endif

endmodule
