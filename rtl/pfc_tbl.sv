// Two code slots with host write, commit and lock, read by row per phase.
module pfc_tbl #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t,
    parameter int unsigned NUM_RD = 5,
    localparam int unsigned PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Host window
    input  logic        tbl_wr_valid,
    input  logic        tbl_wr_slot,
    input  logic [15:0] tbl_wr_index,
    input  logic [31:0] tbl_wr_data,
    input  logic        tbl_commit_valid,
    input  logic        tbl_commit_slot,
    output logic        tbl_error,
    input  logic        tbl_rd_slot,
    input  logic [15:0] tbl_rd_index,
    output logic [31:0] tbl_rd_data,

    // Slot state
    input  logic [1:0]      slot_busy,
    output logic [1:0]      slot_valid,
    output logic [1:0]      slot_locked,
    output logic [1:0][7:0] slot_generation,

    // Readers
    input  logic      [NUM_RD-1:0]              rd_slot,
    input  logic      [NUM_RD-1:0][PHASE_W-1:0] rd_phase,
    output tbl_row_t  [NUM_RD-1:0]              rd_row,
    output tbl_code_t [       1:0]              code
);

  import pfc_pkg::*;

  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned M_MAX = CFG.m_max;
  localparam int unsigned DELAY_W = pfc_types#(CFG)::DELAY_W;
  localparam int unsigned M_W = pfc_types#(CFG)::M_W;
  localparam int unsigned T_W = pfc_types#(CFG)::T_W;
  localparam int unsigned TMASK_WORDS = (M_MAX + 31) / 32;
  localparam int unsigned TMASK_WORD_W = (M_MAX < 32) ? M_MAX : 32;
  localparam int unsigned WORD_SEL_W = clog2_min1(TMASK_WORDS);

  // WORD INDEX MAP
  localparam logic [15:0] IDX_PARAM = 16'h000;
  localparam logic [15:0] IDX_PUNCT = 16'h001;
  localparam logic [7:0] PAGE_PHASE = 8'h01;  // DELAY, FWD and TAIL
  localparam logic [7:0] PAGE_TMASK = 8'h04;
  localparam logic [6:0] PAGE_BANKMAP = 7'h04;  // index bits [15:9]
  localparam logic [1:0] SUB_DELAY = 2'd0;
  localparam logic [1:0] SUB_FWD = 2'd1;
  localparam logic [1:0] SUB_TAIL = 2'd2;

  typedef logic [3:0][DELAY_W-1:0] delay_set_t;
  typedef pfc_bank_entry_t [7:0] bankmap_row_t;

  typedef struct packed {
    logic               param;
    logic               punct;
    logic               delay;
    logic               fwd;
    logic               tail;
    logic               tmask;
    logic               bankmap;
    logic [PHASE_W-1:0] phase;
    logic [1:0]         word;     // TMASK word
    logic [2:0] access;           // BANKMAP access k
  } decode_t;

  // STORAGE
  // Table contents carry no reset. A slot is only read after a commit.
  logic [M_W-1:0] m_q[2];
  logic [T_W-1:0] t_q[2];
  logic [3:0][3:0] punct_q[2];
  delay_set_t delay_q[2][T_MAX];
  delay_set_t fwd_q[2][T_MAX];
  logic [TAIL_W-1:0] tail_q[2][T_MAX];
  logic [TMASK_WORDS-1:0][TMASK_WORD_W-1:0] tmask_q[2][T_MAX];
  bankmap_row_t bankmap_q[2][T_MAX];

  logic [1:0] valid_q;
  logic [1:0][7:0] generation_q;

  decode_t wr_decode;
  decode_t rd_decode;
  logic wr_reserved;
  logic wr_refused;
  logic wr_accept;
  logic commit_refused;
  logic commit_accept;

  // INDEX DECODE
  function automatic decode_t decode_index(input logic [15:0] index);
    decode_t result;
    logic [5:0] phase_field;
    logic phase_ok;
    logic bank_phase_ok;

    phase_field = index[7:2];
    phase_ok = 32'(phase_field) < T_MAX;
    bank_phase_ok = 32'(index[8:3]) < T_MAX;

    result = '0;
    result.param = index == IDX_PARAM;
    result.punct = index == IDX_PUNCT;
    result.delay = index[15:8] == PAGE_PHASE && phase_ok && index[1:0] == SUB_DELAY;
    result.fwd = index[15:8] == PAGE_PHASE && phase_ok && index[1:0] == SUB_FWD;
    result.tail = index[15:8] == PAGE_PHASE && phase_ok && index[1:0] == SUB_TAIL;
    result.tmask = index[15:8] == PAGE_TMASK && phase_ok && 32'(index[1:0]) < TMASK_WORDS;
    result.bankmap = index[15:9] == PAGE_BANKMAP && bank_phase_ok;
    result.phase = index[15:9] == PAGE_BANKMAP ? PHASE_W'(index[8:3]) : PHASE_W'(phase_field);
    result.word = index[1:0];
    result.access = index[2:0];
    return result;
  endfunction

  assign wr_decode = decode_index(tbl_wr_index);
  assign rd_decode = decode_index(tbl_rd_index);

  // WRITE AND COMMIT CHECKS
  assign wr_reserved = !(wr_decode.param || wr_decode.punct || wr_decode.delay || wr_decode.fwd ||
                         wr_decode.tail || wr_decode.tmask || wr_decode.bankmap);
  assign wr_refused = slot_busy[tbl_wr_slot] || wr_reserved;
  assign wr_accept = tbl_wr_valid && !wr_refused;
  assign commit_refused = slot_busy[tbl_commit_slot];
  assign commit_accept = tbl_commit_valid && !commit_refused;
  assign tbl_error = (tbl_wr_valid && wr_refused) || (tbl_commit_valid && commit_refused);

  // TABLE WRITE
  always_ff @(posedge clk) begin
    if (wr_accept) begin
      if (wr_decode.param) begin
        m_q[tbl_wr_slot] <= tbl_wr_data[M_W-1:0];
        t_q[tbl_wr_slot] <= tbl_wr_data[8+:T_W];
      end
      if (wr_decode.punct) begin
        punct_q[tbl_wr_slot] <= tbl_wr_data[15:0];
      end
      for (int term = 0; term < 4; term++) begin
        if (wr_decode.delay) begin
          delay_q[tbl_wr_slot][wr_decode.phase][term] <= tbl_wr_data[8*term+:DELAY_W];
        end
        if (wr_decode.fwd) begin
          fwd_q[tbl_wr_slot][wr_decode.phase][term] <= tbl_wr_data[8*term+:DELAY_W];
        end
      end
      if (wr_decode.tail) begin
        tail_q[tbl_wr_slot][wr_decode.phase] <= tbl_wr_data[TAIL_W-1:0];
      end
      if (wr_decode.bankmap) begin
        bankmap_q[tbl_wr_slot][wr_decode.phase][wr_decode.access] <= {
          tbl_wr_data[22:16], tbl_wr_data[14:12], tbl_wr_data[11:4], tbl_wr_data[3:0]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_accept && wr_decode.tmask) begin
      tmask_q[tbl_wr_slot][wr_decode.phase][wr_decode.word[WORD_SEL_W-1:0]] <=
          tbl_wr_data[TMASK_WORD_W-1:0];
    end
  end

  // SLOT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      generation_q <= '0;
    end else begin
      if (wr_accept) begin
        valid_q[tbl_wr_slot] <= 1'b0;
      end
      if (commit_accept) begin
        valid_q[tbl_commit_slot] <= 1'b1;
        generation_q[tbl_commit_slot] <= generation_q[tbl_commit_slot] + 8'd1;
      end
    end
  end

  assign slot_valid = valid_q;
  assign slot_locked = slot_busy;
  assign slot_generation = generation_q;

  // HOST READBACK
  always_comb begin
    tbl_rd_data = '0;
    if (rd_decode.param) begin
      tbl_rd_data[7:0]  = 8'(m_q[tbl_rd_slot]);
      tbl_rd_data[14:8] = 7'(t_q[tbl_rd_slot]);
    end
    if (rd_decode.punct) begin
      tbl_rd_data[15:0] = punct_q[tbl_rd_slot];
    end
    for (int term = 0; term < 4; term++) begin
      if (rd_decode.delay) begin
        tbl_rd_data[8*term+:8] = 8'(delay_q[tbl_rd_slot][rd_decode.phase][term]);
      end
      if (rd_decode.fwd) begin
        tbl_rd_data[8*term+:8] = 8'(fwd_q[tbl_rd_slot][rd_decode.phase][term]);
      end
    end
    if (rd_decode.tail) begin
      tbl_rd_data[TAIL_W-1:0] = tail_q[tbl_rd_slot][rd_decode.phase];
    end
    if (rd_decode.tmask) begin
      tbl_rd_data = 32'(tmask_q[tbl_rd_slot][rd_decode.phase][rd_decode.word[WORD_SEL_W-1:0]]);
    end
    if (rd_decode.bankmap) begin
      tbl_rd_data = bankmap_word(bankmap_q[tbl_rd_slot][rd_decode.phase][rd_decode.access]);
    end
  end

  function automatic logic [31:0] bankmap_word(input pfc_bank_entry_t entry);
    logic [31:0] word;
    word = '0;
    word[3:0] = entry.bank;
    word[11:4] = entry.base;
    word[14:12] = entry.log2_w;
    word[22:16] = entry.q;
    return word;
  endfunction

  // READ PORTS
  for (genvar port = 0; port < NUM_RD; port++) begin : g_reader
    always_ff @(posedge clk) begin
      rd_row[port].delay <= delay_q[rd_slot[port]][rd_phase[port]];
      rd_row[port].fwd <= fwd_q[rd_slot[port]][rd_phase[port]];
      rd_row[port].tail <= tail_q[rd_slot[port]][rd_phase[port]];
      rd_row[port].tmask <= tmask_q[rd_slot[port]][rd_phase[port]];
      rd_row[port].bankmap <= bankmap_q[rd_slot[port]][rd_phase[port]];
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_code
    assign code[slot].m = m_q[slot];
    assign code[slot].t = t_q[slot];
    assign code[slot].punct = punct_q[slot];
  end

  // ASSERTIONS
  a_locked_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_wr_valid && slot_busy[tbl_wr_slot] |-> tbl_error)
  else $error("pfc_tbl: write into locked slot %0d accepted", tbl_wr_slot);

  a_locked_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_commit_valid && slot_busy[tbl_commit_slot] |-> tbl_error)
  else $error("pfc_tbl: commit of locked slot %0d accepted", tbl_commit_slot);

  a_one_host_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_wr_valid && tbl_commit_valid))
  else $error("pfc_tbl: table write and commit in one cycle");

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_assert
    a_busy_is_valid :
    assert property (@(posedge clk) disable iff (!rst_n) slot_busy[slot] |-> valid_q[slot])
    else $error("pfc_tbl: slot %0d in use but not committed", slot);
  end

endmodule
