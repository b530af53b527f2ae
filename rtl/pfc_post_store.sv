// Post store of one edge class: steered single-port banks with a flop directory.
module pfc_post_store #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input  logic                                clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input  logic                                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                srst,
    input  logic                                wr_valid,
    input  logic [       $clog2(CFG.m_max)-1:0] wr_index,
    input  logic [CFG.lanes*pfc_pkg::MSG_W-1:0] wr_data,
    input  logic                                rd_valid,
    input  logic [       $clog2(CFG.m_max)-1:0] rd_index,
    output logic                                rd_hit,
    output logic [CFG.lanes*pfc_pkg::MSG_W-1:0] rd_data
);

  import pfc_pkg::*;
  import pfc_dec_pkg::*;

  // The directory has one entry per step index modulo m_max, and a bank
  // word serves the two indices that differ in the top bit. Of those two
  // bits at most one holds a live message whenever the other is written.
  localparam int unsigned ENTRIES = CFG.m_max;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned DEPTH = ENTRIES / 2;
  localparam int unsigned ADDR_W = IDX_W - 1;
  localparam int unsigned WORD_W = CFG.lanes * MSG_W;

  typedef logic [POST_BANK_W-1:0] bank_sel_t;

  logic [ENTRIES-1:0] dir_valid_q;
  bank_sel_t [ENTRIES-1:0] dir_bank_q;

  logic read_take;
  bank_sel_t read_bank;
  logic [IDX_W-1:0] partner_index;
  logic partner_busy;
  bank_sel_t partner_bank;
  logic write_found;
  bank_sel_t write_bank;

  logic [POST_BANKS-1:0][1:0] bank_req;
  logic [POST_BANKS-1:0][1:0][ADDR_W-1:0] bank_addr;
  logic [POST_BANKS-1:0][WORD_W-1:0] bank_rdata;

  logic hit_q;
  bank_sel_t hit_bank_q;
  logic [WORD_W-1:0] data_d;

  // DIRECTORY LOOKUP
  assign read_take = rd_valid && dir_valid_q[rd_index];
  assign read_bank = dir_bank_q[rd_index];
  assign partner_index = {~wr_index[IDX_W-1], wr_index[IDX_W-2:0]};
  assign partner_busy = dir_valid_q[partner_index];
  assign partner_bank = dir_bank_q[partner_index];

  // WRITE STEERING
  always_comb begin
    write_found = 1'b0;
    write_bank  = '0;
    for (int bank = POST_BANKS - 1; bank >= 0; bank--) begin
      if (!(read_take && read_bank == POST_BANK_W'(bank))
          && !(partner_busy && partner_bank == POST_BANK_W'(bank))) begin
        write_found = 1'b1;
        write_bank  = POST_BANK_W'(bank);
      end
    end
  end

  // DIRECTORY UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_valid_q <= '0;
    end else if (srst) begin
      dir_valid_q <= '0;
    end else begin
      if (read_take) begin
        dir_valid_q[rd_index] <= 1'b0;
      end
      if (wr_valid) begin
        dir_valid_q[wr_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      dir_bank_q[wr_index] <= write_bank;
    end
  end

  // BANKS
  // Port 0 reads the leaving bit, port 1 writes a check result.
  for (genvar bank = 0; bank < POST_BANKS; bank++) begin : g_bank
    assign bank_req[bank][0]  = read_take && (read_bank == POST_BANK_W'(bank));
    assign bank_req[bank][1]  = wr_valid && (write_bank == POST_BANK_W'(bank));
    assign bank_addr[bank][0] = rd_index[ADDR_W-1:0];
    assign bank_addr[bank][1] = wr_index[ADDR_W-1:0];

    pfc_bank #(
        .DEPTH    (DEPTH),
        .WIDTH    (WORD_W),
        .PORTS    (2),
        .READ_HOLD(1'b0)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (bank_req[bank]),
        .we   (2'b10),
        .addr (bank_addr[bank]),
        .wdata({wr_data, {WORD_W{1'b0}}}),
        .rdata(bank_rdata[bank])
    );
  end

  // READ DATA
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q  <= 1'b0;
      rd_hit <= 1'b0;
    end else if (srst) begin
      hit_q  <= 1'b0;
      rd_hit <= 1'b0;
    end else begin
      hit_q  <= read_take;
      rd_hit <= hit_q;
    end
  end

  always_ff @(posedge clk) begin
    hit_bank_q <= read_bank;
  end

  always_comb begin
    data_d = '0;
    for (int bank = 0; bank < POST_BANKS; bank++) begin
      data_d = data_d | ({WORD_W{hit_q && hit_bank_q == POST_BANK_W'(bank)}} & bank_rdata[bank]);
    end
  end

  always_ff @(posedge clk) begin
    rd_data <= data_d;
  end

  // ASSERTIONS
  // Simulation only. The proof flow reads the one-expression bank
  // assertions of pfc_bank and cannot parse these.
`ifndef FORMAL
  a_bank_found :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> write_found);

  a_write_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && read_take) |-> (write_bank != read_bank && wr_index != rd_index));

  a_bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> write_bank < POST_BANK_W'(POST_BANKS));
`endif

endmodule
