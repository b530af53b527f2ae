// Pipelined CRC-32 signature of a stream of fixed-width beats.
module pfc_crc32 #(
    parameter int unsigned DATA_W = 32
) (
    input logic clk,
    input logic rst_n,

    input logic              clear,
    input logic              beat_valid,
    input logic [DATA_W-1:0] beat_data,

    output logic [31:0] signature
);

  localparam int unsigned BYTES = (DATA_W + 7) / 8;
  localparam int unsigned BITS = 8 * BYTES;
  localparam int unsigned GROUP_W = 64;
  localparam int unsigned GROUPS = (BITS + GROUP_W - 1) / GROUP_W;
  localparam int unsigned PAD_W = GROUPS * GROUP_W;
  localparam logic [31:0] POLY = 32'hEDB8_8320;  // reflected 0x04C11DB7
  localparam logic [31:0] INIT = 32'hFFFF_FFFF;

  typedef logic [31:0] crc_t;
  typedef logic [31:0][31:0] state_rows_t;
  typedef logic [31:0][PAD_W-1:0] data_rows_t;

  function automatic crc_t zero_bit(input crc_t crc);
    return (crc >> 1) ^ (crc[0] ? POLY : '0);
  endfunction

  // Bit r of the register after a beat of zeros, as a mask over the old register
  function automatic state_rows_t state_matrix();
    state_rows_t rows;
    crc_t column;
    rows = '0;
    for (int unsigned i = 0; i < 32; i++) begin
      column = crc_t'(1) << i;
      for (int unsigned k = 0; k < BITS; k++) begin
        column = zero_bit(column);
      end
      for (int unsigned r = 0; r < 32; r++) begin
        rows[r][i] = column[r];
      end
    end
    return rows;
  endfunction

  // Bit r of the register after a beat from a zero register, as a mask over the beat.
  // Bit p enters the register as POLY and then sees BITS - 1 - p zero bits.
  function automatic data_rows_t data_matrix();
    data_rows_t rows;
    crc_t column;
    for (int unsigned r = 0; r < 32; r++) begin
      rows[r] = '0;
    end
    column = POLY;
    for (int p = BITS - 1; p >= 0; p--) begin
      for (int unsigned r = 0; r < 32; r++) begin
        rows[r][p] = column[r];
      end
      column = zero_bit(column);
    end
    return rows;
  endfunction

  localparam state_rows_t STATE_ROWS = state_matrix();
  localparam data_rows_t DATA_ROWS = data_matrix();

  // CAPTURE
  logic capture_valid;
  logic [PAD_W-1:0] capture_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
      capture_data  <= '0;
    end else begin
      capture_valid <= beat_valid;
      if (beat_valid) begin
        capture_data <= PAD_W'(beat_data);
      end
    end
  end

  // PARTIAL TERMS
  logic part_valid;
  logic [GROUPS-1:0][31:0] part;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
      part <= '0;
    end else begin
      part_valid <= capture_valid;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        for (int unsigned r = 0; r < 32; r++) begin
          part[g][r] <= ^(capture_data[g*GROUP_W+:GROUP_W] & DATA_ROWS[r][g*GROUP_W+:GROUP_W]);
        end
      end
    end
  end

  // BEAT TERM
  logic term_valid;
  crc_t term;
  crc_t term_sum;

  always_comb begin
    term_sum = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      term_sum = term_sum ^ part[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
      term <= '0;
    end else begin
      term_valid <= part_valid;
      term <= term_sum;
    end
  end

  // REGISTER
  crc_t crc_q;
  crc_t crc_base;
  crc_t crc_advanced;

  assign crc_base = clear ? INIT : crc_q;

  always_comb begin
    for (int unsigned r = 0; r < 32; r++) begin
      crc_advanced[r] = ^(crc_base & STATE_ROWS[r]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= INIT;
    end else begin
      crc_q <= term_valid ? (crc_advanced ^ term) : crc_base;
    end
  end

  assign signature = ~crc_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic assert_off;
  assign assert_off = !rst_n;

  a_known_controls :
  assert property (@(posedge clk) disable iff (assert_off) !$isunknown({clear, beat_valid}));
`endif

endmodule
