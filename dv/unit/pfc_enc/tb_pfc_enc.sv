// Unit testbench of pfc_enc against a backward-equation encoder model.
`ifndef PFC_LANES
`define PFC_LANES 32
`endif
`ifndef PFC_M_MAX
`define PFC_M_MAX 128
`endif
`ifndef PFC_T_MAX
`define PFC_T_MAX 64
`endif

module tb_pfc_enc;
  import pfc_pkg::pfc_types;

  function automatic pfc_pkg::pfc_cfg_t build_cfg();
    pfc_pkg::pfc_cfg_t cfg;
    cfg = pfc_pkg::PFC_CFG_DEFAULT;
    cfg.lanes = `PFC_LANES;
    cfg.m_max = `PFC_M_MAX;
    cfg.t_max = `PFC_T_MAX;
    return cfg;
  endfunction

  localparam pfc_pkg::pfc_cfg_t CFG = build_cfg();
  localparam int LANES = CFG.lanes;
  localparam int M_MAX = CFG.m_max;
  localparam int T_MAX = CFG.t_max;
  localparam int PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W;
  localparam int RECORD_W = pfc_pkg::pfc_types#(CFG)::RECORD_W;
  localparam int PROC_W = pfc_pkg::pfc_types#(CFG)::PROC_W;
  localparam int M_W = pfc_pkg::pfc_types#(CFG)::M_W;
  localparam int LATENCY = 2;  // step handshake to coded step valid, no stall

  typedef pfc_types#(CFG)::enc_step_t enc_step_t;
  typedef pfc_types#(CFG)::code_step_t code_step_t;
  typedef pfc_types#(CFG)::tbl_row_t tbl_row_t;
  typedef pfc_types#(CFG)::tbl_code_t tbl_code_t;
  typedef pfc_types#(CFG)::ctx_t ctx_t;
  typedef logic [LANES-1:0] lanes_t;
  typedef logic [M_MAX-1:0] state_t;

  // DUT
  logic                               clk;
  logic                               rst_n = 1'b0;
  logic                               srst = 1'b0;
  logic                               in_valid = 1'b0;
  logic                               in_ready;
  enc_step_t                          in_step;
  logic                               out_valid;
  logic                               out_ready = 1'b0;
  code_step_t                         out_step;
  logic                               rd_slot;
  logic                 [PHASE_W-1:0] rd_phase;
  tbl_row_t                           rd_row;
  tbl_code_t            [        1:0] code;
  pfc_pkg::pfc_events_t               events;

  pfc_enc #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .srst(srst),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_step(in_step),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_step(out_step),
      .rd_slot(rd_slot),
      .rd_phase(rd_phase),
      .rd_row(rd_row),
      .code(code),
      .events(events)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // CODE TABLES
  int     code_m   [2];
  int     code_t   [2];
  int     delay_tab[2] [    4] [T_MAX];  // a, b1, b2, b3 of a check phase
  int     fwd_tab  [2] [    4] [T_MAX];  // fa, fb1, fb2, fb3 of a bit phase
  state_t tmask_tab[2] [T_MAX];
  int     tail_tab [2] [T_MAX];
  bit     deadbeat [2];
  int     seed;

  function automatic int urand(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic void random_derangement(int period, ref int perm[T_MAX]);
    bit fixed;
    do begin
      for (int i = 0; i < period; i++) perm[i] = i;
      for (int i = period - 1; i > 0; i--) begin
        int j = urand(0, i);
        int keep = perm[i];
        perm[i] = perm[j];
        perm[j] = keep;
      end
      fixed = 1'b0;
      for (int i = 0; i < period; i++) if (perm[i] == i) fixed = 1'b1;
    end while (fixed);
  endfunction

  // Delay of each check phase with (phase - delay) mod T a derangement, never a multiple of T.
  function automatic void random_term(int slot, int term);
    int perm[T_MAX];
    int memory = code_m[slot];
    int period = code_t[slot];
    random_derangement(period, perm);
    for (int phase = 0; phase < period; phase++) begin
      int residue = (phase - perm[phase] + period) % period;
      int delay = residue + period * urand(0, (memory - 1 - residue) / period);
      delay_tab[slot][term][phase] = delay;
      fwd_tab[slot][term][perm[phase]] = delay;
    end
  endfunction

  function automatic bit b_delays_distinct(int slot);
    for (int phase = 0; phase < code_t[slot]; phase++) begin
      int b1 = delay_tab[slot][1][phase];
      int b2 = delay_tab[slot][2][phase];
      int b3 = delay_tab[slot][3][phase];
      if (b1 == b2 || b1 == b3 || b2 == b3) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Transposed step of one lane with the tail feedback, used only to search for masks
  function automatic state_t closed_loop_step(int slot, int phase, state_t state);
    state_t next = state >> 1;
    bit code_bit = state[0];
    bit info_bit = ^(state & tmask_tab[slot][phase]);
    for (int term = 1; term < 4; term++) begin
      if (info_bit) next[fwd_tab[slot][term][phase]-1] ^= 1'b1;
    end
    if (code_bit) begin
      next[fwd_tab[slot][0][phase]-1] ^= 1'b1;
      next[code_m[slot]-1] ^= 1'b1;
    end
    return next;
  endfunction

  // GF(2) deadbeat search: random masks until the closed loop is nilpotent from every phase
  function automatic bit solve_tails(int slot, int attempts);
    int memory = code_m[slot];
    int period = code_t[slot];
    int limit = memory * period + memory;
    for (int attempt = 0; attempt < attempts; attempt++) begin
      bit ok = 1'b1;
      for (int phase = 0; phase < period; phase++) begin
        tmask_tab[slot][phase] = '0;
        for (int bit_index = 0; bit_index < memory; bit_index++)
        tmask_tab[slot][phase][bit_index] = 1'($urandom);
      end
      for (int start = 0; start < period && ok; start++) begin
        int worst = 0;
        for (int bit_index = 0; bit_index < memory && ok; bit_index++) begin
          state_t state = '0;
          int phase = start;
          int steps = 0;
          state[bit_index] = 1'b1;
          while (state != '0 && steps <= limit) begin
            state = closed_loop_step(slot, phase, state);
            phase = (phase + 1) % period;
            steps++;
          end
          if (state != '0) ok = 1'b0;
          else if (steps > worst) worst = steps;
        end
        tail_tab[slot][start] = worst;
      end
      if (ok) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void random_code(int slot, bit short_memory);
    int tries;
    do begin
      if (short_memory) begin
        code_m[slot] = urand(6, 9);
        code_t[slot] = urand(2, 3);
      end else begin
        code_m[slot] = urand(6, M_MAX);
        code_t[slot] = urand(2, (code_m[slot] < T_MAX) ? code_m[slot] : T_MAX);
      end
      random_term(slot, 0);
      tries = 0;
      do begin
        for (int term = 1; term < 4; term++) random_term(slot, term);
        tries++;
      end while (!b_delays_distinct(
          slot
      ) && tries < 200);
    end while (!b_delays_distinct(
        slot
    ));
    deadbeat[slot] = short_memory && solve_tails(slot, 4000);
    if (!deadbeat[slot]) begin
      for (int phase = 0; phase < code_t[slot]; phase++) begin
        tmask_tab[slot][phase] = '0;
        for (int bit_index = 0; bit_index < code_m[slot]; bit_index++)
        tmask_tab[slot][phase][bit_index] = ($urandom % 4) == 0;
        tail_tab[slot][phase] = urand(0, 2 * code_m[slot]);
      end
    end
  endfunction

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      code[slot] = '0;
      code[slot].m = M_W'(code_m[slot]);
      code[slot].t = $bits(code[slot].t)'(code_t[slot]);
      code[slot].punct = 16'hA5C3;
    end
  end

  // Table read port 1, one cycle of latency
  always @(posedge clk) begin
    tbl_row_t row;
    row = '0;
    for (int term = 0; term < 4; term++) begin
      row.fwd[term]   = $bits(row.fwd[term])'(fwd_tab[rd_slot][term][rd_phase]);
      row.delay[term] = $bits(row.delay[term])'(delay_tab[rd_slot][term][rd_phase]);
    end
    row.tmask = tmask_tab[rd_slot][rd_phase];
    row.tail = $bits(row.tail)'(tail_tab[rd_slot][rd_phase]);
    row.bankmap = {8{22'($urandom)}};
    rd_row <= row;
  end

  // ENCODER MODEL
  lanes_t hist_u     [$];
  lanes_t hist_v     [$];
  int     model_slot;

  // Parity over the bits bound 'bound' that check 'check' of the chain sees
  function automatic lanes_t partial_parity(int check, int bound);
    int phase = check % code_t[model_slot];
    int memory = code_m[model_slot];
    lanes_t parity = '0;
    int bit_time;
    bit_time = check - memory;
    if (bit_time >= 0 && bit_time < bound) parity ^= hist_v[bit_time];
    bit_time = check - delay_tab[model_slot][0][phase];
    if (bit_time >= 0 && bit_time < bound) parity ^= hist_v[bit_time];
    for (int term = 1; term < 4; term++) begin
      bit_time = check - delay_tab[model_slot][term][phase];
      if (bit_time >= 0 && bit_time < bound) parity ^= hist_u[bit_time];
    end
    return parity;
  endfunction

  function automatic code_step_t model_step(enc_step_t step);
    code_step_t result;
    int index;
    lanes_t info;
    if (step.ctx.fresh) begin
      hist_u.delete();
      hist_v.delete();
      model_slot = int'(step.ctx.slot);
    end
    index = hist_u.size();
    info  = step.u;
    if (step.ctx.tail) begin
      info = '0;
      for (int k = 0; k < code_m[model_slot]; k++)
      if (tmask_tab[model_slot][step.ctx.phase][k]) info ^= partial_parity(index + k, index);
    end
    result.ctx = step.ctx;
    result.marker = step.marker;
    result.u = info;
    result.v = partial_parity(index, index);
    result.term_fail = 1'b0;
    hist_u.push_back(info);
    hist_v.push_back(result.v);
    if (step.ctx.last && step.ctx.term) begin
      for (int k = 0; k < code_m[model_slot]; k++)
      if (partial_parity(index + 1 + k, index + 1) != '0) result.term_fail = 1'b1;
      if (deadbeat[model_slot] && result.term_fail)
        $fatal(1, "tb_pfc_enc: seed %0d, deadbeat tail of slot %0d left state", seed, model_slot);
    end
    return result;
  endfunction

  // STIMULUS
  enc_step_t pending     [$];
  bit        chain_open;
  int        chain_slot;
  int        chain_index;
  int        zero_pct;

  function automatic void add_frame(bit force_term);
    bit fresh = !chain_open;
    bit term = force_term || ($urandom % 100) < 60;
    int slot = fresh ? int'($urandom % 2) : chain_slot;
    int memory = code_m[slot];
    int length;
    int tail_length;
    bit zero_data = ($urandom % 100) < zero_pct;
    logic [15:0] tag = 16'($urandom);
    logic [RECORD_W-1:0] record = RECORD_W'($urandom);
    pfc_pkg::pfc_rate_e rate = pfc_pkg::pfc_rate_e'($urandom % 4);
    int pattern_period = int'(rate) + 1;
    int step_count;
    case ($urandom % 8)
      0: length = 1;
      1: length = urand(1, memory);
      2: length = urand(memory, 4 * memory);
      default: length = urand(1, 2 * memory);
    endcase
    if (fresh) begin
      chain_slot  = slot;
      chain_index = 0;
    end
    tail_length = term ? tail_tab[slot][(chain_index+length)%code_t[slot]] : 0;
    step_count  = length + tail_length;
    for (int j = 0; j < step_count; j++) begin
      enc_step_t step;
      ctx_t ctx;
      ctx = '0;
      ctx.tag = tag;
      ctx.record = record;
      ctx.slot = 1'(slot);
      ctx.rate = rate;
      ctx.punct_index = 2'(j % pattern_period);
      ctx.phase = PHASE_W'(chain_index % code_t[slot]);
      ctx.period = 7'(chain_index / code_t[slot]);
      ctx.since = M_W'((chain_index < M_MAX) ? chain_index : M_MAX);
      ctx.active = PROC_W'($urandom);
      ctx.offset = 5'($urandom);
      ctx.erase = 1'b0;
      ctx.fresh = fresh && j == 0;
      ctx.first = j == 0;
      ctx.last_data = j == length - 1;
      ctx.last = j == step_count - 1;
      ctx.tail = j >= length;
      ctx.term = term;
      step.ctx = ctx;
      step.marker = ($urandom % 5) == 0;
      step.u = (ctx.tail || zero_data) ? '0 : lanes_t'({$urandom, $urandom});
      pending.push_back(step);
      chain_index++;
    end
    chain_open = !term;
  endfunction

  // RUN
  typedef struct packed {
    code_step_t step;
    longint     cycle;
  } expect_t;

  expect_t expected          [$];
  longint  cycle;
  int      ready_pct;
  int      gap_pct;
  int      fail_expected;
  int      fail_seen;
  int      steps_checked;
  int      max_cycles;
  bit      check_latency;
  bit      pulse_due;
  bit      first_after_reset;
  int      resets;

  task automatic run_cycle();
    @(posedge clk);
    cycle++;
    if (cycle > longint'(max_cycles))
      $fatal(1, "tb_pfc_enc: seed %0d, watchdog at cycle %0d", seed, cycle);

    if (srst && (in_ready || out_valid))
      $fatal(1, "tb_pfc_enc: seed %0d, transfer offered in soft reset", seed);
    if (!rst_n && out_valid) $fatal(1, "tb_pfc_enc: seed %0d, output valid in reset", seed);
    if (first_after_reset && !in_ready)
      $fatal(1, "tb_pfc_enc: seed %0d, cycle %0d, step refused right after reset", seed, cycle);
    first_after_reset = 1'b0;

    if (events.pulse[pfc_pkg::CNT_TERM_FAIL] !== (pulse_due && rst_n))
      $fatal(
          1,
          "tb_pfc_enc: seed %0d, cycle %0d, term_fail pulse %b, expected %b",
          seed,
          cycle,
          events.pulse[pfc_pkg::CNT_TERM_FAIL],
          pulse_due && rst_n
      );
    if (events.pulse[pfc_pkg::CNT_TERM_FAIL]) fail_seen++;
    pulse_due = 1'b0;

    if (rst_n && in_valid && in_ready) begin
      expect_t entry;
      void'(pending.pop_front());
      entry.step  = model_step(in_step);
      entry.cycle = cycle;
      expected.push_back(entry);
    end

    if (out_valid && out_ready) begin
      expect_t entry;
      if (expected.size() == 0) $fatal(1, "tb_pfc_enc: seed %0d, unexpected output", seed);
      entry = expected.pop_front();
      if (out_step !== entry.step)
        $fatal(
            1,
            "tb_pfc_enc: seed %0d, cycle %0d, step %0d: expected u %h v %h fail %b ctx %h, got u %h v %h fail %b ctx %h",
            seed,
            cycle,
            steps_checked,
            entry.step.u,
            entry.step.v,
            entry.step.term_fail,
            entry.step.ctx,
            out_step.u,
            out_step.v,
            out_step.term_fail,
            out_step.ctx
        );
      if (check_latency && cycle - entry.cycle != longint'(LATENCY))
        $fatal(
            1,
            "tb_pfc_enc: seed %0d, latency %0d cycles, expected %0d",
            seed,
            cycle - entry.cycle,
            LATENCY
        );
      fail_expected += int'(entry.step.term_fail);
      pulse_due = entry.step.term_fail;
      steps_checked++;
    end


    if (!(in_valid && !in_ready) || srst || !rst_n) begin
      if (pending.size() != 0 && !srst && rst_n && ($urandom % 100) >= gap_pct) begin
        in_valid <= 1'b1;
        in_step  <= pending[0];
      end else begin
        in_valid <= 1'b0;
        in_step  <= enc_step_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      end
    end
    out_ready <= ($urandom % 100) < ready_pct;
  endtask

  task automatic drain();
    while (pending.size() != 0 || expected.size() != 0) run_cycle();
    repeat (4) run_cycle();
  endtask

  // Soft or hard reset under traffic, then a step offered in the first cycle after it
  task automatic path_reset(int hold, bit hard);
    if (hard) rst_n <= 1'b0;
    else srst <= 1'b1;
    in_valid <= 1'b0;
    repeat (hold) begin
      run_cycle();
      pending.delete();
    end
    expected.delete();
    chain_open = 1'b0;
    add_frame(1'b0);
    in_valid <= 1'b1;
    in_step  <= pending[0];
    first_after_reset = 1'b1;
    srst  <= 1'b0;
    rst_n <= 1'b1;
    resets++;
  endtask

  initial begin
    int epochs;
    int deadbeat_codes;
    int terminated;
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("EPOCHS=%d", epochs)) epochs = 24;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;
    void'($urandom(seed));
    deadbeat_codes = 0;
    terminated = 0;
    chain_open = 1'b0;
    random_code(0, 1'b1);
    random_code(1, 1'b0);
    in_step = '0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int epoch = 0; epoch < epochs; epoch++) begin
      automatic bit short0 = (epoch % 2) == 0;
      automatic bit short1 = (epoch % 3) == 0;
      automatic int frames = urand(10, 30);
      random_code(0, short0);
      random_code(1, short1);
      deadbeat_codes += int'(deadbeat[0]) + int'(deadbeat[1]);
      ready_pct = (epoch % 4 == 1) ? 100 : urand(30, 100);
      gap_pct = (epoch % 4 == 1) ? 0 : urand(0, 50);
      zero_pct = (epoch % 5 == 2) ? 100 : 20;
      check_latency = ready_pct == 100;
      for (int frame = 0; frame < frames; frame++) begin
        add_frame(frame == frames - 1);
        if (pending[pending.size()-1].ctx.term) terminated++;
        while (pending.size() > 64) run_cycle();
        if (epoch % 4 == 3 && frame == frames / 2) begin
          repeat (urand(0, 40)) run_cycle();
          path_reset(urand(1, 4), epoch % 8 == 7);
        end
      end
      drain();
    end

    if (deadbeat_codes == 0) $fatal(1, "tb_pfc_enc: seed %0d, no deadbeat code was found", seed);
    if (resets == 0) $fatal(1, "tb_pfc_enc: seed %0d, no reset under traffic", seed);
    if (fail_seen == 0) $fatal(1, "tb_pfc_enc: seed %0d, no tail failure was reached", seed);
    $display(
        "tb_pfc_enc: %0d steps, %0d terminated frames, %0d deadbeat codes, %0d tail failures, %0d resets",
        steps_checked, terminated, deadbeat_codes, fail_expected, resets);
    $display("PASS tb_pfc_enc");
    $finish;
  end

endmodule
