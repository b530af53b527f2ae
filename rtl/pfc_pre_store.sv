// Pre store of one processor: single-port banks placed by the loaded bank map.
module pfc_pre_store #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input  logic                                                                clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input  logic                                                                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic [      pfc_dec_pkg::NUM_PRE-1:0]                               access_en,
    input  logic [      pfc_dec_pkg::NUM_PRE-1:0][     pfc_dec_pkg::BANK_W-1:0] access_bank,
    input  logic [      pfc_dec_pkg::NUM_PRE-1:0][       $clog2(CFG.m_max)-1:0] access_addr,
    input  logic [pfc_dec_pkg::NUM_PRE_EDGES-1:0][CFG.lanes*pfc_pkg::MSG_W-1:0] wr_data,
    output logic [pfc_dec_pkg::NUM_PRE_EDGES-1:0][CFG.lanes*pfc_pkg::MSG_W-1:0] rd_data
);

  import pfc_pkg::*;
  import pfc_dec_pkg::*;

  localparam int unsigned BANKS = CFG.n_pre_banks;
  localparam int unsigned DEPTH = CFG.m_max;
  localparam int unsigned WORD_W = CFG.lanes * MSG_W;

  logic [BANKS-1:0][NUM_PRE-1:0] bank_req;
  logic [BANKS-1:0][WORD_W-1:0] bank_rdata;
  logic [NUM_PRE-1:0] port_we;
  logic [NUM_PRE-1:0][WORD_W-1:0] port_wdata;
  logic [NUM_PRE_EDGES-1:0][BANKS-1:0] read_select_q;

  // SWITCH IN
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int access = 0; access < NUM_PRE; access ++) begin
        bank_req[bank][access] = access_en[access] && (access_bank[access] == BANK_W'(bank));
      end
    end
    for (int access = 0; access < NUM_PRE; access ++) begin
      port_we[access]    = (access < NUM_PRE_EDGES);
      port_wdata[access] = (access < NUM_PRE_EDGES) ? wr_data[access%NUM_PRE_EDGES] : '0;
    end
  end

  // BANKS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    pfc_bank #(
        .DEPTH    (DEPTH),
        .WIDTH    (WORD_W),
        .PORTS    (NUM_PRE),
        .READ_HOLD(1'b0)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (bank_req[bank]),
        .we   (port_we),
        .addr (access_addr),
        .wdata(port_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  // SWITCH OUT
  // A read that was not issued returns zero rather than a stale bank word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_select_q <= '0;
    end else begin
      for (int read = 0; read < NUM_PRE_EDGES; read++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          read_select_q[read][bank] <= bank_req[bank][NUM_PRE_EDGES+read];
        end
      end
    end
  end

  always_comb begin
    for (int read = 0; read < NUM_PRE_EDGES; read++) begin
      rd_data[read] = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        rd_data[read] = rd_data[read] | ({WORD_W{read_select_q[read][bank]}} & bank_rdata[bank]);
      end
    end
  end

  // ASSERTIONS
  // Simulation only. The proof flow reads the one-expression bank
  // assertions of pfc_bank and cannot parse these.
`ifndef FORMAL
  for (genvar read_g = 0; read_g < NUM_PRE_EDGES; read_g++) begin : g_read_check
    a_one_source :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_select_q[read_g]));
  end
`endif

endmodule
