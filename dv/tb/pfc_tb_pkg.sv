package pfc_tb_pkg;

  // REGISTER MAP
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_VERSION = 16'h004;
  localparam logic [15:0] REG_BUILD0 = 16'h008;
  localparam logic [15:0] REG_BUILD1 = 16'h00C;
  localparam logic [15:0] REG_CTRL = 16'h010;
  localparam logic [15:0] REG_DEC_CFG = 16'h014;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h020;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h024;
  localparam logic [15:0] REG_LAT_DEC = 16'h030;
  localparam logic [15:0] REG_LAT_DEC_PORT = 16'h034;
  localparam logic [15:0] REG_LAT_ENC = 16'h038;
  localparam logic [15:0] REG_COUNTER = 16'h100;
  localparam logic [15:0] REG_ENC_DESC_LEN = 16'h200;
  localparam logic [15:0] REG_ENC_DESC_PUSH = 16'h204;
  localparam logic [15:0] REG_ENC_Q_STATUS = 16'h208;
  localparam logic [15:0] REG_ENC_CMPL_W0 = 16'h210;
  localparam logic [15:0] REG_ENC_CMPL_W1 = 16'h214;
  localparam logic [15:0] REG_ENC_CMPL_POP = 16'h21C;
  localparam logic [15:0] REG_DEC_DESC_LEN = 16'h220;
  localparam logic [15:0] REG_DEC_DESC_PUSH = 16'h224;
  localparam logic [15:0] REG_DEC_Q_STATUS = 16'h228;
  localparam logic [15:0] REG_DEC_CMPL_W0 = 16'h230;
  localparam logic [15:0] REG_DEC_CMPL_W1 = 16'h234;
  localparam logic [15:0] REG_DEC_CMPL_W2 = 16'h238;
  localparam logic [15:0] REG_DEC_CMPL_W3 = 16'h23C;
  localparam logic [15:0] REG_DEC_CMPL_POP = 16'h240;
  localparam logic [15:0] REG_TBL_ADDR = 16'h300;
  localparam logic [15:0] REG_TBL_DATA = 16'h304;
  localparam logic [15:0] REG_TBL_COMMIT = 16'h308;
  localparam logic [15:0] REG_TBL_STATUS = 16'h30C;
  localparam logic [15:0] REG_BIST_CTRL = 16'h400;
  localparam logic [15:0] REG_BIST_PRBS_SEED = 16'h404;
  localparam logic [15:0] REG_BIST_MARKER = 16'h408;
  localparam logic [15:0] REG_BIST_GNG_SEED = 16'h40C;
  localparam logic [15:0] REG_BIST_LB_K = 16'h410;
  localparam logic [15:0] REG_BIST_LB_KSIGMA = 16'h414;
  localparam logic [15:0] REG_BIST_STATUS = 16'h41C;
  localparam logic [15:0] REG_BIST_CHK_BITS_LO = 16'h420;
  localparam logic [15:0] REG_BIST_CHK_BITS_HI = 16'h424;
  localparam logic [15:0] REG_BIST_CHK_ERRS_LO = 16'h428;
  localparam logic [15:0] REG_BIST_CHK_ERRS_HI = 16'h42C;
  localparam logic [15:0] REG_BIST_CHK_FRAMES_LO = 16'h430;
  localparam logic [15:0] REG_BIST_CRC_INFO = 16'h440;
  localparam logic [15:0] REG_BIST_CRC_DEC = 16'h44C;

  // Timing constants as the specification tabulates them, kept apart from the
  // package copies so that a drift between the two shows up as a failure. The
  // top-level runs define them from the specification's latency table.
`ifndef PFC_SPEC_D_RX
  `define PFC_SPEC_D_RX 5
`endif
`ifndef PFC_SPEC_D_OUT
  `define PFC_SPEC_D_OUT 2
`endif
`ifndef PFC_SPEC_LAT_ENC
  `define PFC_SPEC_LAT_ENC 4
