// Per-phase table rows of one reader, one RAM per table word that the reader uses.
module pfc_tbl_copy #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter bit HOLD_DELAY = 1'b1,
    parameter bit HOLD_FWD = 1'b1,
    parameter bit HOLD_TAIL = 1'b1,
    parameter bit HOLD_TMASK = 1'b1,
    parameter bit HOLD_BANKMAP = 1'b1,
    localparam int unsigned PHASE_W = pfc_pkg::clog2_min1(CFG.t_max),
    localparam int unsigned DELAY_W = $clog2(CFG.m_max),
    localparam int unsigned TMASK_WORDS = (CFG.m_max + 31) / 32,
    localparam int unsigned TMASK_WORD_W = (CFG.m_max < 32) ? CFG.m_max : 32,
    localparam int unsigned ROW_W = PHASE_W + 1
) (
    input logic clk,

    // Row write
    // verilator lint_off UNUSEDSIGNAL
    // A copy ignores the words of the fields its reader does not use.
    input logic wr_delay,
    input logic wr_fwd,
    input logic wr_tail,
    input logic [TMASK_WORDS-1:0] wr_tmask,
    input logic [7:0] wr_bankmap,
    input logic [ROW_W-1:0] wr_row,  // slot, then phase
    input logic [3:0][DELAY_W-1:0] wr_terms,  // DELAY or FWD word
    input logic [pfc_pkg::TAIL_W-1:0] wr_tail_length,
    input logic [TMASK_WORD_W-1:0] wr_tmask_word,
    input pfc_pkg::pfc_bank_entry_t wr_bank_entry,
    // verilator lint_on UNUSEDSIGNAL

    // Row read
    input  logic                   rd_slot,
    input  logic     [PHASE_W-1:0] rd_phase,
    output tbl_row_t               rd_row
);

  import pfc_pkg::*;

  localparam int unsigned ROWS = 2 << PHASE_W;
  localparam int unsigned TERMS_W = 4 * DELAY_W;
  localparam int unsigned ENTRY_W = $bits(pfc_bank_entry_t);

  // The default build would keep every copy (1,152 to 4,096 bits) in flops
  // under the wrapper's own threshold, so its copies go to register-file
  // tiles from 1,024 bits.
`ifdef PFC_ASAP7_LAYOUT
  localparam int unsigned MACRO_MIN_BITS = 512;
`elsif PFC_ASAP7_MACROS
  localparam int unsigned MACRO_MIN_BITS = 1024;
`else
  localparam int unsigned MACRO_MIN_BITS = 0;
`endif

  logic [ROW_W-1:0] rd_addr;
  logic [3:0][DELAY_W-1:0] delay_data;
  logic [3:0][DELAY_W-1:0] fwd_data;
  logic [TAIL_W-1:0] tail_data;
  logic [TMASK_WORDS-1:0][TMASK_WORD_W-1:0] tmask_data;
  pfc_bank_entry_t [7:0] bankmap_data;

  assign rd_addr = {rd_slot, rd_phase};

  // DELAY
  if (HOLD_DELAY) begin : g_delay
    pfc_ram_1r1w #(
        .DEPTH         (ROWS),
        .WIDTH         (TERMS_W),
        .MACRO_MIN_BITS(MACRO_MIN_BITS),
        .READ_HOLD     (1'b0)
    ) u_ram (
        .clk  (clk),
        .we   (wr_delay),
        .waddr(wr_row),
        .wdata(wr_terms),
        .re   (1'b1),
        .raddr(rd_addr),
        .rdata(delay_data)
    );
  end else begin : g_no_delay
    assign delay_data = '0;
  end

  // FWD
  if (HOLD_FWD) begin : g_fwd
    pfc_ram_1r1w #(
        .DEPTH         (ROWS),
        .WIDTH         (TERMS_W),
        .MACRO_MIN_BITS(MACRO_MIN_BITS),
        .READ_HOLD     (1'b0)
    ) u_ram (
        .clk  (clk),
        .we   (wr_fwd),
        .waddr(wr_row),
        .wdata(wr_terms),
        .re   (1'b1),
        .raddr(rd_addr),
        .rdata(fwd_data)
    );
  end else begin : g_no_fwd
    assign fwd_data = '0;
  end

  // TAIL
  if (HOLD_TAIL) begin : g_tail
    pfc_ram_1r1w #(
        .DEPTH         (ROWS),
        .WIDTH         (TAIL_W),
        .MACRO_MIN_BITS(MACRO_MIN_BITS),
        .READ_HOLD     (1'b0)
    ) u_ram (
        .clk  (clk),
        .we   (wr_tail),
        .waddr(wr_row),
        .wdata(wr_tail_length),
        .re   (1'b1),
        .raddr(rd_addr),
        .rdata(tail_data)
    );
  end else begin : g_no_tail
    assign tail_data = '0;
  end

  // TMASK, ONE RAM PER WORD
  if (HOLD_TMASK) begin : g_tmask
    for (genvar word = 0; word < TMASK_WORDS; word++) begin : g_word
      pfc_ram_1r1w #(
          .DEPTH         (ROWS),
          .WIDTH         (TMASK_WORD_W),
          .MACRO_MIN_BITS(MACRO_MIN_BITS),
          .READ_HOLD     (1'b0)
      ) u_ram (
          .clk  (clk),
          .we   (wr_tmask[word]),
          .waddr(wr_row),
          .wdata(wr_tmask_word),
          .re   (1'b1),
          .raddr(rd_addr),
          .rdata(tmask_data[word])
      );
    end
  end else begin : g_no_tmask
    assign tmask_data = '0;
  end

  // BANKMAP, ONE RAM PER ACCESS
  if (HOLD_BANKMAP) begin : g_bankmap
    for (genvar access = 0; access < 8; access ++) begin : g_access
      pfc_ram_1r1w #(
          .DEPTH         (ROWS),
          .WIDTH         (ENTRY_W),
          .MACRO_MIN_BITS(MACRO_MIN_BITS),
          .READ_HOLD     (1'b0)
      ) u_ram (
          .clk  (clk),
          .we   (wr_bankmap[access]),
          .waddr(wr_row),
          .wdata(wr_bank_entry),
          .re   (1'b1),
          .raddr(rd_addr),
          .rdata(bankmap_data[access])
      );
    end
  end else begin : g_no_bankmap
    assign bankmap_data = '0;
  end

  // ROW ASSEMBLY
  always_comb begin
    rd_row = '0;
    rd_row.delay = delay_data;
    rd_row.fwd = fwd_data;
    rd_row.tail = tail_data;
    rd_row.tmask = tmask_data;
    rd_row.bankmap = bankmap_data;
  end

  // ASSERTIONS
  initial begin
    if (TMASK_WORDS * TMASK_WORD_W != CFG.m_max)
      $fatal(1, "pfc_tbl_copy: m_max %0d is not whole mask words", CFG.m_max);
  end

endmodule
