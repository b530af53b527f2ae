// Half store of pfc_rmrx: LLRs and marker of every accepted half, kept at its running half index.
module pfc_rmrx_store #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter int unsigned HALVES = 64,
    parameter int unsigned TIME_W = pfc_pkg::WAIT_W + 1
) (
    input logic clk,

    // Beat write, half 0 at write_index and half 1 behind it
    input logic                                  write,
    input logic                                  write_partial,
    input logic [            $clog2(HALVES)-1:0] write_index,
    input logic [2*CFG.lanes*pfc_pkg::LLR_W-1:0] write_llr,
    input logic [                           1:0] write_mrk,
    input logic [                    TIME_W-1:0] write_arrival,

    // Step read, v behind u, data one cycle later
    input  logic                                read,
    input  logic                                read_v,
    input  logic [          $clog2(HALVES)-1:0] read_index,
    output logic [CFG.lanes*pfc_pkg::LLR_W-1:0] llr_u,
    output logic [CFG.lanes*pfc_pkg::LLR_W-1:0] llr_v,
    output logic                                mrk,
    output logic [                  TIME_W-1:0] arrival      // of the step's last half
);

  localparam int unsigned HALF_W = CFG.lanes * pfc_pkg::LLR_W;
  localparam int unsigned INDEX_W = $clog2(HALVES);
  localparam int unsigned BANK_DEPTH = HALVES / 2;
  localparam int unsigned ADDR_W = INDEX_W - 1;

  typedef struct packed {
    logic [TIME_W-1:0] arrival;
    logic              mrk;
    logic [HALF_W-1:0] llr;
  } word_t;

  // BANK SPLIT
  // Two successive halves always fall in different banks, so a beat is one
  // write to each and a step's u and v one read from each.
  logic  [ADDR_W-1:0] write_addr      [2];
  logic  [ADDR_W-1:0] read_addr       [2];
  logic               write_enable    [2];
  logic               read_enable     [2];
  word_t              write_word      [2];
  word_t              read_word       [2];
  logic               read_odd_q;
  logic               read_pair_q;
  logic  [ADDR_W-1:0] write_next_addr;
  logic  [ADDR_W-1:0] read_next_addr;

  // The half after index i lies at (i + 1) / 2 of its bank.
  assign write_next_addr = write_index[INDEX_W-1:1] + ADDR_W'(write_index[0]);
  assign read_next_addr  = read_index[INDEX_W-1:1] + ADDR_W'(read_index[0]);

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      if (write_index[0] == bank[0]) begin
        write_addr[bank] = write_index[INDEX_W-1:1];
        write_enable[bank] = write;
        write_word[bank] = '{
            arrival: write_arrival,
            mrk: write_mrk[0],
            llr: write_llr[HALF_W-1:0]
        };
      end else begin
        write_addr[bank] = write_next_addr;
        write_enable[bank] = write && !write_partial;
        write_word[bank] = '{
            arrival: write_arrival,
            mrk: write_mrk[1],
            llr: write_llr[2*HALF_W-1:HALF_W]
        };
      end
      if (read_index[0] == bank[0]) begin
        read_addr[bank]   = read_index[INDEX_W-1:1];
        read_enable[bank] = read;
      end else begin
        read_addr[bank]   = read_next_addr;
        read_enable[bank] = read && read_v;
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    pfc_ram_1r1w #(
        .DEPTH    (BANK_DEPTH),
        .WIDTH    ($bits(word_t)),
        .READ_HOLD(1'b0)
    ) u_bank (
        .clk  (clk),
        .we   (write_enable[bank]),
        .waddr(write_addr[bank]),
        .wdata(write_word[bank]),
        .re   (read_enable[bank]),
        .raddr(read_addr[bank]),
        .rdata(read_word[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (read) begin
      read_odd_q  <= read_index[0];
      read_pair_q <= read_v;
    end
  end

  assign llr_u = read_odd_q ? read_word[1].llr : read_word[0].llr;
  assign llr_v = read_odd_q ? read_word[0].llr : read_word[1].llr;
  assign mrk = read_odd_q ? read_word[1].mrk : read_word[0].mrk;
  assign arrival = (read_odd_q == read_pair_q) ? read_word[0].arrival : read_word[1].arrival;

  // ASSERTIONS
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_check
    a_read_not_written :
    assert property (@(posedge clk) !(read_enable[bank] && write_enable[bank] &&
        (read_addr[bank] == write_addr[bank])))
    else $error("pfc_rmrx_store: half read in the cycle it is overwritten");
  end

  initial begin
    assert (HALVES >= 4 && (HALVES & (HALVES - 1)) == 0)
    else $fatal(1, "pfc_rmrx_store: %0d halves, a power of two is needed", HALVES);
  end

endmodule
