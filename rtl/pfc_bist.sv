// Test path at the stream ports: PRBS source and checker, CRC signatures, noise and loopback.
module pfc_bist #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic enc_srst,
    input logic dec_srst,

    // Configuration from pfc_regs
    input logic        prbs_en,
    input logic        chk_en,
    input logic        crc_en,
    input logic        lb_en,
    input logic        noise_en,
    input logic [ 1:0] prbs_sel,
    input logic [30:0] prbs_seed,
    input logic [15:0] marker_period,
    input logic [31:0] gng_seed,
    input logic        gng_load,
    input logic [ 7:0] lb_k,
    input logic [15:0] lb_ksigma,
    input logic        clear,
    input logic        snapshot,

    // Status and snapshot toward pfc_regs
    output logic              chk_in_frame,
    output logic              noise_ready,
    output logic [47:0]       snap_bits,
    output logic [47:0]       snap_errors,
    output logic [47:0]       snap_frames,
    output logic [31:0]       snap_ignored,
    output logic [ 3:0][31:0] snap_crc,      // info, coded, LLR, decoded

    // Open encoder frame from pfc_sched
    input logic                      open_valid,
    input logic                      open_first,
    input logic                      open_last,
    input logic [pfc_pkg::TAG_W-1:0] open_tag,
    input logic                      open_drop,

    // Information in and the encoder path
    input  logic [CFG.lanes-1:0] s_info_tdata,
    input  logic                 s_info_tuser,
    input  logic                 s_info_tlast,
    input  logic                 s_info_tvalid,
    output logic                 s_info_tready,
    output logic [CFG.lanes-1:0] tx_info_tdata,
    output logic                 tx_info_tuser,
    output logic                 tx_info_tlast,
    output logic                 tx_info_tvalid,
    input  logic                 tx_info_tready,

    // Encoder output and coded out
    input  logic [       2*CFG.lanes-1:0] tx_coded_tdata,
    input  logic [pfc_pkg::PK_USER_W-1:0] tx_coded_tuser,
    input  logic                          tx_coded_tlast,
    input  logic                          tx_coded_tvalid,
    output logic                          tx_coded_tready,
    output logic [       2*CFG.lanes-1:0] m_coded_tdata,
    output logic [pfc_pkg::PK_USER_W-1:0] m_coded_tuser,
    output logic                          m_coded_tlast,
    output logic                          m_coded_tvalid,
    input  logic                          m_coded_tready,

    // LLR in and the decoder path
    input  logic [2*CFG.lanes*pfc_pkg::LLR_W-1:0] s_llr_tdata,
    input  logic [        pfc_pkg::PK_USER_W-1:0] s_llr_tuser,
    input  logic                                  s_llr_tlast,
    input  logic                                  s_llr_tvalid,
    output logic [2*CFG.lanes*pfc_pkg::LLR_W-1:0] rx_llr_tdata,
    output logic [        pfc_pkg::PK_USER_W-1:0] rx_llr_tuser,
    output logic                                  rx_llr_tlast,
    output logic                                  rx_llr_tvalid,

    // Decoded out, observed only
    input logic [          CFG.lanes-1:0] m_dec_tdata,
    input logic [pfc_pkg::DEC_USER_W-1:0] m_dec_tuser,
    input logic                           m_dec_tlast,
    input logic                           m_dec_tvalid,
    input logic                           m_dec_tready
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned SAMPLES = 2 * LANES;
  localparam int unsigned LLR_BEAT_W = SAMPLES * pfc_pkg::LLR_W;
  localparam int unsigned DEC_SOF = 1;
  localparam int unsigned DEC_ERR = 2;
  localparam int unsigned DEC_WAIT_LSB = 3;
  localparam int unsigned DEC_TAG_LSB = DEC_WAIT_LSB + pfc_pkg::WAIT_W;
  localparam int unsigned CRC_INFO = 0;
  localparam int unsigned CRC_CODED = 1;
  localparam int unsigned CRC_LLR = 2;
  localparam int unsigned CRC_DEC = 3;

  // PRBS SOURCE
  logic [LANES-1:0] prbs_tdata;
  logic prbs_tuser;
  logic prbs_tlast;
  logic prbs_tvalid;

  pfc_prbs_gen #(
      .CFG(CFG)
  ) u_prbs_gen (
      .clk(clk),
      .rst_n(rst_n),
      .srst(enc_srst),
      .enable(prbs_en),
      .sel(prbs_sel),
      .seed(prbs_seed),
      .marker_period(marker_period),
      .open_valid(open_valid),
      .open_first(open_first),
      .open_last(open_last),
      .open_tag(open_tag),
      .open_drop(open_drop),
      .tdata(prbs_tdata),
      .tuser(prbs_tuser),
      .tlast(prbs_tlast),
      .tvalid(prbs_tvalid),
      .tready(tx_info_tready)
  );

  // INFORMATION MUX
  assign tx_info_tdata   = prbs_en ? prbs_tdata : s_info_tdata;
  assign tx_info_tuser   = prbs_en ? prbs_tuser : s_info_tuser;
  assign tx_info_tlast   = prbs_en ? prbs_tlast : s_info_tlast;
  assign tx_info_tvalid  = prbs_en ? prbs_tvalid : s_info_tvalid;
  assign s_info_tready   = !prbs_en && tx_info_tready;

  // CODED SPLIT
  assign tx_coded_tready = lb_en || m_coded_tready;
  assign m_coded_tdata   = lb_en ? '0 : tx_coded_tdata;
  assign m_coded_tuser   = lb_en ? '0 : tx_coded_tuser;
  assign m_coded_tlast   = !lb_en && tx_coded_tlast;
  assign m_coded_tvalid  = !lb_en && tx_coded_tvalid;

  // NOISE
  logic noise_valid;
  logic [SAMPLES-1:0][15:0] noise;
  logic [SAMPLES-1:0][15:0] noise_used;
  logic noise_on;

  assign noise_on = lb_en && noise_en;

  pfc_gng #(
      .CFG(CFG)
  ) u_gng (
      .clk(clk),
      .rst_n(rst_n),
      .enable(noise_on),
      .seed_load(gng_load),
      .seed(gng_seed),
      .scale(lb_ksigma),
      .noise_valid(noise_valid),
      .noise(noise)
  );

  assign noise_used  = (noise_on && noise_valid) ? noise : '0;
  assign noise_ready = noise_valid;

  // LOOPBACK
  logic [LLR_BEAT_W-1:0] lb_tdata;
  logic [pfc_pkg::PK_USER_W-1:0] lb_tuser;
  logic lb_tlast;
  logic lb_tvalid;

  pfc_bist_lb #(
      .CFG(CFG)
  ) u_lb (
      .clk(clk),
      .rst_n(rst_n),
      .flush(enc_srst || dec_srst || !lb_en),
      .k(lb_k),
      .coded_valid(lb_en && tx_coded_tvalid),
      .coded_tdata(tx_coded_tdata),
      .coded_tuser(tx_coded_tuser),
      .coded_tlast(tx_coded_tlast),
      .noise(noise_used),
      .llr_tvalid(lb_tvalid),
      .llr_tdata(lb_tdata),
      .llr_tuser(lb_tuser),
      .llr_tlast(lb_tlast)
  );

  // LLR MUX
  assign rx_llr_tdata  = lb_en ? lb_tdata : s_llr_tdata;
  assign rx_llr_tuser  = lb_en ? lb_tuser : s_llr_tuser;
  assign rx_llr_tlast  = lb_en ? lb_tlast : s_llr_tlast;
  assign rx_llr_tvalid = lb_en ? lb_tvalid : s_llr_tvalid;

  // IGNORED LLR BEATS
  // Delayed by three cycles so that it lands with the other statistics.
  logic [ 2:0] ignored_delay;
  logic [31:0] ignored_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ignored_delay <= '0;
      ignored_count <= '0;
    end else begin
      ignored_delay <= {ignored_delay[1:0], lb_en && s_llr_tvalid};
      ignored_count <= (clear ? 32'd0 : ignored_count) + 32'(ignored_delay[2]);
    end
  end

  // CRC SIGNATURES
  logic [3:0][31:0] crc_live;

  pfc_crc32 #(
      .DATA_W(LANES)
  ) u_crc_info (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .beat_valid(crc_en && tx_info_tvalid && tx_info_tready),
      .beat_data(tx_info_tdata),
      .signature(crc_live[CRC_INFO])
  );

  pfc_crc32 #(
      .DATA_W(2 * LANES)
  ) u_crc_coded (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .beat_valid(crc_en && tx_coded_tvalid && tx_coded_tready),
      .beat_data(tx_coded_tdata),
      .signature(crc_live[CRC_CODED])
  );

  pfc_crc32 #(
      .DATA_W(LLR_BEAT_W)
  ) u_crc_llr (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .beat_valid(crc_en && rx_llr_tvalid),
      .beat_data(rx_llr_tdata),
      .signature(crc_live[CRC_LLR])
  );

  pfc_crc32 #(
      .DATA_W(LANES)
  ) u_crc_dec (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .beat_valid(crc_en && m_dec_tvalid && m_dec_tready),
      .beat_data(m_dec_tdata),
      .signature(crc_live[CRC_DEC])
  );

  // PRBS CHECKER
  // Decoded out can still transfer a beat in the first cycle of a decoder soft reset, so the
  // checker closes its frame one cycle later to count that beat with its frame.
  logic [47:0] chk_bits;
  logic [47:0] chk_errors;
  logic [47:0] chk_frames;
  logic dec_srst_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_srst_late <= 1'b0;
    end else begin
      dec_srst_late <= dec_srst;
    end
  end

  pfc_prbs_chk #(
      .CFG(CFG)
  ) u_prbs_chk (
      .clk(clk),
      .rst_n(rst_n),
      .srst(dec_srst_late),
      .enable(chk_en),
      .sel(prbs_sel),
      .seed(prbs_seed),
      .clear(clear),
      .beat_valid(m_dec_tvalid && m_dec_tready),
      .beat_data(m_dec_tdata),
      .beat_sof(m_dec_tuser[DEC_SOF]),
      .beat_err(m_dec_tuser[DEC_ERR]),
      .beat_last(m_dec_tlast),
      .beat_wait(m_dec_tuser[DEC_WAIT_LSB+:pfc_pkg::WAIT_W]),
      .beat_tag(m_dec_tuser[DEC_TAG_LSB+:pfc_pkg::TAG_W]),
      .bits_count(chk_bits),
      .errors_count(chk_errors),
      .frames_count(chk_frames),
      .in_frame(chk_in_frame)
  );

  // SNAPSHOT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_bits <= '0;
      snap_errors <= '0;
      snap_frames <= '0;
      snap_ignored <= '0;
      snap_crc <= '0;
    end else if (snapshot) begin
      snap_bits <= chk_bits;
      snap_errors <= chk_errors;
      snap_frames <= chk_frames;
      snap_ignored <= ignored_count;
      snap_crc <= crc_live;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_info_port_idle :
  assert property (@(posedge clk) disable iff (assert_off) prbs_en |-> !s_info_tready);
  a_coded_port_quiet :
  assert property (@(posedge clk) disable iff (assert_off) lb_en |-> !m_coded_tvalid);
  a_coded_never_stalled :
  assert property (@(posedge clk) disable iff (assert_off) lb_en |-> tx_coded_tready);
  a_info_stable :
  assert property (@(posedge clk) disable iff (assert_off || enc_srst)
    tx_info_tvalid && !tx_info_tready && prbs_en |=> tx_info_tvalid && $stable(
      tx_info_tdata
  ));
  a_loop_delay :
  assert property (@(posedge clk) disable iff (assert_off || enc_srst || dec_srst || !lb_en)
    tx_coded_tvalid |-> ##2 rx_llr_tvalid);
`endif

endmodule
