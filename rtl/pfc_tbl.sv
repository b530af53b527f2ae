// Two code slots with host write, commit and lock, their rows in one RAM copy per reader.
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

  typedef struct packed {
    logic               param;
    logic               punct;
    logic               delay;
    logic               fwd;
    logic               tail;
    logic               tmask;
    logic               bankmap;
    logic [PHASE_W-1:0] phase;
    logic [1:0]         word;       // TMASK word
    logic [2:0] access;             // BANKMAP access k
    logic [3:0]         host_word;  // word within the phase in the host copy
  } decode_t;

  // FIELDS PER READER
  typedef struct packed {
    logic delay;
    logic fwd;
    logic tail;
    logic tmask;
    logic bankmap;
  } fields_t;

  localparam fields_t FIELDS_TAIL = '{tail: 1'b1, default: 1'b0};
  localparam fields_t FIELDS_ENC = '{fwd: 1'b1, tmask: 1'b1, default: 1'b0};
  localparam fields_t FIELDS_CORE = '{delay: 1'b1, bankmap: 1'b1, default: 1'b0};
  localparam fields_t FIELDS_FWD = '{fwd: 1'b1, default: 1'b0};

  // Ports 0 to 4 are pfc_sched_enc, pfc_enc, pfc_rmrx, pfc_dec_core and
  // pfc_dout. Any further port gets every field.
  function automatic fields_t reader_fields(input int unsigned port);
    case (port)
      0, 2: return FIELDS_TAIL;
      1: return FIELDS_ENC;
      3: return FIELDS_CORE;
      4: return FIELDS_FWD;
      default: return '1;
    endcase
  endfunction

  // COPY ADDRESSES
  // The host copy keeps 16 words per slot and phase: DELAY, FWD and TAIL at
  // 0 to 2, TMASK at 4 to 7 and BANKMAP at 8 to 15.
  localparam int unsigned ROW_W = PHASE_W + 1;
  localparam int unsigned HOST_ADDR_W = clog2_min1(T_MAX) + 5;

  // PARAMETERS AND PATTERNS
  // Table contents carry no reset. A slot is only read after a commit.
  logic [M_W-1:0] m_q[2];
  logic [T_W-1:0] t_q[2];
  logic [3:0][3:0] punct_q[2];

  logic [1:0] valid_q;
  logic [1:0][7:0] generation_q;

  decode_t wr_decode;
  // verilator lint_off UNUSEDSIGNAL
  // The read side takes the TMASK word and BANKMAP access through host_word.
  decode_t rd_decode;
  // verilator lint_on UNUSEDSIGNAL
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
    if (result.fwd) result.host_word = 4'd1;
    if (result.tail) result.host_word = 4'd2;
    if (result.tmask) result.host_word = {2'b01, index[1:0]};
    if (result.bankmap) result.host_word = {1'b1, index[2:0]};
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

  // PARAMETER AND PATTERN WRITE
  always_ff @(posedge clk) begin
    if (wr_accept && wr_decode.param) begin
      m_q[tbl_wr_slot] <= tbl_wr_data[M_W-1:0];
      t_q[tbl_wr_slot] <= tbl_wr_data[8+:T_W];
    end
    if (wr_accept && wr_decode.punct) begin
      punct_q[tbl_wr_slot] <= tbl_wr_data[15:0];
    end
  end

  // ROW WRITE
  // Every copy is written by the same word write, and a copy that does not
  // hold the word ignores it.
  logic row_wr_delay;
  logic row_wr_fwd;
  logic row_wr_tail;
  logic [TMASK_WORDS-1:0] row_wr_tmask;
  logic [7:0] row_wr_bankmap;
  logic row_wr_any;
  logic [ROW_W-1:0] row_wr_addr;
  logic [3:0][DELAY_W-1:0] row_terms;
  logic [TAIL_W-1:0] row_tail_length;
  logic [TMASK_WORD_W-1:0] row_tmask_word;
  pfc_bank_entry_t row_bank_entry;

  assign row_wr_delay = wr_accept && wr_decode.delay;
  assign row_wr_fwd   = wr_accept && wr_decode.fwd;
  assign row_wr_tail  = wr_accept && wr_decode.tail;
  for (genvar word = 0; word < TMASK_WORDS; word++) begin : g_tmask_wr
    assign row_wr_tmask[word] = wr_accept && wr_decode.tmask &&
                                wr_decode.word[WORD_SEL_W-1:0] == WORD_SEL_W'(word);
  end
  for (genvar access = 0; access < 8; access ++) begin : g_bankmap_wr
    assign row_wr_bankmap[access] = wr_accept && wr_decode.bankmap &&
                                    wr_decode.access == 3'(access);
  end
  assign row_wr_any = row_wr_delay || row_wr_fwd || row_wr_tail || (|row_wr_tmask) ||
                      (|row_wr_bankmap);
  assign row_wr_addr = {tbl_wr_slot, wr_decode.phase};

  for (genvar term = 0; term < 4; term++) begin : g_terms
    assign row_terms[term] = tbl_wr_data[8*term+:DELAY_W];
  end
  assign row_tail_length = tbl_wr_data[TAIL_W-1:0];
  assign row_tmask_word = tbl_wr_data[TMASK_WORD_W-1:0];
  assign row_bank_entry = '{
          q: tbl_wr_data[22:16],
          log2_w: tbl_wr_data[14:12],
          base: tbl_wr_data[11:4],
          bank: tbl_wr_data[3:0]
      };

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

  // HOST COPY
  // The host copy keeps each word as it reads back, with the bits above the
  // stored widths at zero.
  logic [HOST_ADDR_W-1:0] host_wr_addr;
  logic [31:0] host_wr_data;
  logic [HOST_ADDR_W-1:0] host_rd_addr;
  logic [31:0] host_rd_data;

  function automatic logic [31:0] bankmap_word(input pfc_bank_entry_t entry);
    logic [31:0] word;
    word = '0;
    word[3:0] = entry.bank;
    word[11:4] = entry.base;
    word[14:12] = entry.log2_w;
    word[22:16] = entry.q;
    return word;
  endfunction

  always_comb begin
    host_wr_data = '0;
    if (wr_decode.delay || wr_decode.fwd) begin
      for (int term = 0; term < 4; term++) begin
        host_wr_data[8*term+:8] = 8'(row_terms[term]);
      end
    end
    if (wr_decode.tail) begin
      host_wr_data = 32'(row_tail_length);
    end
    if (wr_decode.tmask) begin
      host_wr_data = 32'(row_tmask_word);
    end
    if (wr_decode.bankmap) begin
      host_wr_data = bankmap_word(row_bank_entry);
    end
  end

  assign host_wr_addr = {row_wr_addr, wr_decode.host_word};
  assign host_rd_addr = {tbl_rd_slot, rd_decode.phase, rd_decode.host_word};

  pfc_tbl_host #(
      .ADDR_W(HOST_ADDR_W)
  ) u_host (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(row_wr_any),
      .wr_addr (host_wr_addr),
      .wr_data (host_wr_data),
      .rd_addr (host_rd_addr),
      .rd_data (host_rd_data)
  );

  // HOST READBACK
  // The read index is that of the next cycle, so the kind of word is
  // registered beside the RAM read.
  logic host_slot_q;
  logic host_param_q;
  logic host_punct_q;
  logic host_row_q;

  always_ff @(posedge clk) begin
    host_slot_q <= tbl_rd_slot;
    host_param_q <= rd_decode.param;
    host_punct_q <= rd_decode.punct;
    host_row_q <= rd_decode.delay || rd_decode.fwd || rd_decode.tail || rd_decode.tmask ||
                  rd_decode.bankmap;
  end

  always_comb begin
    tbl_rd_data = '0;
    if (host_param_q) begin
      tbl_rd_data[7:0]  = 8'(m_q[host_slot_q]);
      tbl_rd_data[14:8] = 7'(t_q[host_slot_q]);
    end
    if (host_punct_q) begin
      tbl_rd_data[15:0] = punct_q[host_slot_q];
    end
    if (host_row_q) begin
      tbl_rd_data = host_rd_data;
    end
  end

  // READER COPIES
  for (genvar port = 0; port < NUM_RD; port++) begin : g_reader
    localparam fields_t FIELDS = reader_fields(port);
    localparam bit HOLD_DELAY = FIELDS.delay;
    localparam bit HOLD_FWD = FIELDS.fwd;
    localparam bit HOLD_TAIL = FIELDS.tail;
    localparam bit HOLD_TMASK = FIELDS.tmask;
    localparam bit HOLD_BANKMAP = FIELDS.bankmap;

    pfc_tbl_copy #(
        .CFG         (CFG),
        .HOLD_DELAY  (HOLD_DELAY),
        .HOLD_FWD    (HOLD_FWD),
        .HOLD_TAIL   (HOLD_TAIL),
        .HOLD_TMASK  (HOLD_TMASK),
        .HOLD_BANKMAP(HOLD_BANKMAP)
    ) u_copy (
        .clk           (clk),
        .wr_delay      (row_wr_delay),
        .wr_fwd        (row_wr_fwd),
        .wr_tail       (row_wr_tail),
        .wr_tmask      (row_wr_tmask),
        .wr_bankmap    (row_wr_bankmap),
        .wr_row        (row_wr_addr),
        .wr_terms      (row_terms),
        .wr_tail_length(row_tail_length),
        .wr_tmask_word (row_tmask_word),
        .wr_bank_entry (row_bank_entry),
        .rd_slot       (rd_slot[port]),
        .rd_phase      (rd_phase[port]),
        .rd_row        (rd_row[port])
    );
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

  a_one_row_word :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {row_wr_delay, row_wr_fwd, row_wr_tail, row_wr_tmask, row_wr_bankmap}
  ))
  else $error("pfc_tbl: one host word wrote more than one row word");

  a_row_write_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) row_wr_any |-> !slot_busy[tbl_wr_slot])
  else $error("pfc_tbl: row of locked slot %0d written", tbl_wr_slot);

  // Readers read a slot only while it is locked, so a row write and a read
  // of the same RAM word never meet on a locked slot.
  for (genvar port = 0; port < NUM_RD; port++) begin : g_port_assert
    a_no_read_of_written_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(row_wr_any && slot_busy[rd_slot[port]] && {rd_slot[port], rd_phase[port]} == row_wr_addr))
    else $error("pfc_tbl: reader %0d read a locked row while it was written", port);
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_assert
    a_busy_is_valid :
    assert property (@(posedge clk) disable iff (!rst_n) slot_busy[slot] |-> valid_q[slot])
    else $error("pfc_tbl: slot %0d in use but not committed", slot);
  end

endmodule
