// Decoder output stage: tail strip, frame statistics, output FIFO and completion records.
module pfc_dout #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type ctx_t = pfc_pkg::pfc_types#(CFG)::ctx_t,
    parameter type lane_bits_t = pfc_pkg::pfc_types#(CFG)::lane_bits_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic srst,

    // Decisions from pfc_dec_core
    input logic       in_valid,
    input lane_bits_t in_hard_u,
    input lane_bits_t in_hard_v,
    input logic       in_bank_conflict,

    // Side information from pfc_time
    input logic side_valid,
    input ctx_t side_ctx,
    input logic side_marker,
    input logic [pfc_pkg::WAIT_W-1:0] side_wait,
    input lane_bits_t side_chan_u,
    input lane_bits_t side_chan_v,
    input logic side_close,  // with a step: the frame before it ends
    input logic side_close_overrun,
    input logic side_short,
    input logic side_long,
    input logic side_overrun,
    input logic side_underrun,

    // Table read port, row one cycle after the address
    output logic rd_slot,
    output logic [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    // verilator lint_off UNUSEDSIGNAL
    input tbl_row_t rd_row,  // only the forward offsets
    input tbl_code_t [1:0] code,  // only M
    // verilator lint_on UNUSEDSIGNAL

    // Decoded out
    output lane_bits_t                           m_dec_tdata,
    output logic       [pfc_pkg::DEC_USER_W-1:0] m_dec_tuser,
    output logic                                 m_dec_tlast,
    output logic                                 m_dec_tvalid,
    input  logic                                 m_dec_tready,

    // Completion toward the scheduler
    output logic dec_frame_done,
    output logic [pfc_pkg::pfc_types#(CFG)::RECORD_W-1:0] dec_frame_record,
    output pfc_pkg::pfc_status_t dec_frame_status,
    output logic [31:0] dec_frame_steps,
    output logic [31:0] dec_frame_corrected,
    output logic [31:0] dec_frame_unsat,

    output pfc_pkg::pfc_events_t events
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned DEPTH = CFG.out_fifo_depth;
  localparam int unsigned WAIT_W = pfc_pkg::WAIT_W;
  localparam int unsigned TAG_W = pfc_pkg::TAG_W;
  localparam int unsigned RECORD_W = pfc_pkg::clog2_min1(CFG.cmpl_depth);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned CORR_W = $clog2(2 * LANES + 1);
  localparam int unsigned UNSAT_W = $clog2(LANES + 1);

  typedef struct packed {
    logic short_frame;
    logic long_frame;
    logic overrun;
    logic underrun;
    logic bank_conflict;
    logic ofifo_overflow;
  } flags_t;

  // STAGE REGISTERS
  logic s0_valid;
  logic s0_close;
  logic s0_close_overrun;
  ctx_t s0_ctx;
  logic s0_marker;
  logic [WAIT_W-1:0] s0_wait;
  lane_bits_t s0_hard_u;
  lane_bits_t s0_hard_v;
  lane_bits_t s0_chan_u;
  lane_bits_t s0_chan_v;
  flags_t s0_flags;

  logic s1_valid;
  logic s1_close;
  logic s1_close_overrun;
  ctx_t s1_ctx;
  logic s1_marker;
  logic [WAIT_W-1:0] s1_wait;
  lane_bits_t s1_hard_u;
  lane_bits_t s1_hard_v;
  lane_bits_t s1_chan_u;
  lane_bits_t s1_chan_v;
  flags_t s1_flags;

  logic s2_valid;
  logic s2_close;
  logic s2_close_overrun;
  ctx_t s2_ctx;
  logic s2_marker;
  logic [WAIT_W-1:0] s2_wait;
  lane_bits_t s2_hard_u;
  lane_bits_t s2_corr_u;
  lane_bits_t s2_corr_v;
  flags_t s2_flags;
  logic synd_valid;
  lane_bits_t synd_bits;

  logic s3_valid;
  logic s3_close;
  // verilator lint_off UNUSEDSIGNAL
  ctx_t s3_ctx;  // the whole context is staged, the accounting reads a few fields
  // verilator lint_on UNUSEDSIGNAL
  logic s3_marker;
  logic [WAIT_W-1:0] s3_wait;
  lane_bits_t s3_hard_u;
  flags_t s3_flags;
  logic [CORR_W-1:0] s3_corrected;
  logic [UNSAT_W-1:0] s3_unsat;

  // FRAME STATE
  logic open_q;  // a frame has steps at this stage
  logic [RECORD_W-1:0] open_record_q;
  logic open_term_q;
  logic [TAG_W-1:0] open_tag_q;
  logic [31:0] acc_steps_q;
  logic [31:0] acc_corrected_q;
  logic [31:0] acc_unsat_q;
  flags_t acc_flags_q;
  logic beats_open_q;  // beats written and no TLAST yet
  logic dropping_q;  // rest of the frame is dropped

  // OUTPUT FIFO
  logic fifo_write;
  logic [LEVEL_W-1:0] fifo_held;
  logic room_data;

  // FRAME DECISIONS
  logic frame_match;
  logic carry_close;  // the next step closes the frame of this stage
  logic close_alone;  // a close with no step at this stage
  logic event_step;
  logic event_close;
  logic [RECORD_W-1:0] event_record;
  logic event_term;
  logic [TAG_W-1:0] event_tag;
  flags_t event_flags;
  logic [31:0] base_steps;
  logic [31:0] base_corrected;
  logic [31:0] base_unsat;
  flags_t base_flags;
  logic base_beats_open;
  logic base_dropping;
  logic [31:0] new_steps;
  logic [31:0] new_corrected;
  logic [31:0] new_unsat;
  flags_t new_flags;
  logic new_beats_open;
  logic new_dropping;
  logic write_data;
  logic write_close;
  logic overflow;
  logic frame_end;
  logic data_last;

  // STAGE 0: INPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s0_close <= 1'b0;
    end else begin
      s0_valid <= side_valid && !srst;
      s0_close <= side_close && !srst;
    end
  end

  always_ff @(posedge clk) begin
    s0_ctx <= side_ctx;
    s0_close_overrun <= side_close_overrun;
    s0_marker <= side_marker;
    s0_wait <= side_wait;
    s0_hard_u <= in_hard_u;
    s0_hard_v <= in_hard_v;
    s0_chan_u <= side_chan_u;
    s0_chan_v <= side_chan_v;
    s0_flags <= '{
        short_frame: side_short,
        long_frame: side_long,
        overrun: side_overrun,
        underrun: side_underrun,
        bank_conflict: in_bank_conflict && in_valid,
        ofifo_overflow: 1'b0
    };
  end

  // STAGE 1: TABLE READ
  assign rd_slot  = s0_ctx.slot;
  assign rd_phase = s0_ctx.phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_close <= 1'b0;
    end else begin
      s1_valid <= s0_valid && !srst;
      s1_close <= s0_close && !srst;
    end
  end

  always_ff @(posedge clk) begin
    s1_ctx <= s0_ctx;
    s1_close_overrun <= s0_close_overrun;
    s1_marker <= s0_marker;
    s1_wait <= s0_wait;
    s1_hard_u <= s0_hard_u;
    s1_hard_v <= s0_hard_v;
    s1_chan_u <= s0_chan_u;
    s1_chan_v <= s0_chan_v;
    s1_flags <= s0_flags;
  end

  // STAGE 2: SYNDROME AND CORRECTED BITS
  // A punctured v has no received LLR, so it is left out of the count.
  logic v_sent;

  assign v_sent = code[s1_ctx.slot].punct[s1_ctx.rate][s1_ctx.punct_index];

  pfc_synd #(
      .CFG(CFG)
  ) u_synd (
      .clk      (clk),
      .rst_n    (rst_n),
      .srst     (srst),
      .in_valid (s1_valid),
      .in_clear (s1_ctx.since == '0),
      .in_u     (s1_hard_u),
      .in_v     (s1_hard_v),
      .in_fwd   (rd_row.fwd),
      .in_m     (code[s1_ctx.slot].m),
      .out_valid(synd_valid),
      .out_synd (synd_bits)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_close <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !srst;
      s2_close <= s1_close && !srst;
    end
  end

  always_ff @(posedge clk) begin
    s2_ctx <= s1_ctx;
    s2_close_overrun <= s1_close_overrun;
    s2_marker <= s1_marker;
    s2_wait <= s1_wait;
    s2_hard_u <= s1_hard_u;
    s2_corr_u <= s1_hard_u ^ s1_chan_u;
    s2_corr_v <= (s1_hard_v ^ s1_chan_v) & {LANES{v_sent}};
    s2_flags <= s1_flags;
  end

  // STAGE 3: COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_close <= 1'b0;
    end else begin
      s3_valid <= s2_valid && !srst;
      s3_close <= s2_close && !srst;
    end
  end

  always_ff @(posedge clk) begin
    s3_ctx <= s2_ctx;
    s3_marker <= s2_marker;
    s3_wait <= s2_wait;
    s3_hard_u <= s2_hard_u;
    s3_flags <= s2_flags;
    s3_corrected <= CORR_W'($countones({s2_corr_u, s2_corr_v}));
    s3_unsat <= UNSAT_W'($countones(synd_bits));
  end

  // STAGE 4: FRAME ACCOUNTING AND FIFO WRITE
  // One entry stays free for a closing beat, which therefore always fits,
  // because a frame with beats written cannot see more than depth - 1 held.
  assign room_data = (fifo_held + LEVEL_W'(2)) <= LEVEL_W'(DEPTH);

  // Closes
  // A close carried on a frame's first step ends the frame before it. It is
  // seen one stage early, so the frame ends on its last step when that step
  // is here, or with a closing beat in this empty cycle otherwise.
  assign carry_close = s2_valid && s2_close;
  assign close_alone = s3_close && !s3_valid;
  assign event_step = s3_valid;
  assign event_close = close_alone || (carry_close && !s3_valid && !s3_close);
  assign event_record = (s3_valid || close_alone) ? s3_ctx.record : open_record_q;
  assign event_term = (s3_valid || close_alone) ? s3_ctx.term : open_term_q;
  assign event_tag = (s3_valid || close_alone) ? s3_ctx.tag : open_tag_q;

  always_comb begin
    event_flags = s3_flags;
    if (!s3_valid && !close_alone) begin
      event_flags = '0;
    end
    if (carry_close && !close_alone) begin
      event_flags.short_frame = 1'b1;
      event_flags.overrun = event_flags.overrun || s2_close_overrun;
    end
  end

  always_comb begin
    frame_match = open_q && (open_record_q == s3_ctx.record);
    if ((event_step && s3_ctx.first) || (close_alone && !frame_match)) begin
      base_steps = '0;
      base_corrected = '0;
      base_unsat = '0;
      base_flags = '0;
      base_beats_open = 1'b0;
      base_dropping = 1'b0;
    end else begin
      base_steps = acc_steps_q;
      base_corrected = acc_corrected_q;
      base_unsat = acc_unsat_q;
      base_flags = acc_flags_q;
      base_beats_open = beats_open_q;
      base_dropping = dropping_q;
    end

    new_steps = base_steps + 32'(event_step);
    new_corrected = base_corrected + (event_step ? 32'(s3_corrected) : '0);
    new_unsat = base_unsat + (event_step ? 32'(s3_unsat) : '0);
    new_flags = base_flags | event_flags;
    new_beats_open = base_beats_open;
    new_dropping = base_dropping;

    data_last = s3_ctx.last_data || s3_ctx.last || carry_close;
    write_data = 1'b0;
    write_close = 1'b0;
    overflow = 1'b0;
    if (event_step && !s3_ctx.tail && !base_dropping) begin
      if (room_data) begin
        write_data = 1'b1;
        new_beats_open = !data_last;
      end else begin
        overflow = 1'b1;
        write_close = base_beats_open;
        new_beats_open = 1'b0;
        new_dropping = 1'b1;
        new_flags.ofifo_overflow = 1'b1;
      end
    end else if (event_close) begin
      write_close = base_beats_open;
      new_beats_open = 1'b0;
    end

    frame_end = (event_step && (s3_ctx.last || carry_close)) || event_close;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_record_q <= '0;
      open_term_q <= 1'b0;
      open_tag_q <= '0;
      acc_steps_q <= '0;
      acc_corrected_q <= '0;
      acc_unsat_q <= '0;
      acc_flags_q <= '0;
      beats_open_q <= 1'b0;
      dropping_q <= 1'b0;
    end else if (srst) begin
      open_q <= 1'b0;
      beats_open_q <= 1'b0;
      dropping_q <= 1'b0;
    end else if (event_step || event_close) begin
      open_q <= !frame_end;
      open_record_q <= event_record;
      open_term_q <= event_term;
      open_tag_q <= event_tag;
      acc_steps_q <= new_steps;
      acc_corrected_q <= new_corrected;
      acc_unsat_q <= new_unsat;
      acc_flags_q <= new_flags;
      beats_open_q <= new_beats_open;
      dropping_q <= new_dropping;
    end
  end

  assign fifo_write = (write_data || write_close) && !srst;

  // Completion and events
  pfc_pkg::pfc_events_t events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_frame_done <= 1'b0;
      dec_frame_record <= '0;
      dec_frame_status <= '0;
      dec_frame_steps <= '0;
      dec_frame_corrected <= '0;
      dec_frame_unsat <= '0;
      events_q <= '0;
    end else begin
      dec_frame_done <= frame_end && !srst;
      events_q <= '0;
      // A soft reset that starts with the first dropped step does not
      // cancel its count.
      events_q.pulse[pfc_pkg::CNT_OFIFO_OVF] <= overflow;
      if (frame_end && !srst) begin
        dec_frame_record <= event_record;
        dec_frame_steps <= new_steps;
        dec_frame_corrected <= new_corrected;
        dec_frame_unsat <= new_unsat;
        dec_frame_status <= '0;
        dec_frame_status.valid <= 1'b1;
        dec_frame_status.terminated <= event_term;
        dec_frame_status.short_frame <= new_flags.short_frame;
        dec_frame_status.long_frame <= new_flags.long_frame;
        dec_frame_status.overrun <= new_flags.overrun;
        dec_frame_status.underrun <= new_flags.underrun;
        dec_frame_status.bank_conflict <= new_flags.bank_conflict;
        dec_frame_status.ofifo_overflow <= new_flags.ofifo_overflow;
        dec_frame_status.frame_err <= |new_flags;
        events_q.pulse[pfc_pkg::CNT_CORRECTED] <= 1'b1;
        events_q.pulse[pfc_pkg::CNT_UNSAT] <= 1'b1;
        events_q.corrected_amount <= new_corrected;
        events_q.unsat_amount <= new_unsat;
      end
    end
  end

  assign events = events_q;

  // OUTPUT FIFO
  pfc_dout_fifo #(
      .CFG(CFG)
  ) u_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (srst),
      .write       (fifo_write),
      .write_data  (write_data ? s3_hard_u : '0),
      .write_marker(write_data && s3_marker),
      .write_sof   (write_data && s3_ctx.first),
      .write_err   (write_close || (data_last && event_flags.short_frame)),
      .write_last  (write_close || data_last),
      .write_close (write_close),
      .write_wait  (write_data ? s3_wait : '0),
      .write_tag   (event_tag),
      .held        (fifo_held),
      .m_dec_tdata (m_dec_tdata),
      .m_dec_tuser (m_dec_tuser),
      .m_dec_tlast (m_dec_tlast),
      .m_dec_tvalid(m_dec_tvalid),
      .m_dec_tready(m_dec_tready)
  );

  // ASSERTIONS
  a_side_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || srst) in_valid == side_valid)
  else $error("pfc_dout: core and side line out of step");

  a_synd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || srst) synd_valid == s2_valid)
  else $error("pfc_dout: syndrome out of step");

  a_close_carried :
  assert property (@(posedge clk) disable iff (!rst_n) side_close && side_valid |-> side_ctx.first)
  else $error("pfc_dout: close carried on a step that does not start a frame");

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      fifo_write && write_data |-> fifo_held + LEVEL_W'(1) < LEVEL_W'(DEPTH))
  else $error("pfc_dout: data step written into the closing-beat entry");

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) srst |=> !m_dec_tvalid)
  else $error("pfc_dout: output in soft reset");

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_dec_tvalid, dec_frame_done, events.pulse}
  ))
  else $error("pfc_dout: unknown control output");

endmodule
