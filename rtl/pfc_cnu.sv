// Six-edge offset min-sum check node update across all lanes, two stages.
module pfc_cnu #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input  logic                                                                 clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input  logic                                                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic [pfc_dec_pkg::NUM_EDGES-1:0][CFG.lanes-1:0][pfc_pkg::MSG_W-1:0] in_msg,
    input  logic [        pfc_pkg::OFS_W-1:0]                                    in_offset,
    output logic [pfc_dec_pkg::NUM_EDGES-1:0][CFG.lanes-1:0][pfc_pkg::MSG_W-1:0] out_msg
);

  import pfc_pkg::*;
  import pfc_dec_pkg::*;

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned MAG_W = MSG_W - 1;
  localparam int unsigned IDX_W = 3;

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [IDX_W-1:0] edge_idx_t;

  // Two smallest magnitudes of a group, with the position of the smallest
  typedef struct packed {
    mag_t      min1;
    mag_t      min2;
    edge_idx_t index;
  } two_min_t;

  typedef struct packed {
    logic [NUM_EDGES-1:0] sign;
    logic                 parity;
    two_min_t             mins;
  } stage1_t;

  function automatic two_min_t merge(input two_min_t a, input two_min_t b);
    two_min_t result;
    if (a.min1 <= b.min1) begin
      result.min1  = a.min1;
      result.index = a.index;
      result.min2  = (a.min2 <= b.min1) ? a.min2 : b.min1;
    end else begin
      result.min1  = b.min1;
      result.index = b.index;
      result.min2  = (b.min2 <= a.min1) ? b.min2 : a.min1;
    end
    return result;
  endfunction

  function automatic two_min_t pair(input mag_t a, input mag_t b, input int unsigned base);
    two_min_t result;
    if (a <= b) begin
      result.min1  = a;
      result.min2  = b;
      result.index = IDX_W'(base);
    end else begin
      result.min1  = b;
      result.min2  = a;
      result.index = IDX_W'(base + 1);
    end
    return result;
  endfunction

  stage1_t [LANES-1:0] stage1_d;
  stage1_t [LANES-1:0] stage1_q;
  logic [OFS_W-1:0] offset_q;
  logic [NUM_EDGES-1:0][LANES-1:0][MSG_W-1:0] result_d;

  // STAGE 1: SIGNS AND TWO MINIMA
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      mag_t [NUM_EDGES-1:0] mag;
      logic [NUM_EDGES-1:0] sign;
      for (int edge_i = 0; edge_i < NUM_EDGES; edge_i++) begin
        sign[edge_i] = in_msg[edge_i][lane][MSG_W-1];
        mag[edge_i]  = sign[edge_i] ? MAG_W'(-in_msg[edge_i][lane]) : in_msg[edge_i][lane][MAG_W-1:0];
        // A word left unwritten by a dropped pre-store write can hold -128,
        // which has no 7-bit magnitude and is read as -127.
        if (in_msg[edge_i][lane] == MSG_W'(8'h80)) begin
          mag[edge_i] = '1;
        end
      end
      stage1_d[lane].sign = sign;
      stage1_d[lane].parity = ^sign;
      stage1_d[lane].mins =
          merge(merge(pair(mag[0], mag[1], 0), pair(mag[2], mag[3], 2)), pair(mag[4], mag[5], 4));
    end
  end

  always_ff @(posedge clk) begin
    stage1_q <= stage1_d;
    offset_q <= in_offset;
  end

  // STAGE 2: OFFSET AND SIGN PER EDGE
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int edge_i = 0; edge_i < NUM_EDGES; edge_i++) begin
        mag_t others;
        mag_t reduced;
        others = (stage1_q[lane].mins.index == IDX_W'(edge_i)) ? stage1_q[lane].mins.min2
                                                                : stage1_q[lane].mins.min1;
        reduced = (others > MAG_W'(offset_q)) ? others - MAG_W'(offset_q) : '0;
        result_d[edge_i][lane] = (stage1_q[lane].parity ^ stage1_q[lane].sign[edge_i]) ?
            MSG_W'(-{1'b0, reduced}) : {1'b0, reduced};
      end
    end
  end

  always_ff @(posedge clk) begin
    out_msg <= result_d;
  end

  // ASSERTIONS
  for (genvar edge_g = 0; edge_g < NUM_EDGES; edge_g++) begin : g_check
    for (genvar lane_g = 0; lane_g < LANES; lane_g++) begin : g_lane
      a_no_min_value :
      assert property (@(posedge clk) disable iff (!rst_n) out_msg[edge_g][lane_g] != 8'h80);
    end
  end

endmodule
