// pfc_regs with pfc_tbl against a cycle model of the register file, driven over AXI4-Lite.
module tb_pfc_regs;

  import pfc_pkg::*;

  localparam pfc_cfg_t CFG = PFC_CFG_DEFAULT;
  localparam int unsigned SEED = 32'h4e65_0003;
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned M_MAX = CFG.m_max;
  localparam int unsigned PROC_W = pfc_types#(CFG)::PROC_W;
  localparam int unsigned PHASE_W = pfc_types#(CFG)::PHASE_W;
  localparam int unsigned DELAY_W = pfc_types#(CFG)::DELAY_W;
  localparam int unsigned M_W = pfc_types#(CFG)::M_W;
  localparam int unsigned T_W = pfc_types#(CFG)::T_W;
  localparam int unsigned STUB_DESC_DEPTH = 8;
  localparam int unsigned STUB_CMPL_DEPTH = 16;

  typedef pfc_types#(CFG)::desc_t desc_t;
  typedef pfc_types#(CFG)::cmpl_t cmpl_t;
  typedef pfc_types#(CFG)::tbl_row_t tbl_row_t;
  typedef pfc_types#(CFG)::tbl_code_t tbl_code_t;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // REGISTER OFFSETS
  localparam logic [15:0] R_ID = 16'h000;
  localparam logic [15:0] R_VERSION = 16'h004;
  localparam logic [15:0] R_BUILD0 = 16'h008;
  localparam logic [15:0] R_BUILD1 = 16'h00C;
  localparam logic [15:0] R_CTRL = 16'h010;
  localparam logic [15:0] R_DEC_CFG = 16'h014;
  localparam logic [15:0] R_IRQ_STATUS = 16'h020;
  localparam logic [15:0] R_IRQ_ENABLE = 16'h024;
  localparam logic [15:0] R_LAT_DEC = 16'h030;
  localparam logic [15:0] R_LAT_DEC_PORT = 16'h034;
  localparam logic [15:0] R_LAT_ENC = 16'h038;
  localparam logic [15:0] R_COUNTER0 = 16'h100;
  localparam logic [15:0] R_ENC_DESC_LEN = 16'h200;
  localparam logic [15:0] R_ENC_DESC_PUSH = 16'h204;
  localparam logic [15:0] R_ENC_Q_STATUS = 16'h208;
  localparam logic [15:0] R_ENC_CMPL_W0 = 16'h210;
  localparam logic [15:0] R_ENC_CMPL_W1 = 16'h214;
  localparam logic [15:0] R_ENC_CMPL_POP = 16'h21C;
  localparam logic [15:0] R_DEC_DESC_LEN = 16'h220;
  localparam logic [15:0] R_DEC_DESC_PUSH = 16'h224;
  localparam logic [15:0] R_DEC_Q_STATUS = 16'h228;
  localparam logic [15:0] R_DEC_CMPL_W0 = 16'h230;
  localparam logic [15:0] R_DEC_CMPL_W1 = 16'h234;
  localparam logic [15:0] R_DEC_CMPL_W2 = 16'h238;
  localparam logic [15:0] R_DEC_CMPL_W3 = 16'h23C;
  localparam logic [15:0] R_DEC_CMPL_POP = 16'h240;
  localparam logic [15:0] R_TBL_ADDR = 16'h300;
  localparam logic [15:0] R_TBL_DATA = 16'h304;
  localparam logic [15:0] R_TBL_COMMIT = 16'h308;
  localparam logic [15:0] R_TBL_STATUS = 16'h30C;
  localparam logic [15:0] R_BIST_CTRL = 16'h400;
  localparam logic [15:0] R_BIST_PRBS_SEED = 16'h404;
  localparam logic [15:0] R_BIST_MARKER = 16'h408;
  localparam logic [15:0] R_BIST_GNG_SEED = 16'h40C;
  localparam logic [15:0] R_BIST_LB_K = 16'h410;
  localparam logic [15:0] R_BIST_LB_KSIGMA = 16'h414;
  localparam logic [15:0] R_BIST_CLEAR = 16'h418;
  localparam logic [15:0] R_BIST_STATUS = 16'h41C;
  localparam logic [15:0] R_BIST_CRC_DEC = 16'h44C;

  localparam logic [15:0] ALL_REGS[30] = '{
      R_ID,
      R_VERSION,
      R_BUILD0,
      R_BUILD1,
      R_CTRL,
      R_DEC_CFG,
      R_IRQ_STATUS,
      R_IRQ_ENABLE,
      R_LAT_DEC,
      R_LAT_DEC_PORT,
      R_LAT_ENC,
      R_COUNTER0,
      R_ENC_DESC_LEN,
      R_ENC_DESC_PUSH,
      R_ENC_Q_STATUS,
      R_ENC_CMPL_W0,
      R_ENC_CMPL_W1,
      R_ENC_CMPL_POP,
      R_DEC_DESC_LEN,
      R_DEC_DESC_PUSH,
      R_DEC_Q_STATUS,
      R_DEC_CMPL_W0,
      R_DEC_CMPL_W1,
      R_DEC_CMPL_W2,
      R_DEC_CMPL_W3,
      R_DEC_CMPL_POP,
      R_TBL_ADDR,
      R_TBL_DATA,
      R_TBL_COMMIT,
      R_TBL_STATUS
  };

  // SIGNALS
  logic clk;
  logic rst_n;
  int unsigned edge_count;
  int unsigned checks;
  int unsigned write_checks;
  int unsigned read_checks;

  logic [15:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [15:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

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
  logic [1:0] slot_busy;
  logic [1:0] slot_valid;
  logic [1:0] slot_locked;
  logic [1:0][7:0] slot_generation;
  logic [4:0] rd_slot;
  logic [4:0][PHASE_W-1:0] rd_phase;
  tbl_row_t [4:0] rd_row;
  tbl_code_t [1:0] code;

  logic enc_srst;
  logic dec_srst;
  logic [PROC_W-1:0] dec_active;
  logic [OFS_W-1:0] dec_offset;
  logic irq;
  pfc_events_t events;

  typedef struct packed {
    logic [9:0]  ctrl;
    logic [30:0] prbs_seed;
    logic [15:0] marker;
    logic [31:0] gng_seed;
    logic [7:0]  lb_k;
    logic [15:0] lb_ksigma;
  } bist_regs_t;

  typedef struct packed {
    logic chk_in_frame;
    logic noise_ready;
    logic [47:0] bits;
    logic [47:0] errors;
    logic [47:0] frames;
    logic [31:0] ignored;
    logic [3:0][31:0] crc;
  } bist_inputs_t;

  bist_regs_t bist_out;
  bist_inputs_t bist_in;
  logic bist_gng_load;
  logic bist_clear;
  logic bist_snapshot;

  // DUT
  pfc_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (awaddr),
      .s_axil_awprot   (3'b000),
      .s_axil_awvalid  (awvalid),
      .s_axil_awready  (awready),
      .s_axil_wdata    (wdata),
      .s_axil_wstrb    (wstrb),
      .s_axil_wvalid   (wvalid),
      .s_axil_wready   (wready),
      .s_axil_bresp    (bresp),
      .s_axil_bvalid   (bvalid),
      .s_axil_bready   (bready),
      .s_axil_araddr   (araddr),
      .s_axil_arprot   (3'b000),
      .s_axil_arvalid  (arvalid),
      .s_axil_arready  (arready),
      .s_axil_rdata    (rdata),
      .s_axil_rresp    (rresp),
      .s_axil_rvalid   (rvalid),
      .s_axil_rready   (rready),
      .desc_push_valid (desc_push_valid),
      .desc_push_path  (desc_push_path),
      .desc_push       (desc_push),
      .desc_push_ok    (desc_push_ok),
      .cmpl_pop_valid  (cmpl_pop_valid),
      .cmpl_pop_path   (cmpl_pop_path),
      .enc_cmpl_head   (enc_cmpl_head),
      .enc_cmpl_ready  (enc_cmpl_ready),
      .dec_cmpl_head   (dec_cmpl_head),
      .dec_cmpl_ready  (dec_cmpl_ready),
      .enc_desc_level  (enc_desc_level),
      .dec_desc_level  (dec_desc_level),
      .enc_cmpl_free   (enc_cmpl_free),
      .dec_cmpl_free   (dec_cmpl_free),
      .tbl_wr_valid    (tbl_wr_valid),
      .tbl_wr_slot     (tbl_wr_slot),
      .tbl_wr_index    (tbl_wr_index),
      .tbl_wr_data     (tbl_wr_data),
      .tbl_commit_valid(tbl_commit_valid),
      .tbl_commit_slot (tbl_commit_slot),
      .tbl_error       (tbl_error),
      .tbl_rd_slot     (tbl_rd_slot),
      .tbl_rd_index    (tbl_rd_index),
      .tbl_rd_data     (tbl_rd_data),
      .slot_valid      (slot_valid),
      .slot_locked     (slot_locked),
      .slot_generation (slot_generation),
      .enc_srst        (enc_srst),
      .dec_srst        (dec_srst),
      .dec_active      (dec_active),
      .dec_offset      (dec_offset),
      .irq             (irq),
      .events          (events),
      .bist_prbs_en      (bist_out.ctrl[0]),
      .bist_chk_en       (bist_out.ctrl[1]),
      .bist_crc_en       (bist_out.ctrl[2]),
      .bist_lb_en        (bist_out.ctrl[3]),
      .bist_noise_en     (bist_out.ctrl[4]),
      .bist_prbs_sel     (bist_out.ctrl[9:8]),
      .bist_prbs_seed    (bist_out.prbs_seed),
      .bist_marker_period(bist_out.marker),
      .bist_gng_seed     (bist_out.gng_seed),
      .bist_gng_load     (bist_gng_load),
      .bist_lb_k         (bist_out.lb_k),
      .bist_lb_ksigma    (bist_out.lb_ksigma),
      .bist_clear        (bist_clear),
      .bist_snapshot     (bist_snapshot),
      .bist_chk_in_frame (bist_in.chk_in_frame),
      .bist_noise_ready  (bist_in.noise_ready),
      .bist_snap_bits    (bist_in.bits),
      .bist_snap_errors  (bist_in.errors),
      .bist_snap_frames  (bist_in.frames),
      .bist_snap_ignored (bist_in.ignored),
      .bist_snap_crc     (bist_in.crc)
  );

  assign bist_out.ctrl[7:5] = '0;

  pfc_tbl #(
      .CFG   (CFG),
      .NUM_RD(5)
  ) u_tbl (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbl_wr_valid    (tbl_wr_valid),
      .tbl_wr_slot     (tbl_wr_slot),
      .tbl_wr_index    (tbl_wr_index),
      .tbl_wr_data     (tbl_wr_data),
      .tbl_commit_valid(tbl_commit_valid),
      .tbl_commit_slot (tbl_commit_slot),
      .tbl_error       (tbl_error),
      .tbl_rd_slot     (tbl_rd_slot),
      .tbl_rd_index    (tbl_rd_index),
      .tbl_rd_data     (tbl_rd_data),
      .slot_busy       (slot_busy),
      .slot_valid      (slot_valid),
      .slot_locked     (slot_locked),
      .slot_generation (slot_generation),
      .rd_slot         (rd_slot),
      .rd_phase        (rd_phase),
      .rd_row          (rd_row),
      .code            (code)
  );

  assign rd_slot  = '0;
  assign rd_phase = '0;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (edge_count > WATCHDOG) $fatal(1, "tb_pfc_regs: watchdog at edge %0d", edge_count);
  end

  // STUB SCHEDULER
  // Descriptor queues with a fixed depth that drain at random, completion
  // queues filled at random by the testbench, and a random refusal.
  int unsigned stub_desc_count[2];
  cmpl_t stub_cmpl[2][$];
  desc_t stub_accepted[$];
  bit stub_refuse;
  int unsigned stub_refuse_pct;
  int unsigned stub_cmpl_pct;

  function automatic cmpl_t random_record();
    cmpl_t record;
    record = '0;
    record.tag = 16'($urandom());
    record.status = pfc_status_t'(12'($urandom()) | 12'h001);
    record.steps = $urandom();
    record.corrected = $urandom();
    record.unsat = $urandom();
    return record;
  endfunction

  task automatic drive_stub();
    stub_refuse = $urandom_range(0, 99) < stub_refuse_pct;
    enc_cmpl_ready = stub_cmpl[0].size() != 0;
    dec_cmpl_ready = stub_cmpl[1].size() != 0;
    enc_cmpl_head = enc_cmpl_ready ? stub_cmpl[0][0] : random_record();
    dec_cmpl_head = dec_cmpl_ready ? stub_cmpl[1][0] : random_record();
    enc_desc_level = 8'(stub_desc_count[0]);
    dec_desc_level = 8'(stub_desc_count[1]);
    enc_cmpl_free = 8'(STUB_CMPL_DEPTH - stub_cmpl[0].size());
    dec_cmpl_free = 8'(STUB_CMPL_DEPTH - stub_cmpl[1].size());
  endtask

  // The stub answers combinationally from the path the DUT presents.
  always_comb begin
    desc_push_ok = !stub_refuse && stub_desc_count[desc_push_path] < STUB_DESC_DEPTH;
  end

  // SNAPSHOT OF ONE EDGE
  typedef struct {
    pfc_events_t events;
    logic push_valid;
    logic push_path;
    desc_t push;
    logic push_ok;
    logic pop_valid;
    logic pop_path;
    cmpl_t head[2];
    logic head_ready[2];
    logic [7:0] desc_level[2];
    logic [7:0] cmpl_free[2];
    logic [1:0] busy;
    logic rst_n;
    logic irq;
    logic enc_srst;
    logic dec_srst;
    logic [PROC_W-1:0] dec_active;
    logic [OFS_W-1:0] dec_offset;
    bist_regs_t bist_out;
    bist_inputs_t bist_in;
    logic bist_gng_load;
    logic bist_clear;
    logic bist_snapshot;
  } snapshot_t;

  // MODEL STATE
  typedef struct {
    logic [1:0] ctrl;
    logic [7:0] active;
    logic [4:0] offset;
    logic [IRQ_W-1:0] irq_status;
    logic [IRQ_W-1:0] irq_enable;
    logic [31:0] counter[NUM_CNT];
    logic [23:0] desc_len[2];
    logic tbl_slot;
    logic [15:0] tbl_index;
    logic slot_valid[2];
    logic [7:0] generation[2];
    bist_regs_t bist;
    logic bist_load;  // an accepted CTRL or GNG seed write at the edge before
  } model_t;

  model_t model;
  logic [31:0] table_words[2][int unsigned];

  task automatic model_reset();
    model.ctrl = '0;
    model.active = 8'(CFG.num_proc);
    model.offset = 5'd1;
    model.irq_status = '0;
    model.irq_enable = '0;
    for (int index = 0; index < NUM_CNT; index++) model.counter[index] = '0;
    model.desc_len   = '{default: '0};
    model.tbl_slot   = 1'b0;
    model.tbl_index  = '0;
    model.slot_valid = '{default: 1'b0};
    model.generation = '{default: 8'd0};
    model.bist = '{ctrl: 10'h300, prbs_seed: 31'h1, marker: '0, gng_seed: 32'h1, lb_k: 8'h40,
                   lb_ksigma: '0};
    model.bist_load = 1'b0;
  endtask

  // Stored-bit mask of a table word index, 0 for a reserved index.
  function automatic logic [31:0] index_mask(logic [15:0] index);
    logic [31:0] byte_mask;
    byte_mask = '0;
    for (int field = 0; field < 4; field++) byte_mask[8*field+:8] = 8'((1 << DELAY_W) - 1);
    if (index == 16'h000) return 32'((1 << M_W) - 1) | (32'((1 << T_W) - 1) << 8);
    if (index == 16'h001) return 32'h0000_ffff;
    if (index >= 16'h100 && index < 16'(16'h100 + 4 * T_MAX)) begin
      if (index[1:0] <= 2'd1) return byte_mask;
      if (index[1:0] == 2'd2) return 32'h0000_01ff;
      return '0;
    end
    if (index >= 16'h400 && index < 16'(16'h400 + 4 * T_MAX)) begin
      if (32'(index[1:0]) >= (M_MAX + 31) / 32) return '0;
      return (M_MAX >= 32) ? 32'hffff_ffff : 32'((64'd1 << M_MAX) - 1);
    end
    if (index >= 16'h800 && index < 16'(16'h800 + 8 * T_MAX)) return 32'h007f_7fff;
    return '0;
  endfunction

  function automatic bit is_counter(logic [15:0] addr);
    return addr >= R_COUNTER0 && addr < 16'(R_COUNTER0 + 4 * NUM_CNT) && addr[1:0] == 2'b00;
  endfunction

  // Expected read of addr at an edge, from the state before that edge.
  // A table word that was never written reads as unknown and is not checked.
  function automatic logic [33:0] model_read(logic [15:0] addr, snapshot_t snap, output bit known);
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned table_key;
    known = 1'b1;
    data  = '0;
    resp  = OKAY;
    case (addr)
      R_ID: data = 32'h5046_4543;
      R_VERSION: data = 32'h0001_0000;
      R_BUILD0: data = {8'(CFG.t_max), 8'(CFG.m_max), 8'(CFG.num_proc), 8'(CFG.lanes)};
      R_BUILD1:
      data = {
        8'(CFG.cmpl_depth), 8'(CFG.dec_desc_depth), 8'(CFG.enc_desc_depth), 8'(CFG.n_pre_banks)
      };
      R_CTRL: data = 32'(model.ctrl);
      R_DEC_CFG: data = {19'b0, model.offset, model.active};
      R_IRQ_STATUS: data = 32'(model.irq_status);
      R_IRQ_ENABLE: data = 32'(model.irq_enable);
      R_LAT_DEC: data = L_HEAD + CFG.num_proc * (CFG.m_max + P_PROC) + L_TAIL;
      R_LAT_DEC_PORT: data = D_RX + L_HEAD + CFG.num_proc * (CFG.m_max + P_PROC) + L_TAIL + D_OUT;
      R_LAT_ENC: data = LAT_ENC;
      R_ENC_DESC_LEN: data = 32'(model.desc_len[0]);
      R_DEC_DESC_LEN: data = 32'(model.desc_len[1]);
      R_ENC_Q_STATUS: data = {15'b0, snap.head_ready[0], snap.cmpl_free[0], snap.desc_level[0]};
      R_DEC_Q_STATUS: data = {15'b0, snap.head_ready[1], snap.cmpl_free[1], snap.desc_level[1]};
      R_ENC_CMPL_W0:
      data = snap.head_ready[0] ? {snap.head[0].tag, 4'b0, 12'(snap.head[0].status)} : '0;
      R_ENC_CMPL_W1: data = snap.head_ready[0] ? snap.head[0].steps : '0;
      R_DEC_CMPL_W0:
      data = snap.head_ready[1] ? {snap.head[1].tag, 4'b0, 12'(snap.head[1].status)} : '0;
      R_DEC_CMPL_W1: data = snap.head_ready[1] ? snap.head[1].steps : '0;
      R_DEC_CMPL_W2: data = snap.head_ready[1] ? snap.head[1].corrected : '0;
      R_DEC_CMPL_W3: data = snap.head_ready[1] ? snap.head[1].unsat : '0;
      R_TBL_ADDR: data = {15'b0, model.tbl_slot, model.tbl_index};
      R_TBL_DATA: begin
        table_key = 32'(model.tbl_index);
        if (index_mask(model.tbl_index) == '0) data = '0;
        else if (table_words[model.tbl_slot].exists(table_key))
          data = table_words[model.tbl_slot][table_key];
        else known = 1'b0;
      end
      R_TBL_STATUS:
      data = {
        8'b0,
        model.generation[1],
        model.generation[0],
        4'b0,
        snap.busy,
        model.slot_valid[1],
        model.slot_valid[0]
      };
      R_BIST_CTRL: data = 32'(model.bist.ctrl);
      R_BIST_PRBS_SEED: data = 32'(model.bist.prbs_seed);
      R_BIST_MARKER: data = 32'(model.bist.marker);
      R_BIST_GNG_SEED: data = model.bist.gng_seed;
      R_BIST_LB_K: data = 32'(model.bist.lb_k);
      R_BIST_LB_KSIGMA: data = 32'(model.bist.lb_ksigma);
      R_BIST_STATUS: data = {30'b0, snap.bist_in.noise_ready, snap.bist_in.chk_in_frame};
      16'h420: data = snap.bist_in.bits[31:0];
      16'h424: data = 32'(snap.bist_in.bits[47:32]);
      16'h428: data = snap.bist_in.errors[31:0];
      16'h42C: data = 32'(snap.bist_in.errors[47:32]);
      16'h430: data = snap.bist_in.frames[31:0];
      16'h434: data = 32'(snap.bist_in.frames[47:32]);
      16'h438: data = snap.bist_in.ignored;
      16'h440: data = snap.bist_in.crc[0];
      16'h444: data = snap.bist_in.crc[1];
      16'h448: data = snap.bist_in.crc[2];
      R_BIST_CRC_DEC: data = snap.bist_in.crc[3];
      default: begin
        if (is_counter(addr)) data = model.counter[(addr-R_COUNTER0)>>2];
        else resp = SLVERR;
      end
    endcase
    return {resp, data};
  endfunction

  // Apply one edge: the write executed at it (if any), the read executed at
  // it (for the table index) and the event pulses. Returns the expected
  // write response and checks the requests the DUT made toward the stubs.
  function automatic logic [1:0] model_edge(bit write, logic [15:0] addr, logic [31:0] data,
                                            logic [3:0] strb, bit read, logic [15:0] raddr,
                                            snapshot_t snap, output string problem);
    logic [1:0] resp;
    logic [NUM_CNT-1:0] pulse;
    logic [NUM_CNT-1:0] clear;
    logic [IRQ_W-1:0] w1c;
    bit expect_push;
    bit expect_pop;
    bit table_step_write;
    bit table_step_read;
    bit set_index;
    logic [15:0] new_index;
    logic new_slot;
    bit expect_clear;
    bit load_next;
    desc_t expected_desc;
    logic slot;

    problem = "";
    resp = SLVERR;
    pulse = snap.events.pulse;
    clear = '0;
    w1c = '0;
    expect_push = 1'b0;
    expect_pop = 1'b0;
    table_step_write = 1'b0;
    table_step_read = read && raddr == R_TBL_DATA;
    set_index = 1'b0;
    new_index = model.tbl_index;
    new_slot = model.tbl_slot;
    expect_clear = 1'b0;
    load_next = 1'b0;

    if (write && strb == 4'hF) begin
      case (addr)
        R_CTRL: begin
          model.ctrl = data[1:0];
          resp = OKAY;
        end
        R_DEC_CFG: begin
          if (data[7:0] != 0 && data[7:0] <= CFG.num_proc) begin
            model.active = data[7:0];
            model.offset = data[12:8];
            resp = OKAY;
          end
        end
        R_IRQ_STATUS: begin
          w1c  = data[IRQ_W-1:0];
          resp = OKAY;
        end
        R_IRQ_ENABLE: begin
          model.irq_enable = data[IRQ_W-1:0];
          resp = OKAY;
        end
        R_ENC_DESC_LEN, R_DEC_DESC_LEN: begin
          model.desc_len[addr==R_DEC_DESC_LEN] = data[23:0];
          resp = OKAY;
        end
        R_ENC_DESC_PUSH, R_DEC_DESC_PUSH: begin
          bit path;
          bit allowed;
          path = addr == R_DEC_DESC_PUSH;
          slot = data[0];
          allowed = model.desc_len[path] != 0 && !model.ctrl[path] && model.slot_valid[slot];
          expect_push = allowed;
          expected_desc = '0;
          expected_desc.slot = slot;
          expected_desc.rate = pfc_rate_e'(data[2:1]);
          expected_desc.term = data[3];
          expected_desc.length = model.desc_len[path];
          expected_desc.tag = data[31:16];
          if (allowed && snap.push_ok) resp = OKAY;
          else pulse[CNT_DESC_REFUSED] = 1'b1;
          if (allowed && (!snap.push_valid || snap.push_path != path || snap.push != expected_desc))
            problem = $sformatf(
                "push expected path %0d %p got valid %0b path %0d %p",
                path,
                expected_desc,
                snap.push_valid,
                snap.push_path,
                snap.push
            );
        end
        R_ENC_CMPL_POP, R_DEC_CMPL_POP: begin
          bit path;
          path = addr == R_DEC_CMPL_POP;
          expect_pop = snap.head_ready[path];
          if (expect_pop) resp = OKAY;
          if (expect_pop && (!snap.pop_valid || snap.pop_path != path))
            problem = $sformatf("pop expected on path %0d", path);
        end
        R_TBL_ADDR: begin
          set_index = 1'b1;
          new_slot = data[16];
          new_index = data[15:0];
          resp = OKAY;
        end
        R_TBL_DATA: begin
          table_step_write = 1'b1;
          if (!snap.busy[model.tbl_slot] && index_mask(model.tbl_index) != '0) begin
            table_words[model.tbl_slot][32'(model.tbl_index)] = data & index_mask(model.tbl_index);
            model.slot_valid[model.tbl_slot] = 1'b0;
            resp = OKAY;
          end else begin
            pulse[CNT_SLOT_LOCKED] = 1'b1;
          end
        end
        R_TBL_COMMIT: begin
          slot = data[0];
          if (!snap.busy[slot]) begin
            model.slot_valid[slot] = 1'b1;
            model.generation[slot] = model.generation[slot] + 8'd1;
            resp = OKAY;
          end else begin
            pulse[CNT_SLOT_LOCKED] = 1'b1;
          end
        end
        R_BIST_CTRL, R_BIST_PRBS_SEED, R_BIST_MARKER, R_BIST_GNG_SEED, R_BIST_LB_K,
            R_BIST_LB_KSIGMA: begin
          // Test-path settings take writes only with both paths in soft reset.
          if (model.ctrl == 2'b11) begin
            resp = OKAY;
            case (addr)
              R_BIST_CTRL: model.bist.ctrl = {data[9:8], 3'b0, data[4:0]};
              R_BIST_PRBS_SEED: model.bist.prbs_seed = data[30:0];
              R_BIST_MARKER: model.bist.marker = data[15:0];
              R_BIST_GNG_SEED: model.bist.gng_seed = data;
              R_BIST_LB_K: model.bist.lb_k = data[7:0];
              default: model.bist.lb_ksigma = data[15:0];
            endcase
            load_next = addr == R_BIST_CTRL || addr == R_BIST_GNG_SEED;
          end
        end
        R_BIST_CLEAR: begin
          expect_clear = 1'b1;
          resp = OKAY;
        end
        default: begin
          if (is_counter(addr)) begin
            clear[(addr-R_COUNTER0)>>2] = 1'b1;
            resp = OKAY;
          end
        end
      endcase
    end

    if (!expect_push && snap.push_valid) problem = "unexpected descriptor push";
    if (snap.bist_clear !== expect_clear) problem = "BIST_CLEAR pulse differs";
    if (snap.bist_snapshot !== (read && raddr == R_BIST_STATUS)) problem = "snapshot pulse differs";
    if (snap.bist_gng_load !== model.bist_load) problem = "noise generator load differs";
    model.bist_load = load_next;
    if (!expect_pop && snap.pop_valid) problem = "unexpected completion pop";

    // Table index
    if (set_index) begin
      model.tbl_slot  = new_slot;
      model.tbl_index = new_index;
    end else begin
      model.tbl_index = model.tbl_index + 16'(table_step_write) + 16'(table_step_read);
    end

    // Counters and interrupt status
    for (int index = 0; index < NUM_CNT; index++) begin
      logic [31:0] amount;
      amount = (index == CNT_CORRECTED) ? snap.events.corrected_amount :
               (index == CNT_UNSAT) ? snap.events.unsat_amount :
               (index == CNT_DEC_SHORT && snap.events.dec_short_two) ? 32'd2 : 32'd1;
      if (clear[index]) model.counter[index] = '0;
      if (pulse[index]) model.counter[index] = model.counter[index] + amount;
    end
    model.irq_status = (model.irq_status & ~w1c) | pulse[IRQ_W-1:0];
    return resp;
  endfunction

  // AXI MASTER
  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int unsigned aw_delay;
    int unsigned w_delay;
  } write_req_t;

  typedef struct {
    logic [15:0] addr;
    int unsigned delay;
  } read_req_t;

  write_req_t aw_queue[$];
  write_req_t w_queue[$];
  write_req_t write_pending[$];
  read_req_t ar_queue[$];
  read_req_t read_pending[$];
  int unsigned aw_wait;
  int unsigned w_wait;
  int unsigned ar_wait;
  bit model_on;
  int unsigned bready_pct;
  int unsigned rready_pct;
  int unsigned event_pct;
  int unsigned writes_done;
  int unsigned reads_done;
  int unsigned writes_issued;
  int unsigned reads_issued;
  logic [1:0] last_bresp;
  logic [31:0] last_rdata;
  logic [1:0] last_rresp;

  // Values seen by the edge that follows the current negative edge
  bit sample_aw;
  bit sample_w;
  bit sample_b;
  bit sample_ar;
  bit sample_r;
  logic [1:0] sample_bresp;
  logic [31:0] sample_rdata;
  logic [1:0] sample_rresp;
  snapshot_t sample_snap;
  snapshot_t previous_snap;
  bit previous_valid;
  bit sample_valid;

  task automatic queue_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                             int unsigned aw_delay = 0, int unsigned w_delay = 0);
    write_req_t request;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    request.aw_delay = aw_delay;
    request.w_delay = w_delay;
    aw_queue.push_back(request);
    w_queue.push_back(request);
    write_pending.push_back(request);
    writes_issued++;
  endtask

  task automatic queue_read(logic [15:0] addr, int unsigned delay = 0);
    read_req_t request;
    request.addr  = addr;
    request.delay = delay;
    ar_queue.push_back(request);
    read_pending.push_back(request);
    reads_issued++;
  endtask

  task automatic wait_idle();
    while (writes_done != writes_issued || reads_done != reads_issued) @(negedge clk);
    repeat (3) @(negedge clk);
  endtask

  task automatic write_now(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    queue_write(addr, data, strb);
    wait_idle();
  endtask

  task automatic read_now(logic [15:0] addr, output logic [31:0] data);
    queue_read(addr);
    wait_idle();
    data = last_rdata;
  endtask

  // Engine, run once per cycle at the falling edge. It accounts the edge
  // just passed, runs the model one edge behind (a response at edge k marks
  // execution at edge k-1), then drives the next edge.
  task automatic engine_step();
    bit write_exec;
    bit read_exec;
    write_req_t write_req;
    read_req_t read_req;
    logic [1:0] expected_bresp;
    string problem;

    // Handshakes of the edge just passed
    write_exec = 1'b0;
    read_exec  = 1'b0;
    if (sample_aw && aw_queue.size() != 0) begin
      void'(aw_queue.pop_front());
      aw_wait = aw_queue.size() != 0 ? aw_queue[0].aw_delay : 0;
    end
    if (sample_w && w_queue.size() != 0) begin
      void'(w_queue.pop_front());
      w_wait = w_queue.size() != 0 ? w_queue[0].w_delay : 0;
    end
    if (sample_ar && ar_queue.size() != 0) begin
      void'(ar_queue.pop_front());
      ar_wait = ar_queue.size() != 0 ? ar_queue[0].delay : 0;
    end
    if (sample_b && write_pending.size() != 0) begin
      write_req  = write_pending.pop_front();
      write_exec = 1'b1;
      writes_done++;
      last_bresp = sample_bresp;
    end
    if (sample_r && read_pending.size() != 0) begin
      read_req  = read_pending.pop_front();
      read_exec = 1'b1;
      reads_done++;
      last_rdata = sample_rdata;
      last_rresp = sample_rresp;
    end

    // Stub scheduler state at the edge just passed
    if (sample_snap.push_valid && sample_snap.push_ok) begin
      stub_desc_count[sample_snap.push_path]++;
      stub_accepted.push_back(sample_snap.push);
    end
    if (sample_snap.pop_valid) void'(stub_cmpl[sample_snap.pop_path].pop_front());
    for (int path = 0; path < 2; path++) begin
      if (stub_desc_count[path] != 0 && $urandom_range(0, 9) == 0) stub_desc_count[path]--;
      if (stub_cmpl[path].size() < STUB_CMPL_DEPTH && $urandom_range(0, 99) < stub_cmpl_pct)
        stub_cmpl[path].push_back(random_record());
    end

    // Outputs in reset
    if (!sample_snap.rst_n && (sample_snap.irq !== 1'b0 || sample_snap.enc_srst !== 1'b0 ||
                               sample_snap.dec_srst !== 1'b0))
      $fatal(1, "tb_pfc_regs: seed %0h edge %0d control output set during reset", SEED,
             edge_count);

    // Model, one edge behind
    if (model_on && previous_valid && !previous_snap.rst_n) model_reset();
    if (model_on && previous_valid && previous_snap.rst_n) begin
      logic [33:0] expected;
      bit known;
      // irq is registered, so the edge just passed shows the state the
      // model holds now.
      if (sample_snap.rst_n && sample_snap.irq !== |(model.irq_status & model.irq_enable))
        $fatal(
            1,
            "tb_pfc_regs: seed %0h edge %0d irq expected %0b got %0b",
            SEED,
            edge_count,
            |(model.irq_status & model.irq_enable),
            sample_snap.irq
        );
      if (previous_snap.enc_srst !== model.ctrl[0] || previous_snap.dec_srst !== model.ctrl[1] ||
          previous_snap.dec_active !== PROC_W'(model.active) ||
          previous_snap.dec_offset !== model.offset || previous_snap.bist_out !== model.bist)
        $fatal(
            1,
            "tb_pfc_regs: seed %0h edge %0d control outputs differ from CTRL, DEC_CFG or the test-path registers",
            SEED,
            edge_count - 1
        );
      if (read_exec) begin
        expected = model_read(read_req.addr, previous_snap, known);
        if (sample_rresp !== expected[33:32] || (known && sample_rdata !== expected[31:0]))
          $fatal(
              1,
              "tb_pfc_regs: seed %0h edge %0d read %h expected %h/%0d got %h/%0d",
              SEED,
              edge_count - 1,
              read_req.addr,
              expected[31:0],
              expected[33:32],
              sample_rdata,
              sample_rresp
          );
        read_checks++;
      end
      expected_bresp = model_edge(
          write_exec,
          write_req.addr,
          write_req.data,
          write_req.strb,
          read_exec,
          read_req.addr,
          previous_snap,
          problem
      );
      if (problem != "")
        $fatal(
            1,
            "tb_pfc_regs: seed %0h edge %0d write %h: %s",
            SEED,
            edge_count - 1,
            write_req.addr,
            problem
        );
      if (write_exec) begin
        if (sample_bresp !== expected_bresp)
          $fatal(
              1,
              "tb_pfc_regs: seed %0h edge %0d write %h data %h strb %h expected %0d got %0d",
              SEED,
              edge_count - 1,
              write_req.addr,
              write_req.data,
              write_req.strb,
              expected_bresp,
              sample_bresp
          );
        write_checks++;
      end
    end
    previous_snap = sample_snap;
    previous_valid = sample_valid;

    // Drive the next edge
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    if (aw_queue.size() != 0) begin
      if (aw_wait != 0) aw_wait--;
      else begin
        awvalid = 1'b1;
        awaddr  = aw_queue[0].addr;
      end
    end
    if (w_queue.size() != 0) begin
      if (w_wait != 0) w_wait--;
      else begin
        wvalid = 1'b1;
        wdata  = w_queue[0].data;
        wstrb  = w_queue[0].strb;
      end
    end
    if (ar_queue.size() != 0) begin
      if (ar_wait != 0) ar_wait--;
      else begin
        arvalid = 1'b1;
        araddr  = ar_queue[0].addr;
      end
    end
    bready = $urandom_range(0, 99) < bready_pct;
    rready = $urandom_range(0, 99) < rready_pct;

    events = '0;
    for (int index = 0; index < NUM_CNT; index++)
      events.pulse[index] = $urandom_range(0, 999) < event_pct;
    events.corrected_amount = $urandom_range(0, 3) == 0 ? $urandom() : 32'($urandom_range(0, 70));
    events.unsat_amount = 32'($urandom_range(0, 40));
    events.dec_short_two = $urandom_range(0, 3) == 0;
    bist_in.chk_in_frame = 1'($urandom());
    bist_in.noise_ready = 1'($urandom());
    bist_in.bits = {16'($urandom()), $urandom()};
    bist_in.errors = {16'($urandom()), $urandom()};
    bist_in.frames = {16'($urandom()), $urandom()};
    bist_in.ignored = $urandom();
    for (int index = 0; index < 4; index++) bist_in.crc[index] = $urandom();
    drive_stub();
  endtask

  // Sample what the coming edge will see, after the drivers settle.
  task automatic sample_edge();
    sample_valid = 1'b1;
    sample_aw = awvalid && awready;
    sample_w = wvalid && wready;
    sample_ar = arvalid && arready;
    sample_b = bvalid && bready;
    sample_r = rvalid && rready;
    sample_bresp = bresp;
    sample_rdata = rdata;
    sample_rresp = rresp;
    sample_snap.events = events;
    sample_snap.push_valid = desc_push_valid;
    sample_snap.push_path = desc_push_path;
    sample_snap.push = desc_push;
    sample_snap.push_ok = desc_push_ok;
    sample_snap.pop_valid = cmpl_pop_valid;
    sample_snap.pop_path = cmpl_pop_path;
    sample_snap.head[0] = enc_cmpl_head;
    sample_snap.head[1] = dec_cmpl_head;
    sample_snap.head_ready[0] = enc_cmpl_ready;
    sample_snap.head_ready[1] = dec_cmpl_ready;
    sample_snap.desc_level[0] = enc_desc_level;
    sample_snap.desc_level[1] = dec_desc_level;
    sample_snap.cmpl_free[0] = enc_cmpl_free;
    sample_snap.cmpl_free[1] = dec_cmpl_free;
    sample_snap.busy = slot_busy;
    sample_snap.rst_n = rst_n;
    sample_snap.irq = irq;
    sample_snap.enc_srst = enc_srst;
    sample_snap.dec_srst = dec_srst;
    sample_snap.dec_active = dec_active;
    sample_snap.dec_offset = dec_offset;
    sample_snap.bist_out = bist_out;
    sample_snap.bist_in = bist_in;
    sample_snap.bist_gng_load = bist_gng_load;
    sample_snap.bist_clear = bist_clear;
    sample_snap.bist_snapshot = bist_snapshot;
  endtask

  bit engine_on;

  always @(negedge clk) begin
    if (engine_on) begin
      engine_step();
      #1 sample_edge();
    end
  end

  // AXI checks on the DUT side
  logic [1:0] held_bresp;
  logic [31:0] held_rdata;
  logic held_b;
  logic held_r;
  always @(posedge clk) begin
    if (rst_n) begin
      if (held_b && (!bvalid || bresp !== held_bresp))
        $fatal(
            1, "tb_pfc_regs: seed %0h edge %0d B dropped or changed while stalled", SEED, edge_count
        );
      if (held_r && (!rvalid || rdata !== held_rdata))
        $fatal(
            1, "tb_pfc_regs: seed %0h edge %0d R dropped or changed while stalled", SEED, edge_count
        );
    end
    held_b <= bvalid && !bready && rst_n;
    held_r <= rvalid && !rready && rst_n;
    held_bresp <= bresp;
    held_rdata <= rdata;
  end

  // TEST HELPERS
  task automatic expect_read(logic [15:0] addr, logic [31:0] data, logic [1:0] resp);
    logic [31:0] got;
    read_now(addr, got);
    if (got !== data || last_rresp !== resp)
      $fatal(
          1,
          "tb_pfc_regs: seed %0h read %h expected %h/%0d got %h/%0d",
          SEED,
          addr,
          data,
          resp,
          got,
          last_rresp
      );
    checks++;
  endtask

  task automatic expect_write(logic [15:0] addr, logic [31:0] data, logic [1:0] resp,
                              logic [3:0] strb = 4'hF);
    write_now(addr, data, strb);
    if (last_bresp !== resp)
      $fatal(
          1,
          "tb_pfc_regs: seed %0h write %h data %h expected %0d got %0d",
          SEED,
          addr,
          data,
          resp,
          last_bresp
      );
    checks++;
  endtask

  function automatic logic [15:0] random_addr();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (pick < 62) return ALL_REGS[$urandom_range(0, 29)];
    if (pick < 70) return 16'(R_BIST_CTRL + 4 * $urandom_range(0, (R_BIST_CRC_DEC - R_BIST_CTRL) / 4));
    if (pick < 85) return 16'(R_COUNTER0 + 4 * $urandom_range(0, NUM_CNT));
    if (pick < 95) return 16'($urandom_range(0, 16'h3ff));
    return 16'($urandom());
  endfunction

  function automatic logic [31:0] random_data(logic [15:0] addr);
    logic [31:0] data;
    data = $urandom();
    if (addr == R_DEC_CFG && $urandom_range(0, 1) == 1) data[7:0] = 8'($urandom_range(1, 12));
    if (addr == R_TBL_ADDR && $urandom_range(0, 1) == 1) data[15:0] = 16'($urandom_range(0, 12));
    if (addr == R_ENC_DESC_PUSH || addr == R_DEC_DESC_PUSH) data[0] = 1'($urandom_range(0, 1));
    if (addr == R_CTRL && $urandom_range(0, 3) != 0) data[1:0] = 2'b00;
    if (addr == R_CTRL && $urandom_range(0, 3) == 0) data[1:0] = 2'b11;
    return data;
  endfunction

  // Random traffic on both channels, every transfer checked by the model.
  task automatic random_traffic(int unsigned count, int unsigned max_delay);
    for (int step = 0; step < count; step++) begin
      logic [15:0] addr;
      addr = random_addr();
      if ($urandom_range(0, 1) == 1) begin
        queue_write(addr, random_data(addr), ($urandom_range(0, 19) == 0) ? 4'($urandom()) : 4'hF,
                    $urandom_range(0, max_delay), $urandom_range(0, max_delay));
      end else begin
        queue_read(addr, $urandom_range(0, max_delay));
      end
      // A slot is only marked busy while committed, as the scheduler does.
      if (step % 64 == 63) begin
        repeat (50) @(negedge clk);
        slot_busy = 2'($urandom()) & slot_valid;
      end
    end
    wait_idle();
  endtask

  // Fill the whole slot through TBL_ADDR and TBL_DATA with auto-increment.
  task automatic load_slot(logic slot);
    queue_write(R_TBL_ADDR, {15'b0, slot, 16'h000});
    queue_write(R_TBL_DATA, $urandom());
    queue_write(R_TBL_DATA, $urandom());
    queue_write(R_TBL_ADDR, {15'b0, slot, 16'h100});
    for (int word = 0; word < 4 * T_MAX; word++) queue_write(R_TBL_DATA, $urandom());
    queue_write(R_TBL_ADDR, {15'b0, slot, 16'h400});
    for (int word = 0; word < 4 * T_MAX; word++) queue_write(R_TBL_DATA, $urandom());
    queue_write(R_TBL_ADDR, {15'b0, slot, 16'h800});
    for (int word = 0; word < 8 * T_MAX; word++) queue_write(R_TBL_DATA, $urandom());
    wait_idle();
  endtask

  task automatic hard_reset(int unsigned cycles);
    @(posedge clk);
    #1 rst_n = 1'b0;
    slot_busy = '0;
    @(negedge clk);
    #2;
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    write_pending.delete();
    read_pending.delete();
    writes_done = 0;
    reads_done = 0;
    writes_issued = 0;
    reads_issued = 0;
    aw_wait = 0;
    w_wait = 0;
    ar_wait = 0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    stub_accepted.delete();
    stub_desc_count = '{default: 0};
    model_reset();
    previous_valid = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // TEST SEQUENCE
  initial begin
    void'($urandom(SEED));
    edge_count = 0;
    checks = 0;
    write_checks = 0;
    read_checks = 0;
    engine_on = 1'b0;
    model_on = 1'b1;
    bready_pct = 100;
    rready_pct = 100;
    event_pct = 0;
    stub_refuse_pct = 0;
    stub_cmpl_pct = 0;
    stub_desc_count = '{default: 0};
    stub_refuse = 1'b0;
    slot_busy = '0;
    awaddr = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    araddr = '0;
    arvalid = 1'b0;
    bready = 1'b1;
    rready = 1'b1;
    events = '0;
    bist_in = '0;
    writes_done = 0;
    reads_done = 0;
    writes_issued = 0;
    reads_issued = 0;
    aw_wait = 0;
    w_wait = 0;
    ar_wait = 0;
    previous_valid = 1'b0;
    sample_valid = 1'b0;
    held_b = 1'b0;
    held_r = 1'b0;
    model_reset();
    drive_stub();

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    engine_on = 1'b1;

    // Reset values and access types of every register
    foreach (ALL_REGS[index]) queue_read(ALL_REGS[index]);
    for (int counter = 0; counter < NUM_CNT; counter++) queue_read(16'(R_COUNTER0 + 4 * counter));
    wait_idle();
    expect_read(R_ID, 32'h5046_4543, OKAY);
    expect_read(R_DEC_CFG, 32'(CFG.num_proc) | 32'h100, OKAY);
    expect_read(R_ENC_DESC_PUSH, 32'h0, SLVERR);
    expect_read(R_TBL_COMMIT, 32'h0, SLVERR);
    expect_read(16'h018, 32'h0, SLVERR);
    expect_read(16'h002, 32'h0, SLVERR);
    expect_read(16'(R_COUNTER0 + 4 * NUM_CNT), 32'h0, SLVERR);
    expect_write(R_ID, 32'h1234, SLVERR);
    expect_write(R_LAT_DEC, 32'h1234, SLVERR);
    expect_write(R_TBL_STATUS, 32'h1234, SLVERR);
    expect_write(R_ENC_CMPL_W0, 32'h1234, SLVERR);
    expect_write(16'h0ffc, 32'h1234, SLVERR);

    // Test-path registers take writes only while both paths are held in soft reset
    expect_read(R_BIST_CTRL, 32'h300, OKAY);
    expect_read(R_BIST_LB_K, 32'h40, OKAY);
    expect_write(R_BIST_CTRL, 32'h1f, SLVERR);
    expect_write(R_CTRL, 32'h2, OKAY);
    expect_write(R_BIST_GNG_SEED, 32'h1234, SLVERR);
    expect_write(R_CTRL, 32'h3, OKAY);
    expect_write(R_BIST_CTRL, 32'hffff_ffff, OKAY);
    expect_read(R_BIST_CTRL, 32'h31f, OKAY);
    expect_write(R_BIST_GNG_SEED, 32'h1234, OKAY);
    expect_read(R_BIST_GNG_SEED, 32'h1234, OKAY);
    expect_write(R_BIST_STATUS, 32'h0, SLVERR);
    expect_write(R_BIST_CRC_DEC, 32'h0, SLVERR);
    expect_write(R_BIST_CLEAR, 32'h0, OKAY);
    expect_write(R_CTRL, 32'h0, OKAY);
    expect_write(R_BIST_CLEAR, 32'h0, OKAY);
    expect_write(R_BIST_LB_K, 32'h12, SLVERR);
    expect_read(R_BIST_LB_K, 32'h40, OKAY);
    expect_read(16'h43C, 32'h0, SLVERR);
    expect_read(R_ID, 32'h5046_4543, OKAY);
    foreach (ALL_REGS[index]) begin
      queue_write(ALL_REGS[index], 32'hffff_ffff);
      queue_read(ALL_REGS[index]);
      queue_write(ALL_REGS[index], 32'h0000_0000);
      queue_read(ALL_REGS[index]);
    end
    wait_idle();

    // Write strobes other than 0xF change nothing
    expect_write(R_ENC_DESC_LEN, 32'h0000_0123, OKAY);
    expect_write(R_ENC_DESC_LEN, 32'h0000_0456, SLVERR, 4'h7);
    expect_write(R_ENC_DESC_LEN, 32'h0000_0456, SLVERR, 4'h0);
    expect_read(R_ENC_DESC_LEN, 32'h0000_0123, OKAY);

    // DEC_CFG checks
    expect_write(R_DEC_CFG, 32'h0000_1f05, OKAY);
    expect_write(R_DEC_CFG, 32'h0000_0000, SLVERR);
    expect_write(R_DEC_CFG, 32'(CFG.num_proc + 1), SLVERR);
    expect_write(R_DEC_CFG, 32'h0000_00ff, SLVERR);
    expect_read(R_DEC_CFG, 32'h0000_1f05, OKAY);
    expect_write(R_DEC_CFG, 32'(CFG.num_proc), OKAY);

    // Back-to-back transfers on both channels at once
    for (int step = 0; step < 200; step++) begin
      queue_write(R_DEC_DESC_LEN, 32'(step));
      queue_read(R_DEC_DESC_LEN);
    end
    wait_idle();
    for (int step = 0; step < 200; step++) begin
      queue_write(R_IRQ_ENABLE, $urandom());
      queue_read(R_ENC_DESC_LEN);
    end
    wait_idle();

    // AW before W and W before AW
    queue_write(R_ENC_DESC_LEN, 32'h11, 4'hF, 0, 6);
    queue_write(R_ENC_DESC_LEN, 32'h22, 4'hF, 6, 0);
    queue_write(R_ENC_DESC_LEN, 32'h33, 4'hF, 0, 1);
    queue_write(R_ENC_DESC_LEN, 32'h44, 4'hF, 1, 0);
    wait_idle();
    expect_read(R_ENC_DESC_LEN, 32'h44, OKAY);

    // Counters and interrupts under heavy events
    event_pct = 300;
    expect_write(R_IRQ_ENABLE, 32'h0000_7fff, OKAY);
    for (int step = 0; step < 400; step++) begin
      int unsigned counter;
      counter = $urandom_range(0, NUM_CNT - 1);
      queue_write(16'(R_COUNTER0 + 4 * counter), $urandom());
      queue_read(16'(R_COUNTER0 + 4 * counter));
      queue_write(R_IRQ_STATUS, $urandom_range(0, 1) ? 32'hffff_ffff : $urandom());
      queue_read(R_IRQ_STATUS);
    end
    wait_idle();

    // Every cycle counts, so each clear meets an increment
    event_pct = 1000;
    for (int step = 0; step < 100; step++) begin
      queue_write(16'(R_COUNTER0 + 4 * $urandom_range(0, NUM_CNT - 1)), 32'h0);
      queue_write(R_IRQ_STATUS, 32'hffff_ffff);
      queue_read(R_IRQ_STATUS);
      queue_read(16'(R_COUNTER0 + 4 * $urandom_range(0, NUM_CNT - 1)));
    end
    wait_idle();
    event_pct = 0;
    wait_idle();
    for (int counter = 0; counter < NUM_CNT; counter++)
    queue_write(16'(R_COUNTER0 + 4 * counter), 32'h0);
    wait_idle();
    expect_write(R_IRQ_STATUS, 32'hffff_ffff, OKAY);
    expect_read(16'(R_COUNTER0 + 4 * CNT_UNSAT), 32'h0, OKAY);
    expect_read(R_IRQ_STATUS, 32'h0, OKAY);

    // Table window, then descriptor pushes against committed slots
    hard_reset(2);
    load_slot(1'b0);
    expect_read(R_TBL_STATUS, 32'h0000_0000, OKAY);
    expect_write(R_TBL_COMMIT, 32'h0, OKAY);
    expect_read(R_TBL_STATUS, 32'h0000_0101, OKAY);
    expect_write(R_TBL_ADDR, 32'h0000_0100, OKAY);
    for (int word = 0; word < 64; word++) queue_read(R_TBL_DATA);
    wait_idle();
    expect_read(R_TBL_ADDR, 32'h0000_0140, OKAY);
    expect_write(R_TBL_ADDR, 32'h0000_0103, OKAY);
    expect_write(R_TBL_DATA, 32'h1234_5678, SLVERR);
    expect_read(R_TBL_ADDR, 32'h0000_0104, OKAY);
    expect_read(R_TBL_STATUS, 32'h0000_0101, OKAY);
    // The load also refused the 64 reserved words 0x103 + 4 phi.
    expect_read(16'(R_COUNTER0 + 4 * CNT_SLOT_LOCKED), 32'(T_MAX + 1), OKAY);
    @(negedge clk);
    slot_busy = 2'b01;
    expect_write(R_TBL_DATA, 32'h1234_5678, SLVERR);
    expect_write(R_TBL_COMMIT, 32'h0, SLVERR);
    expect_read(R_TBL_STATUS, 32'h0000_0105, OKAY);
    expect_read(16'(R_COUNTER0 + 4 * CNT_SLOT_LOCKED), 32'(T_MAX + 3), OKAY);
    // Read and write of TBL_DATA in one cycle both use the old index.
    @(negedge clk);
    slot_busy = 2'b00;
    expect_write(R_TBL_ADDR, 32'h0000_0800, OKAY);
    queue_write(R_TBL_DATA, 32'h0055_1234);
    queue_read(R_TBL_DATA);
    wait_idle();
    expect_read(R_TBL_ADDR, 32'h0000_0802, OKAY);
    expect_read(R_TBL_STATUS, 32'h0000_0100, OKAY);
    expect_write(R_TBL_COMMIT, 32'h0, OKAY);
    load_slot(1'b1);
    expect_write(R_TBL_COMMIT, 32'h1, OKAY);
    expect_read(R_TBL_STATUS, 32'h0001_0203, OKAY);

    // Descriptor pushes, accepted and refused
    expect_write(R_ENC_DESC_LEN, 32'h0, OKAY);
    expect_write(R_ENC_DESC_PUSH, 32'habcd_000f, SLVERR);
    expect_write(R_ENC_DESC_LEN, 32'h00ff_ffff, OKAY);
    expect_write(R_ENC_DESC_PUSH, 32'habcd_000f, OKAY);
    if (stub_accepted.size() != 1 || stub_accepted[0].length != 24'hff_ffff ||
        stub_accepted[0].tag != 16'habcd || stub_accepted[0].term != 1'b1 ||
        stub_accepted[0].rate != RATE_4_5 || stub_accepted[0].slot != 1'b1)
      $fatal(1, "tb_pfc_regs: seed %0h accepted descriptor %p", SEED, stub_accepted[0]);
    expect_write(R_CTRL, 32'h1, OKAY);
    expect_write(R_ENC_DESC_PUSH, 32'h0001_0000, SLVERR);
    expect_write(R_CTRL, 32'h0, OKAY);
    expect_write(R_DEC_DESC_LEN, 32'h40, OKAY);
    expect_write(R_DEC_DESC_PUSH, 32'h0002_0002, OKAY);
    for (int step = 0; step < 12; step++) queue_write(R_DEC_DESC_PUSH, $urandom());
    wait_idle();
    stub_refuse_pct = 40;
    for (int step = 0; step < 100; step++) begin
      queue_write($urandom_range(0, 1) ? R_ENC_DESC_PUSH : R_DEC_DESC_PUSH, $urandom());
      queue_read($urandom_range(0, 1) ? R_ENC_Q_STATUS : R_DEC_Q_STATUS);
    end
    wait_idle();
    stub_refuse_pct = 0;

    // Completion pops with and without a ready record
    expect_write(R_ENC_CMPL_POP, 32'h0, SLVERR);
    expect_read(R_ENC_CMPL_W0, 32'h0, OKAY);
    stub_cmpl_pct = 20;
    for (int step = 0; step < 300; step++) begin
      queue_read($urandom_range(0, 1) ? R_DEC_CMPL_W0 : R_ENC_CMPL_W0);
      queue_read(16'(R_DEC_CMPL_W1 + 4 * $urandom_range(0, 2)));
      queue_write($urandom_range(0, 1) ? R_ENC_CMPL_POP : R_DEC_CMPL_POP, $urandom(), 4'hF,
                  $urandom_range(0, 3), 0);
    end
    wait_idle();

    // Random traffic with channel delays, events and refusals
    event_pct = 50;
    stub_refuse_pct = 20;
    random_traffic(6000, 3);
    random_traffic(6000, 0);

    // Response backpressure. Execution edges cannot be seen then, so only
    // constant registers are read and the written value is checked after.
    event_pct = 0;
    stub_refuse_pct = 0;
    wait_idle();
    model_on   = 1'b0;
    bready_pct = 40;
    rready_pct = 30;
    for (int step = 0; step < 500; step++) begin
      queue_write(R_ENC_DESC_LEN, 32'(step));
      queue_read(ALL_REGS[$urandom_range(0, 3)]);
    end
    wait_idle();
    bready_pct = 100;
    rready_pct = 100;
    wait_idle();
    previous_valid = 1'b0;
    model.desc_len[0] = 24'd499;
    model_on = 1'b1;
    expect_read(R_ENC_DESC_LEN, 32'd499, OKAY);

    // Hard reset under traffic, then an access in the first cycle after it
    event_pct = 50;
    random_traffic(50, 0);
    for (int step = 0; step < 20; step++) begin
      queue_write(R_DEC_DESC_LEN, $urandom());
      queue_read(R_IRQ_STATUS);
    end
    repeat (7) @(negedge clk);
    hard_reset(2);
    event_pct = 0;
    queue_write(R_ENC_DESC_LEN, 32'h77);
    queue_read(R_ENC_DESC_LEN);
    wait_idle();
    expect_read(R_ENC_DESC_LEN, 32'h77, OKAY);
    expect_read(R_TBL_STATUS, 32'h0, OKAY);
    expect_read(R_DEC_CFG, 32'(CFG.num_proc) | 32'h100, OKAY);

    if (write_checks < 5000 || read_checks < 5000)
      $fatal(1, "tb_pfc_regs: only %0d writes and %0d reads checked", write_checks, read_checks);
    $display("tb_pfc_regs: %0d writes, %0d reads and %0d directed checks", write_checks,
             read_checks, checks);
    $display("PASS tb_pfc_regs");
    $finish;
  end

endmodule
