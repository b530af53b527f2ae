// Top level of Prehnite-FEC with the encoder path, the decoder path, the scheduler, the tables, the registers and the test path.
module pfc_top #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t,
    parameter type cmpl_t = pfc_pkg::pfc_types#(CFG)::cmpl_t,
    parameter type ctx_t = pfc_pkg::pfc_types#(CFG)::ctx_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t,
    parameter type enc_step_t = pfc_pkg::pfc_types#(CFG)::enc_step_t,
    parameter type code_step_t = pfc_pkg::pfc_types#(CFG)::code_step_t,
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter type lane_bits_t = pfc_pkg::pfc_types#(CFG)::lane_bits_t
) (
    input logic clk,
    input logic rst_n,

    // Host
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic        irq,

    // Information in
    input  logic [CFG.lanes-1:0] s_info_tdata,
    input  logic                 s_info_tuser,
    input  logic                 s_info_tlast,
    input  logic                 s_info_tvalid,
    output logic                 s_info_tready,

    // Coded out
    output logic [       2*CFG.lanes-1:0] m_coded_tdata,
    output logic [pfc_pkg::PK_USER_W-1:0] m_coded_tuser,
    output logic                          m_coded_tlast,
    output logic                          m_coded_tvalid,
    input  logic                          m_coded_tready,

    // LLR in
    input logic [2*CFG.lanes*pfc_pkg::LLR_W-1:0] s_llr_tdata,
    input logic [        pfc_pkg::PK_USER_W-1:0] s_llr_tuser,
    input logic                                  s_llr_tlast,
    input logic                                  s_llr_tvalid,

    // Decoded out
    output logic [          CFG.lanes-1:0] m_dec_tdata,
    output logic [pfc_pkg::DEC_USER_W-1:0] m_dec_tuser,
    output logic                           m_dec_tlast,
    output logic                           m_dec_tvalid,
    input  logic                           m_dec_tready
);

  localparam int unsigned RECORD_W = pfc_pkg::pfc_types#(CFG)::RECORD_W;
  localparam int unsigned PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W;
  localparam int unsigned PROC_W = pfc_pkg::pfc_types#(CFG)::PROC_W;
  localparam int unsigned NUM_RD = 5;
  localparam int unsigned RD_SCHED = 0;
  localparam int unsigned RD_ENC = 1;
  localparam int unsigned RD_RMRX = 2;
  localparam int unsigned RD_CORE = 3;
  localparam int unsigned RD_DOUT = 4;

  // REGISTERS TO SCHEDULER
  logic desc_push_valid;
  logic desc_push_path;
  desc_t desc_push;
  logic desc_push_ok;
  logic cmpl_pop_valid;
  logic cmpl_pop_path;
  cmpl_t enc_cmpl_head;
  logic enc_cmpl_ready;
  cmpl_t dec_cmpl_head;
  logic dec_cmpl_ready;
  logic [7:0] enc_desc_level;
  logic [7:0] dec_desc_level;
  logic [7:0] enc_cmpl_free;
  logic [7:0] dec_cmpl_free;
  logic enc_srst;
  logic enc_srst_next;
  logic dec_srst;
  logic [PROC_W-1:0] dec_active;
  logic [pfc_pkg::OFS_W-1:0] dec_offset;

  // TABLES
  logic tbl_wr_valid;
  logic tbl_wr_slot;
  logic [15:0] tbl_wr_index;
  logic [31:0] tbl_wr_data;
  logic tbl_commit_valid;
  logic tbl_commit_slot;
  logic tbl_error;
  logic tbl_rd_slot;
  logic [15:0] tbl_rd_index;
  logic [31:0] tbl_rd_data;
  logic [1:0] slot_valid;
  logic [1:0] slot_locked;
  logic [1:0][7:0] slot_generation;
  logic [1:0] slot_busy;
  logic [NUM_RD-1:0] rd_slot;
  logic [NUM_RD-1:0][PHASE_W-1:0] rd_phase;
  tbl_row_t [NUM_RD-1:0] rd_row;
  tbl_code_t [1:0] slot_code;

  // ENCODER PATH
  logic enc_step_valid;
  enc_step_t enc_step;
  logic enc_step_ready;
  logic code_step_valid;
  code_step_t code_step;
  logic code_step_ready;
  logic enc_frame_done;
  logic [RECORD_W-1:0] enc_frame_record;
  logic enc_frame_term_fail;

  // DECODER PATH
  logic dec_head_valid;
  desc_t dec_head;
  logic [RECORD_W-1:0] dec_head_record;
  logic dec_head_fresh;
  logic [PHASE_W-1:0] dec_head_len_mod;
  logic [pfc_pkg::PERIOD_W-1:0] dec_head_len_periods;
  logic [PROC_W-1:0] dec_head_active;
  logic [pfc_pkg::OFS_W-1:0] dec_head_offset;
  logic dec_next_valid;
  desc_t dec_next;
  logic dec_next_fresh;
  logic [PHASE_W-1:0] dec_next_len_mod;
  logic dec_head_bind;
  logic dec_head_lost;
  logic llr_valid;
  llr_step_t llr_step;
  logic llr_close;
  logic llr_close_overrun;
  logic llr_short;
  logic llr_long;
  logic llr_overrun;
  logic llr_underrun;
  logic core_valid;
  lane_bits_t core_hard_u;
  lane_bits_t core_hard_v;
  logic core_bank_conflict;
  logic side_valid;
  ctx_t side_ctx;
  logic side_marker;
  logic [pfc_pkg::WAIT_W-1:0] side_wait;
  lane_bits_t side_chan_u;
  lane_bits_t side_chan_v;
  logic side_close;
  logic side_close_overrun;
  logic side_short;
  logic side_long;
  logic side_overrun;
  logic side_underrun;
  logic dec_frame_done;
  logic [RECORD_W-1:0] dec_frame_record;
  pfc_pkg::pfc_status_t dec_frame_status;
  logic [31:0] dec_frame_steps;
  logic [31:0] dec_frame_corrected;
  logic [31:0] dec_frame_unsat;

  // INTERNAL STREAMS
  logic [CFG.lanes-1:0] tx_info_tdata;
  logic tx_info_tuser;
  logic tx_info_tlast;
  logic tx_info_tvalid;
  logic tx_info_tready;
  logic [2*CFG.lanes-1:0] tx_coded_tdata;
  logic [pfc_pkg::PK_USER_W-1:0] tx_coded_tuser;
  logic tx_coded_tlast;
  logic tx_coded_tvalid;
  logic tx_coded_tready;
  logic [2*CFG.lanes*pfc_pkg::LLR_W-1:0] rx_llr_tdata;
  logic [pfc_pkg::PK_USER_W-1:0] rx_llr_tuser;
  logic rx_llr_tlast;
  logic rx_llr_tvalid;

  // TEST PATH
  logic info_open_valid;
  logic info_open_first;
  logic info_open_last;
  logic [pfc_pkg::TAG_W-1:0] info_open_tag;
  logic info_open_drop;
  logic bist_prbs_en;
  logic bist_chk_en;
  logic bist_crc_en;
  logic bist_lb_en;
  logic bist_noise_en;
  logic [1:0] bist_prbs_sel;
  logic [30:0] bist_prbs_seed;
  logic [15:0] bist_marker_period;
  logic [31:0] bist_gng_seed;
  logic bist_gng_load;
  logic [7:0] bist_lb_k;
  logic [15:0] bist_lb_ksigma;
  logic bist_clear;
  logic bist_snapshot;
  logic bist_chk_in_frame;
  logic bist_noise_ready;
  logic [47:0] bist_snap_bits;
  logic [47:0] bist_snap_errors;
  logic [47:0] bist_snap_frames;
  logic [31:0] bist_snap_ignored;
  logic [3:0][31:0] bist_snap_crc;

  // EVENTS
  pfc_pkg::pfc_events_t events;
  pfc_pkg::pfc_events_t sched_events;
  pfc_pkg::pfc_events_t enc_events;
  pfc_pkg::pfc_events_t rmrx_events;
  pfc_pkg::pfc_events_t core_events;
  pfc_pkg::pfc_events_t dout_events;

  assign events = sched_events | enc_events | rmrx_events | core_events | dout_events;

  // HOST REGISTERS
  pfc_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .desc_push_valid(desc_push_valid),
      .desc_push_path(desc_push_path),
      .desc_push(desc_push),
      .desc_push_ok(desc_push_ok),
      .cmpl_pop_valid(cmpl_pop_valid),
      .cmpl_pop_path(cmpl_pop_path),
      .enc_cmpl_head(enc_cmpl_head),
      .enc_cmpl_ready(enc_cmpl_ready),
      .dec_cmpl_head(dec_cmpl_head),
      .dec_cmpl_ready(dec_cmpl_ready),
      .enc_desc_level(enc_desc_level),
      .dec_desc_level(dec_desc_level),
      .enc_cmpl_free(enc_cmpl_free),
      .dec_cmpl_free(dec_cmpl_free),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_slot(tbl_wr_slot),
      .tbl_wr_index(tbl_wr_index),
      .tbl_wr_data(tbl_wr_data),
      .tbl_commit_valid(tbl_commit_valid),
      .tbl_commit_slot(tbl_commit_slot),
      .tbl_error(tbl_error),
      .tbl_rd_slot(tbl_rd_slot),
      .tbl_rd_index(tbl_rd_index),
      .tbl_rd_data(tbl_rd_data),
      .slot_valid(slot_valid),
      .slot_locked(slot_locked),
      .slot_generation(slot_generation),
      .enc_srst(enc_srst),
      .enc_srst_next(enc_srst_next),
      .dec_srst(dec_srst),
      .dec_active(dec_active),
      .dec_offset(dec_offset),
      .irq(irq),
      .events(events),
      .bist_prbs_en(bist_prbs_en),
      .bist_chk_en(bist_chk_en),
      .bist_crc_en(bist_crc_en),
      .bist_lb_en(bist_lb_en),
      .bist_noise_en(bist_noise_en),
      .bist_prbs_sel(bist_prbs_sel),
      .bist_prbs_seed(bist_prbs_seed),
      .bist_marker_period(bist_marker_period),
      .bist_gng_seed(bist_gng_seed),
      .bist_gng_load(bist_gng_load),
      .bist_lb_k(bist_lb_k),
      .bist_lb_ksigma(bist_lb_ksigma),
      .bist_clear(bist_clear),
      .bist_snapshot(bist_snapshot),
      .bist_chk_in_frame(bist_chk_in_frame),
      .bist_noise_ready(bist_noise_ready),
      .bist_snap_bits(bist_snap_bits),
      .bist_snap_errors(bist_snap_errors),
      .bist_snap_frames(bist_snap_frames),
      .bist_snap_ignored(bist_snap_ignored),
      .bist_snap_crc(bist_snap_crc)
  );

  // CODE SLOTS
  pfc_tbl #(
      .CFG(CFG),
      .NUM_RD(NUM_RD)
  ) u_tbl (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_slot(tbl_wr_slot),
      .tbl_wr_index(tbl_wr_index),
      .tbl_wr_data(tbl_wr_data),
      .tbl_commit_valid(tbl_commit_valid),
      .tbl_commit_slot(tbl_commit_slot),
      .tbl_error(tbl_error),
      .tbl_rd_slot(tbl_rd_slot),
      .tbl_rd_index(tbl_rd_index),
      .tbl_rd_data(tbl_rd_data),
      .slot_busy(slot_busy),
      .slot_valid(slot_valid),
      .slot_locked(slot_locked),
      .slot_generation(slot_generation),
      .rd_slot(rd_slot),
      .rd_phase(rd_phase),
      .rd_row(rd_row),
      .code(slot_code)
  );

  // SCHEDULER
  pfc_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .enc_srst(enc_srst),
      .enc_srst_next(enc_srst_next),
      .dec_srst(dec_srst),
      .dec_cfg_active(dec_active),
      .dec_cfg_offset(dec_offset),
      .desc_push_valid(desc_push_valid),
      .desc_push_path(desc_push_path),
      .desc_push(desc_push),
      .desc_push_ok(desc_push_ok),
      .cmpl_pop_valid(cmpl_pop_valid),
      .cmpl_pop_path(cmpl_pop_path),
      .enc_cmpl_head(enc_cmpl_head),
      .enc_cmpl_ready(enc_cmpl_ready),
      .dec_cmpl_head(dec_cmpl_head),
      .dec_cmpl_ready(dec_cmpl_ready),
      .enc_desc_level(enc_desc_level),
      .dec_desc_level(dec_desc_level),
      .enc_cmpl_free(enc_cmpl_free),
      .dec_cmpl_free(dec_cmpl_free),
      .slot_valid(slot_valid),
      .slot_code(slot_code),
      .slot_busy(slot_busy),
      .tbl_rd_slot(rd_slot[RD_SCHED]),
      .tbl_rd_phase(rd_phase[RD_SCHED]),
      .tbl_rd_row(rd_row[RD_SCHED]),
      .s_info_tdata(tx_info_tdata),
      .s_info_tuser(tx_info_tuser),
      .s_info_tlast(tx_info_tlast),
      .s_info_tvalid(tx_info_tvalid),
      .s_info_tready(tx_info_tready),
      .info_open_valid(info_open_valid),
      .info_open_first(info_open_first),
      .info_open_last(info_open_last),
      .info_open_tag(info_open_tag),
      .info_open_drop(info_open_drop),
      .enc_step_valid(enc_step_valid),
      .enc_step(enc_step),
      .enc_step_ready(enc_step_ready),
      .enc_frame_done(enc_frame_done),
      .enc_frame_record(enc_frame_record),
      .enc_frame_term_fail(enc_frame_term_fail),
      .dec_head_valid(dec_head_valid),
      .dec_head(dec_head),
      .dec_head_record(dec_head_record),
      .dec_head_fresh(dec_head_fresh),
      .dec_head_len_mod(dec_head_len_mod),
      .dec_head_len_periods(dec_head_len_periods),
      .dec_head_active(dec_head_active),
      .dec_head_offset(dec_head_offset),
      .dec_next_valid(dec_next_valid),
      .dec_next(dec_next),
      .dec_next_fresh(dec_next_fresh),
      .dec_next_len_mod(dec_next_len_mod),
      .dec_head_bind(dec_head_bind),
      .dec_head_lost(dec_head_lost),
      .dec_frame_done(dec_frame_done),
      .dec_frame_record(dec_frame_record),
      .dec_frame_status(dec_frame_status),
      .dec_frame_steps(dec_frame_steps),
      .dec_frame_corrected(dec_frame_corrected),
      .dec_frame_unsat(dec_frame_unsat),
      .events(sched_events)
  );

  // ENCODER
  pfc_enc #(
      .CFG(CFG)
  ) u_enc (
      .clk(clk),
      .rst_n(rst_n),
      .srst(enc_srst),
      .in_valid(enc_step_valid),
      .in_ready(enc_step_ready),
      .in_step(enc_step),
      .out_valid(code_step_valid),
      .out_ready(code_step_ready),
      .out_step(code_step),
      .rd_slot(rd_slot[RD_ENC]),
      .rd_phase(rd_phase[RD_ENC]),
      .rd_row(rd_row[RD_ENC]),
      .code(slot_code),
      .events(enc_events)
  );

  pfc_rmtx #(
      .CFG(CFG)
  ) u_rmtx (
      .clk(clk),
      .rst_n(rst_n),
      .srst(enc_srst),
      .srst_next(enc_srst_next),
      .in_valid(code_step_valid),
      .in_ready(code_step_ready),
      .in_step(code_step),
      .code(slot_code),
      .m_coded_tdata(tx_coded_tdata),
      .m_coded_tuser(tx_coded_tuser),
      .m_coded_tlast(tx_coded_tlast),
      .m_coded_tvalid(tx_coded_tvalid),
      .m_coded_tready(tx_coded_tready),
      .enc_frame_done(enc_frame_done),
      .enc_frame_record(enc_frame_record),
      .enc_frame_term_fail(enc_frame_term_fail)
  );

  // LLR INPUT
  pfc_rmrx #(
      .CFG(CFG)
  ) u_rmrx (
      .clk(clk),
      .rst_n(rst_n),
      .srst(dec_srst),
      .s_llr_tdata(rx_llr_tdata),
      .s_llr_tuser(rx_llr_tuser),
      .s_llr_tlast(rx_llr_tlast),
      .s_llr_tvalid(rx_llr_tvalid),
      .dec_head_valid(dec_head_valid),
      .dec_head(dec_head),
      .dec_head_record(dec_head_record),
      .dec_head_fresh(dec_head_fresh),
      .dec_head_len_mod(dec_head_len_mod),
      .dec_head_len_periods(dec_head_len_periods),
      .dec_head_active(dec_head_active),
      .dec_head_offset(dec_head_offset),
      .dec_next_valid(dec_next_valid),
      .dec_next(dec_next),
      .dec_next_fresh(dec_next_fresh),
      .dec_next_len_mod(dec_next_len_mod),
      .dec_head_bind(dec_head_bind),
      .dec_head_lost(dec_head_lost),
      .rd_slot(rd_slot[RD_RMRX]),
      .rd_phase(rd_phase[RD_RMRX]),
      .rd_row(rd_row[RD_RMRX]),
      .code(slot_code),
      .out_valid(llr_valid),
      .out_step(llr_step),
      .out_close(llr_close),
      .out_close_overrun(llr_close_overrun),
      .out_short(llr_short),
      .out_long(llr_long),
      .out_overrun(llr_overrun),
      .out_underrun(llr_underrun),
      .events(rmrx_events)
  );

  // DECODER CORE AND SIDE LINE
  pfc_dec_core #(
      .CFG(CFG)
  ) u_dec_core (
      .clk(clk),
      .rst_n(rst_n),
      .srst(dec_srst),
      .in_valid(llr_valid),
      .in_step(llr_step),
      .rd_slot(rd_slot[RD_CORE]),
      .rd_phase(rd_phase[RD_CORE]),
      .rd_row(rd_row[RD_CORE]),
      .code(slot_code),
      .out_valid(core_valid),
      .out_hard_u(core_hard_u),
      .out_hard_v(core_hard_v),
      .out_bank_conflict(core_bank_conflict),
      .events(core_events)
  );

  pfc_time #(
      .CFG(CFG)
  ) u_time (
      .clk(clk),
      .rst_n(rst_n),
      .srst(dec_srst),
      .in_valid(llr_valid),
      .in_step(llr_step),
      .in_close(llr_close),
      .in_close_overrun(llr_close_overrun),
      .in_short(llr_short),
      .in_long(llr_long),
      .in_overrun(llr_overrun),
      .in_underrun(llr_underrun),
      .out_valid(side_valid),
      .out_ctx(side_ctx),
      .out_marker(side_marker),
      .out_wait(side_wait),
      .out_chan_u(side_chan_u),
      .out_chan_v(side_chan_v),
      .out_close(side_close),
      .out_close_overrun(side_close_overrun),
      .out_short(side_short),
      .out_long(side_long),
      .out_overrun(side_overrun),
      .out_underrun(side_underrun)
  );

  // DECODED OUTPUT
  pfc_dout #(
      .CFG(CFG)
  ) u_dout (
      .clk(clk),
      .rst_n(rst_n),
      .srst(dec_srst),
      .in_valid(core_valid),
      .in_hard_u(core_hard_u),
      .in_hard_v(core_hard_v),
      .in_bank_conflict(core_bank_conflict),
      .side_valid(side_valid),
      .side_ctx(side_ctx),
      .side_marker(side_marker),
      .side_wait(side_wait),
      .side_chan_u(side_chan_u),
      .side_chan_v(side_chan_v),
      .side_close(side_close),
      .side_close_overrun(side_close_overrun),
      .side_short(side_short),
      .side_long(side_long),
      .side_overrun(side_overrun),
      .side_underrun(side_underrun),
      .rd_slot(rd_slot[RD_DOUT]),
      .rd_phase(rd_phase[RD_DOUT]),
      .rd_row(rd_row[RD_DOUT]),
      .code(slot_code),
      .m_dec_tdata(m_dec_tdata),
      .m_dec_tuser(m_dec_tuser),
      .m_dec_tlast(m_dec_tlast),
      .m_dec_tvalid(m_dec_tvalid),
      .m_dec_tready(m_dec_tready),
      .dec_frame_done(dec_frame_done),
      .dec_frame_record(dec_frame_record),
      .dec_frame_status(dec_frame_status),
      .dec_frame_steps(dec_frame_steps),
      .dec_frame_corrected(dec_frame_corrected),
      .dec_frame_unsat(dec_frame_unsat),
      .events(dout_events)
  );

  // TEST PATH
  pfc_bist #(
      .CFG(CFG)
  ) u_bist (
      .clk(clk),
      .rst_n(rst_n),
      .enc_srst(enc_srst),
      .dec_srst(dec_srst),
      .prbs_en(bist_prbs_en),
      .chk_en(bist_chk_en),
      .crc_en(bist_crc_en),
      .lb_en(bist_lb_en),
      .noise_en(bist_noise_en),
      .prbs_sel(bist_prbs_sel),
      .prbs_seed(bist_prbs_seed),
      .marker_period(bist_marker_period),
      .gng_seed(bist_gng_seed),
      .gng_load(bist_gng_load),
      .lb_k(bist_lb_k),
      .lb_ksigma(bist_lb_ksigma),
      .clear(bist_clear),
      .snapshot(bist_snapshot),
      .chk_in_frame(bist_chk_in_frame),
      .noise_ready(bist_noise_ready),
      .snap_bits(bist_snap_bits),
      .snap_errors(bist_snap_errors),
      .snap_frames(bist_snap_frames),
      .snap_ignored(bist_snap_ignored),
      .snap_crc(bist_snap_crc),
      .open_valid(info_open_valid),
      .open_first(info_open_first),
      .open_last(info_open_last),
      .open_tag(info_open_tag),
      .open_drop(info_open_drop),
      .s_info_tdata(s_info_tdata),
      .s_info_tuser(s_info_tuser),
      .s_info_tlast(s_info_tlast),
      .s_info_tvalid(s_info_tvalid),
      .s_info_tready(s_info_tready),
      .tx_info_tdata(tx_info_tdata),
      .tx_info_tuser(tx_info_tuser),
      .tx_info_tlast(tx_info_tlast),
      .tx_info_tvalid(tx_info_tvalid),
      .tx_info_tready(tx_info_tready),
      .tx_coded_tdata(tx_coded_tdata),
      .tx_coded_tuser(tx_coded_tuser),
      .tx_coded_tlast(tx_coded_tlast),
      .tx_coded_tvalid(tx_coded_tvalid),
      .tx_coded_tready(tx_coded_tready),
      .m_coded_tdata(m_coded_tdata),
      .m_coded_tuser(m_coded_tuser),
      .m_coded_tlast(m_coded_tlast),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tready(m_coded_tready),
      .s_llr_tdata(s_llr_tdata),
      .s_llr_tuser(s_llr_tuser),
      .s_llr_tlast(s_llr_tlast),
      .s_llr_tvalid(s_llr_tvalid),
      .rx_llr_tdata(rx_llr_tdata),
      .rx_llr_tuser(rx_llr_tuser),
      .rx_llr_tlast(rx_llr_tlast),
      .rx_llr_tvalid(rx_llr_tvalid),
      .m_dec_tdata(m_dec_tdata),
      .m_dec_tuser(m_dec_tuser),
      .m_dec_tlast(m_dec_tlast),
      .m_dec_tvalid(m_dec_tvalid),
      .m_dec_tready(m_dec_tready)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_info_ready_srst :
  assert property (@(posedge clk) disable iff (assert_off) enc_srst |-> !s_info_tready);
  a_coded_stable :
  assert property (@(posedge clk) disable iff (assert_off || enc_srst)
    m_coded_tvalid && !m_coded_tready |=> m_coded_tvalid && $stable(
      m_coded_tdata
  ));
  a_dec_stable :
  assert property (@(posedge clk) disable iff (assert_off || dec_srst)
    m_dec_tvalid && !m_dec_tready |=> m_dec_tvalid && $stable(
      m_dec_tdata
  ));
`endif

endmodule
