// AXI4-Lite register file with counters, interrupts, queues and table window.
module pfc_regs #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t,
    parameter type cmpl_t = pfc_pkg::pfc_types#(CFG)::cmpl_t,
    localparam int unsigned PROC_W = pfc_pkg::pfc_types#(CFG)::PROC_W
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // AXI4-Lite slave
    input  logic [15:0] s_axil_awaddr,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes are accepted and ignored.
    input  logic [ 2:0] s_axil_awprot,
    // verilator lint_on UNUSEDSIGNAL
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
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ 2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // Scheduler
    output logic        desc_push_valid,
    output logic        desc_push_path,   // 0 encoder, 1 decoder
    output desc_t       desc_push,
    input  logic        desc_push_ok,
    output logic        cmpl_pop_valid,
    output logic        cmpl_pop_path,
    // verilator lint_off UNUSEDSIGNAL
    // Encoder records carry no corrected or unsatisfied counts.
    input  cmpl_t       enc_cmpl_head,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        enc_cmpl_ready,
    input  cmpl_t       dec_cmpl_head,
    input  logic        dec_cmpl_ready,
    input  logic  [7:0] enc_desc_level,
    input  logic  [7:0] dec_desc_level,
    input  logic  [7:0] enc_cmpl_free,
    input  logic  [7:0] dec_cmpl_free,

    // Table window
    output logic             tbl_wr_valid,
    output logic             tbl_wr_slot,
    output logic [15:0]      tbl_wr_index,
    output logic [31:0]      tbl_wr_data,
    output logic             tbl_commit_valid,
    output logic             tbl_commit_slot,
    input  logic             tbl_error,
    output logic             tbl_rd_slot,
    output logic [15:0]      tbl_rd_index,
    input  logic [31:0]      tbl_rd_data,
    input  logic [ 1:0]      slot_valid,
    input  logic [ 1:0]      slot_locked,
    input  logic [ 1:0][7:0] slot_generation,

    // Control and events
    output logic                                      enc_srst,
    output logic                                      enc_srst_next,  // ENC_SRST in the next cycle
    output logic                                      dec_srst,
    output logic                 [        PROC_W-1:0] dec_active,
    output logic                 [pfc_pkg::OFS_W-1:0] dec_offset,
    output logic                                      irq,
    input  pfc_pkg::pfc_events_t                      events,

    // Test path
    output logic              bist_prbs_en,
    output logic              bist_chk_en,
    output logic              bist_crc_en,
    output logic              bist_lb_en,
    output logic              bist_noise_en,
    output logic [ 1:0]       bist_prbs_sel,
    output logic [30:0]       bist_prbs_seed,
    output logic [15:0]       bist_marker_period,
    output logic [31:0]       bist_gng_seed,
    output logic              bist_gng_load,
    output logic [ 7:0]       bist_lb_k,
    output logic [15:0]       bist_lb_ksigma,
    output logic              bist_clear,
    output logic              bist_snapshot,
    input  logic              bist_chk_in_frame,
    input  logic              bist_noise_ready,
    input  logic [47:0]       bist_snap_bits,
    input  logic [47:0]       bist_snap_errors,
    input  logic [47:0]       bist_snap_frames,
    input  logic [31:0]       bist_snap_ignored,
    input  logic [ 3:0][31:0] bist_snap_crc
);

  import pfc_pkg::*;

  // REGISTER MAP
  localparam logic [15:0] ADDR_ID = 16'h000;
  localparam logic [15:0] ADDR_VERSION = 16'h004;
  localparam logic [15:0] ADDR_BUILD0 = 16'h008;
  localparam logic [15:0] ADDR_BUILD1 = 16'h00C;
  localparam logic [15:0] ADDR_CTRL = 16'h010;
  localparam logic [15:0] ADDR_DEC_CFG = 16'h014;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h020;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h024;
  localparam logic [15:0] ADDR_LAT_DEC = 16'h030;
  localparam logic [15:0] ADDR_LAT_DEC_PORT = 16'h034;
  localparam logic [15:0] ADDR_LAT_ENC = 16'h038;
  localparam logic [15:0] ADDR_COUNTERS = 16'h100;
  localparam logic [15:0] ADDR_ENC_DESC_LEN = 16'h200;
  localparam logic [15:0] ADDR_ENC_DESC_PUSH = 16'h204;
  localparam logic [15:0] ADDR_ENC_Q_STATUS = 16'h208;
  localparam logic [15:0] ADDR_ENC_CMPL_W0 = 16'h210;
  localparam logic [15:0] ADDR_ENC_CMPL_W1 = 16'h214;
  localparam logic [15:0] ADDR_ENC_CMPL_POP = 16'h21C;
  localparam logic [15:0] ADDR_DEC_DESC_LEN = 16'h220;
  localparam logic [15:0] ADDR_DEC_DESC_PUSH = 16'h224;
  localparam logic [15:0] ADDR_DEC_Q_STATUS = 16'h228;
  localparam logic [15:0] ADDR_DEC_CMPL_W0 = 16'h230;
  localparam logic [15:0] ADDR_DEC_CMPL_W1 = 16'h234;
  localparam logic [15:0] ADDR_DEC_CMPL_W2 = 16'h238;
  localparam logic [15:0] ADDR_DEC_CMPL_W3 = 16'h23C;
  localparam logic [15:0] ADDR_DEC_CMPL_POP = 16'h240;
  localparam logic [15:0] ADDR_TBL_ADDR = 16'h300;
  localparam logic [15:0] ADDR_TBL_DATA = 16'h304;
  localparam logic [15:0] ADDR_TBL_COMMIT = 16'h308;
  localparam logic [15:0] ADDR_TBL_STATUS = 16'h30C;

  localparam logic [31:0] ID_VALUE = 32'h5046_4543;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD0_VALUE = {
    8'(CFG.t_max), 8'(CFG.m_max), 8'(CFG.num_proc), 8'(CFG.lanes)
  };
  localparam logic [31:0] BUILD1_VALUE = {
    8'(CFG.cmpl_depth), 8'(CFG.dec_desc_depth), 8'(CFG.enc_desc_depth), 8'(CFG.n_pre_banks)
  };
  localparam logic [31:0] LAT_DEC_VALUE = 32'(dec_latency(CFG));
  localparam logic [31:0] LAT_DEC_PORT_VALUE = 32'(D_RX + dec_latency(CFG) + D_OUT);
  localparam logic [31:0] LAT_ENC_VALUE = 32'(LAT_ENC);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned CNT_INDEX_W = $clog2(NUM_CNT);
  localparam int unsigned ACTIVE_RESET = CFG.num_proc;
  localparam int unsigned OFFSET_RESET = 1;

  // AXI4-LITE CHANNELS
  logic [15:0] write_addr;
  logic [3:0] write_strb;
  logic [31:0] write_data;
  logic write_exec;
  logic [1:0] write_resp;
  logic [15:0] read_addr;
  logic read_exec;
  logic [1:0] read_resp;
  logic [31:0] read_data;

  pfc_regs_axi u_axi (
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
      .write_exec    (write_exec),
      .write_addr    (write_addr),
      .write_strb    (write_strb),
      .write_data    (write_data),
      .write_resp    (write_resp),
      .read_exec     (read_exec),
      .read_addr     (read_addr),
      .read_resp     (read_resp),
      .read_data     (read_data)
  );

  // REGISTERS
  logic [1:0] ctrl_q;
  logic [PROC_W-1:0] active_q;
  logic [OFS_W-1:0] offset_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic irq_q;
  logic [31:0] counter_q[NUM_CNT];
  logic [LEN_W-1:0] desc_len_q[2];
  logic tbl_slot_q;
  logic [15:0] tbl_index_q;
  logic tbl_slot_next;
  logic [15:0] tbl_index_next;
  logic [15:0] tbl_index_step;

  // WRITE DECODE
  logic strb_ok;
  logic counter_hit;
  logic [CNT_INDEX_W-1:0] counter_index;
  logic [NUM_CNT-1:0] counter_clear;
  logic write_ctrl;
  logic write_dec_cfg;
  logic write_irq_status;
  logic write_irq_enable;
  logic [1:0] write_desc_len;
  logic push_path;
  logic push_allowed;
  logic push_refused;
  logic pop_path;
  logic pop_ready;
  logic write_tbl_addr;
  logic write_tbl_data;
  logic write_tbl_commit;
  logic dec_cfg_ok;
  logic [7:0] new_active;
  logic bist_cfg_ok;
  logic [1:0] bist_write_resp;
  logic bist_read_hit;
  logic [31:0] bist_read_data;

  assign strb_ok = write_strb == 4'hF;

  assign counter_hit = write_addr >= ADDR_COUNTERS &&
                       write_addr < ADDR_COUNTERS + 16'(4 * NUM_CNT) &&
                       write_addr[1:0] == 2'b00;
  assign counter_index = CNT_INDEX_W'(write_addr[15:2] - ADDR_COUNTERS[15:2]);
  assign push_path = write_addr == ADDR_DEC_DESC_PUSH;
  assign pop_path = write_addr == ADDR_DEC_CMPL_POP;
  assign pop_ready = pop_path ? dec_cmpl_ready : enc_cmpl_ready;

  // Test-path settings change only while both paths are held in soft reset.
  assign bist_cfg_ok = ctrl_q == 2'b11;

  assign new_active = write_data[7:0];
  assign dec_cfg_ok = new_active != 8'd0 && 32'(new_active) <= CFG.num_proc;

  // Field checks that pfc_regs can make alone. The scheduler answers the
  // queue, completion and chain checks through desc_push_ok.
  assign push_allowed = desc_len_q[push_path] != '0 && !ctrl_q[push_path] &&
                        slot_valid[write_data[0]];

  always_comb begin
    write_resp = RESP_SLVERR;
    write_ctrl = 1'b0;
    write_dec_cfg = 1'b0;
    write_irq_status = 1'b0;
    write_irq_enable = 1'b0;
    write_desc_len = '0;
    write_tbl_addr = 1'b0;
    write_tbl_data = 1'b0;
    write_tbl_commit = 1'b0;
    counter_clear = '0;
    desc_push_valid = 1'b0;
    push_refused = 1'b0;
    cmpl_pop_valid = 1'b0;

    if (write_exec && strb_ok) begin
      unique case (write_addr)
        ADDR_CTRL: begin
          write_ctrl = 1'b1;
          write_resp = RESP_OKAY;
        end
        ADDR_DEC_CFG: begin
          write_dec_cfg = dec_cfg_ok;
          write_resp = dec_cfg_ok ? RESP_OKAY : RESP_SLVERR;
        end
        ADDR_IRQ_STATUS: begin
          write_irq_status = 1'b1;
          write_resp = RESP_OKAY;
        end
        ADDR_IRQ_ENABLE: begin
          write_irq_enable = 1'b1;
          write_resp = RESP_OKAY;
        end
        ADDR_ENC_DESC_LEN: begin
          write_desc_len[0] = 1'b1;
          write_resp = RESP_OKAY;
        end
        ADDR_DEC_DESC_LEN: begin
          write_desc_len[1] = 1'b1;
          write_resp = RESP_OKAY;
        end
        ADDR_ENC_DESC_PUSH, ADDR_DEC_DESC_PUSH: begin
          desc_push_valid = push_allowed;
          push_refused = !(push_allowed && desc_push_ok);
          write_resp = push_refused ? RESP_SLVERR : RESP_OKAY;
        end
        ADDR_ENC_CMPL_POP, ADDR_DEC_CMPL_POP: begin
          cmpl_pop_valid = pop_ready;
          write_resp = pop_ready ? RESP_OKAY : RESP_SLVERR;
        end
        ADDR_TBL_ADDR: begin
          write_tbl_addr = 1'b1;
          write_resp = RESP_OKAY;
        end
        ADDR_TBL_DATA: begin
          write_tbl_data = 1'b1;
          write_resp = tbl_error ? RESP_SLVERR : RESP_OKAY;
        end
        ADDR_TBL_COMMIT: begin
          write_tbl_commit = 1'b1;
          write_resp = tbl_error ? RESP_SLVERR : RESP_OKAY;
        end
        default: begin
          if (counter_hit) begin
            counter_clear[counter_index] = 1'b1;
            write_resp = RESP_OKAY;
          end else begin
            write_resp = bist_write_resp;
          end
        end
      endcase
    end
  end

  // SCHEDULER REQUESTS
  assign desc_push_path = push_path;
  assign cmpl_pop_path  = pop_path;

  always_comb begin
    desc_push = '0;
    desc_push.slot = write_data[0];
    desc_push.rate = pfc_rate_e'(write_data[2:1]);
    desc_push.term = write_data[3];
    desc_push.length = desc_len_q[push_path];
    desc_push.tag = write_data[31:16];
  end

  // TABLE WINDOW
  assign tbl_wr_valid = write_tbl_data;
  assign tbl_wr_slot = tbl_slot_q;
  assign tbl_wr_index = tbl_index_q;
  assign tbl_wr_data = write_data;
  assign tbl_commit_valid = write_tbl_commit;
  assign tbl_commit_slot = write_data[0];
  assign tbl_rd_slot = tbl_slot_next;
  assign tbl_rd_index = tbl_index_next;

  // READ DECODE
  logic read_counter_hit;
  logic [CNT_INDEX_W-1:0] read_counter_index;
  logic read_tbl_data;

  assign read_counter_hit = read_addr >= ADDR_COUNTERS &&
                            read_addr < ADDR_COUNTERS + 16'(4 * NUM_CNT) &&
                            read_addr[1:0] == 2'b00;
  assign read_counter_index = CNT_INDEX_W'(read_addr[15:2] - ADDR_COUNTERS[15:2]);
  assign read_tbl_data = read_exec && read_addr == ADDR_TBL_DATA;


  always_comb begin
    read_resp = RESP_OKAY;
    read_data = '0;
    unique case (read_addr)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_VERSION: read_data = VERSION_VALUE;
      ADDR_BUILD0: read_data = BUILD0_VALUE;
      ADDR_BUILD1: read_data = BUILD1_VALUE;
      ADDR_CTRL: read_data = 32'(ctrl_q);
      ADDR_DEC_CFG: read_data = {19'b0, offset_q, 8'(active_q)};
      ADDR_IRQ_STATUS: read_data = 32'(irq_status_q);
      ADDR_IRQ_ENABLE: read_data = 32'(irq_enable_q);
      ADDR_LAT_DEC: read_data = LAT_DEC_VALUE;
      ADDR_LAT_DEC_PORT: read_data = LAT_DEC_PORT_VALUE;
      ADDR_LAT_ENC: read_data = LAT_ENC_VALUE;
      ADDR_ENC_DESC_LEN: read_data = 32'(desc_len_q[0]);
      ADDR_ENC_Q_STATUS: read_data = {15'b0, enc_cmpl_ready, enc_cmpl_free, enc_desc_level};
      ADDR_ENC_CMPL_W0:
      read_data = enc_cmpl_ready ? {enc_cmpl_head.tag, 4'b0, enc_cmpl_head.status} : '0;
      ADDR_ENC_CMPL_W1: read_data = enc_cmpl_ready ? enc_cmpl_head.steps : '0;
      ADDR_DEC_DESC_LEN: read_data = 32'(desc_len_q[1]);
      ADDR_DEC_Q_STATUS: read_data = {15'b0, dec_cmpl_ready, dec_cmpl_free, dec_desc_level};
      ADDR_DEC_CMPL_W0:
      read_data = dec_cmpl_ready ? {dec_cmpl_head.tag, 4'b0, dec_cmpl_head.status} : '0;
      ADDR_DEC_CMPL_W1: read_data = dec_cmpl_ready ? dec_cmpl_head.steps : '0;
      ADDR_DEC_CMPL_W2: read_data = dec_cmpl_ready ? dec_cmpl_head.corrected : '0;
      ADDR_DEC_CMPL_W3: read_data = dec_cmpl_ready ? dec_cmpl_head.unsat : '0;
      ADDR_TBL_ADDR: read_data = {15'b0, tbl_slot_q, tbl_index_q};
      ADDR_TBL_DATA: read_data = tbl_rd_data;
      ADDR_TBL_STATUS:
      read_data = {8'b0, slot_generation[1], slot_generation[0], 4'b0, slot_locked, slot_valid};
      default: begin
        if (read_counter_hit) begin
          read_data = counter_q[read_counter_index];
        end else if (bist_read_hit) begin
          read_data = bist_read_data;
        end else begin
          read_resp = RESP_SLVERR;
        end
      end
    endcase
  end

  // TEST-PATH REGISTERS

  pfc_regs_bist u_bist (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_exec        (write_exec && strb_ok),
      .write_addr        (write_addr),
      .write_data        (write_data),
      .cfg_ok            (bist_cfg_ok),
      .write_resp        (bist_write_resp),
      .read_exec         (read_exec),
      .read_addr         (read_addr),
      .read_hit          (bist_read_hit),
      .read_data         (bist_read_data),
      .bist_prbs_en      (bist_prbs_en),
      .bist_chk_en       (bist_chk_en),
      .bist_crc_en       (bist_crc_en),
      .bist_lb_en        (bist_lb_en),
      .bist_noise_en     (bist_noise_en),
      .bist_prbs_sel     (bist_prbs_sel),
      .bist_prbs_seed    (bist_prbs_seed),
      .bist_marker_period(bist_marker_period),
      .bist_gng_seed     (bist_gng_seed),
      .bist_gng_load     (bist_gng_load),
      .bist_lb_k         (bist_lb_k),
      .bist_lb_ksigma    (bist_lb_ksigma),
      .bist_clear        (bist_clear),
      .bist_snapshot     (bist_snapshot),
      .bist_chk_in_frame (bist_chk_in_frame),
      .bist_noise_ready  (bist_noise_ready),
      .bist_snap_bits    (bist_snap_bits),
      .bist_snap_errors  (bist_snap_errors),
      .bist_snap_frames  (bist_snap_frames),
      .bist_snap_ignored (bist_snap_ignored),
      .bist_snap_crc     (bist_snap_crc)
  );

  // CONTROL REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
      active_q <= PROC_W'(ACTIVE_RESET);
      offset_q <= OFS_W'(OFFSET_RESET);
      irq_enable_q <= '0;
      desc_len_q <= '{default: '0};
    end else begin
      if (write_ctrl) begin
        ctrl_q <= write_data[1:0];
      end
      if (write_dec_cfg) begin
        active_q <= PROC_W'(new_active);
        offset_q <= write_data[8+:OFS_W];
      end
      if (write_irq_enable) begin
        irq_enable_q <= write_data[IRQ_W-1:0];
      end
      for (int path = 0; path < 2; path++) begin
        if (write_desc_len[path]) begin
          desc_len_q[path] <= write_data[LEN_W-1:0];
        end
      end
    end
  end

  assign enc_srst = ctrl_q[0];
  assign enc_srst_next = write_ctrl ? write_data[0] : ctrl_q[0];
  assign dec_srst = ctrl_q[1];
  assign dec_active = active_q;
  assign dec_offset = offset_q;

  // TABLE ADDRESS
  // A write of TBL_ADDR wins over the increments of the same cycle. Otherwise
  // the index steps once for every TBL_DATA access, so a read and a write of
  // TBL_DATA in one cycle both use the old index and advance it by two.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_slot_q  <= 1'b0;
      tbl_index_q <= '0;
    end else begin
      tbl_slot_q  <= tbl_slot_next;
      tbl_index_q <= tbl_index_next;
    end
  end

  // pfc_tbl reads its host copy a cycle ahead, so it is given the next index.
  assign tbl_slot_next  = write_tbl_addr ? write_data[16] : tbl_slot_q;
  assign tbl_index_step = 16'(write_tbl_data) + 16'(read_tbl_data);
  assign tbl_index_next = write_tbl_addr ? write_data[15:0] : tbl_index_q + tbl_index_step;

  // EVENTS
  // Refused pushes and table requests are counted here, beside the events
  // of the other units.
  logic [NUM_CNT-1:0] pulse;
  logic table_refused;

  assign table_refused = (write_tbl_data || write_tbl_commit) && tbl_error;

  always_comb begin
    pulse = events.pulse;
    pulse[CNT_DESC_REFUSED] = pulse[CNT_DESC_REFUSED] || push_refused;
    pulse[CNT_SLOT_LOCKED] = pulse[CNT_SLOT_LOCKED] || table_refused;
  end

  // COUNTERS
  // A clear and an increment in one cycle leave the increment.
  for (genvar index = 0; index < NUM_CNT; index++) begin : g_counter
    logic [31:0] amount;

    if (index == CNT_CORRECTED) begin : g_corrected
      assign amount = events.corrected_amount;
    end else if (index == CNT_UNSAT) begin : g_unsat
      assign amount = events.unsat_amount;
    end else if (index == CNT_DEC_SHORT) begin : g_dec_short
      assign amount = events.dec_short_two ? 32'd2 : 32'd1;
    end else begin : g_one
      assign amount = 32'd1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[index] <= '0;
      end else if (counter_clear[index] || pulse[index]) begin
        counter_q[index] <= (counter_clear[index] ? 32'd0 : counter_q[index]) +
                            (pulse[index] ? amount : 32'd0);
      end
    end
  end

  // INTERRUPTS
  // A new event wins over a write-one-to-clear of the same bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~(write_irq_status ? write_data[IRQ_W-1:0] : '0)) |
                      pulse[IRQ_W-1:0];
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // ASSERTIONS
  a_push_answered :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push_valid |-> !$isunknown(
      desc_push_ok
  ))
  else $error("pfc_regs: push without an answer");

  a_one_table_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_wr_valid && tbl_commit_valid))
  else $error("pfc_regs: table write and commit in one cycle");

  a_pop_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_pop_valid |-> pop_ready)
  else $error("pfc_regs: pop of an empty completion queue");

endmodule
