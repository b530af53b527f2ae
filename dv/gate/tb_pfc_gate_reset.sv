// Synthesized layout build released from an unknown state, with its control outputs checked.
`timescale 1ns / 1ps

module tb_pfc_gate_reset;

  localparam real PERIOD = 3.0;
  localparam real SKEW = 0.1;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned IDLE_CYCLES = 400;
  localparam int unsigned SRST_CYCLES = 200;
  localparam int unsigned TIMEOUT = 64;

  // LAYOUT BUILD
  localparam int unsigned LANES = 4;
  localparam int unsigned NUM_PROC = 2;
  localparam int unsigned M_MAX = 32;
  localparam int unsigned T_MAX = 16;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned PK_USER_W = 39;
  localparam int unsigned DEC_USER_W = 31;

  // EXPECTED REGISTER VALUES
  // Latency constants of the specification, not of the RTL package.
  localparam int unsigned D_RX = 7;
  localparam int unsigned L_HEAD = 4;
  localparam int unsigned P_PROC = 6;
  localparam int unsigned L_TAIL = 4;
  localparam int unsigned D_OUT = 3;
  localparam int unsigned LAT_ENC = 5;
  localparam int unsigned LAT_DEC = L_HEAD + NUM_PROC * (M_MAX + P_PROC) + L_TAIL;
  localparam int unsigned LAT_DEC_PORT = D_RX + LAT_DEC + D_OUT;
  localparam logic [31:0] ID_VALUE = 32'h5046_4543;
  localparam logic [31:0] BUILD0_VALUE = {8'(T_MAX), 8'(M_MAX), 8'(NUM_PROC), 8'(LANES)};

  localparam logic [15:0] ADDR_ID = 16'h000;
  localparam logic [15:0] ADDR_BUILD0 = 16'h008;
  localparam logic [15:0] ADDR_CTRL = 16'h010;
  localparam logic [15:0] ADDR_LAT_DEC = 16'h030;
  localparam logic [15:0] ADDR_LAT_DEC_PORT = 16'h034;
  localparam logic [15:0] ADDR_LAT_ENC = 16'h038;
  localparam logic [31:0] ENC_SRST = 32'h1;
  localparam logic [31:0] DEC_SRST = 32'h2;

  // CONTROL OUTPUTS
  localparam int unsigned NUM_CONTROL = 15;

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

  logic [2*LANES*LLR_W-1:0] s_llr_tdata;
  logic [PK_USER_W-1:0] s_llr_tuser;
  logic s_llr_tlast;
  logic s_llr_tvalid;

  logic [LANES-1:0] m_dec_tdata;
  logic [DEC_USER_W-1:0] m_dec_tuser;
  logic m_dec_tlast;
  logic m_dec_tvalid;
  logic m_dec_tready;

  int cycle;  // cycles since the release of rst_n
  bit released;
  string phase;
  int unsigned errors;
  int unsigned unknown_samples;
  int first_cycle[NUM_CONTROL];
  string first_phase[NUM_CONTROL];
  int unsigned unknown_count[NUM_CONTROL];
  int unsigned data_unknown[5];  // cycles with an unknown bit, by data output
  int first_index;

  // CLOCK
  // The netlist sees its edge SKEW after the testbench, so that outputs
  // sampled at the testbench edge are the values the netlist registers.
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

  // CONTROL CHECK
  function automatic logic [NUM_CONTROL-1:0] control_bits();
    return {
      m_dec_tlast,
      m_dec_tvalid,
      m_coded_tlast,
      m_coded_tvalid,
      s_info_tready,
      irq,
      s_axil_rvalid,
      s_axil_rresp,
      s_axil_arready,
      s_axil_bvalid,
      s_axil_bresp,
      s_axil_wready,
      s_axil_awready
    };
  endfunction

  function automatic string control_name(input int index);
    case (index)
      0: return "s_axil_awready";
      1: return "s_axil_wready";
      2: return "s_axil_bresp[0]";
      3: return "s_axil_bresp[1]";
      4: return "s_axil_bvalid";
      5: return "s_axil_arready";
      6: return "s_axil_rresp[0]";
      7: return "s_axil_rresp[1]";
      8: return "s_axil_rvalid";
      9: return "irq";
      10: return "s_info_tready";
      11: return "m_coded_tvalid";
      12: return "m_coded_tlast";
      13: return "m_dec_tvalid";
      default: return "m_dec_tlast";
    endcase
  endfunction

  task automatic check_control(input string edge_name);
    logic [NUM_CONTROL-1:0] bits;
    bit unknown;
    bits = control_bits();
    unknown = 1'b0;
    for (int index = 0; index < NUM_CONTROL; index++) begin
      if (bits[index] !== 1'b0 && bits[index] !== 1'b1) begin
        unknown = 1'b1;
        unknown_count[index]++;
        if (first_cycle[index] < 0) begin
          if (first_index < 0) first_index = index;
          first_cycle[index] = cycle;
          first_phase[index] = phase;
          $display("X %s unknown at cycle %0d (%s edge, %s)", control_name(index), cycle,
                   edge_name, phase);
        end
      end
    end
    if (unknown) unknown_samples++;
  endtask

  // Outputs are checked at the testbench edge, where they hold the values
  // the netlist takes, and a quarter period after the falling edge, after
  // the inputs have changed.
  always @(posedge clk) begin
    if (released) begin
      check_control("rising");
      if ($isunknown(m_coded_tdata)) data_unknown[0]++;
      if ($isunknown(m_coded_tuser)) data_unknown[1]++;
      if ($isunknown(m_dec_tdata)) data_unknown[2]++;
      if ($isunknown(m_dec_tuser)) data_unknown[3]++;
      if ($isunknown(s_axil_rdata)) data_unknown[4]++;
      cycle <= cycle + 1;
    end
  end

  always @(negedge clk) begin
    #(PERIOD / 4);
    if (released) check_control("falling");
  end

  // HOST
  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d (%s): %s", cycle, phase, message);
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    int wait_cycles;
    bit aw_done;
    bit w_done;
    @(negedge clk);
    s_axil_awaddr = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wdata = data;
    s_axil_wstrb = 4'hF;
    s_axil_wvalid = 1'b1;
    aw_done = 1'b0;
    w_done = 1'b0;
    wait_cycles = 0;
    while (!(aw_done && w_done) && wait_cycles < TIMEOUT) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready === 1'b1) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready === 1'b1) w_done = 1'b1;
      @(negedge clk);
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
      wait_cycles++;
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    if (!(aw_done && w_done)) begin
      fail($sformatf("write 0x%03h: no AW or W handshake within %0d cycles", addr, TIMEOUT));
      return;
    end

    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (s_axil_bvalid !== 1'b1 && wait_cycles < TIMEOUT);
    if (s_axil_bvalid !== 1'b1)
      fail($sformatf("write 0x%03h: no B within %0d cycles", addr, TIMEOUT));
    else if (s_axil_bresp !== 2'b00) fail($sformatf("write 0x%03h: BRESP %b", addr, s_axil_bresp));
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    int wait_cycles;
    bit ar_done;
    data = 'x;
    @(negedge clk);
    s_axil_araddr = addr;
    s_axil_arvalid = 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      ar_done = s_axil_arready === 1'b1;
      wait_cycles++;
    end while (!ar_done && wait_cycles < TIMEOUT);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    if (!ar_done) begin
      fail($sformatf("read 0x%03h: no AR handshake within %0d cycles", addr, TIMEOUT));
      return;
    end

    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (s_axil_rvalid !== 1'b1 && wait_cycles < TIMEOUT);
    if (s_axil_rvalid !== 1'b1) begin
      fail($sformatf("read 0x%03h: no R within %0d cycles", addr, TIMEOUT));
      return;
    end
    if (s_axil_rresp !== 2'b00) fail($sformatf("read 0x%03h: RRESP %b", addr, s_axil_rresp));
    data = s_axil_rdata;
  endtask

  task automatic read_expect(input logic [15:0] addr, input string name,
                             input logic [31:0] expected);
    logic [31:0] data;
    read(addr, data);
    if (data !== expected) fail($sformatf("%s read 0x%08h, expected 0x%08h", name, data, expected));
    else $display("%s = 0x%08h (%0d)", name, data, data);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic soft_reset(input string name, input logic [31:0] bits);
    phase = {name, " set"};
    write(ADDR_CTRL, bits);
    read_expect(ADDR_CTRL, "CTRL", bits);
    idle(SRST_CYCLES);
    phase = {name, " cleared"};
    write(ADDR_CTRL, 32'h0);
    read_expect(ADDR_CTRL, "CTRL", 32'h0);
    idle(SRST_CYCLES);
  endtask

  // SEQUENCE
  // Every input is known from time zero. Sinks and the host keep their
  // ready high, so that any output valid would be taken at once.
  initial begin
    rst_n = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    s_info_tdata = '0;
    s_info_tuser = 1'b0;
    s_info_tlast = 1'b0;
    s_info_tvalid = 1'b0;
    m_coded_tready = 1'b1;
    s_llr_tdata = '0;
    s_llr_tuser = '0;
    s_llr_tlast = 1'b0;
    s_llr_tvalid = 1'b0;
    m_dec_tready = 1'b1;
    cycle = 0;
    released = 1'b0;
    errors = 0;
    unknown_samples = 0;
    for (int index = 0; index < 5; index++) data_unknown[index] = 0;
    first_index = -1;
    phase = "reset";
    for (int index = 0; index < NUM_CONTROL; index++) begin
      first_cycle[index]   = -1;
      unknown_count[index] = 0;
    end

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    released = 1'b1;

    phase = "idle after rst_n";
    idle(IDLE_CYCLES);

    phase = "register reads";
    read_expect(ADDR_ID, "ID", ID_VALUE);
    read_expect(ADDR_BUILD0, "BUILD0", BUILD0_VALUE);
    read_expect(ADDR_LAT_DEC, "LAT_DEC", LAT_DEC);
    read_expect(ADDR_LAT_DEC_PORT, "LAT_DEC_PORT", LAT_DEC_PORT);
    read_expect(ADDR_LAT_ENC, "LAT_ENC", LAT_ENC);

    soft_reset("DEC_SRST", DEC_SRST);
    soft_reset("ENC_SRST", ENC_SRST);
    soft_reset("DEC_SRST and ENC_SRST", DEC_SRST | ENC_SRST);

    phase = "final reads";
    read_expect(ADDR_ID, "ID", ID_VALUE);
    idle(8);
    finish();
  end

  // No stream traffic is offered, so no stream output may become valid.
  always @(posedge clk) begin
    if (released && (m_coded_tvalid === 1'b1 || m_dec_tvalid === 1'b1))
      fail("stream output valid with no traffic offered");
    if (released && irq === 1'b1) fail("irq asserted with IRQ_ENABLE at reset value");
  end

  // SUMMARY
  task automatic finish();
    string name;
    $display("cycles after release: %0d, samples with an unknown control output: %0d", cycle,
             unknown_samples);
    $display("data outputs, cycles with an unknown bit: m_coded_tdata %0d, m_coded_tuser %0d",
             data_unknown[0], data_unknown[1]);
    $display("data outputs, cycles with an unknown bit: m_dec_tdata %0d, m_dec_tuser %0d",
             data_unknown[2], data_unknown[3]);
    $display("data outputs, cycles with an unknown bit: s_axil_rdata %0d", data_unknown[4]);
    for (int index = 0; index < NUM_CONTROL; index++) begin
      name = control_name(index);
      if (first_cycle[index] >= 0)
        $display(
            "  %-16s unknown from cycle %0d (%s), %0d samples",
            name,
            first_cycle[index],
            first_phase[index],
            unknown_count[index]
        );
    end
    if (first_index >= 0) begin
      name = control_name(first_index);
      $display("first unknown control output: %s at cycle %0d (%s)", name,
               first_cycle[first_index], first_phase[first_index]);
    end
    if (errors == 0 && unknown_samples == 0) $display("PASS tb_pfc_gate_reset");
    else
      $display("FAIL tb_pfc_gate_reset (%0d errors, %0d unknown samples)", errors, unknown_samples);
    $finish;
  endtask

endmodule