`endif
  localparam int unsigned SPEC_D_RX = `PFC_SPEC_D_RX;
  localparam int unsigned SPEC_L_HEAD = 4;
  localparam int unsigned SPEC_P_PROC = 6;
  localparam int unsigned SPEC_L_TAIL = 4;
  localparam int unsigned SPEC_D_OUT = `PFC_SPEC_D_OUT;
  localparam int unsigned SPEC_LAT_ENC = `PFC_SPEC_LAT_ENC;

  function automatic int unsigned spec_latency(int unsigned num_proc, int unsigned m_max);
    return SPEC_L_HEAD + num_proc * (m_max + SPEC_P_PROC) + SPEC_L_TAIL;
  endfunction

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  // Completion status bits
  localparam int unsigned ST_VALID = 0;
  localparam int unsigned ST_TERMINATED = 1;
  localparam int unsigned ST_FRAME_ERR = 2;
  localparam int unsigned ST_ABORTED = 6;

  // Packed-stream TUSER fields
  localparam int unsigned PK_PARTIAL = 0;
  localparam int unsigned PK_SOF = 1;
  localparam int unsigned PK_EOF = 3;
  localparam int unsigned PK_MRK = 5;
  localparam int unsigned PK_TAG0 = 7;
  localparam int unsigned PK_TAG1 = 23;

  int unsigned seed = 1;
  string test_name = "";

  // Read by dv/coverage/cover_points.py from the log of a passing run
  function automatic void cover_point(string point);
    $display("COVER %s", point);
  endfunction

  function automatic void fail(string message);
    $fatal(1, "FAIL %s seed=%0d: %s", test_name, seed, message);
  endfunction

  function automatic int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  typedef string string_queue_t[$];

  // Returns the text of a line without its comment and surrounding blanks.
  function automatic string clean_line(string text);
    int first;
    int last;
    last = text.len() - 1;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == "#") begin
        last = i - 1;
        break;
      end
    end
    while (last >= 0 && (text[last] == " " || text[last] == "\t" || text[last] == "\n" ||
                         text[last] == "\r"))
    last--;
    first = 0;
    while (first <= last && (text[first] == " " || text[first] == "\t")) first++;
    if (first > last) return "";
    return text.substr(first, last);
  endfunction

  function automatic string_queue_t split_words(string text);
    string_queue_t words;
    int first;
    first = -1;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == " " || text[i] == "\t") begin
        if (first >= 0) words.push_back(text.substr(first, i - 1));
        first = -1;
      end else if (first < 0) begin
        first = i;
      end
    end
    return words;
  endfunction

  // TRACE
  class pfc_tb_trace;
    int fd;

    function new(string path);
      fd = 0;
      if (path != "") begin
        fd = $fopen(path, "w");
        if (fd == 0) fail($sformatf("cannot open trace file %s", path));
      end
    endfunction

    function void line(longint unsigned cycle, string text);
      if (fd != 0) $fdisplay(fd, "%0d %s", cycle, text);
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

  // HOST CPU ON AXI4-LITE
  class pfc_tb_host;
    virtual pfc_tb_axil_if axil;
    virtual pfc_tb_sys_if sys;
    pfc_tb_trace trace;
    int unsigned timeout = 20000;  // cycles allowed for one handshake
    bit done;

    // Cycles of the last handshakes, for tests that race two requests
    longint unsigned aw_cycle;
    longint unsigned w_cycle;
    longint unsigned b_cycle;
    longint unsigned ar_cycle;
    longint unsigned r_cycle;

    function new(virtual pfc_tb_axil_if axil, virtual pfc_tb_sys_if sys, pfc_tb_trace trace);
      this.axil  = axil;
      this.sys   = sys;
      this.trace = trace;
    endfunction

    function void idle();
      axil.awaddr  = '0;
      axil.awprot  = '0;
      axil.awvalid = 1'b0;
      axil.wdata   = '0;
      axil.wstrb   = '0;
      axil.wvalid  = 1'b0;
      axil.bready  = 1'b0;
      axil.araddr  = '0;
      axil.arprot  = '0;
      axil.arvalid = 1'b0;
      axil.rready  = 1'b0;
    endfunction

    task clocks(int count);
      repeat (count) @(posedge axil.clk);
    endtask

    task wait_cycle(longint unsigned cycle);
      while (sys.cycle < cycle) @(posedge axil.clk);
    endtask

    // Asserts rst_n between edges and releases it after the given number of edges.
    task hard_reset(int cycles);
      @(negedge axil.clk);
      sys.rst_n = 1'b0;
      repeat (cycles) @(posedge axil.clk);
      sys.rst_n <= 1'b1;
    endtask

    task handshake_timeout(string channel, longint unsigned start);
      if (sys.cycle - start > longint'(timeout))
        fail($sformatf("no %s handshake within %0d cycles", channel, timeout));
    endtask

    // CHANNELS
    task send_aw(logic [15:0] addr, int delay);
      longint unsigned start;
      repeat (delay) @(posedge axil.clk);
      axil.awaddr  <= addr;
      axil.awprot  <= 3'b000;
      axil.awvalid <= 1'b1;
      start = sys.cycle;
      do begin
        @(posedge axil.clk);
        handshake_timeout("AW", start);
      end while (!axil.awready);
      aw_cycle = sys.cycle;
      axil.awvalid <= 1'b0;
    endtask

    task send_w(logic [31:0] data, logic [3:0] strb, int delay);
      longint unsigned start;
      repeat (delay) @(posedge axil.clk);
      axil.wdata  <= data;
      axil.wstrb  <= strb;
      axil.wvalid <= 1'b1;
      start = sys.cycle;
      do begin
        @(posedge axil.clk);
        handshake_timeout("W", start);
      end while (!axil.wready);
      w_cycle = sys.cycle;
      axil.wvalid <= 1'b0;
    endtask

    task take_b(output logic [1:0] resp);
      longint unsigned start;
      start = sys.cycle;
      do begin
        @(posedge axil.clk);
        handshake_timeout("B", start);
      end while (!axil.bvalid);
      b_cycle = sys.cycle;
      resp = axil.bresp;
      axil.bready <= 1'b0;
    endtask

    task send_ar(logic [15:0] addr, int delay);
      longint unsigned start;
      repeat (delay) @(posedge axil.clk);
      axil.araddr  <= addr;
      axil.arprot  <= 3'b000;
      axil.arvalid <= 1'b1;
      start = sys.cycle;
      do begin
        @(posedge axil.clk);
        handshake_timeout("AR", start);
      end while (!axil.arready);
      ar_cycle = sys.cycle;
      axil.arvalid <= 1'b0;
    endtask

    task take_r(output logic [31:0] data, output logic [1:0] resp);
      longint unsigned start;
      start = sys.cycle;
      do begin
        @(posedge axil.clk);
        handshake_timeout("R", start);
      end while (!axil.rvalid);
      r_cycle = sys.cycle;
      data = axil.rdata;
      resp = axil.rresp;
      axil.rready <= 1'b0;
    endtask

    // SINGLE TRANSFERS
    task write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp,
               input logic [3:0] strb = 4'hF, input int aw_delay = 0, input int w_delay = 0);
      axil.bready <= 1'b1;
      fork
        send_aw(addr, aw_delay);
        send_w(data, strb, w_delay);
      join
      take_b(resp);
    endtask

    task read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp,
              input int delay = 0);
      axil.rready <= 1'b1;
      send_ar(addr, delay);
      take_r(data, resp);
    endtask

    // BACK-TO-BACK TRANSFERS
    // Valid stays high from one request to the next, and B and R are taken as they come.
    task write_burst(input logic [15:0] addr[$], input logic [31:0] data[$],
                     output logic [1:0] resp[$]);
      int count;
      count = addr.size();
      resp  = {};
      axil.bready <= 1'b1;
      fork
        begin
          for (int i = 0; i < count; i++) send_aw_held(addr[i]);
          axil.awvalid <= 1'b0;
        end
        begin
          for (int i = 0; i < count; i++) send_w_held(data[i]);
          axil.wvalid <= 1'b0;
        end
        begin
          longint unsigned start;
          start = sys.cycle;
          while (resp.size() < count) begin
            @(posedge axil.clk);
            handshake_timeout("B", start);
            if (axil.bvalid) resp.push_back(axil.bresp);
          end
          axil.bready <= 1'b0;
        end
      join
    endtask

    task read_burst(input logic [15:0] addr[$], output logic [31:0] data[$],
                    output logic [1:0] resp[$]);
      int count;
      count = addr.size();
      data  = {};
      resp  = {};
      axil.rready <= 1'b1;
      fork
        begin
          for (int i = 0; i < count; i++) begin
            longint unsigned start;
            axil.araddr  <= addr[i];
            axil.arvalid <= 1'b1;
            start = sys.cycle;
            do begin
              @(posedge axil.clk);
              handshake_timeout("AR", start);
            end while (!axil.arready);
          end
          axil.arvalid <= 1'b0;
        end
        begin
          longint unsigned start;
          start = sys.cycle;
          while (resp.size() < count) begin
            @(posedge axil.clk);
            handshake_timeout("R", start);
            if (axil.rvalid) begin
              data.push_back(axil.rdata);
              resp.push_back(axil.rresp);
            end
          end
          axil.rready <= 1'b0;
        end
      join
    endtask

    task send_aw_held(logic [15:0] addr);
      longint unsigned start;
      axil.awaddr  <= addr;
      axil.awvalid <= 1'b1;
      start = sys.cycle;
      do begin
        @(posedge axil.clk);
        handshake_timeout("AW", start);
      end while (!axil.awready);
    endtask

    task send_w_held(logic [31:0] data);
      longint unsigned start;
      axil.wdata  <= data;
      axil.wstrb  <= 4'hF;
      axil.wvalid <= 1'b1;
      start = sys.cycle;
      do begin
        @(posedge axil.clk);
        handshake_timeout("W", start);
      end while (!axil.wready);
    endtask

    // CHECKED TRANSFERS
    task write_expect(logic [15:0] addr, logic [31:0] data, logic [1:0] expected = RESP_OKAY,
                      string what = "");
      logic [1:0] resp;
      write(addr, data, resp);
      if (resp !== expected)
        fail($sformatf(
             "%s write %04h=%08h: expected resp %0d, got %0d", what, addr, data, expected, resp));
    endtask

    task read_expect(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask = '1,
                     logic [1:0] expected_resp = RESP_OKAY, string what = "");
      logic [31:0] data;
      logic [ 1:0] resp;
      read(addr, data, resp);
      if (resp !== expected_resp || (data & mask) !== (expected & mask))
        fail($sformatf(
             "%s read %04h mask %08h: expected %08h resp %0d, got %08h resp %0d",
             what,
             addr,
             mask,
             expected & mask,
             expected_resp,
             data & mask,
             resp
             ));
    endtask

    task read_value(input logic [15:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      read(addr, data, resp);
      if (resp !== RESP_OKAY) fail($sformatf("read %04h: expected OKAY, got resp %0d", addr, resp));
    endtask

    task poll(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask, int max_cycles,
              string what = "");
      logic [31:0] data;
      logic [1:0] resp;
      longint unsigned start;
      start = sys.cycle;
      forever begin
        read(addr, data, resp);
        if (resp === RESP_OKAY && (data & mask) === (expected & mask)) break;
        if (sys.cycle - start > longint'(max_cycles))
          fail($sformatf(
               "%s poll %04h mask %08h for %08h: last read %08h resp %0d after %0d cycles",
               what,
               addr,
               mask,
               expected & mask,
               data & mask,
               resp,
               max_cycles
               ));
      end
    endtask

    // COMMAND FILE
    task run_file(string path);
      int fd;
      int line_number;
      string text;
      string command;
      logic [31:0] addr;
      logic [31:0] data;
      logic [31:0] mask;
      logic [31:0] resp;
      longint unsigned count;

      fd = $fopen(path, "r");
      if (fd == 0) fail($sformatf("cannot open %s", path));
      line_number = 0;
      while ($fgets(
          text, fd
      ) != 0) begin
        line_number++;
        text = clean_line(text);
        if (text == "") continue;
        void'($sscanf(text, "%s", command));
        case (command)
          "W": begin
            if ($sscanf(text, "W %h %h %h", addr, data, resp) != 3) bad_line(path, line_number);
            write_expect(addr[15:0], data, resp[1:0], $sformatf("%s:%0d", path, line_number));
          end
          "WB": begin
            write_line(text, path, line_number);
          end
          "WH": begin
            write_held_line(text, path, line_number);
          end
          "WR": begin
            if ($sscanf(text, "WR %h %h %h", addr, data, resp) != 3) bad_line(path, line_number);
            write_read(addr[15:0], data, resp[1:0], $sformatf("%s:%0d", path, line_number));
          end
          "R": begin
            if ($sscanf(text, "R %h %h %h %h", addr, data, mask, resp) != 4)
              bad_line(path, line_number);
            read_expect(addr[15:0], data, mask, resp[1:0], $sformatf("%s:%0d", path, line_number));
          end
          "X": begin
            if ($sscanf(text, "X %h", addr) != 1) bad_line(path, line_number);
            read(addr[15:0], data, resp[1:0]);
          end
          "Q": begin
            if ($sscanf(text, "Q %h %h %h %d", addr, data, mask, count) != 4)
              bad_line(path, line_number);
            poll(addr[15:0], data, mask, int'(count), $sformatf("%s:%0d", path, line_number));
          end
          "D": begin
            if ($sscanf(text, "D %d", count) != 1) bad_line(path, line_number);
            repeat (int'(count)) @(posedge axil.clk);
          end
          "A": begin
            if ($sscanf(text, "A %d", count) != 1) bad_line(path, line_number);
            wait_cycle(count);
          end
          "RST": begin
            if ($sscanf(text, "RST %d", count) != 1) bad_line(path, line_number);
            hard_reset(int'(count));
          end
          "E": begin
            if ($sscanf(text, "E %h", data) != 1) bad_line(path, line_number);
            trace.line(sys.cycle, $sformatf("EV %0h", data));
          end
          "END":   break;
          default: bad_line(path, line_number);
        endcase
      end
      $fclose(fd);
      done = 1'b1;
    endtask

    // The read leaves in the cycle of the write and is checked from the trace only
    task write_read(logic [15:0] addr, logic [31:0] data, logic [1:0] resp, string what);
      logic [31:0] read_data;
      logic [ 1:0] read_resp;
      fork
        write_expect(addr, data, resp, what);
        read(addr, read_data, read_resp);
      join
    endtask

    // Writes of one line go back to back, each expecting OKAY
    task write_line(string text, string path, int line_number);
      string_queue_t words;
      logic [15:0] addrs[$];
      logic [31:0] data[$];
      logic [1:0] resps[$];
      logic [31:0] addr;
      words = split_words(text);
      if (words.size() < 3 || words.size() % 2 != 1) bad_line(path, line_number);
      for (int i = 1; i < words.size(); i += 2) begin
        addr = words[i].atohex();
        addrs.push_back(addr[15:0]);
        data.push_back(words[i+1].atohex());
      end
      write_burst(addrs, data, resps);
      foreach (resps[i])
        if (resps[i] !== RESP_OKAY)
          fail($sformatf(
               "%s:%0d write %0d of the burst: expected OKAY, got resp %0d",
               path,
               line_number,
               i,
               resps[i]
               ));
    endtask

    // BREADY stays low for the given number of cycles from the start of the
    // line while the writes go out one after another, so that later writes
    // can execute while earlier responses wait. The responses are taken
    // after that in parallel with the writes, because the slave may hold a
    // further address until a response is taken.
    task write_held(input logic [15:0] addr[$], input logic [31:0] data[$], input int hold,
                    output logic [1:0] resp[$]);
      int count;
      count = addr.size();
      resp  = {};
      axil.bready <= 1'b0;
      fork
        begin
          for (int i = 0; i < count; i++) begin
            fork
              send_aw(addr[i], 0);
              send_w(data[i], 4'hF, 0);
            join
          end
        end
        begin
          longint unsigned start;
          repeat (hold) @(posedge axil.clk);
          axil.bready <= 1'b1;
          start = sys.cycle;
          while (resp.size() < count) begin
            @(posedge axil.clk);
            handshake_timeout("B", start);
            if (axil.bvalid) resp.push_back(axil.bresp);
          end
          axil.bready <= 1'b0;
        end
      join
    endtask

    // WH hold, then address, data and expected response of each write
    task write_held_line(string text, string path, int line_number);
      string_queue_t words;
      logic [15:0] addrs[$];
      logic [31:0] data[$];
      logic [1:0] expected[$];
      logic [1:0] resps[$];
      logic [31:0] word;
      words = split_words(text);
      if (words.size() < 5 || words.size() % 3 != 2) bad_line(path, line_number);
      for (int i = 2; i < words.size(); i += 3) begin
        word = words[i].atohex();
        addrs.push_back(word[15:0]);
        data.push_back(words[i+1].atohex());
        word = words[i+2].atohex();
        expected.push_back(word[1:0]);
      end
      write_held(addrs, data, words[1].atoi(), resps);
      foreach (resps[i])
        if (resps[i] !== expected[i])
          fail($sformatf(
               "%s:%0d write %0d of the line: expected resp %0d, got %0d",
               path,
               line_number,
               i,
               expected[i],
               resps[i]
               ));
    endtask

    function void bad_line(string path, int line_number);
      fail($sformatf("%s:%0d: cannot parse command", path, line_number));
    endfunction
  endclass

  // FRAMER SOURCE ON INFO IN
  class pfc_tb_framer;
    virtual pfc_tb_stream_if info;
    virtual pfc_tb_sys_if sys;
    int gap_percent;
    bit done;

    function new(virtual pfc_tb_stream_if info, virtual pfc_tb_sys_if sys, int gap_percent);
      this.info = info;
      this.sys = sys;
      this.gap_percent = gap_percent;
    endfunction

    function void idle();
      info.tdata  = '0;
      info.tuser  = '0;
      info.tlast  = 1'b0;
      info.tvalid = 1'b0;
    endfunction

    task send(logic [31:0] data, logic marker, logic last);
      info.tdata  <= {352'b0, data};
      info.tuser  <= {38'b0, marker};
      info.tlast  <= last;
      info.tvalid <= 1'b1;
      do @(posedge info.clk); while (!info.tready);
      info.tvalid <= 1'b0;
    endtask

    task run_file(string path);
      int fd;
      int line_number;
      string text;
      int gap;
      logic [31:0] data;
      logic [31:0] user;
      logic [31:0] last;

      fd = $fopen(path, "r");
      if (fd == 0) fail($sformatf("cannot open %s", path));
      line_number = 0;
      while ($fgets(
          text, fd
      ) != 0) begin
        line_number++;
        text = clean_line(text);
        if (text == "") continue;
        if ($sscanf(text, "%d %h %h %h", gap, data, user, last) != 4)
          fail($sformatf("%s:%0d: cannot parse beat", path, line_number));
        repeat (gap) @(posedge info.clk);
        while (gap_percent > 0 && chance(gap_percent)) @(posedge info.clk);
        send(data, user[0], last[0]);
      end
      $fclose(fd);
      done = 1'b1;
    endtask
  endclass

  // MODEM: CODED READY, LOOPBACK AND LLR DRIVER
  class pfc_tb_modem;
    typedef struct {
      longint unsigned due;   // cycle in which the beat is presented
      logic [383:0]    data;
      logic [38:0]     user;
      logic            last;
    } llr_beat_t;

    virtual pfc_tb_stream_if coded;
    virtual pfc_tb_stream_if llr;
    virtual pfc_tb_sys_if sys;
    int lanes;
    int ready_percent;
    bit loopback;
    real sigma;
    real scale;
    int delay;
    llr_beat_t queue[$];
    longint unsigned last_due;

    function new(virtual pfc_tb_stream_if coded, virtual pfc_tb_stream_if llr,
                 virtual pfc_tb_sys_if sys, int lanes);
      this.coded = coded;
      this.llr = llr;
      this.sys = sys;
      this.lanes = lanes;
      ready_percent = plusarg_int("CODED_READY_PCT", 100);
      loopback = plusarg_int("LOOPBACK", 0) != 0;
      sigma = real'(plusarg_int("SIGMA_MILLI", 0)) / 1000.0;
      scale = real'(plusarg_int("LLR_SCALE_MILLI", 1000)) / 1000.0;
      delay = plusarg_int("MODEM_DELAY", 1);
      if (delay < 1) delay = 1;
    endfunction

    function void idle();
      coded.tready = 1'b0;
      llr.tdata = '0;
      llr.tuser = '0;
      llr.tlast = 1'b0;
      llr.tvalid = 1'b0;
    endfunction

    function bit busy();
      return queue.size() != 0;
    endfunction

    function real gaussian();
      real u1;
      real u2;
      u1 = (real'(longint'($urandom)) + 1.0) / 4294967296.0;
      u2 = real'(longint'($urandom)) / 4294967296.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.141592653589793 * u2);
    endfunction

    function logic [5:0] quantize(logic bit_value);
      real x;
      real value;
      int  level;
      if (sigma == 0.0) return bit_value ? -6'sd31 : 6'sd31;
      x = (bit_value ? -1.0 : 1.0) + sigma * gaussian();
      value = x * 2.0 / (sigma * sigma) * scale;
      if (value > 31.0) value = 31.0;
      if (value < -31.0) value = -31.0;
      level = int'(value);
      return level[5:0];
    endfunction

    function llr_beat_t modulate(logic [383:0] data, logic [38:0] user, logic last);
      llr_beat_t beat;
      int bits;
      beat.data = '0;
      bits = user[PK_PARTIAL] ? lanes : 2 * lanes;
      for (int j = 0; j < bits; j++) beat.data[6*j+:6] = quantize(data[j]);
      beat.user = user;
      beat.last = last;
      return beat;
    endfunction

    // Queues one beat, presented gap cycles after the previous one or after now.
    function void push(int gap, logic [383:0] data, logic [38:0] user, logic last);
      llr_beat_t beat;
      longint unsigned start;
      start = (last_due > sys.cycle) ? last_due : sys.cycle;
      beat.due = start + 1 + longint'(gap);
      beat.data = data;
      beat.user = user;
      beat.last = last;
      last_due = beat.due;
      queue.push_back(beat);
    endfunction

    function void load_file(string path);
      int fd;
      int line_number;
      string text;
      int gap;
      logic [383:0] data;
      logic [38:0] user;
      logic [31:0] last;
      fd = $fopen(path, "r");
      if (fd == 0) fail($sformatf("cannot open %s", path));
      line_number = 0;
      while ($fgets(
          text, fd
      ) != 0) begin
        line_number++;
        text = clean_line(text);
        if (text == "") continue;
        if ($sscanf(text, "%d %h %h %h", gap, data, user, last) != 4)
          fail($sformatf("%s:%0d: cannot parse beat", path, line_number));
        push(gap, data, user, last[0]);
      end
      $fclose(fd);
    endfunction

    task run();
      llr_beat_t beat;
      forever begin
        @(posedge coded.clk);
        if (loopback && coded.tvalid && coded.tready) begin
          beat = modulate(coded.tdata, coded.tuser, coded.tlast);
          beat.due = sys.cycle + longint'(delay);
          queue.push_back(beat);
        end
        coded.tready <= chance(ready_percent);
        if (queue.size() != 0 && queue[0].due <= sys.cycle + 1) begin
          beat = queue.pop_front();
          llr.tdata  <= beat.data;
          llr.tuser  <= beat.user;
          llr.tlast  <= beat.last;
          llr.tvalid <= 1'b1;
        end else begin
          llr.tvalid <= 1'b0;
        end
      end
    endtask
  endclass

  // DEFRAMER SINK ON DECODED OUT
  class pfc_tb_sink;
    typedef struct {
      longint unsigned after;   // beats taken before the stall starts
      int              cycles;
    } stall_t;

    virtual pfc_tb_stream_if dec;
    virtual pfc_tb_sys_if sys;
    int ready_percent;
    int stall_burst;
    longint unsigned last_beat;
    longint unsigned beats;
    stall_t plan[$];

    function new(virtual pfc_tb_stream_if dec, virtual pfc_tb_sys_if sys);
      this.dec = dec;
      this.sys = sys;
      ready_percent = plusarg_int("SINK_READY_PCT", 100);
      stall_burst = plusarg_int("SINK_STALL_BURST", 1);
      if (stall_burst < 1) stall_burst = 1;
    endfunction

    function void load_file(string path);
      int fd;
      int line_number;
      string text;
      stall_t stall;
      fd = $fopen(path, "r");
      if (fd == 0) fail($sformatf("cannot open %s", path));
      line_number = 0;
      while ($fgets(
          text, fd
      ) != 0) begin
        line_number++;
        text = clean_line(text);
        if (text == "") continue;
        if ($sscanf(text, "%d %d", stall.after, stall.cycles) != 2)
          fail($sformatf("%s:%0d: cannot parse stall", path, line_number));
        plan.push_back(stall);
      end
      $fclose(fd);
    endfunction

    task run();
      int stall;
      stall = 0;
      forever begin
        @(posedge dec.clk);
        if (dec.tvalid && dec.tready) begin
          last_beat = sys.cycle;
          beats++;
        end

        // Planned stalls start once the given number of beats has been taken
        if (stall == 0 && plan.size() != 0 && beats >= plan[0].after) begin
          stall = plan[0].cycles;
          void'(plan.pop_front());
        end

        if (stall > 0) begin
          stall--;
          dec.tready <= 1'b0;
        end else if (chance(ready_percent)) begin
          dec.tready <= 1'b1;
        end else begin
          stall = stall_burst - 1;
          dec.tready <= 1'b0;
        end
      end
    endtask
  endclass

endpackage
