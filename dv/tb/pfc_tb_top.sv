`ifndef PFC_LANES
`define PFC_LANES 32
`endif
`ifndef PFC_NUM_PROC
`define PFC_NUM_PROC 12
`endif
`ifndef PFC_M_MAX
`define PFC_M_MAX 128
`endif
`ifndef PFC_T_MAX
`define PFC_T_MAX ((`PFC_M_MAX / 2) < 64 ? (`PFC_M_MAX / 2) : 64)
`endif

module pfc_tb_top;
  import pfc_pkg::*;
  import pfc_tb_pkg::*;
  import pfc_tb_tests_pkg::*;

  // BUILD
  localparam pfc_cfg_t CFG = '{
      lanes: `PFC_LANES,
      num_proc: `PFC_NUM_PROC,
      m_max: `PFC_M_MAX,
      t_max: `PFC_T_MAX,
      n_pre_banks: PFC_CFG_DEFAULT.n_pre_banks,
      enc_desc_depth: PFC_CFG_DEFAULT.enc_desc_depth,
      dec_desc_depth: PFC_CFG_DEFAULT.dec_desc_depth,
      cmpl_depth: PFC_CFG_DEFAULT.cmpl_depth,
      llr_buf_depth: PFC_CFG_DEFAULT.llr_buf_depth,
      out_fifo_depth: PFC_CFG_DEFAULT.out_fifo_depth
  };
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LLR_BITS = 2 * LANES * LLR_W;

  // CLOCK AND INTERFACES
  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.5ns clk = ~clk;
  end

  pfc_tb_sys_if sys (.clk(clk));
  pfc_tb_axil_if axil (.clk(clk));
  pfc_tb_stream_if info (.clk(clk));
  pfc_tb_stream_if coded (.clk(clk));
  pfc_tb_stream_if llr (.clk(clk));
  pfc_tb_stream_if dec (.clk(clk));

  // DUT
  logic [   2*LANES-1:0] coded_tdata;
  logic [ PK_USER_W-1:0] coded_tuser;
  logic                  coded_tlast;
  logic                  coded_tvalid;
  logic [     LANES-1:0] dec_tdata;
  logic [DEC_USER_W-1:0] dec_tuser;
  logic                  dec_tlast;
  logic                  dec_tvalid;
  logic                  info_tready;
  logic                  irq;

  pfc_top #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (sys.rst_n),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .irq           (irq),
      .s_info_tdata  (info.tdata[LANES-1:0]),
      .s_info_tuser  (info.tuser[0]),
      .s_info_tlast  (info.tlast),
      .s_info_tvalid (info.tvalid),
      .s_info_tready (info_tready),
      .m_coded_tdata (coded_tdata),
      .m_coded_tuser (coded_tuser),
      .m_coded_tlast (coded_tlast),
      .m_coded_tvalid(coded_tvalid),
      .m_coded_tready(coded.tready),
      .s_llr_tdata   (llr.tdata[LLR_BITS-1:0]),
      .s_llr_tuser   (llr.tuser[PK_USER_W-1:0]),
      .s_llr_tlast   (llr.tlast),
      .s_llr_tvalid  (llr.tvalid),
      .m_dec_tdata   (dec_tdata),
      .m_dec_tuser   (dec_tuser),
      .m_dec_tlast   (dec_tlast),
      .m_dec_tvalid  (dec_tvalid),
      .m_dec_tready  (dec.tready)
  );

  assign sys.irq      = irq;
  assign info.tready  = info_tready;
  assign coded.tdata  = 384'(coded_tdata);
  assign coded.tuser  = 39'(coded_tuser);
  assign coded.tlast  = coded_tlast;
  assign coded.tvalid = coded_tvalid;
  assign dec.tdata    = 384'(dec_tdata);
  assign dec.tuser    = 39'(dec_tuser);
  assign dec.tlast    = dec_tlast;
  assign dec.tvalid   = dec_tvalid;

  // CYCLE COUNTER AND WATCHDOG
  longint unsigned max_cycles;

  initial begin
    sys.cycle = 0;
    rst_seen  = 1'b1;
    b_seen    = -1;
    r_seen    = -1;
    irq_seen  = 1'b0;
  end
  always @(posedge clk) begin
    sys.cycle <= sys.cycle + 1;
    if (sys.cycle >= max_cycles) fail($sformatf("watchdog: no end after %0d cycles", max_cycles));
  end

  // TRACE WRITER
  pfc_tb_trace trace;
  logic rst_seen;
  logic irq_seen;
  longint unsigned aw_queue[$];  // address, and the edge that took it
  longint unsigned w_queue[$];
  longint unsigned ar_queue[$];
  longint b_seen;  // first cycle in which the waiting response was seen, -1 when none waits
  longint r_seen;

  always @(posedge clk) begin
    if (sys.rst_n !== rst_seen) trace.line(sys.cycle, $sformatf("RST %0d", sys.rst_n));
    rst_seen <= sys.rst_n;
    if (irq !== irq_seen) trace.line(sys.cycle, $sformatf("IRQ %0d", irq));
    irq_seen <= irq;

    if (info.tvalid && info_tready)
      trace.line(sys.cycle, $sformatf(
                 "INFO %0h %0h %0h", info.tdata[LANES-1:0], info.tuser[0], info.tlast));
    if (coded_tvalid && coded.tready)
      trace.line(sys.cycle, $sformatf("CODED %0h %0h %0h", coded_tdata, coded_tuser, coded_tlast));
    if (coded_tvalid && !coded.tready) trace.line(sys.cycle, "CSTALL");
    if (!coded_tvalid && !coded.tready && sys.rst_n) trace.line(sys.cycle, "CLOW");
    if (llr.tvalid)
      trace.line(sys.cycle, $sformatf(
                 "LLR %0h %0h %0h", llr.tdata[LLR_BITS-1:0], llr.tuser[PK_USER_W-1:0], llr.tlast));
    if (dec_tvalid && dec.tready)
      trace.line(sys.cycle, $sformatf("DEC %0h %0h %0h", dec_tdata, dec_tuser, dec_tlast));
    if (dec_tvalid && !dec.tready) trace.line(sys.cycle, "DSTALL");

    // Unpunctured encoder steps, for the syndrome check at every rate
    if (dut.code_step_valid && dut.code_step_ready)
      trace.line(sys.cycle, $sformatf(
                 "CSTEP %0h %0h %0h",
                 dut.code_step.u,
                 dut.code_step.v,
                 {
                   dut.code_step.ctx.fresh,
                   dut.code_step.ctx.first,
                   dut.code_step.ctx.last,
                   dut.code_step.ctx.tail,
                   dut.code_step.ctx.term,
                   dut.code_step.marker
                 }
                 ));

    // Each access carries the edges of its handshakes and the edge at which
    // its response was first asserted, so that the checker can date it.
    if (!sys.rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      b_seen = -1;
      r_seen = -1;
    end else begin
      longint unsigned address;
      longint unsigned data;
      if (axil.awvalid && axil.awready) aw_queue.push_back({sys.cycle[47:0], axil.awaddr});
      if (axil.wvalid && axil.wready) w_queue.push_back({sys.cycle[31:0], axil.wdata});
      if (axil.arvalid && axil.arready) ar_queue.push_back({sys.cycle[47:0], axil.araddr});
      if (axil.bvalid && b_seen < 0) b_seen = longint'(sys.cycle);
      if (axil.rvalid && r_seen < 0) r_seen = longint'(sys.cycle);
      if (axil.bvalid && axil.bready && aw_queue.size() != 0 && w_queue.size() != 0) begin
        address = aw_queue.pop_front();
        data = w_queue.pop_front();
        trace.line(sys.cycle, $sformatf(
                   "AXW %0h %0h %0h %0h %0h %0h",
                   address[15:0],
                   data[31:0],
                   axil.bresp,
                   address[63:16],
                   data[63:32],
                   b_seen - 1
                   ));
        b_seen = -1;
      end
      if (axil.rvalid && axil.rready && ar_queue.size() != 0) begin
        address = ar_queue.pop_front();
        trace.line(sys.cycle, $sformatf(
                   "AXR %0h %0h %0h %0h %0h",
                   address[15:0],
                   axil.rdata,
                   axil.rresp,
                   address[63:16],
                   r_seen - 1
                   ));
        r_seen = -1;
      end
    end
  end

  // TEST PATH PROBES
  // Built only into builds that run test-path scenarios (PFC_TB_BIST), and traced only
  // with +BIST_TRACE=1, because the other trace checkers reject these lines.
`ifdef PFC_TB_BIST
  bit                    bist_trace;
  logic [2*LANES*16-1:0] probe_noise;

  initial bist_trace = plusarg_int("BIST_TRACE", 0) != 0;

  always_comb begin
    for (int j = 0; j < 2 * LANES; j++) probe_noise[16*j+:16] = dut.u_bist.noise[j];
  end

  always @(posedge clk) begin
    if (bist_trace && sys.rst_n) begin
      if (dut.tx_info_tvalid && dut.tx_info_tready)
        trace.line(sys.cycle, $sformatf(
                   "TXI %0h %0h %0h", dut.tx_info_tdata, dut.tx_info_tuser, dut.tx_info_tlast));
      if (dut.tx_coded_tvalid && dut.tx_coded_tready)
        trace.line(sys.cycle, $sformatf(
                   "TXC %0h %0h %0h %0h %0h",
                   dut.tx_coded_tdata,
                   dut.tx_coded_tuser,
                   dut.tx_coded_tlast,
                   dut.u_bist.noise_valid,
                   probe_noise
                   ));
      if (dut.rx_llr_tvalid)
        trace.line(sys.cycle, $sformatf(
                   "RXL %0h %0h %0h", dut.rx_llr_tdata, dut.rx_llr_tuser, dut.rx_llr_tlast));
    end
  end
`endif

  // TEST SEQUENCE
  pfc_tb_host   host;
  pfc_tb_framer framer;
  pfc_tb_modem  modem;
  pfc_tb_sink   sink;

  initial begin
    string trace_path;
    string scenario;
    pfc_tb_regs_test regs_test;
    pfc_tb_tables_test tables_test;
    longint unsigned quiet_cycles;

    seed = plusarg_int("SEED", 1);
    void'($urandom(seed));
    max_cycles = longint'(plusarg_int("MAX_CYCLES", 2000000));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("TRACE=%s", trace_path)) trace_path = "";
    trace  = new(trace_path);

    host   = new(axil, sys, trace);
    framer = new(info, sys, plusarg_int("INFO_GAP_PCT", 0));
    modem  = new(coded, llr, sys, LANES);
    sink   = new(dec, sys);
    host.idle();
    framer.idle();
    modem.idle();
    dec.tready = 1'b0;

    // Drop rst_n before the first edge, so that asynchronous resets see a negedge
    sys.rst_n  = 1'b1;
    #0.5ns sys.rst_n = 1'b0;
    fork
      modem.run();
      sink.run();
    join_none
    repeat (8) @(posedge clk);
    sys.rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "regs": begin
        regs_test = new(CFG, host, framer, modem, sink, sys);
        regs_test.run();
      end
      "tables": begin
        tables_test = new(CFG, host, framer, modem, sink, sys);
        tables_test.run();
      end
      "scenario": begin
        if (!$value$plusargs("SCENARIO=%s", scenario)) fail("scenario needs +SCENARIO=dir");
        begin
          int fd;
          fd = $fopen({scenario, "/llr.txt"}, "r");
          if (fd != 0) begin
            $fclose(fd);
            modem.loopback = 1'b0;
            modem.load_file({scenario, "/llr.txt"});
          end
          fd = $fopen({scenario, "/sink.txt"}, "r");
          if (fd != 0) begin
            $fclose(fd);
            sink.load_file({scenario, "/sink.txt"});
          end
        end
        fork
          host.run_file({scenario, "/host.txt"});
          framer.run_file({scenario, "/info.txt"});
        join
        while (modem.busy()) @(posedge clk);

        // Quiet time is twice the decoder latency plus margin
        quiet_cycles   = 2 * (longint'(spec_latency(CFG.num_proc, CFG.m_max)) + 200);
        sink.last_beat = sys.cycle;
        while (sys.cycle - sink.last_beat < quiet_cycles) @(posedge clk);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    trace.close();
    $display("PASS pfc_tb_top %s", test_name);
    $finish;
  end

  // PROTOCOL CHECKS
  bind pfc_top pfc_tb_protocol #(
      .CFG(CFG)
  ) protocol (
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
      .irq           (irq),
      .s_info_tdata  (s_info_tdata),
      .s_info_tuser  (s_info_tuser),
      .s_info_tlast  (s_info_tlast),
      .s_info_tvalid (s_info_tvalid),
      .s_info_tready (s_info_tready),
      .m_coded_tdata (m_coded_tdata),
      .m_coded_tuser (m_coded_tuser),
      .m_coded_tlast (m_coded_tlast),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tready(m_coded_tready),
      .s_llr_tuser   (s_llr_tuser),
      .s_llr_tlast   (s_llr_tlast),
      .s_llr_tvalid  (s_llr_tvalid),
      .m_dec_tdata   (m_dec_tdata),
      .m_dec_tuser   (m_dec_tuser),
      .m_dec_tlast   (m_dec_tlast),
      .m_dec_tvalid  (m_dec_tvalid),
      .m_dec_tready  (m_dec_tready)
  );

endmodule
