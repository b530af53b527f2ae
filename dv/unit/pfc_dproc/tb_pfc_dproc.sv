// One processor behind the controller: messages and decisions of every step.
module tb_pfc_dproc;

  import pfc_pkg::*;

  localparam pfc_cfg_t CFG_NARROW = '{
      lanes: 1,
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
  localparam pfc_cfg_t CFG_SMALL = '{
      lanes: 4,
      num_proc: 1,
      m_max: 32,
      t_max: 16,
      n_pre_banks: 12,
      enc_desc_depth: 8,
      dec_desc_depth: 8,
      cmpl_depth: 16,
      llr_buf_depth: 16,
      out_fifo_depth: 64
  };
  localparam pfc_cfg_t CFG_WIDE = '{
      lanes: 32,
      num_proc: 1,
      m_max: 64,
      t_max: 32,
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
  tb_dec_core_run #(
      .CFG      (CFG_NARROW),
      .SEED     (21),
      .NUM_STEPS(4000)
  ) u_narrow (
      .clk (clk),
      .done(done[0])
  );

  tb_dec_core_run #(
      .CFG      (CFG_SMALL),
      .SEED     (22),
      .NUM_STEPS(4000)
  ) u_small (
      .clk (clk),
      .done(done[1])
  );

  tb_dec_core_run #(
      .CFG      (CFG_SMALL),
      .SEED     (23),
      .CONFLICT (1'b1),
      .NUM_STEPS(4000)
  ) u_small_conflict (
      .clk (clk),
      .done(done[2])
  );

  tb_dec_core_run #(
      .CFG      (CFG_WIDE),
      .SEED     (24),
      .NUM_STEPS(3000)
  ) u_wide (
      .clk (clk),
      .done(done[3])
  );

  // Graph-colored tables from the table generator, including its map
  // with a deliberate conflict.
  tb_dec_core_run #(
      .CFG      (CFG_NARROW),
      .SEED     (25),
      .NUM_STEPS(3000),
      .CODE0    ("m16_default_s1"),
      .CODE1    ("m16_t3")
  ) u_narrow_generated (
      .clk (clk),
      .done(done[4])
  );

  tb_dec_core_run #(
      .CFG      (CFG_SMALL),
      .SEED     (26),
      .CONFLICT (1'b0),
      .NUM_STEPS(3000),
      .CODE0    ("m32_dense"),
      .CODE1    ("conflict_m32")
  ) u_small_generated (
      .clk (clk),
      .done(done[5])
  );

  tb_dec_core_run #(
      .CFG       (CFG_SMALL),
      .SEED      (27),
      .WRITE_DROP(1'b1),
      .NUM_STEPS (4000)
  ) u_small_write_drop (
      .clk (clk),
      .done(done[6])
  );

  // WATCHDOG
  initial begin
    fork
      wait (&done);
      begin
        repeat (MAX_CYCLES) @(posedge clk);
        $fatal(1, "tb_pfc_dproc: watchdog after %0d cycles, done %b", MAX_CYCLES, done);
      end
    join_any
    $display("PASS tb_pfc_dproc");
    $finish;
  end

endmodule
