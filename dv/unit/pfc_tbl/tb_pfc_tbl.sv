// Slot write, lock, commit and read-back checks for pfc_tbl against a word model.
module tb_pfc_tbl;

  import pfc_pkg::*;

  parameter int unsigned M_MAX = 128;

  localparam pfc_cfg_t CFG = '{
      lanes: 32,
      num_proc: 12,
      m_max: M_MAX,
      t_max: (M_MAX / 2 < 64) ? M_MAX / 2 : 64,
      n_pre_banks: 12,
      enc_desc_depth: 8,
      dec_desc_depth: 8,
      cmpl_depth: 16,
      llr_buf_depth: 16,
      out_fifo_depth: 64
  };

  localparam int unsigned SEED = 32'h7b1e_0002;
  localparam int unsigned NUM_RD = 5;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned T_MAX = CFG.t_max;
  localparam int unsigned TMASK_WORDS = (M_MAX + 31) / 32;
  localparam int unsigned PHASE_W = pfc_types#(CFG)::PHASE_W;
  localparam int unsigned DELAY_W = pfc_types#(CFG)::DELAY_W;
  localparam int unsigned M_W = pfc_types#(CFG)::M_W;
  localparam int unsigned T_W = pfc_types#(CFG)::T_W;

  typedef pfc_types#(CFG)::tbl_row_t tbl_row_t;
  typedef pfc_types#(CFG)::tbl_code_t tbl_code_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned checks;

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
  logic [NUM_RD-1:0] rd_slot;
  logic [NUM_RD-1:0][PHASE_W-1:0] rd_phase;
  tbl_row_t [NUM_RD-1:0] rd_row;
  tbl_code_t [1:0] code;

  pfc_tbl #(
      .CFG   (CFG),
      .NUM_RD(NUM_RD)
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

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_pfc_tbl: watchdog at cycle %0d", cycle);
  end

  // WORD MODEL
  // Words hold what the host wrote, masked to the stored field widths of
  // the slot layout.
  logic [31:0] words[2][int unsigned];
  bit model_valid[2];
  logic [7:0] model_generation[2];

  function automatic logic [31:0] byte_mask(int unsigned width);
    logic [31:0] mask;
    mask = '0;
    for (int field = 0; field < 4; field++) mask[8*field+:8] = 8'((1 << width) - 1);
    return mask;
  endfunction

  // Stored-bit mask of a word index, or 0 for a reserved index.
  function automatic logic [31:0] index_mask(logic [15:0] index);
    int unsigned phase;
    int unsigned sub;
    if (index == 16'h000) return 32'((1 << M_W) - 1) | (32'((1 << T_W) - 1) << 8);
    if (index == 16'h001) return 32'h0000_ffff;
    if (index >= 16'h100 && index < 16'h100 + 16'(4 * T_MAX)) begin
      sub = index[1:0];
      if (sub == 0 || sub == 1) return byte_mask(DELAY_W);
      if (sub == 2) return 32'h0000_01ff;
      return '0;
    end
    if (index >= 16'h400 && index < 16'h400 + 16'(4 * T_MAX)) begin
      sub = index[1:0];
      if (sub >= TMASK_WORDS) return '0;
      return (M_MAX >= 32) ? 32'hffff_ffff : 32'((64'd1 << M_MAX) - 1);
    end
    if (index >= 16'h800 && index < 16'h800 + 16'(8 * T_MAX)) return 32'h007f_7fff;
    phase = 0;
    return '0;
  endfunction

  function automatic logic [31:0] model_word(int slot, logic [15:0] index);
    if (index_mask(index) == '0) return '0;
    if (!words[slot].exists(index)) return 'x;
    return words[slot][index];
  endfunction

  function automatic tbl_row_t model_row(int slot, int unsigned phase);
    tbl_row_t row;
    logic [31:0] word;
    row  = '0;
    word = model_word(slot, 16'(16'h100 + 4 * phase));
    for (int term = 0; term < 4; term++) row.delay[term] = word[8*term+:DELAY_W];
    word = model_word(slot, 16'(16'h101 + 4 * phase));
    for (int term = 0; term < 4; term++) row.fwd[term] = word[8*term+:DELAY_W];
    word = model_word(slot, 16'(16'h102 + 4 * phase));
    row.tail = word[TAIL_W-1:0];
    for (int bit_index = 0; bit_index < M_MAX; bit_index++) begin
      word = model_word(slot, 16'(16'h400 + 4 * phase + bit_index / 32));
      row.tmask[bit_index] = word[bit_index%32];
    end
    for (int access = 0; access < 8; access ++) begin
      word = model_word(slot, 16'(16'h800 + 8 * phase + access));
      row.bankmap[access].bank = word[3:0];
      row.bankmap[access].base = word[11:4];
      row.bankmap[access].log2_w = word[14:12];
      row.bankmap[access].q = word[22:16];
    end
    return row;
  endfunction

  // A reader sees only its own fields, and the others read zero: the tail
  // for pfc_sched_enc and pfc_rmrx, offsets and mask for pfc_enc, delays
  // and bank map for pfc_dec_core, offsets for pfc_dout.
  function automatic tbl_row_t reader_view(int unsigned port, tbl_row_t row);
    tbl_row_t view;
    view = '0;
    case (port)
      0, 2: view.tail = row.tail;
      1: begin
        view.fwd   = row.fwd;
        view.tmask = row.tmask;
      end
      3: begin
        view.delay   = row.delay;
        view.bankmap = row.bankmap;
      end
      default: view.fwd = row.fwd;
    endcase
    return view;
  endfunction

  // HOST ACCESS
  task automatic host_write(logic slot, logic [15:0] index, logic [31:0] data, bit expect_error);
    bit accepted;
    @(negedge clk);
    tbl_wr_valid = 1'b1;
    tbl_wr_slot  = slot;
    tbl_wr_index = index;
    tbl_wr_data  = data;
    #1;
    if (tbl_error !== expect_error)
      $fatal(
          1,
          "tb_pfc_tbl: seed %0h write slot %0d index %h busy %b expected error %0b got %0b",
          SEED,
          slot,
          index,
          slot_busy,
          expect_error,
          tbl_error
      );
    accepted = !expect_error;
    @(posedge clk);
    #1;
    tbl_wr_valid = 1'b0;
    if (accepted) begin
      words[slot][index] = data & index_mask(index);
      model_valid[slot]  = 1'b0;
    end
    checks++;
  endtask

  task automatic host_commit(logic slot, bit expect_error);
    @(negedge clk);
    tbl_commit_valid = 1'b1;
    tbl_commit_slot  = slot;
    #1;
    if (tbl_error !== expect_error)
      $fatal(
          1,
          "tb_pfc_tbl: seed %0h commit slot %0d busy %b expected error %0b got %0b",
          SEED,
          slot,
          slot_busy,
          expect_error,
          tbl_error
      );
    @(posedge clk);
    #1;
    tbl_commit_valid = 1'b0;
    if (!expect_error) begin
      model_valid[slot] = 1'b1;
      model_generation[slot] = model_generation[slot] + 8'd1;
    end
    checks++;
  endtask

  task automatic check_state();
    for (int slot = 0; slot < 2; slot++) begin
      if (slot_valid[slot] !== model_valid[slot])
        $fatal(
            1,
            "tb_pfc_tbl: seed %0h slot %0d valid expected %0b got %0b",
            SEED,
            slot,
            model_valid[slot],
            slot_valid[slot]
        );
      if (slot_generation[slot] !== model_generation[slot])
        $fatal(
            1,
            "tb_pfc_tbl: seed %0h slot %0d generation expected %0d got %0d",
            SEED,
            slot,
            model_generation[slot],
            slot_generation[slot]
        );
      if (slot_locked[slot] !== slot_busy[slot])
        $fatal(
            1,
            "tb_pfc_tbl: seed %0h slot %0d locked %0b with busy %0b",
            SEED,
            slot,
            slot_locked[slot],
            slot_busy[slot]
        );
    end
  endtask

  // The read index is given a cycle ahead of the data.
  task automatic check_readback(logic slot, logic [15:0] index);
    logic [31:0] expected;
    expected = model_word(slot, index);
    @(negedge clk);
    tbl_rd_slot  = slot;
    tbl_rd_index = index;
    @(posedge clk);
    #1;
    if (tbl_rd_data !== expected)
      $fatal(
          1,
          "tb_pfc_tbl: seed %0h read slot %0d index %h expected %h got %h",
          SEED,
          slot,
          index,
          expected,
          tbl_rd_data
      );
    checks++;
  endtask

  task automatic check_code();
    for (int slot = 0; slot < 2; slot++) begin
      logic [31:0] param;
      logic [31:0] punct;
      param = model_word(slot, 16'h000);
      punct = model_word(slot, 16'h001);
      if (code[slot].m !== param[M_W-1:0] || code[slot].t !== param[8+:T_W] ||
          code[slot].punct !== punct[15:0])
        $fatal(
            1,
            "tb_pfc_tbl: seed %0h slot %0d code expected %h %h got %p",
            SEED,
            slot,
            param,
            punct,
            code[slot]
        );
      checks++;
    end
  endtask

  // Every valid index of a slot, with random contents.
  task automatic fill_slot(logic slot);
    host_write(slot, 16'h000, $urandom(), 1'b0);
    host_write(slot, 16'h001, $urandom(), 1'b0);
    for (int phase = 0; phase < T_MAX; phase++) begin
      for (int sub = 0; sub < 3; sub++)
      host_write(slot, 16'(16'h100 + 4 * phase + sub), $urandom(), 1'b0);
      for (int word = 0; word < TMASK_WORDS; word++)
      host_write(slot, 16'(16'h400 + 4 * phase + word), $urandom(), 1'b0);
      for (int access = 0; access < 8; access ++)
      host_write(slot, 16'(16'h800 + 8 * phase + access), $urandom(), 1'b0);
    end
  endtask

  task automatic readback_slot(logic slot);
    check_readback(slot, 16'h000);
    check_readback(slot, 16'h001);
    for (int phase = 0; phase < T_MAX; phase++) begin
      for (int sub = 0; sub < 4; sub++) begin
        check_readback(slot, 16'(16'h100 + 4 * phase + sub));
        check_readback(slot, 16'(16'h400 + 4 * phase + sub));
      end
      for (int access = 0; access < 8; access ++)
      check_readback(slot, 16'(16'h800 + 8 * phase + access));
    end
  endtask

  // Random reader traffic for some cycles, each row checked one cycle later.
  task automatic reader_traffic(int unsigned cycles);
    logic [NUM_RD-1:0] slot_asked;
    logic [NUM_RD-1:0][PHASE_W-1:0] phase_asked;
    tbl_row_t expected;
    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);
      for (int port = 0; port < NUM_RD; port++) begin
        rd_slot[port]  = 1'($urandom());
        rd_phase[port] = PHASE_W'($urandom_range(0, T_MAX - 1));
      end
      slot_asked  = rd_slot;
      phase_asked = rd_phase;
      @(posedge clk);
      #1;
      for (int port = 0; port < NUM_RD; port++) begin
        expected = reader_view(port, model_row(slot_asked[port], phase_asked[port]));
        if (rd_row[port] !== expected)
          $fatal(
              1,
              "tb_pfc_tbl: seed %0h reader %0d slot %0d phase %0d expected %h got %h",
              SEED,
              port,
              slot_asked[port],
              phase_asked[port],
              expected,
              rd_row[port]
          );
        checks++;
      end
    end
  endtask

  // Every index of both slots in host read order, reserved words included.
  function automatic void slot_sweep(ref logic [16:0] order[$]);
    order = {};
    for (int slot = 0; slot < 2; slot++) begin
      order.push_back({1'(slot), 16'h000});
      order.push_back({1'(slot), 16'h001});
      for (int phase = 0; phase < T_MAX; phase++) begin
        for (int sub = 0; sub < 4; sub++) begin
          order.push_back({1'(slot), 16'(16'h100 + 4 * phase + sub)});
          order.push_back({1'(slot), 16'(16'h400 + 4 * phase + sub)});
        end
        for (int access = 0; access < 8; access ++)
        order.push_back({1'(slot), 16'(16'h800 + 8 * phase + access)});
      end
    end
  endfunction

  // A valid index of the word kinds that the rows hold, or PARAM and PUNCT.
  function automatic logic [15:0] random_index();
    int unsigned phase;
    phase = $urandom_range(0, T_MAX - 1);
    case ($urandom_range(
        0, 5
    ))
      0: return 16'($urandom_range(0, 1));
      1, 2: return 16'(16'h100 + 4 * phase + $urandom_range(0, 2));
      3: return 16'(16'h400 + 4 * phase + $urandom_range(0, TMASK_WORDS - 1));
      default: return 16'(16'h800 + 8 * phase + $urandom_range(0, 7));
    endcase
  endfunction

  // Phase of the row that a table word belongs to, -1 for PARAM, PUNCT and
  // reserved words
  function automatic int written_phase(logic [15:0] index);
    if (index[15:8] == 8'h01 || index[15:8] == 8'h04) return int'(index[7:2]);
    if (index[15:9] == 7'h04) return int'(index[8:3]);
    return -1;
  endfunction

  // Host reads, host writes and all five readers in the same cycles. The
  // read data of each cycle is checked against the words before that
  // cycle's write, and the rows against the words of the cycle before.
  // Reads follow the sweep order when one is given, otherwise they pick
  // the word just written, the word written a cycle earlier or any word.
  task automatic window_traffic(int unsigned cycles, logic [16:0] order[$], bit writes,
                                logic write_slot);
    logic [16:0] read_now;
    logic [16:0] read_next;
    logic [15:0] last_index;
    logic [NUM_RD-1:0] slot_asked;
    logic [NUM_RD-1:0][PHASE_W-1:0] phase_asked;
    tbl_row_t [NUM_RD-1:0] expected_rows;
    logic [NUM_RD-1:0] row_written;
    bit rows_pending;
    bit write_now;
    logic [15:0] write_index;
    logic [31:0] write_data;
    logic [31:0] expected;

    if (order.size() != 0) cycles = order.size();
    last_index   = 16'h100;
    rows_pending = 1'b0;

    @(negedge clk);
    read_now = order.size() != 0 ? order[0] : {write_slot, 16'h100};
    tbl_rd_slot = read_now[16];
    tbl_rd_index = read_now[15:0];

    for (int step = 0; step <= cycles; step++) begin
      @(negedge clk);

      // Data of this cycle
      expected = model_word(read_now[16], read_now[15:0]);
      if (tbl_rd_data !== expected)
        $fatal(
            1,
            "tb_pfc_tbl: seed %0h cycle %0d window read slot %0d index %h expected %h got %h",
            SEED,
            cycle,
            read_now[16],
            read_now[15:0],
            expected,
            tbl_rd_data
        );
      checks++;
      if (rows_pending) begin
        for (int port = 0; port < NUM_RD; port++) begin
          if (row_written[port]) continue;
          if (rd_row[port] !== expected_rows[port])
            $fatal(
                1,
                "tb_pfc_tbl: seed %0h cycle %0d reader %0d slot %0d phase %0d expected %h got %h",
                SEED,
                cycle,
                port,
                slot_asked[port],
                phase_asked[port],
                expected_rows[port],
                rd_row[port]
            );
          checks++;
        end
      end
      if (step == cycles) break;

      // Requests of this cycle
      write_now = writes && $urandom_range(0, 1) == 1;
      write_index = random_index();
      write_data = $urandom();
      tbl_wr_valid = write_now;
      tbl_wr_slot = write_slot;
      tbl_wr_index = write_index;
      tbl_wr_data = write_data;

      if (order.size() != 0) begin
        read_next = step + 1 < cycles ? order[step+1] : order[step];
      end else begin
        case ($urandom_range(
            0, 2
        ))
          0: read_next = {write_slot, write_index};
          1: read_next = {write_slot, last_index};
          default: read_next = {1'($urandom()), random_index()};
        endcase
      end
      tbl_rd_slot  = read_next[16];
      tbl_rd_index = read_next[15:0];

      for (int port = 0; port < NUM_RD; port++) begin
        rd_slot[port]  = 1'($urandom());
        rd_phase[port] = PHASE_W'($urandom_range(0, T_MAX - 1));
      end
      slot_asked  = rd_slot;
      phase_asked = rd_phase;
      // A row written at the edge of its read is not checked, because the
      // register-file tiles do not define that read. Readers use only rows
      // of locked slots, which are never written.
      for (int port = 0; port < NUM_RD; port++) begin
        row_written[port] = write_now && slot_asked[port] == write_slot &&
            written_phase(write_index) == int'(phase_asked[port]);
      end
      for (int port = 0; port < NUM_RD; port++)
      expected_rows[port] = reader_view(port, model_row(slot_asked[port], phase_asked[port]));
      rows_pending = 1'b1;

      #1;
      if (tbl_error !== 1'b0 && write_now)
        $fatal(
            1,
            "tb_pfc_tbl: seed %0h window write slot %0d index %h refused",
            SEED,
            write_slot,
            write_index
        );

      @(posedge clk);
      #1;
      tbl_wr_valid = 1'b0;
      if (write_now) begin
        words[write_slot][write_index] = write_data & index_mask(write_index);
        model_valid[write_slot] = 1'b0;
        last_index = write_index;
      end
      read_now = read_next;
    end
  endtask

  task automatic reserved_writes(logic slot);
    logic [15:0] index;
    host_write(slot, 16'h002, $urandom(), 1'b1);
    host_write(slot, 16'h0ff, $urandom(), 1'b1);
    host_write(slot, 16'h103, $urandom(), 1'b1);
    host_write(slot, 16'(16'h103 + 4 * (T_MAX - 1)), $urandom(), 1'b1);
    host_write(slot, 16'(16'h100 + 4 * T_MAX), $urandom(), 1'b1);
    host_write(slot, 16'(16'h400 + 4 * T_MAX), $urandom(), 1'b1);
    host_write(slot, 16'(16'h800 + 8 * T_MAX), $urandom(), 1'b1);
    host_write(slot, 16'hffff, $urandom(), 1'b1);
    if (TMASK_WORDS < 4) host_write(slot, 16'(16'h400 + TMASK_WORDS), $urandom(), 1'b1);
    for (int trial = 0; trial < 200; trial++) begin
      index = 16'($urandom());
      host_write(slot, index, $urandom(), index_mask(index) == '0);
    end
  endtask

  initial begin
    void'($urandom(SEED));
    cycle = 0;
    checks = 0;
    tbl_wr_valid = 1'b0;
    tbl_wr_slot = 1'b0;
    tbl_wr_index = '0;
    tbl_wr_data = '0;
    tbl_commit_valid = 1'b0;
    tbl_commit_slot = 1'b0;
    tbl_rd_slot = 1'b0;
    tbl_rd_index = '0;
    slot_busy = '0;
    rd_slot = '0;
    rd_phase = '0;
    model_valid = '{default: 1'b0};
    model_generation = '{default: 8'd0};

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    check_state();

    // Load and commit both slots
    fill_slot(1'b0);
    fill_slot(1'b1);
    check_state();
    host_commit(1'b0, 1'b0);
    host_commit(1'b1, 1'b0);
    check_state();
    readback_slot(1'b0);
    readback_slot(1'b1);
    check_code();
    reader_traffic(2000);

    // Reserved indices change nothing
    reserved_writes(1'b0);
    check_state();
    readback_slot(1'b0);

    // Locked slot refuses writes and commits
    host_commit(1'b0, 1'b0);
    @(negedge clk);
    slot_busy = 2'b01;
    host_write(1'b0, 16'h000, $urandom(), 1'b1);
    host_write(1'b0, 16'h101, $urandom(), 1'b1);
    host_write(1'b0, 16'h805, $urandom(), 1'b1);
    host_commit(1'b0, 1'b1);
    check_state();
    readback_slot(1'b0);
    host_write(1'b1, 16'h101, $urandom(), 1'b0);
    check_state();
    host_commit(1'b1, 1'b0);
    check_state();
    @(negedge clk);
    slot_busy = 2'b10;
    host_write(1'b1, 16'h400, $urandom(), 1'b1);
    host_commit(1'b1, 1'b1);
    host_write(1'b0, 16'h400, $urandom(), 1'b0);
    check_state();
    host_commit(1'b0, 1'b0);
    @(negedge clk);
    slot_busy = 2'b11;
    host_write(1'b0, 16'h001, $urandom(), 1'b1);
    host_write(1'b1, 16'h001, $urandom(), 1'b1);
    host_commit(1'b0, 1'b1);
    host_commit(1'b1, 1'b1);
    check_state();
    reader_traffic(500);

    // Read-back of both slots while every reader reads
    begin
      logic [16:0] order[$];
      @(negedge clk);
      slot_busy = 2'b11;
      slot_sweep(order);
      window_traffic(0, order, 1'b0, 1'b0);
    end

    // Writes into the free slot beside read-back and readers of the locked one
    begin
      logic [16:0] order[$];
      @(negedge clk);
      slot_busy = 2'b01;
      window_traffic(3000, order, 1'b1, 1'b1);
      check_state();
      host_commit(1'b1, 1'b0);
      @(negedge clk);
      slot_busy = 2'b10;
      window_traffic(3000, order, 1'b1, 1'b0);
      check_state();
      host_commit(1'b0, 1'b0);
      @(negedge clk);
      slot_busy = 2'b11;
      slot_sweep(order);
      window_traffic(0, order, 1'b0, 1'b0);
    end

    // Generation wraps at 256
    @(negedge clk);
    slot_busy = 2'b00;
    for (int commit = 0; commit < 260; commit++) host_commit(1'b1, 1'b0);
    check_state();

    // Rewrite while unlocked, with reader traffic checked against the new rows
    for (int trial = 0; trial < 300; trial++) begin
      logic slot;
      logic [15:0] index;
      slot  = 1'($urandom());
      index = 16'($urandom_range(0, 16'h0a00));
      host_write(slot, index, $urandom(), index_mask(index) == '0);
    end
    check_state();
    host_commit(1'b0, 1'b0);
    host_commit(1'b1, 1'b0);
    readback_slot(1'b0);
    readback_slot(1'b1);
    check_code();
    reader_traffic(1000);

    // Hard reset leaves both slots invalid and keeps the words. The host
    // and the readers address rows through the reset, and the first cycle
    // after it shows those rows and takes a write.
    host_write(1'b1, 16'h101, $urandom(), 1'b0);
    @(negedge clk);
    tbl_rd_slot  = 1'b0;
    tbl_rd_index = 16'h806;
    for (int port = 0; port < NUM_RD; port++) begin
      rd_slot[port]  = 1'(port);
      rd_phase[port] = PHASE_W'(T_MAX - 1 - port);
    end
    rst_n = 1'b0;
    model_valid = '{default: 1'b0};
    model_generation = '{default: 8'd0};
    @(negedge clk);
    rst_n = 1'b1;
    tbl_wr_valid = 1'b1;
    tbl_wr_slot = 1'b0;
    tbl_wr_index = 16'h806;
    tbl_wr_data = $urandom();
    #1;
    check_state();
    if (tbl_rd_data !== model_word(0, 16'h806))
      $fatal(
          1,
          "tb_pfc_tbl: seed %0h first read after reset expected %h got %h",
          SEED,
          model_word(
              0, 16'h806
          ),
          tbl_rd_data
      );
    for (int port = 0; port < NUM_RD; port++) begin
      if (rd_row[port] !== reader_view(port, model_row(port % 2, T_MAX - 1 - port)))
        $fatal(1, "tb_pfc_tbl: seed %0h reader %0d row after reset differs", SEED, port);
      checks++;
    end
    @(posedge clk);
    #1;
    tbl_wr_valid = 1'b0;
    words[0][16'h806] = tbl_wr_data & index_mask(16'h806);
    if (tbl_rd_data !== words[0][16'h806])
      $fatal(
          1,
          "tb_pfc_tbl: seed %0h write in the first cycle after reset expected %h got %h",
          SEED,
          words[0][16'h806],
          tbl_rd_data
      );
    checks += 2;
    host_write(1'b0, 16'h000, $urandom(), 1'b0);
    host_commit(1'b0, 1'b0);
    check_state();
    readback_slot(1'b0);

    $display("tb_pfc_tbl: %0d checks", checks);
    $display("PASS tb_pfc_tbl");
    $finish;
  end

endmodule
