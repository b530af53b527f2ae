// Layout block top for pfc_tbl at the place-and-route configuration.
module pfc_pnr_tbl #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_PNR,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t,
    parameter int unsigned NUM_RD = 5,
    localparam int unsigned PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W
) (
    input logic clk,
    input logic rst_n,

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

    input  logic [1:0]      slot_busy,
    output logic [1:0]      slot_valid,
    output logic [1:0]      slot_locked,
    output logic [1:0][7:0] slot_generation,

    input  logic      [NUM_RD-1:0]              rd_slot,
    input  logic      [NUM_RD-1:0][PHASE_W-1:0] rd_phase,
    output tbl_row_t  [NUM_RD-1:0]              rd_row,
    output tbl_code_t [       1:0]              code
);

  pfc_tbl #(
      .CFG(CFG),
      .tbl_row_t(tbl_row_t),
      .tbl_code_t(tbl_code_t),
      .NUM_RD(NUM_RD)
  ) u_tbl (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_slot(tbl_wr_slot),
      .tbl_wr_index(tbl_wr_index),
      .tbl_wr_data(tbl_wr_data),
      .tbl_commit_valid(tbl_commit_valid),
      .tbl_commit_slot(tbl_commit_slot),
      .tbl_error(tbl_error),
      .tbl_rd_slot(tbl_rd_slot),
      .tbl_rd_index(tbl_rd_index),
      .tbl_rd_data(tbl_rd_data),
      .slot_busy(slot_busy),
      .slot_valid(slot_valid),
      .slot_locked(slot_locked),
      .slot_generation(slot_generation),
      .rd_slot(rd_slot),
      .rd_phase(rd_phase),
      .rd_row(rd_row),
      .code(code)
  );

endmodule
