// Decoder core at small builds of one, two and three processors.
module tb_pfc_dec_core;

  import pfc_pkg::*;

  localparam pfc_cfg_t CFG_ONE = '{
      lanes: 4,
      num_proc: 1,
      m_max: 16,
      t_max: 8,
      n_pre_banks: 12,
      enc_desc_depth: 8,
      dec_desc_depth: 8,
      cmpl_depth: 16,
      llr_buf_depth: 16,
      out_fifo_depth: 64
  };
  localparam pfc_cfg_t CFG_TWO = '{
      lanes: 4,
      num_proc: 2,
      m_max: 32,
      t_max: 16,
      n_pre_banks: 12,
      enc_desc_depth: 8,
      dec_desc_depth: 8,
      cmpl_depth: 16,
      llr_buf_depth: 16,
      out_fifo_depth: 64
  };
  localparam pfc_cfg_t CFG_THREE = '{
      lanes: 4,
      num_proc: 3,
      m_max: 16,
      t_max: 8,
      n_pre_banks: 12,
      enc_desc_depth: 8,
      dec_desc_depth: 8,
      cmpl_depth: 16,
      llr_buf_depth: 16,
      out_fifo_depth: 64
  };
  localparam int unsigned MAX_CYCLES = 200_000;

  logic clk = 1'b0;
  logic [6:0] done;

  always #5 clk = ~clk;

  // RUNS
  // One processor with a conflicting bank map, then soft and hard resets
  // under traffic with every processor full.
  tb_dec_core_run #(
      .CFG      (CFG_ONE),
      .SEED     (11),
      .CONFLICT (1'b1),
      .NUM_STEPS(3000)
  ) u_one (
      .clk (clk),
      .done(done[0])
  );

  tb_dec_core_run #(
      .CFG       (CFG_TWO),
      .SEED      (12),
      .RESET_MODE(1),
      .NUM_STEPS (3000)
  ) u_two (
      .clk (clk),
      .done(done[1])
  );

  tb_dec_core_run #(
      .CFG       (CFG_THREE),
      .SEED      (13),
      .RESET_MODE(2),
      .NUM_STEPS (3000)
  ) u_three (
      .clk (clk),
      .done(done[2])
  );

  tb_dec_core_run #(
      .CFG      (CFG_THREE),
      .SEED     (14),
      .CONFLICT (1'b1),
      .NUM_STEPS(3000)
  ) u_three_conflict (
      .clk (clk),
      .done(done[3])
  );

  tb_dec_core_run #(
      .CFG       (CFG_TWO),
      .SEED      (15),
      .RESET_MODE(2),
      .NUM_STEPS (3000)
  ) u_two_hard (
      .clk (clk),
      .done(done[4])
  );

  // Entry writes dropped by the bank map, alone and with dropped reads
  // and soft resets.
  tb_dec_core_run #(
      .CFG       (CFG_ONE),
      .SEED      (16),
      .WRITE_DROP(1'b1),
      .NUM_STEPS (3000)
  ) u_one_write_drop (
      .clk (clk),
      .done(done[5])
  );

  tb_dec_core_run #(
      .CFG       (CFG_TWO),
      .SEED      (17),
      .RESET_MODE(1),
      .CONFLICT  (1'b1),
      .WRITE_DROP(1'b1),
      .NUM_STEPS (3000)
  ) u_two_write_drop (
      .clk (clk),
      .done(done[6])
  );

  // WATCHDOG
  initial begin
    fork
      wait (&done);
      begin
        repeat (MAX_CYCLES) @(posedge clk);
        $fatal(1, "tb_pfc_dec_core: watchdog after %0d cycles, done %b", MAX_CYCLES, done);
      end
    join_any
    $display("PASS tb_pfc_dec_core");
    $finish;
  end

endmodule
