// Test-path registers of the register file, at 0x400 to 0x44C.
module pfc_regs_bist (
    input logic clk,
    input logic rst_n,

    // Register accesses
    input  logic        write_exec,  // with full strobes
    input  logic [15:0] write_addr,
    input  logic [31:0] write_data,
    input  logic        cfg_ok,      // both paths held in soft reset
    output logic [ 1:0] write_resp,
    input  logic        read_exec,
    input  logic [15:0] read_addr,
    output logic        read_hit,
    output logic [31:0] read_data,

    // Test path
    output logic              bist_prbs_en,
    output logic              bist_chk_en,
    output logic              bist_crc_en,
    output logic              bist_lb_en,
    output logic              bist_noise_en,
    output logic [ 1:0]       bist_prbs_sel,
    output logic [30:0]       bist_prbs_seed,
    output logic [15:0]       bist_marker_period,
    output logic [31:0]       bist_gng_seed,
    output logic              bist_gng_load,
    output logic [ 7:0]       bist_lb_k,
    output logic [15:0]       bist_lb_ksigma,
    output logic              bist_clear,
    output logic              bist_snapshot,
    input  logic              bist_chk_in_frame,
    input  logic              bist_noise_ready,
    input  logic [47:0]       bist_snap_bits,
    input  logic [47:0]       bist_snap_errors,
    input  logic [47:0]       bist_snap_frames,
    input  logic [31:0]       bist_snap_ignored,
    input  logic [ 3:0][31:0] bist_snap_crc
);

  // REGISTER MAP
  localparam logic [15:0] ADDR_BIST_CTRL = 16'h400;
  localparam logic [15:0] ADDR_BIST_PRBS_SEED = 16'h404;
  localparam logic [15:0] ADDR_BIST_MARKER = 16'h408;
  localparam logic [15:0] ADDR_BIST_GNG_SEED = 16'h40C;
  localparam logic [15:0] ADDR_BIST_LB_K = 16'h410;
  localparam logic [15:0] ADDR_BIST_LB_KSIGMA = 16'h414;
  localparam logic [15:0] ADDR_BIST_CLEAR = 16'h418;
  localparam logic [15:0] ADDR_BIST_STATUS = 16'h41C;
  localparam logic [15:0] ADDR_BIST_CHK_BITS_LO = 16'h420;
  localparam logic [15:0] ADDR_BIST_CHK_BITS_HI = 16'h424;
  localparam logic [15:0] ADDR_BIST_CHK_ERRS_LO = 16'h428;
  localparam logic [15:0] ADDR_BIST_CHK_ERRS_HI = 16'h42C;
  localparam logic [15:0] ADDR_BIST_CHK_FRAMES_LO = 16'h430;
  localparam logic [15:0] ADDR_BIST_CHK_FRAMES_HI = 16'h434;
  localparam logic [15:0] ADDR_BIST_LB_IGNORED = 16'h438;
  localparam logic [15:0] ADDR_BIST_CRC_INFO = 16'h440;
  localparam logic [15:0] ADDR_BIST_CRC_CODED = 16'h444;
  localparam logic [15:0] ADDR_BIST_CRC_LLR = 16'h448;
  localparam logic [15:0] ADDR_BIST_CRC_DEC = 16'h44C;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [9:0] BIST_CTRL_RESET = 10'h300;
  localparam logic [30:0] BIST_PRBS_SEED_RESET = 31'h1;
  localparam logic [31:0] BIST_GNG_SEED_RESET = 32'h1;
  localparam logic [7:0] BIST_LB_K_RESET = 8'h40;

  // REGISTERS
  logic [9:0] bist_ctrl_q;
  logic [30:0] bist_prbs_seed_q;
  logic [15:0] bist_marker_q;
  logic [31:0] bist_gng_seed_q;
  logic [7:0] bist_lb_k_q;
  logic [15:0] bist_lb_ksigma_q;
  logic bist_gng_load_q;

  // WRITE DECODE
  // Settings change only while both paths are held in soft reset.
  logic write_ctrl;
  logic write_prbs_seed;
  logic write_marker;
  logic write_gng_seed;
  logic write_lb_k;
  logic write_lb_ksigma;
  logic write_clear;

  always_comb begin
    write_resp = cfg_ok ? RESP_OKAY : RESP_SLVERR;
    write_ctrl = 1'b0;
    write_prbs_seed = 1'b0;
    write_marker = 1'b0;
    write_gng_seed = 1'b0;
    write_lb_k = 1'b0;
    write_lb_ksigma = 1'b0;
    write_clear = 1'b0;
    unique case (write_addr)
      ADDR_BIST_CTRL: write_ctrl = write_exec && cfg_ok;
      ADDR_BIST_PRBS_SEED: write_prbs_seed = write_exec && cfg_ok;
      ADDR_BIST_MARKER: write_marker = write_exec && cfg_ok;
      ADDR_BIST_GNG_SEED: write_gng_seed = write_exec && cfg_ok;
      ADDR_BIST_LB_K: write_lb_k = write_exec && cfg_ok;
      ADDR_BIST_LB_KSIGMA: write_lb_ksigma = write_exec && cfg_ok;
      ADDR_BIST_CLEAR: begin
        write_clear = write_exec;
        write_resp  = RESP_OKAY;
      end
      default: write_resp = RESP_SLVERR;
    endcase
  end

  // READ DECODE
  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    unique case (read_addr)
      ADDR_BIST_CTRL: read_data = 32'(bist_ctrl_q);
      ADDR_BIST_PRBS_SEED: read_data = 32'(bist_prbs_seed_q);
      ADDR_BIST_MARKER: read_data = 32'(bist_marker_q);
      ADDR_BIST_GNG_SEED: read_data = bist_gng_seed_q;
      ADDR_BIST_LB_K: read_data = 32'(bist_lb_k_q);
      ADDR_BIST_LB_KSIGMA: read_data = 32'(bist_lb_ksigma_q);
      ADDR_BIST_STATUS: read_data = {30'b0, bist_noise_ready, bist_chk_in_frame};
      ADDR_BIST_CHK_BITS_LO: read_data = bist_snap_bits[31:0];
      ADDR_BIST_CHK_BITS_HI: read_data = 32'(bist_snap_bits[47:32]);
      ADDR_BIST_CHK_ERRS_LO: read_data = bist_snap_errors[31:0];
      ADDR_BIST_CHK_ERRS_HI: read_data = 32'(bist_snap_errors[47:32]);
      ADDR_BIST_CHK_FRAMES_LO: read_data = bist_snap_frames[31:0];
      ADDR_BIST_CHK_FRAMES_HI: read_data = 32'(bist_snap_frames[47:32]);
      ADDR_BIST_LB_IGNORED: read_data = bist_snap_ignored;
      ADDR_BIST_CRC_INFO: read_data = bist_snap_crc[0];
      ADDR_BIST_CRC_CODED: read_data = bist_snap_crc[1];
      ADDR_BIST_CRC_LLR: read_data = bist_snap_crc[2];
      ADDR_BIST_CRC_DEC: read_data = bist_snap_crc[3];
      default: read_hit = 1'b0;
    endcase
  end

  // SETTINGS
  // The noise generator reloads one cycle after the write, once the new seed is in place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_ctrl_q <= BIST_CTRL_RESET;
      bist_prbs_seed_q <= BIST_PRBS_SEED_RESET;
      bist_marker_q <= '0;
      bist_gng_seed_q <= BIST_GNG_SEED_RESET;
      bist_lb_k_q <= BIST_LB_K_RESET;
      bist_lb_ksigma_q <= '0;
      bist_gng_load_q <= 1'b0;
    end else begin
      if (write_ctrl) begin
        bist_ctrl_q <= {write_data[9:8], 3'b0, write_data[4:0]};
      end
      if (write_prbs_seed) begin
        bist_prbs_seed_q <= write_data[30:0];
      end
      if (write_marker) begin
        bist_marker_q <= write_data[15:0];
      end
      if (write_gng_seed) begin
        bist_gng_seed_q <= write_data;
      end
      if (write_lb_k) begin
        bist_lb_k_q <= write_data[7:0];
      end
      if (write_lb_ksigma) begin
        bist_lb_ksigma_q <= write_data[15:0];
      end
      bist_gng_load_q <= write_ctrl || write_gng_seed;
    end
  end

  assign bist_prbs_en = bist_ctrl_q[0];
  assign bist_chk_en = bist_ctrl_q[1];
  assign bist_crc_en = bist_ctrl_q[2];
  assign bist_lb_en = bist_ctrl_q[3];
  assign bist_noise_en = bist_ctrl_q[4];
  assign bist_prbs_sel = bist_ctrl_q[9:8];
  assign bist_prbs_seed = bist_prbs_seed_q;
  assign bist_marker_period = bist_marker_q;
  assign bist_gng_seed = bist_gng_seed_q;
  assign bist_gng_load = bist_gng_load_q;
  assign bist_lb_k = bist_lb_k_q;
  assign bist_lb_ksigma = bist_lb_ksigma_q;
  assign bist_clear = write_clear;
  assign bist_snapshot = read_exec && read_addr == ADDR_BIST_STATUS;

  // ASSERTIONS
  a_settings_held :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_ok |=> $stable(
      {bist_ctrl_q, bist_prbs_seed_q, bist_marker_q, bist_gng_seed_q, bist_lb_k_q, bist_lb_ksigma_q}
  ))
  else $error("pfc_regs_bist: test-path setting changed outside soft reset");

endmodule
