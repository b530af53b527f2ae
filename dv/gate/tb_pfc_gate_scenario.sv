// Synthesized layout build driven through one scenario folder, with its trace written for the model.
`timescale 1ns / 1ps

module tb_pfc_gate_scenario;

  localparam real PERIOD = 3.0;
  localparam real SKEW = 0.1;
  localparam real DRIVE = 0.5;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned TIMEOUT = 20000;

  // LAYOUT BUILD
  localparam int unsigned LANES = 4;
  localparam int unsigned NUM_PROC = 2;
  localparam int unsigned M_MAX = 32;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned PK_USER_W = 39;
  localparam int unsigned DEC_USER_W = 31;
  localparam int unsigned LLR_BITS = 2 * LANES * LLR_W;
  localparam int unsigned PK_PARTIAL = 0;

  // Latency of the specification, for the quiet time at the end
  localparam int unsigned L_HEAD = 4;
  localparam int unsigned P_PROC = 6;
  localparam int unsigned L_TAIL = 4;
  localparam int unsigned LAT_DEC = L_HEAD + NUM_PROC * (M_MAX + P_PROC) + L_TAIL;

  logic clk;
  logic clk_dut;
  logic rst_n;

  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic irq;

  logic [LANES-1:0] s_info_tdata;
  logic s_info_tuser;
  logic s_info_tlast;
  logic s_info_tvalid;
  logic s_info_tready;

  logic [2*LANES-1:0] m_coded_tdata;
  logic [PK_USER_W-1:0] m_coded_tuser;
  logic m_coded_tlast;
  logic m_coded_tvalid;
  logic m_coded_tready;

  logic [LLR_BITS-1:0] s_llr_tdata;
  logic [PK_USER_W-1:0] s_llr_tuser;
  logic s_llr_tlast;
  logic s_llr_tvalid;

  logic [LANES-1:0] m_dec_tdata;
  logic [DEC_USER_W-1:0] m_dec_tuser;
  logic m_dec_tlast;
  logic m_dec_tvalid;
  logic m_dec_tready;

  // CLOCK
  // The netlist sees its edge SKEW after the testbench, and inputs change
  // DRIVE after the testbench edge, so that both sides see the values of
  // the cycle before the edge as in the RTL testbench.
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  assign #(SKEW) clk_dut = clk;

  // DESIGN UNDER TEST
  pfc_top_layout u_dut (
      .clk           (clk_dut),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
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
      .s_axil_arprot (s_axil_arprot),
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
      .s_llr_tdata   (s_llr_tdata),
      .s_llr_tuser   (s_llr_tuser),
      .s_llr_tlast   (s_llr_tlast),
      .s_llr_tvalid  (s_llr_tvalid),
      .m_dec_tdata   (m_dec_tdata),
      .m_dec_tuser   (m_dec_tuser),
      .m_dec_tlast   (m_dec_tlast),
      .m_dec_tvalid  (m_dec_tvalid),
      .m_dec_tready  (m_dec_tready)
  );

  // SETTINGS
  longint unsigned cycle;
  string scenario;
  string trace_path;
  int trace_fd;
  int seed;
  longint unsigned max_cycles;
  bit loopback;
  real sigma;
  real llr_scale;
  int modem_delay;
  int coded_ready_percent;
  int sink_ready_percent;
  int sink_stall_burst;
  int info_gap_percent;

  function automatic int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    $display("FAIL tb_pfc_gate_scenario cycle %0d: %s", cycle, message);
    if (trace_fd != 0) $fclose(trace_fd);
    $finish(1);
  endtask

  function automatic void trace(string text);
    if (trace_fd != 0) $fdisplay(trace_fd, "%0d %s", cycle, text);
  endfunction

  // Text of a line without its comment and surrounding blanks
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

  // CYCLE COUNTER AND WATCHDOG
  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) fail($sformatf("watchdog: no end after %0d cycles", max_cycles));
  end

  // TRACE WRITER
  logic rst_seen;
  logic irq_seen;
  logic [63:0] aw_queue[$];  // handshake cycle and address
  logic [63:0] w_queue[$];  // handshake cycle and data
  logic [63:0] ar_queue[$];
  longint b_seen;  // first cycle in which the waiting response was seen, -1 when none waits
  longint r_seen;

  initial begin
    rst_seen = 1'b1;
    irq_seen = 1'b0;
    b_seen   = -1;
    r_seen   = -1;
  end

  always @(posedge clk) begin
    if (rst_n !== rst_seen) trace($sformatf("RST %0d", rst_n));
    rst_seen <= rst_n;
    if (irq !== irq_seen) trace($sformatf("IRQ %0d", irq));
    irq_seen <= irq;

    if (s_info_tvalid && s_info_tready)
      trace($sformatf("INFO %0h %0h %0h", s_info_tdata, s_info_tuser, s_info_tlast));
    if (m_coded_tvalid && m_coded_tready)
      trace($sformatf("CODED %0h %0h %0h", m_coded_tdata, m_coded_tuser, m_coded_tlast));
    if (m_coded_tvalid && !m_coded_tready) trace("CSTALL");
    if (!m_coded_tvalid && !m_coded_tready && rst_n) trace("CLOW");
    if (s_llr_tvalid) trace($sformatf("LLR %0h %0h %0h", s_llr_tdata, s_llr_tuser, s_llr_tlast));
    if (m_dec_tvalid && m_dec_tready)
      trace($sformatf("DEC %0h %0h %0h", m_dec_tdata, m_dec_tuser, m_dec_tlast));
    if (m_dec_tvalid && !m_dec_tready) trace("DSTALL");

    // Each access carries the edges of its handshakes and the edge at which
    // its response was first asserted, as in the RTL testbench's trace.
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      b_seen = -1;
      r_seen = -1;
    end else begin
      logic [63:0] address;
      logic [63:0] data;
      if (s_axil_awvalid && s_axil_awready) aw_queue.push_back({cycle[47:0], s_axil_awaddr});
      if (s_axil_wvalid && s_axil_wready) w_queue.push_back({cycle[31:0], s_axil_wdata});
      if (s_axil_arvalid && s_axil_arready) ar_queue.push_back({cycle[47:0], s_axil_araddr});
      if (s_axil_bvalid && b_seen < 0) b_seen = longint'(cycle);
      if (s_axil_rvalid && r_seen < 0) r_seen = longint'(cycle);
      if (s_axil_bvalid && s_axil_bready && aw_queue.size() != 0 && w_queue.size() != 0) begin
        address = aw_queue.pop_front();
        data = w_queue.pop_front();
        trace($sformatf(
              "AXW %0h %0h %0h %0h %0h %0h",
              address[15:0],
              data[31:0],
              s_axil_bresp,
              address[63:16],
              data[63:32],
              b_seen - 1
              ));
        b_seen = -1;
      end
      if (s_axil_rvalid && s_axil_rready && ar_queue.size() != 0) begin
        address = ar_queue.pop_front();
        trace($sformatf(
              "AXR %0h %0h %0h %0h %0h",
              address[15:0],
              s_axil_rdata,
              s_axil_rresp,
              address[63:16],
              r_seen - 1
              ));
        r_seen = -1;
      end
    end
  end

  function automatic string first_word(string text);
    for (int i = 0; i < text.len(); i++) if (text[i] == " ") return text.substr(0, i - 1);
    return text;
  endfunction

  // HOST CPU ON AXI4-LITE
  task automatic handshake_timeout(string channel, longint unsigned start);
    if (cycle - start > TIMEOUT)
      fail($sformatf("no %s handshake within %0d cycles", channel, TIMEOUT));
  endtask

  task automatic send_aw(logic [15:0] addr);
    longint unsigned start;
    s_axil_awaddr  <= #(DRIVE) addr;
    s_axil_awvalid <= #(DRIVE) 1'b1;
    start = cycle;
    do begin
      @(posedge clk);
      handshake_timeout("AW", start);
    end while (!s_axil_awready);
    s_axil_awvalid <= #(DRIVE) 1'b0;
  endtask

  task automatic send_w(logic [31:0] data);
    longint unsigned start;
    s_axil_wdata  <= #(DRIVE) data;
    s_axil_wstrb  <= #(DRIVE) 4'hF;
    s_axil_wvalid <= #(DRIVE) 1'b1;
    start = cycle;
    do begin
      @(posedge clk);
      handshake_timeout("W", start);
    end while (!s_axil_wready);
    s_axil_wvalid <= #(DRIVE) 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp);
    longint unsigned start;
    s_axil_bready <= #(DRIVE) 1'b1;
    fork
      send_aw(addr);
      send_w(data);
    join
    start = cycle;
    do begin
      @(posedge clk);
      handshake_timeout("B", start);
    end while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= #(DRIVE) 1'b0;
  endtask

  // BACK-TO-BACK WRITES
  // Valid stays high from one request to the next, and every B is taken as it comes.
  logic [15:0] burst_addr[$];
  logic [31:0] burst_data[$];
  logic [ 1:0] burst_resp[$];

  task automatic send_aw_held(logic [15:0] addr);
    longint unsigned start;
    s_axil_awaddr  <= #(DRIVE) addr;
    s_axil_awvalid <= #(DRIVE) 1'b1;
    start = cycle;
    do begin
      @(posedge clk);
      handshake_timeout("AW", start);
    end while (!s_axil_awready);
  endtask

  task automatic send_w_held(logic [31:0] data);
    longint unsigned start;
    s_axil_wdata  <= #(DRIVE) data;
    s_axil_wstrb  <= #(DRIVE) 4'hF;
    s_axil_wvalid <= #(DRIVE) 1'b1;
    start = cycle;
    do begin
      @(posedge clk);
      handshake_timeout("W", start);
    end while (!s_axil_wready);
  endtask

  task automatic write_burst();
    int count;
    count = burst_addr.size();
    burst_resp.delete();
    s_axil_bready <= #(DRIVE) 1'b1;
    fork
      begin
        for (int i = 0; i < count; i++) send_aw_held(burst_addr[i]);
        s_axil_awvalid <= #(DRIVE) 1'b0;
      end
      begin
        for (int i = 0; i < count; i++) send_w_held(burst_data[i]);
        s_axil_wvalid <= #(DRIVE) 1'b0;
      end
      begin
        longint unsigned start;
        start = cycle;
        while (burst_resp.size() < count) begin
          @(posedge clk);
          handshake_timeout("B", start);
          if (s_axil_bvalid) burst_resp.push_back(s_axil_bresp);
        end
        s_axil_bready <= #(DRIVE) 1'b0;
      end
    join
  endtask

  // Address and data pairs of one WB line, written back to back, each expecting OKAY
  task automatic write_line(string text, string where);
    string word;
    logic [31:0] value;
    int words;
    int first;
    burst_addr.delete();
    burst_data.delete();
    words = 0;
    first = -1;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == " " || text[i] == "\t") begin
        if (first >= 0) begin
          word  = text.substr(first, i - 1);
          value = word.atohex();
          if (words % 2 == 1) burst_addr.push_back(value[15:0]);
          else if (words > 0) burst_data.push_back(value);
          words++;
        end
        first = -1;
      end else if (first < 0) begin
        first = i;
      end
    end
    if (words < 3 || words % 2 != 1) fail({where, ": cannot parse"});
    write_burst();
    for (int i = 0; i < burst_resp.size(); i++)
      if (burst_resp[i] !== 2'd0)
        fail($sformatf(
             "%s write %0d of the burst: expected OKAY, got resp %0d", where, i, burst_resp[i]));
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    longint unsigned start;
    s_axil_rready  <= #(DRIVE) 1'b1;
    s_axil_araddr  <= #(DRIVE) addr;
    s_axil_arvalid <= #(DRIVE) 1'b1;
    start = cycle;
    do begin
      @(posedge clk);
      handshake_timeout("AR", start);
    end while (!s_axil_arready);
    s_axil_arvalid <= #(DRIVE) 1'b0;
    start = cycle;
    do begin
      @(posedge clk);
      handshake_timeout("R", start);
    end while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= #(DRIVE) 1'b0;
  endtask

  // Asserts rst_n between edges and releases it after the given number of edges
  task automatic hard_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= #(DRIVE) 1'b1;
  endtask

  task automatic host_file(string path);
    int fd;
    int line_number;
    string text;
    string command;
    string where;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] expected;
    logic [31:0] got;
    logic [1:0] resp;
    longint unsigned count;
    longint unsigned start;

    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    line_number = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      line_number++;
      text = clean_line(text);
      if (text == "") continue;
      where   = $sformatf("%s:%0d", path, line_number);
      command = first_word(text);
      if (command == "W") begin
        if ($sscanf(text, "W %h %h %h", addr, data, expected) != 3) fail({where, ": cannot parse"});
        write(addr[15:0], data, resp);
        if (resp !== expected[1:0])
          fail($sformatf("%s write %04h: expected resp %0d, got %0d", where, addr, expected, resp));
      end else if (command == "WB") begin
        write_line(text, where);
      end else if (command == "R") begin
        if ($sscanf(text, "R %h %h %h %h", addr, data, mask, expected) != 4)
          fail({where, ": cannot parse"});
        read(addr[15:0], got, resp);
        if (resp !== expected[1:0] || (got & mask) !== (data & mask))
          fail($sformatf(
               "%s read %04h mask %08h: expected %08h resp %0d, got %08h resp %0d",
               where,
               addr,
               mask,
               data & mask,
               expected,
               got & mask,
               resp
               ));
      end else if (command == "X") begin
        if ($sscanf(text, "X %h", addr) != 1) fail({where, ": cannot parse"});
        read(addr[15:0], got, resp);
      end else if (command == "Q") begin
        if ($sscanf(text, "Q %h %h %h %d", addr, data, mask, count) != 4)
          fail({where, ": cannot parse"});
        start = cycle;
        forever begin
          read(addr[15:0], got, resp);
          if (resp === 2'd0 && (got & mask) === (data & mask)) break;
          if (cycle - start > count)
            fail($sformatf(
                 "%s poll %04h mask %08h for %08h: last read %08h after %0d cycles",
                 where,
                 addr,
                 mask,
                 data & mask,
                 got & mask,
                 count
                 ));
        end
      end else if (command == "D") begin
        if ($sscanf(text, "D %d", count) != 1) fail({where, ": cannot parse"});
        repeat (count) @(posedge clk);
      end else if (command == "A") begin
        if ($sscanf(text, "A %d", count) != 1) fail({where, ": cannot parse"});
        while (cycle < count) @(posedge clk);
      end else if (command == "RST") begin
        if ($sscanf(text, "RST %d", count) != 1) fail({where, ": cannot parse"});
        hard_reset(int'(count));
      end else if (command == "E") begin
        if ($sscanf(text, "E %h", data) != 1) fail({where, ": cannot parse"});
        trace($sformatf("EV %0h", data));
      end else if (command == "END") begin
        break;
      end else begin
        fail({where, ": cannot parse"});
      end
    end
    $fclose(fd);
  endtask

  // FRAMER SOURCE ON INFO IN
  task automatic info_file(string path);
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
      repeat (gap) @(posedge clk);
      while (info_gap_percent > 0 && chance(info_gap_percent)) @(posedge clk);
      s_info_tdata  <= #(DRIVE) data[LANES-1:0];
      s_info_tuser  <= #(DRIVE) user[0];
      s_info_tlast  <= #(DRIVE) last[0];
      s_info_tvalid <= #(DRIVE) 1'b1;
      do @(posedge clk); while (!s_info_tready);
      s_info_tvalid <= #(DRIVE) 1'b0;
    end
    $fclose(fd);
  endtask

  // MODEM: CODED READY, LOOPBACK AND LLR DRIVER
  longint unsigned llr_due[$];
  logic [LLR_BITS-1:0] llr_data[$];
  logic [PK_USER_W-1:0] llr_user[$];
  logic llr_last[$];
  longint unsigned llr_last_due;

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'(longint'($urandom)) + 1.0) / 4294967296.0;
    u2 = real'(longint'($urandom)) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.141592653589793 * u2);
  endfunction

  function automatic logic [LLR_W-1:0] quantize(logic bit_value);
    real x;
    real value;
    int  level;
    if (sigma == 0.0) return bit_value ? -6'sd31 : 6'sd31;
    x = (bit_value ? -1.0 : 1.0) + sigma * gaussian();
    value = x * 2.0 / (sigma * sigma) * llr_scale;
    if (value > 31.0) value = 31.0;
    if (value < -31.0) value = -31.0;
    level = int'(value);
    return level[LLR_W-1:0];
  endfunction

  task automatic llr_file(string path);
    int fd;
    int line_number;
    string text;
    int gap;
    logic [383:0] data;
    logic [38:0] user;
    logic [31:0] last;
    longint unsigned due;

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
      due = ((llr_last_due > cycle) ? llr_last_due : cycle) + 1 + longint'(gap);
      llr_last_due = due;
      llr_due.push_back(due);
      llr_data.push_back(data[LLR_BITS-1:0]);
      llr_user.push_back(user[PK_USER_W-1:0]);
      llr_last.push_back(last[0]);
    end
    $fclose(fd);
  endtask

  task automatic modem_run();
    logic [LLR_BITS-1:0] beat;
    int bits;
    forever begin
      @(posedge clk);
      if (loopback && m_coded_tvalid && m_coded_tready) begin
        beat = '0;
        bits = m_coded_tuser[PK_PARTIAL] ? LANES : 2 * LANES;
        for (int j = 0; j < bits; j++) beat[LLR_W*j+:LLR_W] = quantize(m_coded_tdata[j]);
        llr_due.push_back(cycle + longint'(modem_delay));
        llr_data.push_back(beat);
        llr_user.push_back(m_coded_tuser);
        llr_last.push_back(m_coded_tlast);
      end
      m_coded_tready <= #(DRIVE) chance(coded_ready_percent);
      if (llr_due.size() != 0 && llr_due[0] <= cycle + 1) begin
        s_llr_tdata  <= #(DRIVE) llr_data.pop_front();
        s_llr_tuser  <= #(DRIVE) llr_user.pop_front();
        s_llr_tlast  <= #(DRIVE) llr_last.pop_front();
        s_llr_tvalid <= #(DRIVE) 1'b1;
        void'(llr_due.pop_front());
      end else begin
        s_llr_tvalid <= #(DRIVE) 1'b0;
      end
    end
  endtask

  // DEFRAMER SINK ON DECODED OUT
  longint unsigned sink_last_beat;

  task automatic sink_run();
    int stall;
    stall = 0;
    forever begin
      @(posedge clk);
      if (m_dec_tvalid && m_dec_tready) sink_last_beat = cycle;
      if (stall > 0) begin
        stall--;
        m_dec_tready <= #(DRIVE) 1'b0;
      end else if (chance(sink_ready_percent)) begin
        m_dec_tready <= #(DRIVE) 1'b1;
      end else begin
        stall = sink_stall_burst - 1;
        m_dec_tready <= #(DRIVE) 1'b0;
      end
    end
  endtask

  // TEST SEQUENCE
  initial begin
    int fd;
    longint unsigned quiet_cycles;

    seed = plusarg_int("SEED", 1);
    void'($urandom(seed));
    max_cycles = longint'(plusarg_int("MAX_CYCLES", 2000000));
    loopback = plusarg_int("LOOPBACK", 0) != 0;
    sigma = real'(plusarg_int("SIGMA_MILLI", 0)) / 1000.0;
    llr_scale = real'(plusarg_int("LLR_SCALE_MILLI", 1000)) / 1000.0;
    modem_delay = plusarg_int("MODEM_DELAY", 1);
    if (modem_delay < 1) modem_delay = 1;
    coded_ready_percent = plusarg_int("CODED_READY_PCT", 100);
    sink_ready_percent = plusarg_int("SINK_READY_PCT", 100);
    sink_stall_burst = plusarg_int("SINK_STALL_BURST", 1);
    if (sink_stall_burst < 1) sink_stall_burst = 1;
    info_gap_percent = plusarg_int("INFO_GAP_PCT", 0);
    if (!$value$plusargs("SCENARIO=%s", scenario)) fail("needs +SCENARIO=dir");
    if (!$value$plusargs("TRACE=%s", trace_path)) fail("needs +TRACE=file");
    trace_fd = $fopen(trace_path, "w");
    if (trace_fd == 0) fail($sformatf("cannot open trace file %s", trace_path));

    // Idle inputs
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
    s_info_tdata = '0;
    s_info_tuser = 1'b0;
    s_info_tlast = 1'b0;
    s_info_tvalid = 1'b0;
    m_coded_tready = 1'b0;
    s_llr_tdata = '0;
    s_llr_tuser = '0;
    s_llr_tlast = 1'b0;
    s_llr_tvalid = 1'b0;
    m_dec_tready = 1'b0;
    llr_last_due = 0;
    sink_last_beat = 0;

    fd = $fopen({scenario, "/llr.txt"}, "r");
    if (fd != 0) begin
      $fclose(fd);
      loopback = 1'b0;
      llr_file({scenario, "/llr.txt"});
    end
    fd = $fopen({scenario, "/sink.txt"}, "r");
    if (fd != 0) begin
      $fclose(fd);
      fail("planned sink stalls are not supported here");
    end

    // Drop rst_n before the first edge, so that asynchronous resets see a negedge
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    fork
      modem_run();
      sink_run();
    join_none
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= #(DRIVE) 1'b1;
    @(posedge clk);

    fork
      host_file({scenario, "/host.txt"});
      info_file({scenario, "/info.txt"});
    join
    while (llr_due.size() != 0) @(posedge clk);

    // Quiet time is twice the decoder latency plus margin
    quiet_cycles   = 2 * (longint'(LAT_DEC) + 200);
    sink_last_beat = cycle;
    while (cycle - sink_last_beat < quiet_cycles) @(posedge clk);

    $fclose(trace_fd);
    trace_fd = 0;
    $display("cycles %0d", cycle);
    $display("PASS tb_pfc_gate_scenario");
    $finish;
  end

endmodule
