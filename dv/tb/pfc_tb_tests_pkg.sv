package pfc_tb_tests_pkg;
  import pfc_pkg::*;
  import pfc_tb_pkg::*;

  localparam int unsigned PATH_ENC = 0;
  localparam int unsigned PATH_DEC = 1;

  typedef logic [15:0] index_list_t[$];

  // SHARED HELPERS
  class pfc_tb_test;
    pfc_cfg_t cfg;
    pfc_tb_host host;
    pfc_tb_framer framer;
    pfc_tb_modem modem;
    pfc_tb_sink sink;
    virtual pfc_tb_sys_if sys;

    logic [31:0] code_words[logic [15:0]];  // slot image by word index
    int code_period;
    bit code_from_file;

    bit watch_active;
    bit irq_was_high;

    function new(pfc_cfg_t cfg, pfc_tb_host host, pfc_tb_framer framer, pfc_tb_modem modem,
                 pfc_tb_sink sink, virtual pfc_tb_sys_if sys);
      this.cfg = cfg;
      this.host = host;
      this.framer = framer;
      this.modem = modem;
      this.sink = sink;
      this.sys = sys;
    endfunction

    function void check(bit ok, string message);
      if (!ok) fail(message);
    endfunction

    task read(input logic [15:0] addr, output logic [31:0] data);
      host.read_value(addr, data);
    endtask

    task counter(input int index, output logic [31:0] value);
      host.read_value(REG_COUNTER + 16'(4 * index), value);
    endtask

    task expect_counter(int index, logic [31:0] expected, string what);
      logic [31:0] value;
      counter(index, value);
      check(value == expected, $sformatf(
            "%s: counter %0d expected %0d, got %0d", what, index, expected, value));
    endtask

    task expect_irq_bit(int index, bit expected, string what);
      logic [31:0] value;
      read(REG_IRQ_STATUS, value);
      check(value[index] == expected, $sformatf(
            "%s: IRQ_STATUS bit %0d expected %0d, got %08h", what, index, expected, value));
    endtask

    task watch_irq();
      irq_was_high = 1'b0;
      while (watch_active) begin
        @(posedge sys.clk);
        if (sys.irq === 1'b1) irq_was_high = 1'b1;
      end
    endtask

    // One LLR beat that starts and ends a frame, for a decoder with no descriptor
    function void orphan_llr_beat(int gap, logic [15:0] tag);
      logic [38:0] user;
      user = '0;
      user[PK_SOF] = 1'b1;
      user[PK_EOF] = 1'b1;
      user[PK_TAG0+:16] = tag;
      modem.push(gap, '0, user, 1'b1);
    endfunction

    function logic [31:0] desc_word(bit slot, int rate, bit terminated, logic [15:0] tag);
      return {tag, 12'b0, terminated, 2'(rate), slot};
    endfunction

    task push_desc(int path, int length, bit slot, int rate, bit terminated, logic [15:0] tag,
                   logic [1:0] expected, string what);
      host.write_expect(path == PATH_ENC ? REG_ENC_DESC_LEN : REG_DEC_DESC_LEN, length, RESP_OKAY,
                        what);
      host.write_expect(path == PATH_ENC ? REG_ENC_DESC_PUSH : REG_DEC_DESC_PUSH, desc_word(
                        slot, rate, terminated, tag), expected, what);
    endtask

    // STORED WIDTHS OF TABLE WORDS
    function int unsigned bits_for(int unsigned value);
      return $clog2(value + 1);
    endfunction

    function logic [31:0] stored_mask(logic [15:0] index);
      logic [31:0] delay_byte;
      delay_byte = (32'd1 << $clog2(cfg.m_max)) - 1;
      if (index == 16'h000)
        return ((32'd1 << bits_for(cfg.m_max)) - 1) | (((32'd1 << bits_for(cfg.t_max)) - 1) << 8);
      if (index == 16'h001) return 32'h0000_FFFF;
      if (index >= 16'h100 && index < 16'h400) begin
        case (index[1:0])
          2'd0, 2'd1: return {4{delay_byte[7:0]}};
          2'd2: return 32'h0000_01FF;
          default: return 32'h0;
        endcase
      end
      if (index >= 16'h400 && index < 16'h800) return cfg.m_max == 16 ? 32'h0000_FFFF : '1;
      return 32'h007F_7FFF;
    endfunction

    function bit reserved_index(logic [15:0] index);
      int unsigned word;
      word = int'(index);
      if (word <= 1) return 1'b0;
      if (word >= 'h100 && word < 'h400) return (word - 'h100) / 4 >= cfg.t_max || word % 4 == 3;
      if (word >= 'h400 && word < 'h800)
        return (word - 'h400) / 4 >= cfg.t_max || word % 4 >= (cfg.m_max + 31) / 32;
      if (word >= 'h800 && word < 'h1000) return (word - 'h800) / 8 >= cfg.t_max;
      return 1'b1;
    endfunction

    // CODE IMAGE
    // A period-2 code with constant odd delays keeps every phase map a
    // permutation and every forward offset off a multiple of the period.
    function void build_code();
      string dir;
      code_words.delete();
      code_from_file = 1'b0;
      if ($value$plusargs("CODE=%s", dir)) begin
        load_code_file({dir, "/slot.hex"});
        code_from_file = 1'b1;
      end else begin
        int delays[4] = '{1, 3, 5, 7};
        code_words[16'h000] = 32'd8 | (32'd2 << 8);
        code_words[16'h001] = 32'h0000_1111;
        for (int phase = 0; phase < 2; phase++) begin
          code_words[16'(32'h100+4*phase)] = 32'h0705_0301;
          code_words[16'(32'h101+4*phase)] = 32'h0705_0301;
          code_words[16'(32'h102+4*phase)] = 32'd8;
          for (int word = 0; word < (cfg.m_max + 31) / 32; word++)
          code_words[16'(32'h400+4*phase+word)] = 32'h0;
          for (int edge_class = 0; edge_class < 4; edge_class++) begin
            int bit_phase;
            int period_offset;
            code_words[16'(32'h800+8*phase+edge_class)] = 32'(2 * edge_class + phase) | (32'd3 << 12);
            bit_phase = 1 - phase;
            period_offset = (bit_phase + delays[edge_class]) / 2;
            code_words[16'(32'h800+8*phase+4+edge_class)] =
                32'(2 * edge_class + bit_phase) | (32'd3 << 12) | (32'(period_offset) << 16);
          end
        end
      end
      code_period = int'(code_words[16'h000][14:8]);
    endfunction

    function void load_code_file(string path);
      int fd;
      string text;
      logic [31:0] index;
      logic [31:0] data;
      fd = $fopen(path, "r");
      if (fd == 0) fail($sformatf("cannot open %s", path));
      while ($fgets(
          text, fd
      ) != 0) begin
        text = clean_line(text);
        if (text == "") continue;
        if ($sscanf(text, "%h %h", index, data) != 2)
          fail($sformatf("%s: bad line %s", path, text));
        code_words[index[15:0]] = data;
      end
      $fclose(fd);
    endfunction

    function int tail_length(int phase);
      logic [15:0] index;
      index = 16'h102 + 16'(4 * phase);
      return code_words.exists(index) ? int'(code_words[index][8:0]) : 0;
    endfunction

    task write_code(bit slot);
      foreach (code_words[index]) begin
        host.write_expect(REG_TBL_ADDR, {15'b0, slot, index}, RESP_OKAY, "code load");
        host.write_expect(REG_TBL_DATA, code_words[index], RESP_OKAY, "code load");
      end
    endtask

    task load_and_commit(bit slot);
      write_code(slot);
      host.write_expect(REG_TBL_COMMIT, {31'b0, slot}, RESP_OKAY, "commit");
    endtask

    task table_status(output logic [31:0] value);
      read(REG_TBL_STATUS, value);
    endtask

    task expect_record(int path, logic [15:0] tag, logic [11:0] status, logic [11:0] status_mask,
                       int steps, string what);
      logic [31:0] word0;
      logic [31:0] word1;
      host.poll(path == PATH_ENC ? REG_ENC_Q_STATUS : REG_DEC_Q_STATUS, 32'h0001_0000,
                32'h0001_0000, 20000, what);
      read(path == PATH_ENC ? REG_ENC_CMPL_W0 : REG_DEC_CMPL_W0, word0);
      check(word0[31:16] == tag && (word0[11:0] & status_mask) == (status & status_mask), $sformatf(
            "%s: record tag %04h status %03h (mask %03h) expected, got W0 %08h",
            what,
            tag,
            status & status_mask,
            status_mask,
            word0
            ));
      if (steps >= 0) begin
        read(path == PATH_ENC ? REG_ENC_CMPL_W1 : REG_DEC_CMPL_W1, word1);
        check(word1 == 32'(steps), $sformatf(
              "%s: record steps expected %0d, got %0d", what, steps, word1));
      end
      host.write_expect(path == PATH_ENC ? REG_ENC_CMPL_POP : REG_DEC_CMPL_POP, 32'h0, RESP_OKAY,
                        what);
    endtask
  endclass

  // REGISTER TEST
  class pfc_tb_regs_test extends pfc_tb_test;
    typedef enum {
      ACCESS_RO,
      ACCESS_RW,
      ACCESS_W1C,
      ACCESS_WO
    } access_e;

    typedef struct {
      logic [15:0]     addr;
      string           name;
      access_e access;
      logic [31:0]     reset;
      logic [31:0]     mask;   // writable bits of an RW register
    } reg_t;

    reg_t regs[$];

    function new(pfc_cfg_t cfg, pfc_tb_host host, pfc_tb_framer framer, pfc_tb_modem modem,
                 pfc_tb_sink sink, virtual pfc_tb_sys_if sys);
      int unsigned latency;
      super.new(cfg, host, framer, modem, sink, sys);
      latency = spec_latency(cfg.num_proc, cfg.m_max);
      add(REG_ID, "ID", ACCESS_RO, 32'h5046_4543, 0);
      add(REG_VERSION, "VERSION", ACCESS_RO, 32'h0001_0000, 0);
      add(REG_BUILD0, "BUILD0", ACCESS_RO, {
          8'(cfg.t_max), 8'(cfg.m_max), 8'(cfg.num_proc), 8'(cfg.lanes)}, 0);
      add(REG_BUILD1, "BUILD1", ACCESS_RO, {
          8'(cfg.cmpl_depth), 8'(cfg.dec_desc_depth), 8'(cfg.enc_desc_depth), 8'(cfg.n_pre_banks)},
          0);
      add(REG_CTRL, "CTRL", ACCESS_RW, 0, 32'h3);
      add(REG_DEC_CFG, "DEC_CFG", ACCESS_RW, 32'(cfg.num_proc) | (32'd1 << 8), 32'h1FFF);
      add(REG_IRQ_STATUS, "IRQ_STATUS", ACCESS_W1C, 0, 0);
      add(REG_IRQ_ENABLE, "IRQ_ENABLE", ACCESS_RW, 0, 32'h7FFF);
      add(REG_LAT_DEC, "LAT_DEC", ACCESS_RO, latency, 0);
      add(REG_LAT_DEC_PORT, "LAT_DEC_PORT", ACCESS_RO, SPEC_D_RX + latency + SPEC_D_OUT, 0);
      add(REG_LAT_ENC, "LAT_ENC", ACCESS_RO, SPEC_LAT_ENC, 0);
      add(REG_ENC_DESC_LEN, "ENC_DESC_LEN", ACCESS_RW, 0, 32'hFF_FFFF);
      add(REG_ENC_DESC_PUSH, "ENC_DESC_PUSH", ACCESS_WO, 0, 0);
      add(REG_ENC_Q_STATUS, "ENC_Q_STATUS", ACCESS_RO, 32'(cfg.cmpl_depth) << 8, 0);
      add(REG_ENC_CMPL_W0, "ENC_CMPL_W0", ACCESS_RO, 0, 0);
      add(REG_ENC_CMPL_W1, "ENC_CMPL_W1", ACCESS_RO, 0, 0);
      add(REG_ENC_CMPL_POP, "ENC_CMPL_POP", ACCESS_WO, 0, 0);
      add(REG_DEC_DESC_LEN, "DEC_DESC_LEN", ACCESS_RW, 0, 32'hFF_FFFF);
      add(REG_DEC_DESC_PUSH, "DEC_DESC_PUSH", ACCESS_WO, 0, 0);
      add(REG_DEC_Q_STATUS, "DEC_Q_STATUS", ACCESS_RO, 32'(cfg.cmpl_depth) << 8, 0);
      add(REG_DEC_CMPL_W0, "DEC_CMPL_W0", ACCESS_RO, 0, 0);
      add(REG_DEC_CMPL_W1, "DEC_CMPL_W1", ACCESS_RO, 0, 0);
      add(REG_DEC_CMPL_W2, "DEC_CMPL_W2", ACCESS_RO, 0, 0);
      add(REG_DEC_CMPL_W3, "DEC_CMPL_W3", ACCESS_RO, 0, 0);
      add(REG_DEC_CMPL_POP, "DEC_CMPL_POP", ACCESS_WO, 0, 0);
      add(REG_TBL_ADDR, "TBL_ADDR", ACCESS_RW, 0, 32'h1_FFFF);
      add(REG_TBL_COMMIT, "TBL_COMMIT", ACCESS_WO, 0, 0);
      add(REG_TBL_STATUS, "TBL_STATUS", ACCESS_RO, 0, 0);
    endfunction

    function void add(logic [15:0] addr, string name, access_e access, logic [31:0] reset,
                      logic [31:0] mask);
      reg_t entry;
      entry.addr   = addr;
      entry.name   = name;
      entry.access = access;
      entry.reset  = reset;
      entry.mask   = mask;
      regs.push_back(entry);
    endfunction

    task run();
      check_reset_values();
      check_read_write();
      check_read_only();
      check_strobes();
      check_unmapped();
      check_dec_cfg_range();
      check_empty_pops();
      check_back_to_back();
      check_same_register();
      check_channel_order();
      check_event_races();
      check_counting_reads();
      check_reset_first_cycle();
      check_latency();
      check_bist_config();
    endtask

    // TEST-PATH CONFIGURATION ONLY IN BOTH SOFT RESETS
    task check_bist_config();
      typedef struct {
        logic [15:0] addr;
        string       name;
        logic [31:0] reset;
        logic [31:0] mask;
      } bist_reg_t;
      bist_reg_t config_regs[6];
      string refused_when[3];  // by the CTRL value written
      logic [31:0] value;
      config_regs = '{
          '{REG_BIST_CTRL, "BIST_CTRL", 32'h0000_0300, 32'h0000_031F},
          '{REG_BIST_PRBS_SEED, "BIST_PRBS_SEED", 32'h0000_0001, 32'h7FFF_FFFF},
          '{REG_BIST_MARKER, "BIST_MARKER", 32'h0000_0000, 32'h0000_FFFF},
          '{REG_BIST_GNG_SEED, "BIST_GNG_SEED", 32'h0000_0001, 32'hFFFF_FFFF},
          '{REG_BIST_LB_K, "BIST_LB_K", 32'h0000_0040, 32'h0000_00FF},
          '{REG_BIST_LB_KSIGMA, "BIST_LB_KSIGMA", 32'h0000_0000, 32'h0000_FFFF}
      };
      foreach (config_regs[i])
        host.read_expect(config_regs[i].addr, config_regs[i].reset, '1, RESP_OKAY, $sformatf(
                         "reset value of %s", config_regs[i].name));

      // Refused with neither, or only one, soft reset set
      refused_when = '{"outside soft reset", "with only ENC_SRST", "with only DEC_SRST"};
      for (int srst = 0; srst < 3; srst++) begin
        host.write_expect(REG_CTRL, 32'(srst), RESP_OKAY, "CTRL");
        foreach (config_regs[i]) begin
          value = config_regs[i].reset ^ config_regs[i].mask;
          host.write_expect(config_regs[i].addr, value, RESP_SLVERR, $sformatf(
                            "%s write with CTRL %0d", config_regs[i].name, srst));
          host.read_expect(config_regs[i].addr, config_regs[i].reset, '1, RESP_OKAY, $sformatf(
                           "%s after a refused write with CTRL %0d", config_regs[i].name, srst));
          cover_point($sformatf("%s write refused %s", config_regs[i].name, refused_when[srst]));
        end
      end

      // Accepted in both soft resets, bits not listed ignored
      host.write_expect(REG_CTRL, 32'h3, RESP_OKAY, "CTRL both soft resets");
      foreach (config_regs[i]) begin
        value = config_regs[i].reset ^ config_regs[i].mask;
        host.write_expect(config_regs[i].addr, value | ~config_regs[i].mask, RESP_OKAY, $sformatf(
                          "%s write in both soft resets", config_regs[i].name));
        host.read_expect(config_regs[i].addr, value, '1, RESP_OKAY, $sformatf(
                         "%s after a write in both soft resets", config_regs[i].name));
        host.write_expect(config_regs[i].addr, config_regs[i].reset, RESP_OKAY, $sformatf(
                          "%s back to its reset value", config_regs[i].name));
      end
      host.write_expect(REG_CTRL, 32'h0, RESP_OKAY, "CTRL");
    endtask

    // RESET VALUES
    task check_reset_values();
      logic [31:0] value;
      foreach (regs[i]) begin
        if (regs[i].access == ACCESS_WO) continue;
        host.read_expect(regs[i].addr, regs[i].reset, '1, RESP_OKAY, $sformatf(
                         "reset value of %s", regs[i].name));
      end
      for (int i = 0; i < NUM_CNT; i++) expect_counter(i, 0, "reset value of counter");
      check(sys.irq === 1'b0, "irq expected low after reset");

      // TBL_DATA reads the word at TBL_ADDR and steps the index
      read(REG_TBL_DATA, value);
      host.read_expect(REG_TBL_ADDR, 32'h1, '1, RESP_OKAY, "TBL_ADDR after a TBL_DATA read");
      host.write_expect(REG_TBL_ADDR, 32'h0, RESP_OKAY, "TBL_ADDR");
    endtask

    // RW REGISTERS
    task check_read_write();
      logic [31:0] patterns[$];
      foreach (regs[i]) begin
        if (regs[i].access != ACCESS_RW || regs[i].addr == REG_DEC_CFG) continue;
        patterns = '{32'hFFFF_FFFF, 32'h0, 32'hA5A5_A5A5, 32'h5A5A_5A5A, $urandom, $urandom};
        foreach (patterns[j]) begin
          host.write_expect(regs[i].addr, patterns[j], RESP_OKAY, regs[i].name);
          host.read_expect(regs[i].addr, patterns[j] & regs[i].mask, '1, RESP_OKAY, $sformatf(
                           "%s after writing %08h", regs[i].name, patterns[j]));
        end
        host.write_expect(regs[i].addr, regs[i].reset, RESP_OKAY, regs[i].name);
      end

      repeat (8) begin
        logic [31:0] value;
        value = 32'($urandom_range(cfg.num_proc, 1)) | (32'($urandom_range(31)) << 8);
        host.write_expect(REG_DEC_CFG, value, RESP_OKAY, "DEC_CFG legal value");
        host.read_expect(REG_DEC_CFG, value, '1, RESP_OKAY, "DEC_CFG read back");
      end
      host.write_expect(REG_DEC_CFG, 32'(cfg.num_proc) | (32'd1 << 8), RESP_OKAY, "DEC_CFG");
    endtask

    // RO REGISTERS
    task check_read_only();
      logic [31:0] original;
      foreach (regs[i]) begin
        if (regs[i].access != ACCESS_RO) continue;
        read(regs[i].addr, original);
        host.write_expect(regs[i].addr, ~original, RESP_SLVERR, $sformatf(
                          "write to RO %s", regs[i].name));
        host.read_expect(regs[i].addr, original, '1, RESP_OKAY, $sformatf(
                         "%s after a refused write", regs[i].name));
      end
    endtask

    // WRITE STROBES
    task check_strobes();
      logic [1:0] resp;
      logic [3:0] strobes[$] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'hE, 4'h8};
      foreach (strobes[i]) begin
        host.write(REG_IRQ_ENABLE, 32'h7FFF, resp, strobes[i]);
        check(resp == RESP_SLVERR, $sformatf(
              "IRQ_ENABLE write with WSTRB %h: expected SLVERR, got %0d", strobes[i], resp));
        host.write(REG_ENC_DESC_LEN, 32'h12_3456, resp, strobes[i]);
        check(resp == RESP_SLVERR, $sformatf(
              "ENC_DESC_LEN write with WSTRB %h: expected SLVERR, got %0d", strobes[i], resp));
        host.write(REG_ENC_DESC_PUSH, desc_word(0, 0, 1, 16'h0BAD), resp, strobes[i]);
        check(resp == RESP_SLVERR, $sformatf(
              "ENC_DESC_PUSH write with WSTRB %h: expected SLVERR, got %0d", strobes[i], resp));
      end
      host.read_expect(REG_IRQ_ENABLE, 0, '1, RESP_OKAY, "IRQ_ENABLE after partial-strobe writes");
      host.read_expect(REG_ENC_DESC_LEN, 0, '1, RESP_OKAY,
                       "ENC_DESC_LEN after partial-strobe writes");
      expect_counter(CNT_DESC_REFUSED, 0, "push with a partial strobe has no effect");
      host.read_expect(REG_IRQ_STATUS, 0, '1, RESP_OKAY, "IRQ_STATUS after partial-strobe writes");
    endtask

    // UNMAPPED ADDRESSES
    task check_unmapped();
      logic [15:0] holes[$] = '{
          16'h018,
          16'h01C,
          16'h028,
          16'h02C,
          16'h03C,
          16'h040,
          16'h0FC,
          16'h144,
          16'h1FC,
          16'h20C,
          16'h218,
          16'h22C,
          16'h244,
          16'h2FC,
          16'h310,
          16'h3FC,
          16'h43C,
          16'h450,
          16'h500,
          16'h8000,
          16'hFFFC
      };
      foreach (holes[i]) begin
        host.read_expect(holes[i], 0, '1, RESP_SLVERR, "read of an unmapped address");
        host.write_expect(holes[i], 32'hFFFF_FFFF, RESP_SLVERR, "write to an unmapped address");
      end
      host.read_expect(REG_IRQ_ENABLE, 0, '1, RESP_OKAY, "IRQ_ENABLE after unmapped writes");
      host.read_expect(REG_CTRL, 0, '1, RESP_OKAY, "CTRL after unmapped writes");
    endtask

    // DEC_CFG RANGE
    task check_dec_cfg_range();
      logic [31:0] legal;
      logic [31:0] refused[$];
      legal = 32'(cfg.num_proc) | (32'd7 << 8);
      host.write_expect(REG_DEC_CFG, legal, RESP_OKAY, "DEC_CFG");
      refused = '{
          32'h0 | (32'd1 << 8),
          32'(cfg.num_proc + 1) | (32'd1 << 8),
          32'h0000_00FF,
          32'h0000_1F00
      };
      foreach (refused[i]) begin
        host.write_expect(REG_DEC_CFG, refused[i], RESP_SLVERR, $sformatf(
                          "DEC_CFG out of range %08h", refused[i]));
        host.read_expect(REG_DEC_CFG, legal, '1, RESP_OKAY, "DEC_CFG after a refused write");
      end
      host.write_expect(REG_DEC_CFG, 32'h1 | (32'd31 << 8), RESP_OKAY, "DEC_CFG smallest ACTIVE");
      host.write_expect(REG_DEC_CFG, 32'(cfg.num_proc) | (32'd1 << 8), RESP_OKAY, "DEC_CFG");
    endtask

    // POPS WITHOUT A RECORD
    task check_empty_pops();
      host.write_expect(REG_ENC_CMPL_POP, 32'h0, RESP_SLVERR, "ENC_CMPL_POP with no record");
      host.write_expect(REG_DEC_CMPL_POP, 32'h0, RESP_SLVERR, "DEC_CMPL_POP with no record");
      host.read_expect(REG_ENC_CMPL_W0, 0, '1, RESP_OKAY, "ENC_CMPL_W0 with no record");
      host.read_expect(REG_DEC_CMPL_W0, 0, '1, RESP_OKAY, "DEC_CMPL_W0 with no record");
    endtask

    // BACK-TO-BACK TRANSFERS
    task check_back_to_back();
      logic [15:0] addrs[$];
      logic [31:0] data[$];
      logic [1:0] resps[$];
      logic [31:0] expected[$];
      longint unsigned start;

      addrs = '{
          REG_IRQ_ENABLE,
          REG_ENC_DESC_LEN,
          REG_DEC_DESC_LEN,
          REG_TBL_ADDR,
          REG_IRQ_ENABLE,
          REG_ENC_DESC_LEN
      };
      data = '{32'h1234, 32'h00AB_CDEF, 32'h0012_3456, 32'h0001_0ABC, 32'h0000, 32'h0000_0042};
      start = sys.cycle;
      host.write_burst(addrs, data, resps);
      $display("back-to-back: %0d writes in %0d cycles", addrs.size(), sys.cycle - start);
      foreach (resps[i])
        check(resps[i] == RESP_OKAY, $sformatf(
              "back-to-back write %0d: expected OKAY, got %0d", i, resps[i]));

      addrs = '{
          REG_IRQ_ENABLE,
          REG_ENC_DESC_LEN,
          REG_DEC_DESC_LEN,
          REG_TBL_ADDR,
          REG_ID,
          16'h018,
          REG_VERSION
      };
      expected = '{
          32'h0000,
          32'h0000_0042,
          32'h0012_3456,
          32'h0001_0ABC,
          32'h5046_4543,
          32'h0,
          32'h0001_0000
      };
      start = sys.cycle;
      host.read_burst(addrs, data, resps);
      $display("back-to-back: %0d reads in %0d cycles", addrs.size(), sys.cycle - start);
      foreach (addrs[i]) begin
        logic [1:0] expected_resp;
        expected_resp = addrs[i] == 16'h018 ? RESP_SLVERR : RESP_OKAY;
        check(data[i] == expected[i] && resps[i] == expected_resp, $sformatf(
              "back-to-back read %0d of %04h: expected %08h resp %0d, got %08h resp %0d",
              i,
              addrs[i],
              expected[i],
              expected_resp,
              data[i],
              resps[i]
              ));
      end

      // Writes and reads in flight together
      fork
        host.write_burst('{REG_ENC_DESC_LEN, REG_DEC_DESC_LEN}, '{32'h0, 32'h0}, resps);
        host.read_burst('{REG_ID, REG_ID, REG_ID}, data, resps);
      join
      host.write_expect(REG_TBL_ADDR, 32'h0, RESP_OKAY, "TBL_ADDR");
      host.read_expect(REG_ENC_DESC_LEN, 0, '1, RESP_OKAY, "ENC_DESC_LEN after mixed burst");
      host.read_expect(REG_DEC_DESC_LEN, 0, '1, RESP_OKAY, "DEC_DESC_LEN after mixed burst");
    endtask

    // READ AND WRITE OF ONE REGISTER
    task check_same_register();
      int delays[4][3] = '{'{0, 0, 0}, '{0, 2, 2}, '{2, 0, 2}, '{0, 0, 1}};
      for (int trial = 0; trial < 4; trial++) begin
        logic [31:0] old_value;
        logic [31:0] new_value;
        logic [31:0] data;
        logic [1:0] write_resp;
        logic [1:0] read_resp;
        longint unsigned accepted;
        old_value = 32'h0AAA ^ 32'(trial);
        new_value = 32'h0555 ^ 32'(trial);
        host.write_expect(REG_IRQ_ENABLE, old_value, RESP_OKAY, "IRQ_ENABLE");
        fork
          host.write(REG_IRQ_ENABLE, new_value, write_resp, 4'hF, delays[trial][0],
                     delays[trial][1]);
          host.read(REG_IRQ_ENABLE, data, read_resp, delays[trial][2]);
        join
        accepted = host.aw_cycle > host.w_cycle ? host.aw_cycle : host.w_cycle;
        check(write_resp == RESP_OKAY && read_resp == RESP_OKAY,
              "simultaneous read and write: expected OKAY on both");
        if (host.ar_cycle <= accepted)
          check(data == old_value, $sformatf(
                "read with AR at cycle %0d and write at cycle %0d of IRQ_ENABLE: expected old %08h, got %08h",
                host.ar_cycle,
                accepted,
                old_value,
                data
                ));
        else if (host.ar_cycle > host.b_cycle)
          check(data == new_value, $sformatf(
                "read with AR after B of IRQ_ENABLE: expected new %08h, got %08h", new_value, data
                ));
        else
          check(data == old_value || data == new_value, $sformatf(
                "read during a write of IRQ_ENABLE: expected %08h or %08h, got %08h",
                old_value,
                new_value,
                data
                ));
        host.read_expect(REG_IRQ_ENABLE, new_value, '1, RESP_OKAY, "IRQ_ENABLE after the race");
      end
      host.write_expect(REG_IRQ_ENABLE, 0, RESP_OKAY, "IRQ_ENABLE");
    endtask

    // AW AND W ORDER
    task check_channel_order();
      logic [1:0] resp;
      int delays[4][2] = '{'{0, 3}, '{3, 0}, '{0, 12}, '{12, 0}};
      for (int trial = 0; trial < 4; trial++) begin
        logic [31:0] value;
        value = 32'h0010_0000 | 32'(trial);
        host.write(REG_ENC_DESC_LEN, value, resp, 4'hF, delays[trial][0], delays[trial][1]);
        check(resp == RESP_OKAY, $sformatf(
              "write with AW delay %0d and W delay %0d: got resp %0d",
              delays[trial][0],
              delays[trial][1],
              resp
              ));
        host.read_expect(
            REG_ENC_DESC_LEN, value, '1, RESP_OKAY, $sformatf(
            "ENC_DESC_LEN with AW delay %0d and W delay %0d", delays[trial][0], delays[trial][1]));
      end
      host.write(REG_ID, 32'h0, resp, 4'hF, 0, 5);
      check(resp == RESP_SLVERR, "RO write with W after AW: expected SLVERR");
      host.write(REG_ID, 32'h0, resp, 4'hF, 5, 0);
      check(resp == RESP_SLVERR, "RO write with AW after W: expected SLVERR");
      host.write_expect(REG_ENC_DESC_LEN, 0, RESP_OKAY, "ENC_DESC_LEN");
    endtask

    // LATENCY READOUT
    task check_latency();
      int unsigned latency;
      latency = SPEC_L_HEAD + cfg.num_proc * (cfg.m_max + SPEC_P_PROC) + SPEC_L_TAIL;
      host.read_expect(REG_LAT_DEC, latency, '1, RESP_OKAY,
                       "LAT_DEC against L_HEAD + num_proc x (m_max + P_PROC) + L_TAIL");
      host.read_expect(REG_LAT_DEC_PORT, SPEC_D_RX + latency + SPEC_D_OUT, '1, RESP_OKAY,
                       "LAT_DEC_PORT");
      host.read_expect(REG_LAT_ENC, SPEC_LAT_ENC, '1, RESP_OKAY, "LAT_ENC");
      check(dec_latency(cfg) == latency, $sformatf(
            "pfc_pkg latency constants give L = %0d, the specification gives %0d",
            dec_latency(
                cfg
            ),
            latency
            ));
      if (cfg.num_proc == 12 && cfg.m_max == 128)
        check(latency == 1616 && latency <= 1700, $sformatf("L at the defaults is %0d", latency));
    endtask

    // CLEAR AGAINST EVENT IN ONE CYCLE
    // NO_DESC comes from an LLR beat with no open descriptor. The beat is sent
    // at a fixed cycle and the clear moves one cycle per trial, so one trial
    // puts the clear in the cycle of the event whatever the decoder's delay.
    task check_event_races();
      bit status_kept[$];
      bit count_kept[$];
      int zeros;
      logic [31:0] events;
      logic [31:0] value;

      host.write_expect(REG_IRQ_ENABLE, 32'h1 << IRQ_NO_DESC, RESP_OKAY, "IRQ_ENABLE");
      events = 0;
      zeros  = 0;
      for (int offset = 0; offset < 80 && zeros < 3; offset++) begin
        longint unsigned start;

        // IRQ_STATUS clear
        host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
        host.clocks(4);
        check(sys.irq === 1'b0, "irq expected low after clearing IRQ_STATUS");
        orphan_llr_beat(6, 16'h7000 + 16'(offset));
        watch_active = 1'b1;
        fork
          watch_irq();
          begin
            host.clocks(offset);
            host.write_expect(REG_IRQ_STATUS, 32'h1 << IRQ_NO_DESC, RESP_OKAY, "W1C NO_DESC");
            events++;
            host.poll(REG_COUNTER + 16'(4 * CNT_NO_DESC), events, '1, 2000,
                      "NO_DESC counter after an LLR beat with no descriptor");
            watch_active = 1'b0;
          end
        join
        read(REG_IRQ_STATUS, value);
        check(value[IRQ_NO_DESC] || irq_was_high, $sformatf(
              "W1C of IRQ_STATUS issued %0d cycles after the NO_DESC beat was queued: expected the bit kept or irq seen high, got status %08h and irq never high",
              offset,
              value
              ));
        status_kept.push_back(value[IRQ_NO_DESC]);

        // Counter clear
        host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
        host.clocks(4);
        orphan_llr_beat(6, 16'h7100 + 16'(offset));
        host.clocks(offset);
        host.write_expect(REG_COUNTER + 16'(4 * CNT_NO_DESC), 32'hFFFF_FFFF, RESP_OKAY,
                          "NO_DESC counter clear");
        host.poll(REG_IRQ_STATUS, 32'h1 << IRQ_NO_DESC, 32'h1 << IRQ_NO_DESC, 2000,
                  "NO_DESC event after an LLR beat with no descriptor");
        counter(CNT_NO_DESC, value);
        check(value <= 1, $sformatf(
              "NO_DESC counter clear issued %0d cycles after the beat was queued: expected 0 or 1, got %0d",
              offset,
              value
              ));
        count_kept.push_back(value == 1);
        events = value;
        zeros  = status_kept[offset] ? 0 : zeros + 1;
      end

      check(status_kept[0] && zeros == 3, "NO_DESC clear sweep did not cross the event cycle");
      foreach (status_kept[i]) begin
        if (i > 0 && status_kept[i] && !status_kept[i-1])
          fail($sformatf("IRQ_STATUS sweep not monotonic at clear offset %0d", i));
        check(count_kept[i] == status_kept[i], $sformatf(
              "clear offset %0d: IRQ_STATUS kept %0d but counter kept %0d; a counter clear in the event cycle must leave 1 as the status bit stays set",
              i,
              status_kept[i],
              count_kept[i]
              ));
      end
      host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
      host.write_expect(REG_IRQ_ENABLE, 0, RESP_OKAY, "IRQ_ENABLE");
    endtask

    // COUNTER READ WHILE COUNTING
    task check_counting_reads();
      logic [31:0] value;
      logic [31:0] previous;
      logic [1:0] resp;
      int beats;
      beats = 24;
      host.write_expect(REG_COUNTER + 16'(4 * CNT_NO_DESC), 0, RESP_OKAY, "NO_DESC counter clear");
      for (int i = 0; i < beats; i++) orphan_llr_beat(3, 16'h7200 + 16'(i));
      previous = 0;
      while (modem.busy() || previous < beats) begin
        counter(CNT_NO_DESC, value);
        check(value >= previous && value <= beats, $sformatf(
              "NO_DESC read while counting: expected %0d..%0d, got %0d", previous, beats, value));
        previous = value;
        if (!modem.busy() && value < beats)
          host.poll(REG_COUNTER + 16'(4 * CNT_NO_DESC), beats, '1, 2000,
                    "NO_DESC after a run of beats");
      end

      // Partial strobe leaves the counter alone
      host.write(REG_COUNTER + 16'(4 * CNT_NO_DESC), 32'h0, resp, 4'h3);
      check(resp == RESP_SLVERR, "counter clear with WSTRB 3: expected SLVERR");
      expect_counter(CNT_NO_DESC, beats, "counter after a partial-strobe clear");
      host.write_expect(REG_COUNTER + 16'(4 * CNT_NO_DESC), 32'h1234, RESP_OKAY, "counter clear");
      expect_counter(CNT_NO_DESC, 0, "counter after a clear");
      host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
      host.read_expect(REG_IRQ_STATUS, 0, '1, RESP_OKAY, "IRQ_STATUS after W1C of all bits");
    endtask

    // FIRST CYCLE AFTER EACH RESET
    task check_reset_first_cycle();
      logic [31:0] data;
      logic [ 1:0] resp;
      logic [ 1:0] write_resp;
      logic [31:0] record_word;

      // Hard reset with AR, AW and W offered in the first cycle
      host.write_expect(REG_IRQ_ENABLE, 32'h7FFF, RESP_OKAY, "IRQ_ENABLE");
      host.write_expect(REG_DEC_DESC_LEN, 32'h55, RESP_OKAY, "DEC_DESC_LEN");
      @(negedge sys.clk);
      sys.rst_n = 1'b0;
      host.idle();
      repeat (5) @(posedge sys.clk);
      sys.rst_n <= 1'b1;
      host.axil.araddr <= REG_ID;
      host.axil.arvalid <= 1'b1;
      host.axil.rready <= 1'b1;
      host.axil.awaddr <= REG_IRQ_ENABLE;
      host.axil.awvalid <= 1'b1;
      host.axil.wdata <= 32'h0000_0011;
      host.axil.wstrb <= 4'hF;
      host.axil.wvalid <= 1'b1;
      host.axil.bready <= 1'b1;
      @(posedge sys.clk);
      check(host.axil.arready === 1'b1 && host.axil.awready === 1'b1 && host.axil.wready === 1'b1,
            $sformatf(
            "first cycle after hard reset: expected AR, AW and W taken, got ready %b%b%b",
            host.axil.arready,
            host.axil.awready,
            host.axil.wready
            ));
      host.axil.arvalid <= 1'b0;
      host.axil.awvalid <= 1'b0;
      host.axil.wvalid  <= 1'b0;
      fork
        host.take_r(data, resp);
        host.take_b(write_resp);
      join
      check(data == 32'h5046_4543 && resp == RESP_OKAY, $sformatf(
            "ID read in the first cycle after reset: got %08h resp %0d", data, resp));
      check(write_resp == RESP_OKAY,
            "IRQ_ENABLE write in the first cycle after reset: expected OKAY");
      host.read_expect(REG_IRQ_ENABLE, 32'h11, '1, RESP_OKAY, "IRQ_ENABLE written after reset");
      host.read_expect(REG_DEC_DESC_LEN, 0, '1, RESP_OKAY, "DEC_DESC_LEN after hard reset");
      host.read_expect(REG_TBL_STATUS, 0, '1, RESP_OKAY, "TBL_STATUS after hard reset");
      host.write_expect(REG_IRQ_ENABLE, 0, RESP_OKAY, "IRQ_ENABLE");

      // Soft resets need a committed slot for the descriptor pushes
      build_code();
      load_and_commit(0);
      for (int path = 0; path < 2; path++) begin
        logic [15:0] len_reg;
        logic [15:0] push_reg;
        logic [15:0] status_reg;
        logic [31:0] srst;
        logic [15:0] tag;
        logic [1:0] resps[$];
        logic [31:0] refused;
        len_reg = path == PATH_ENC ? REG_ENC_DESC_LEN : REG_DEC_DESC_LEN;
        push_reg = path == PATH_ENC ? REG_ENC_DESC_PUSH : REG_DEC_DESC_PUSH;
        status_reg = path == PATH_ENC ? REG_ENC_Q_STATUS : REG_DEC_Q_STATUS;
        srst = 32'h1 << path;
        tag = 16'h5100 + 16'(path);

        host.write_expect(len_reg, 32'd40, RESP_OKAY, "descriptor length");
        host.write_expect(REG_CTRL, srst, RESP_OKAY, "soft reset on");
        counter(CNT_DESC_REFUSED, refused);
        host.write_expect(push_reg, desc_word(0, 0, 1, tag), RESP_SLVERR, "push during soft reset");
        expect_counter(CNT_DESC_REFUSED, refused + 1, "push during soft reset");
        expect_irq_bit(IRQ_DESC_REFUSED, 1, "push during soft reset");

        // The push follows the release with no idle cycle between the writes
        host.write_burst('{REG_CTRL, push_reg}, '{32'h0, desc_word(0, 0, 1, tag)}, resps);
        check(resps[0] == RESP_OKAY && resps[1] == RESP_OKAY, $sformatf(
              "path %0d push right after soft reset: expected OKAY OKAY, got %0d %0d",
              path,
              resps[0],
              resps[1]
              ));
        host.read_expect(status_reg, 32'(cfg.cmpl_depth - 1) << 8, 32'h0000_FF00, RESP_OKAY,
                         "free completion entries after one push");

        // A second soft reset aborts the frame that never got data
        host.write_expect(REG_CTRL, srst, RESP_OKAY, "soft reset on");
        expect_record(path, tag, 12'h047, 12'hFFF, -1, "aborted record after soft reset");
        host.write_expect(REG_CTRL, 0, RESP_OKAY, "soft reset off");
        host.read_expect(status_reg, 32'(cfg.cmpl_depth) << 8, 32'h0001_FFFF, RESP_OKAY,
                         "queue status after the aborted record is popped");
      end
      host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
      read(REG_DEC_CMPL_W0, record_word);
      check(record_word == 0, "DEC_CMPL_W0 expected empty at the end");
    endtask
  endclass

  // TABLE TEST
  class pfc_tb_tables_test extends pfc_tb_test;
    function new(pfc_cfg_t cfg, pfc_tb_host host, pfc_tb_framer framer, pfc_tb_modem modem,
                 pfc_tb_sink sink, virtual pfc_tb_sys_if sys);
      super.new(cfg, host, framer, modem, sink, sys);
    endfunction

    task run();
      string part;
      build_code();
      if ($value$plusargs("PART=%s", part)) begin
        case (part)
          "length_limit": check_length_limit();
          "tag_order": check_tag_order();
          default: fail($sformatf("unknown part %s", part));
        endcase
        return;
      end
      host.read_expect(REG_TBL_STATUS, 0, '1, RESP_OKAY, "TBL_STATUS after reset");
      check_words();
      check_stepping();
      check_reserved();
      check_commit();
      check_refused_push();
      check_encoder_lock();
      check_decoder_lock();
      check_generation_wrap();
      check_full_queue();
    endtask

    function index_list_t sample_indices();
      index_list_t indices;
      int phases[3];
      phases  = '{0, 1, cfg.t_max - 1};
      indices = '{16'h000, 16'h001};
      foreach (phases[i]) begin
        for (int j = 0; j < 3; j++) indices.push_back(16'h100 + 16'(4 * phases[i] + j));
        for (int w = 0; w < (cfg.m_max + 31) / 32; w++)
        indices.push_back(16'h400 + 16'(4 * phases[i] + w));
        for (int k = 0; k < 8; k++) indices.push_back(16'h800 + 16'(8 * phases[i] + k));
      end
      return indices;
    endfunction

    // WRITE AND READ BACK
    task check_words();
      logic [15:0] indices[$];
      logic [31:0] written[2] [$];
      indices = sample_indices();
      for (int slot = 0; slot < 2; slot++) begin
        foreach (indices[i]) begin
          logic [31:0] value;
          value = $urandom & stored_mask(indices[i]);
          written[slot].push_back(value);
          host.write_expect(REG_TBL_ADDR, {15'b0, 1'(slot), indices[i]}, RESP_OKAY, "TBL_ADDR");
          host.write_expect(REG_TBL_DATA, value, RESP_OKAY, $sformatf(
                            "slot %0d word %03h", slot, indices[i]));
        end
      end
      for (int slot = 0; slot < 2; slot++) begin
        foreach (indices[i]) begin
          host.write_expect(REG_TBL_ADDR, {15'b0, 1'(slot), indices[i]}, RESP_OKAY, "TBL_ADDR");
          host.read_expect(REG_TBL_DATA, written[slot][i], '1, RESP_OKAY, $sformatf(
                           "read back slot %0d word %03h", slot, indices[i]));
        end
      end

      // All ones read back as the stored field widths
      foreach (indices[i]) begin
        host.write_expect(REG_TBL_ADDR, {16'b0, indices[i]}, RESP_OKAY, "TBL_ADDR");
        host.write_expect(REG_TBL_DATA, '1, RESP_OKAY, "all-ones word");
        host.write_expect(REG_TBL_ADDR, {16'b0, indices[i]}, RESP_OKAY, "TBL_ADDR");
        host.read_expect(REG_TBL_DATA, stored_mask(indices[i]), '1, RESP_OKAY, $sformatf(
                         "all ones written to word %03h", indices[i]));
      end
      for (int slot = 0; slot < 2; slot++) begin
        foreach (indices[i]) begin
          if (slot == 0) begin
            host.write_expect(REG_TBL_ADDR, {15'b0, 1'(slot), indices[i]}, RESP_OKAY, "TBL_ADDR");
            host.write_expect(REG_TBL_DATA, written[slot][i], RESP_OKAY, "restore");
          end
          host.write_expect(REG_TBL_ADDR, {15'b0, 1'(slot), indices[i]}, RESP_OKAY, "TBL_ADDR");
          host.read_expect(REG_TBL_DATA, written[slot][i], '1, RESP_OKAY, $sformatf(
                           "slot %0d word %03h after writes to the other slot", slot, indices[i]));
        end
      end
    endtask

    // INDEX STEPPING
    task check_stepping();
      logic [31:0] values[6];
      logic [31:0] data;
      host.write_expect(REG_TBL_ADDR, 32'h0001_0100, RESP_OKAY, "TBL_ADDR");
      for (int i = 0; i < 6; i++) begin
        values[i] = $urandom & stored_mask(16'h100 + 16'(i));
        host.write_expect(REG_TBL_DATA, values[i], i == 3 ? RESP_SLVERR : RESP_OKAY, $sformatf(
                          "stepped write %0d", i));
      end
      host.read_expect(REG_TBL_ADDR, 32'h0001_0106, '1, RESP_OKAY, "TBL_ADDR after six writes");
      host.write_expect(REG_TBL_ADDR, 32'h0001_0100, RESP_OKAY, "TBL_ADDR");
      for (int i = 0; i < 6; i++) begin
        logic [1:0] resp;
        host.read(REG_TBL_DATA, data, resp);
        if (i != 3)
          check(resp == RESP_OKAY && data == values[i], $sformatf(
                "stepped read %0d: expected %08h, got %08h resp %0d", i, values[i], data, resp));
      end
      host.read_expect(REG_TBL_ADDR, 32'h0001_0106, '1, RESP_OKAY, "TBL_ADDR after six reads");
    endtask

    // RESERVED INDICES
    task check_reserved();
      logic [15:0] indices[$];
      indices = '{
          16'h002,
          16'h0FF,
          16'h103,
          16'h103 + 16'(4 * (cfg.t_max - 1)),
          16'h3FF,
          16'h7FF,
          16'h1000,
          16'hFFFF
      };
      if (cfg.t_max < 64) indices.push_back(16'h100 + 16'(4 * cfg.t_max));
      if (cfg.t_max < 64) indices.push_back(16'h400 + 16'(4 * cfg.t_max));
      if (cfg.t_max < 64) indices.push_back(16'h800 + 16'(8 * cfg.t_max));
      if (cfg.m_max < 128) indices.push_back(16'h403);
      indices.push_back(16'h800 + 16'(8 * cfg.t_max));
      foreach (indices[i]) begin
        check(reserved_index(indices[i]), $sformatf("index %04h listed as reserved", indices[i]));
        for (int slot = 0; slot < 2; slot++) begin
          host.write_expect(REG_TBL_ADDR, {15'b0, 1'(slot), indices[i]}, RESP_OKAY, "TBL_ADDR");
          host.write_expect(REG_TBL_DATA, 32'h0000_0001, RESP_SLVERR, $sformatf(
                            "write to reserved word %04h", indices[i]));
          host.read_expect(REG_TBL_ADDR, {15'b0, 1'(slot), 16'(indices[i] + 1)}, '1, RESP_OKAY,
                           "TBL_ADDR steps after a refused write");
        end
      end
    endtask

    // COMMIT, GENERATION AND VALID
    task check_commit();
      host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
      write_code(0);
      write_code(1);
      host.read_expect(REG_TBL_STATUS, 0, '1, RESP_OKAY, "TBL_STATUS before any commit");
      host.write_expect(REG_TBL_COMMIT, 32'h0, RESP_OKAY, "commit slot 0");
      host.read_expect(REG_TBL_STATUS, 32'h0000_0101, '1, RESP_OKAY,
                       "after the first commit of slot 0");
      host.write_expect(REG_TBL_COMMIT, 32'h0, RESP_OKAY, "commit slot 0");
      host.write_expect(REG_TBL_COMMIT, 32'h1, RESP_OKAY, "commit slot 1");
      host.read_expect(REG_TBL_STATUS, 32'h0001_0203, '1, RESP_OKAY, "after three commits");

      // A word write clears valid and keeps the generation
      host.write_expect(REG_TBL_ADDR, 32'h0001_0000, RESP_OKAY, "TBL_ADDR");
      host.write_expect(REG_TBL_DATA, code_words[16'h000], RESP_OKAY, "slot 1 PARAM");
      host.read_expect(REG_TBL_STATUS, 32'h0001_0201, '1, RESP_OKAY, "after a write to slot 1");

      // A refused write changes nothing
      host.write_expect(REG_TBL_ADDR, 32'h0000_0103, RESP_OKAY, "TBL_ADDR");
      host.write_expect(REG_TBL_DATA, 32'h0, RESP_SLVERR, "reserved word in slot 0");
      host.read_expect(REG_TBL_STATUS, 32'h0001_0201, '1, RESP_OKAY, "after a reserved write");
    endtask

    // DESCRIPTORS REFUSED
    task check_refused_push();
      logic [31:0] refused;
      counter(CNT_DESC_REFUSED, refused);
      for (int path = 0; path < 2; path++) begin
        host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
        push_desc(path, 16, 1, 0, 1, 16'h6100, RESP_SLVERR, "push naming uncommitted slot 1");
        refused++;
        expect_counter(CNT_DESC_REFUSED, refused, "push naming uncommitted slot 1");
        expect_irq_bit(IRQ_DESC_REFUSED, 1, "push naming uncommitted slot 1");
        push_desc(path, 0, 0, 0, 1, 16'h6101, RESP_SLVERR, "push of length zero");
        refused++;
        expect_counter(CNT_DESC_REFUSED, refused, "push of length zero");
        host.read_expect(path == PATH_ENC ? REG_ENC_Q_STATUS : REG_DEC_Q_STATUS,
                         32'(cfg.cmpl_depth) << 8, '1, RESP_OKAY, "queue after refused pushes");
      end
      host.write_expect(REG_TBL_COMMIT, 32'h1, RESP_OKAY, "commit slot 1");
      host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
    endtask

    // ENCODER CHAIN LOCKS ITS SLOT
    task check_encoder_lock();
      logic [31:0] status;
      logic [31:0] locked;
      logic [31:0] refused;
      logic [31:0] data;
      int first_length;
      int last_length;
      int tail;

      first_length = 5;
      last_length  = 7;
      host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
      host.write_expect(REG_IRQ_ENABLE, 32'h1 << IRQ_SLOT_LOCKED, RESP_OKAY, "IRQ_ENABLE");

      // Open a continuous chain on slot 0 with no data
      push_desc(PATH_ENC, first_length, 0, 0, 0, 16'h0A01, RESP_OKAY, "continuous push on slot 0");
      host.poll(REG_TBL_STATUS, 32'h4, 32'hC, 200, "slot 0 locked by the open chain");
      table_status(status);
      counter(CNT_SLOT_LOCKED, locked);

      host.write_expect(REG_TBL_ADDR, 32'h0000_0100, RESP_OKAY, "TBL_ADDR");
      host.write_expect(REG_TBL_DATA, 32'h0102_0304, RESP_SLVERR, "write to locked slot 0");
      expect_counter(CNT_SLOT_LOCKED, locked + 1, "write to locked slot 0");
      expect_irq_bit(IRQ_SLOT_LOCKED, 1, "write to locked slot 0");
      check(sys.irq === 1'b1, "irq expected high with SLOT_LOCKED enabled and set");
      host.write_expect(REG_TBL_COMMIT, 32'h0, RESP_SLVERR, "commit of locked slot 0");
      expect_counter(CNT_SLOT_LOCKED, locked + 2, "commit of locked slot 0");
      host.read_expect(REG_TBL_STATUS, status, '1, RESP_OKAY, "TBL_STATUS after refused writes");
      host.write_expect(REG_TBL_ADDR, 32'h0000_0100, RESP_OKAY, "TBL_ADDR");
      host.read_expect(REG_TBL_DATA, code_words[16'h100], '1, RESP_OKAY,
                       "locked slot 0 word 100 unchanged");

      // The other slot stays writable, and a chain cannot switch slots
      counter(CNT_DESC_REFUSED, refused);
      push_desc(PATH_ENC, last_length, 1, 0, 1, 16'h0A09, RESP_SLVERR,
                "push naming slot 1 after a continuous frame on slot 0");
      expect_counter(CNT_DESC_REFUSED, refused + 1, "slot switch inside a chain");
      host.write_expect(REG_TBL_ADDR, 32'h0001_0001, RESP_OKAY, "TBL_ADDR");
      host.write_expect(REG_TBL_DATA, code_words[16'h001], RESP_OKAY, "write to unlocked slot 1");
      host.write_expect(REG_TBL_COMMIT, 32'h1, RESP_OKAY, "commit slot 1");

      // Close the chain and run both frames through the encoder
      push_desc(PATH_ENC, last_length, 0, 0, 1, 16'h0A02, RESP_OKAY, "terminated push on slot 0");
      tail = tail_length((first_length + last_length) % code_period);
      fork
        begin
          for (int i = 0; i < first_length; i++) framer.send($urandom, 1'b0, i == first_length - 1);
          for (int i = 0; i < last_length; i++) framer.send($urandom, 1'b0, i == last_length - 1);
        end
        begin
          expect_record(PATH_ENC, 16'h0A01, 12'h001, 12'hFFF, first_length,
                        "continuous frame record");
          expect_record(PATH_ENC, 16'h0A02, 12'h003, code_from_file ? 12'hFFF : 12'hFDB,
                        last_length + tail, "terminated frame record");
        end
      join
      host.poll(REG_TBL_STATUS, 32'h0, 32'hC, 200, "slot 0 unlocked after the chain closes");
      expect_counter(CNT_ENC_FRAMES, 2, "encoder frames");
      host.write_expect(REG_TBL_ADDR, 32'h0000_0100, RESP_OKAY, "TBL_ADDR");
      host.write_expect(REG_TBL_DATA, code_words[16'h100], RESP_OKAY, "write to unlocked slot 0");
      table_status(data);
      check(data[1:0] == 2'b10, $sformatf(
            "valid after a write to slot 0: expected 10, got %02b", data[1:0]));
      host.write_expect(REG_TBL_COMMIT, 32'h0, RESP_OKAY, "commit slot 0");
      host.write_expect(REG_IRQ_ENABLE, 0, RESP_OKAY, "IRQ_ENABLE");
      host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
    endtask

    // DECODER DESCRIPTOR LOCKS ITS SLOT
    task check_decoder_lock();
      logic [31:0] locked;
      push_desc(PATH_DEC, 9, 1, 1, 1, 16'h0B01, RESP_OKAY, "decoder push on slot 1");
      host.poll(REG_TBL_STATUS, 32'h8, 32'hC, 200, "slot 1 locked by a queued decoder frame");
      counter(CNT_SLOT_LOCKED, locked);
      host.write_expect(REG_TBL_ADDR, 32'h0001_0101, RESP_OKAY, "TBL_ADDR");
      host.write_expect(REG_TBL_DATA, 32'h0, RESP_SLVERR, "write to slot 1 locked by the decoder");
      expect_counter(CNT_SLOT_LOCKED, locked + 1, "write to slot 1 locked by the decoder");
      host.write_expect(REG_TBL_ADDR, 32'h0001_0101, RESP_OKAY, "TBL_ADDR");
      host.read_expect(REG_TBL_DATA, code_words[16'h101], '1, RESP_OKAY,
                       "slot 1 word 101 unchanged");

      host.write_expect(REG_CTRL, 32'h2, RESP_OKAY, "decoder soft reset on");
      expect_record(PATH_DEC, 16'h0B01, 12'h047, 12'hFFF, 0, "aborted decoder record");
      host.write_expect(REG_CTRL, 32'h0, RESP_OKAY, "decoder soft reset off");
      host.poll(REG_TBL_STATUS, 32'h0, 32'hC, 200, "slot 1 unlocked after the abort");
      host.write_expect(REG_DEC_CMPL_POP, 32'h0, RESP_SLVERR, "pop with no decoder record");
      host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
    endtask

    // PUSH REFUSED WITH THE QUEUE FULL
    // Without information or LLR beats no frame binds, except that the encoder
    // may start its first frame. Pushes go on until the queue holds its depth.
    task check_full_queue();
      logic [31:0] status;
      logic [31:0] refused;
      logic [15:0] status_reg;
      int depth;
      int pushed;
      for (int path = 0; path < 2; path++) begin
        status_reg = path == PATH_ENC ? REG_ENC_Q_STATUS : REG_DEC_Q_STATUS;
        depth = path == PATH_ENC ? cfg.enc_desc_depth : cfg.dec_desc_depth;
        pushed = 0;
        read(status_reg, status);
        while (int'(status[7:0]) < depth) begin
          check(pushed <= depth, $sformatf(
                "path %0d: queue holds %0d after %0d pushes", path, status[7:0], pushed));
          push_desc(path, 24, 0, 0, 1, 16'h7000 + 16'(256 * path + pushed), RESP_OKAY,
                    "push into a queue with room");
          pushed++;
          read(status_reg, status);
        end
        check(int'(status[15:8]) == cfg.cmpl_depth - pushed, $sformatf(
              "path %0d: %0d free completion entries after %0d pushes, expected %0d",
              path,
              status[15:8],
              pushed,
              cfg.cmpl_depth - pushed
              ));

        host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
        counter(CNT_DESC_REFUSED, refused);
        push_desc(path, 24, 0, 0, 1, 16'h7EEE, RESP_SLVERR, "push into a full queue");
        expect_counter(CNT_DESC_REFUSED, refused + 1, "push into a full queue");
        expect_irq_bit(IRQ_DESC_REFUSED, 1, "push into a full queue");
        host.read_expect(status_reg, status, 32'h0000_FFFF, RESP_OKAY,
                         "queue status after the refused push");
        cover_point("descriptor refused with the queue full");

        // Soft reset aborts every entry, in push order
        host.write_expect(REG_CTRL, 32'h1 << path, RESP_OKAY, "soft reset on");
        for (int i = 0; i < pushed; i++)
        expect_record(path, 16'h7000 + 16'(256 * path + i), 12'h047, 12'hFFF, 0,
                      "aborted record of a full queue");
        host.write_expect(REG_CTRL, 32'h0, RESP_OKAY, "soft reset off");
        host.read_expect(status_reg, 32'(cfg.cmpl_depth) << 8, 32'h0001_FFFF, RESP_OKAY,
                         "queue status after the aborted records");
      end
      host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
    endtask

    // DECODER TAG ORDER
    // A decoder push is taken only with a tag 1 to 32767 ahead of the previous
    // accepted decoder tag, until rst_n or a decoder soft reset clears it. No
    // LLR beat is sent, so every accepted descriptor stays queued.
    task check_tag_order();
      logic [31:0] refused;
      int queued;
      load_and_commit(0);
      counter(CNT_DESC_REFUSED, refused);
      queued = 0;

      // Order against the previous accepted tag, modulo 2^16
      dec_push(16'h8000, RESP_OKAY, "first decoder push after rst_n", refused, queued);
      dec_push(16'h8000, RESP_SLVERR, "the same tag again", refused, queued);
      dec_push(16'h7FFF, RESP_SLVERR, "a tag one behind", refused, queued);
      dec_push(16'h0000, RESP_SLVERR, "a tag 32768 ahead", refused, queued);
      dec_push(16'hFFFF, RESP_OKAY, "a tag 32767 ahead", refused, queued);
      dec_push(16'h0003, RESP_OKAY, "a tag four ahead across the wrap", refused, queued);
      dec_push(16'h0001, RESP_SLVERR, "a tag two behind across the wrap", refused, queued);
      dec_push(16'h0004, RESP_OKAY, "the next tag after refused pushes", refused, queued);

      // The encoder path has no tag rule, and its soft reset leaves the decoder's order alone
      for (int i = 0; i < 3; i++)
        push_desc(PATH_ENC, 8, 0, 0, 1, i == 2 ? 16'h0001 : 16'h0004, RESP_OKAY,
                  "encoder push with a repeated or older tag");
      host.write_expect(REG_CTRL, 32'h1, RESP_OKAY, "encoder soft reset on");
      for (int i = 0; i < 3; i++)
        expect_record(PATH_ENC, i == 2 ? 16'h0001 : 16'h0004, 12'h047, 12'hFFF, -1,
                      "aborted encoder record");
      host.write_expect(REG_CTRL, 32'h0, RESP_OKAY, "encoder soft reset off");
      dec_push(16'h0002, RESP_SLVERR, "a tag behind after an encoder soft reset", refused, queued);

      // A decoder soft reset lets the next push take any tag
      host.write_expect(REG_CTRL, 32'h2, RESP_OKAY, "decoder soft reset on");
      expect_record(PATH_DEC, 16'h8000, 12'h047, 12'hFFF, 0, "aborted decoder record");
      expect_record(PATH_DEC, 16'hFFFF, 12'h047, 12'hFFF, 0, "aborted decoder record");
      expect_record(PATH_DEC, 16'h0003, 12'h047, 12'hFFF, 0, "aborted decoder record");
      expect_record(PATH_DEC, 16'h0004, 12'h047, 12'hFFF, 0, "aborted decoder record");
      host.write_expect(REG_CTRL, 32'h0, RESP_OKAY, "decoder soft reset off");
      queued = 0;
      dec_push(16'h0002, RESP_OKAY, "first push after a decoder soft reset", refused, queued);
      dec_push(16'h0002, RESP_SLVERR, "the same tag after a decoder soft reset", refused, queued);
      dec_push(16'h8002, RESP_SLVERR, "a tag 32768 ahead after a decoder soft reset", refused,
               queued);

      // So does rst_n, after which the slot must be loaded again
      host.hard_reset(5);
      host.clocks(2);
      expect_counter(CNT_DESC_REFUSED, 0, "DESC_REFUSED after rst_n");
      refused = 0;
      queued  = 0;
      load_and_commit(0);
      dec_push(16'h0001, RESP_OKAY, "first push after rst_n", refused, queued);
      dec_push(16'h0001, RESP_SLVERR, "the same tag after rst_n", refused, queued);
      dec_push(16'h0002, RESP_OKAY, "the next tag after rst_n", refused, queued);

      host.write_expect(REG_CTRL, 32'h2, RESP_OKAY, "decoder soft reset on");
      expect_record(PATH_DEC, 16'h0001, 12'h047, 12'hFFF, 0, "aborted decoder record");
      expect_record(PATH_DEC, 16'h0002, 12'h047, 12'hFFF, 0, "aborted decoder record");
      host.write_expect(REG_CTRL, 32'h0, RESP_OKAY, "decoder soft reset off");
      host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
    endtask

    // One decoder push of a terminated slot-0 frame. A refused push counts in
    // DESC_REFUSED, sets its IRQ_STATUS bit and leaves the queue as it was.
    task dec_push(logic [15:0] tag, logic [1:0] expected, string what, inout logic [31:0] refused,
                  inout int queued);
      logic [31:0] status;
      host.write_expect(REG_IRQ_STATUS, '1, RESP_OKAY, "IRQ_STATUS clear");
      push_desc(PATH_DEC, 12, 0, 0, 1, tag, expected, $sformatf("%s (tag %04h)", what, tag));
      if (expected == RESP_OKAY) queued++;
      else refused++;
      expect_counter(CNT_DESC_REFUSED, refused, what);
      expect_irq_bit(IRQ_DESC_REFUSED, expected != RESP_OKAY, what);
      read(REG_DEC_Q_STATUS, status);
      check(int'(status[7:0]) == queued && int'(status[15:8]) == cfg.cmpl_depth - queued, $sformatf(
            "%s: %0d queued and %0d free completion entries expected, got DEC_Q_STATUS %08h",
            what,
            queued,
            cfg.cmpl_depth - queued,
            status
            ));
    endtask

    // FRAME AT THE LENGTH LIMIT
    // One terminated frame of 2^24-1 steps from the PRBS source through the
    // loopback into the decoder, checked at decoded out, in both records and
    // by the PRBS checker. Run it on the smallest build with a code file.
    task check_length_limit();
      localparam int unsigned LIMIT = (1 << 24) - 1;
      localparam logic [15:0] TAG = 16'h4C1A;
      int unsigned tail;
      longint unsigned beats;
      longint unsigned deadline;
      logic [63:0] checked_bits;
      logic [31:0] value;
      logic [31:0] expected_crc;
      bit seen_last;

      check(code_from_file, "length_limit needs +CODE with a code of this build");
      tail = tail_length(LIMIT % code_period);
      load_and_commit(0);
      host.write_expect(REG_CTRL, 32'h3, RESP_OKAY, "both soft resets");
      host.write_expect(REG_BIST_CTRL, 32'h0000_030F, RESP_OKAY,
                        "PRBS-31 source, checker, CRC, loopback");
      host.write_expect(REG_CTRL, 32'h0, RESP_OKAY, "soft resets off");

      host.write_expect(REG_DEC_DESC_LEN, LIMIT, RESP_OKAY, "DEC_DESC_LEN");
      host.read_expect(REG_DEC_DESC_LEN, 32'h00FF_FFFF, '1, RESP_OKAY, "DEC_DESC_LEN at the limit");
      host.write_expect(REG_DEC_DESC_PUSH, desc_word(0, 0, 1, TAG), RESP_OKAY, "decoder push");
      host.write_expect(REG_ENC_DESC_LEN, LIMIT, RESP_OKAY, "ENC_DESC_LEN");
      host.write_expect(REG_ENC_DESC_PUSH, desc_word(0, 0, 1, TAG), RESP_OKAY, "encoder push");

      // Decoded out: one beat per information step, sof first, TLAST last
      beats = 0;
      seen_last = 1'b0;
      deadline = sys.cycle + longint'(LIMIT) + longint'(tail) + 100000;
      while (!seen_last) begin
        @(posedge sys.clk);
        check(sys.cycle < deadline, $sformatf(
              "decoded beat %0d not out by cycle %0d", beats, deadline));
        if (sink.dec.tvalid === 1'b1 && sink.dec.tready === 1'b1) begin
          check(sink.dec.tuser[2:0] == {1'b0, beats == 0, 1'b0} && sink.dec.tuser[30:15] == TAG,
                $sformatf("decoded beat %0d: TUSER %08h", beats, sink.dec.tuser));
          seen_last = sink.dec.tlast;
          beats++;
        end
      end
      check(beats == LIMIT, $sformatf("TLAST on decoded beat %0d, expected %0d", beats, LIMIT));

      expect_record(PATH_ENC, TAG, 12'h003, 12'hFFF, int'(LIMIT + tail), "encoder record");
      host.poll(REG_DEC_Q_STATUS, 32'h0001_0000, 32'h0001_0000, 20000, "decoder record");
      read(REG_DEC_CMPL_W2, value);
      check(value == 0, $sformatf("corrected bits %0d, expected 0", value));
      read(REG_DEC_CMPL_W3, value);
      check(value == 0, $sformatf("unsatisfied checks %0d, expected 0", value));
      expect_record(PATH_DEC, TAG, 12'h003, 12'hFFF, int'(LIMIT + tail), "decoder record");
      expect_counter(CNT_ENC_FRAMES, 1, "one encoder frame");
      expect_counter(CNT_DEC_FRAMES, 1, "one decoder frame");
      for (int i = 2; i < NUM_CNT; i++) expect_counter(i, 0, "no event");

      // Statistics from the snapshot that a BIST_STATUS read takes
      repeat (8) @(posedge sys.clk);
      read(REG_BIST_STATUS, value);
      checked_bits = longint'(LIMIT) * longint'(cfg.lanes);
      host.read_expect(REG_BIST_CHK_BITS_LO, checked_bits[31:0], '1, RESP_OKAY, "checked bits");
      host.read_expect(REG_BIST_CHK_BITS_HI, {16'b0, checked_bits[47:32]}, '1, RESP_OKAY,
                       "checked bits, high word");
      host.read_expect(REG_BIST_CHK_ERRS_LO, 0, '1, RESP_OKAY, "bit errors");
      host.read_expect(REG_BIST_CHK_ERRS_HI, 0, '1, RESP_OKAY, "bit errors, high word");
      host.read_expect(REG_BIST_CHK_FRAMES_LO, 0, '1, RESP_OKAY, "errored frames");
      expected_crc = prbs_crc(TAG, LIMIT);
      host.read_expect(REG_BIST_CRC_INFO, expected_crc, '1, RESP_OKAY,
                       "CRC of the information steps");
      host.read_expect(REG_BIST_CRC_DEC, expected_crc, '1, RESP_OKAY, "CRC of decoded out");
      cover_point("frame at the descriptor limit (16777215 steps)");
    endtask

    // CRC-32 of the PRBS-31 steps of one frame with SEED 1, one byte per step
    // and lane group of eight, lane 0 in bit 0
    function logic [31:0] prbs_crc(logic [15:0] tag, int unsigned steps);
      logic [30:0] state;
      logic [31:0] crc;
      logic [7:0] byte_value;
      logic [30:0] seed_x;
      logic b;
      int bytes_per_step;
      seed_x = 31'h1 ^ ({16'b0, tag[14:0]} << 16) ^ 31'(tag);
      state = seed_x == 0 ? 31'h1 : seed_x;  // state[k] is b(k) of the window
      crc = 32'hFFFF_FFFF;
      bytes_per_step = (cfg.lanes + 7) / 8;
      for (int unsigned step = 0; step < steps; step++) begin
        for (int j = 0; j < bytes_per_step; j++) begin
          byte_value = '0;
          for (int l = 0; l < 8; l++) begin
            if (8 * j + l >= cfg.lanes) break;
            b = state[0];
            byte_value[l] = b;
            state = {state[0] ^ state[3], state[30:1]};
          end
          crc ^= {24'b0, byte_value};
          for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
        end
      end
      return ~crc;
    endfunction

    // GENERATION WRAPS AT 8 BITS
    task check_generation_wrap();
      logic [31:0] original;
      table_status(original);
      repeat (256) host.write_expect(REG_TBL_COMMIT, 32'h1, RESP_OKAY, "commit slot 1");
      host.read_expect(REG_TBL_STATUS, original, '1, RESP_OKAY, "TBL_STATUS after 256 commits");
      host.write_expect(REG_TBL_COMMIT, 32'h1, RESP_OKAY, "commit slot 1");
      host.read_expect(REG_TBL_STATUS, original + 32'h0001_0000, 32'h00FF_0000, RESP_OKAY,
                       "generation 1 after 257 commits");
    endtask
  endclass

endpackage
