// One decoder core under random chains, checked against a behavioral model.
module tb_dec_core_run
  import pfc_pkg::*;
  import pfc_pkg::pfc_types;
#(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter int unsigned SEED = 1,
    parameter int unsigned RESET_MODE = 0,  // 0 none, 1 srst, 2 rst_n
    parameter bit CONFLICT = 1'b0,  // dropped check reads
    parameter bit WRITE_DROP = 1'b0,  // dropped entry writes
    parameter int unsigned NUM_STEPS = 2000,
    parameter string CODE0 = "",  // generated code for slot 0, else a random one
    parameter string CODE1 = ""
) (
    input  logic clk,
    output logic done
);

  typedef pfc_types#(CFG)::llr_step_t llr_step_t;
  typedef pfc_types#(CFG)::tbl_row_t tbl_row_t;
  typedef pfc_types#(CFG)::tbl_code_t tbl_code_t;

  localparam int LANES = CFG.lanes;
  localparam int NP = CFG.num_proc;
  localparam int M_MAX = CFG.m_max;
  localparam int T_MAX = CFG.t_max;
  localparam int D_PROC = M_MAX + P_PROC;
  localparam int LAT = L_HEAD + NP * D_PROC;
  localparam int BANKS = CFG.n_pre_banks;
  localparam int PHASE_W = pfc_pkg::pfc_types#(CFG)::PHASE_W;

  typedef logic [5:0][LANES-1:0][7:0] msgs_t;
  typedef logic [LANES-1:0] bits_t;

  // DUT
  logic rst_n;
  logic srst;
  logic in_valid;
  llr_step_t in_step;
  logic rd_slot;
  logic [PHASE_W-1:0] rd_phase;
  tbl_row_t rd_row;
  tbl_code_t [1:0] code;
  logic out_valid;
  bits_t out_hard_u;
  bits_t out_hard_v;
  logic out_bank_conflict;
  pfc_events_t events;

  pfc_dec_core #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .in_valid         (in_valid),
      .in_step          (in_step),
      .rd_slot          (rd_slot),
      .rd_phase         (rd_phase),
      .rd_row           (rd_row),
      .code             (code),
      .out_valid        (out_valid),
      .out_hard_u       (out_hard_u),
      .out_hard_v       (out_hard_v),
      .out_bank_conflict(out_bank_conflict),
      .events           (events)
  );

  // RANDOM NUMBERS
  int unsigned rng_state;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return (range == 0) ? 0 : rng_state % range;
  endfunction

  // CODE TABLES
  tbl_row_t rows[2][T_MAX];
  int code_m[2];
  int code_t[2];
  int delay_tab[2][T_MAX][4];  // a, b1, b2, b3 per check phase

  always_ff @(posedge clk) begin
    rd_row <= rows[rd_slot][rd_phase];
  end

  function automatic bit make_code(input int slot, input int m, input int t);
    int perm[4][T_MAX];
    int inv[4][T_MAX];
    int node_bank[4][T_MAX];
    int node_base[4][T_MAX];
    int node_log2w[4][T_MAX];
    int bank_fill[16];
    int order[4*T_MAX];
    bit ok;

    // delays: each term a derangement of the phases
    for (int term = 0; term < 4; term++) begin
      for (int attempt = 0; attempt < 200; attempt++) begin
        ok = 1;
        for (int phi = 0; phi < t; phi++) perm[term][phi] = phi;
        for (int phi = t - 1; phi > 0; phi--) begin
          int j = rnd(phi + 1);
          int tmp = perm[term][phi];
          perm[term][phi] = perm[term][j];
          perm[term][j]   = tmp;
        end
        for (int phi = 0; phi < t; phi++) begin
          int r = (phi - perm[term][phi] + t) % t;
          if (r == 0 || r > m - 1) ok = 0;
          else begin
            int k_max = (m - 1 - r) / t;
            delay_tab[slot][phi][term] = r + t * rnd(k_max + 1);
          end
        end
        if (ok) break;
      end
      if (!ok) return 0;
    end
    for (int phi = 0; phi < t; phi++) begin
      if (delay_tab[slot][phi][1] == delay_tab[slot][phi][2] ||
          delay_tab[slot][phi][1] == delay_tab[slot][phi][3] ||
          delay_tab[slot][phi][2] == delay_tab[slot][phi][3])
        return 0;
    end
    for (int term = 0; term < 4; term++)
    for (int phi = 0; phi < t; phi++) inv[term][perm[term][phi]] = phi;

    // bank coloring: node (term, bit phase) is written at its phase and
    // read at the phase of its check
    ok = 0;
    for (int attempt = 0; attempt < 200 && !ok; attempt++) begin
      for (int n = 0; n < 4 * t; n++) order[n] = n;
      for (int n = 4 * t - 1; n > 0; n--) begin
        int j = rnd(n + 1);
        int tmp = order[n];
        order[n] = order[j];
        order[j] = tmp;
      end
      for (int term = 0; term < 4; term++)
      for (int psi = 0; psi < t; psi++) node_bank[term][psi] = -1;
      ok = 1;
      for (int n = 0; n < 4 * t && ok; n++) begin
        int term = order[n] / t;
        int psi = order[n] % t;
        int wphase = psi;
        int rphase = inv[term][psi];
        bit [15:0] used = '0;
        int pick;
        int count;
        for (int other_term = 0; other_term < 4; other_term++) begin
          for (int other_psi = 0; other_psi < t; other_psi++) begin
            int ow = other_psi;
            int orp = inv[other_term][other_psi];
            if (node_bank[other_term][other_psi] >= 0 &&
                (ow == wphase || ow == rphase || orp == wphase || orp == rphase))
              used[node_bank[other_term][other_psi]] = 1;
          end
        end
        count = 0;
        for (int b = 0; b < BANKS; b++) if (!used[b]) count++;
        if (count == 0) ok = 0;
        else begin
          pick = rnd(count);
          for (int b = 0; b < BANKS; b++) begin
            if (!used[b]) begin
              if (pick == 0) node_bank[term][psi] = b;
              pick--;
            end
          end
        end
      end
      if (ok) begin
        for (int b = 0; b < 16; b++) bank_fill[b] = 0;
        for (int term = 0; term < 4; term++) begin
          for (int psi = 0; psi < t; psi++) begin
            int f = delay_tab[slot][inv[term][psi]][term];
            int q = (psi + f) / t;
            int w = 1;
            int lw = 0;
            while (w < q + 1) begin
              w = w * 2;
              lw++;
            end
            node_log2w[term][psi] = lw;
            node_base[term][psi]  = bank_fill[node_bank[term][psi]];
            bank_fill[node_bank[term][psi]] += w;
            if (bank_fill[node_bank[term][psi]] > M_MAX) ok = 0;
          end
        end
      end
    end
    if (!ok) return 0;

    // table rows
    code_m[slot] = m;
    code_t[slot] = t;
    for (int phi = 0; phi < T_MAX; phi++) rows[slot][phi] = '0;
    for (int phi = 0; phi < t; phi++) begin
      for (int term = 0; term < 4; term++) begin
        int psi = perm[term][phi];
        rows[slot][phi].delay[term] = delay_tab[slot][phi][term];
        rows[slot][phi].fwd[term] = delay_tab[slot][inv[term][phi]][term];
        rows[slot][phi].bankmap[term].bank = node_bank[term][phi];
        rows[slot][phi].bankmap[term].base = node_base[term][phi];
        rows[slot][phi].bankmap[term].log2_w = node_log2w[term][phi];
        rows[slot][phi].bankmap[term].q = 0;
        rows[slot][phi].bankmap[4+term].bank = node_bank[term][psi];
        rows[slot][phi].bankmap[4+term].base = node_base[term][psi];
        rows[slot][phi].bankmap[4+term].log2_w = node_log2w[term][psi];
        rows[slot][phi].bankmap[4+term].q = (psi + delay_tab[slot][phi][term]) / t;
      end
    end
    code[slot]   = '0;
    code[slot].m = m;
    code[slot].t = t;
    return 1;
  endfunction

  // Generated tables are looked up from the run folder, whatever the
  // build folder depth.
  function automatic bit load_code(input int slot, input string name);
    int fd = 0;
    string line;
    string path;
    int unsigned index;
    int unsigned data;
    string prefix = "";
    for (int depth = 0; depth < 8 && fd == 0; depth++) begin
      path = {prefix, "dv/tests/cases/codes/", name, "/slot.hex"};
      fd = $fopen(path, "r");
      prefix = {prefix, "../"};
    end
    if (fd == 0) return 0;
    for (int phi = 0; phi < T_MAX; phi++) rows[slot][phi] = '0;
    code[slot] = '0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h", index, data) != 2) continue;
      if (index == 0) begin
        code_m[slot] = data[7:0];
        code_t[slot] = data[14:8];
        code[slot].m = data[7:0];
        code[slot].t = data[14:8];
      end else if (index >= 'h100 && index < 'h400 && index % 4 < 2) begin
        int phi = (index - 'h100) / 4;
        for (int term = 0; term < 4; term++) begin
          if (index % 4 == 0) begin
            rows[slot][phi].delay[term] = data[8*term+:8];
            delay_tab[slot][phi][term]  = data[8*term+:8];
          end else begin
            rows[slot][phi].fwd[term] = data[8*term+:8];
          end
        end
      end else if (index >= 'h800) begin
        int phi = (index - 'h800) / 8;
        int k = (index - 'h800) % 8;
        rows[slot][phi].bankmap[k].bank = data[3:0];
        rows[slot][phi].bankmap[k].base = data[11:4];
        rows[slot][phi].bankmap[k].log2_w = data[14:12];
        rows[slot][phi].bankmap[k].q = data[22:16];
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // Only reads are dropped by these conflicts, so every word that is read
  // was written.
  function automatic void add_conflicts(input int slot);
    rows[slot][0].bankmap[5].bank = rows[slot][0].bankmap[4].bank;
    rows[slot][1].bankmap[7].bank = rows[slot][1].bankmap[0].bank;
  endfunction

  // Entry writes of two phases of slot 0 lose to an earlier write. Their
  // words are never written, so the checks that read them see whatever the
  // bank held.
  function automatic void add_write_drops(input int slot);
    rows[slot][0].bankmap[2].bank = rows[slot][0].bankmap[0].bank;
    rows[slot][code_t[slot]-1].bankmap[3].bank = rows[slot][code_t[slot]-1].bankmap[1].bank;
  endfunction

  function automatic bit [7:0] drop_mask(input tbl_row_t row);
    bit [7:0] drop = '0;
    for (int k = 0; k < 8; k++)
    for (int j = 0; j < k; j++) if (row.bankmap[j].bank == row.bankmap[k].bank) drop[k] = 1;
    return drop;
  endfunction

  // STIMULUS
  llr_step_t steps[$];
  int entry[$];
  int reset_start[$];
  int reset_len[$];

  function automatic void add_llrs(inout llr_step_t step);
    int mode = rnd(20);
    for (int lane = 0; lane < LANES; lane++) begin
      int u;
      int v;
      if (mode == 0) begin
        u = 0;
        v = 0;
      end else if (mode == 1) begin
        u = rnd(2) ? 31 : -31;
        v = rnd(2) ? 31 : -31;
      end else begin
        u = int'(rnd(63)) - 31;
        v = (mode == 2) ? 0 : int'(rnd(63)) - 31;
      end
      step.llr_u[lane] = LLR_W'(u);
      step.llr_v[lane] = LLR_W'(v);
    end
  endfunction

  task automatic build_stimulus();
    int cyc = 20;
    int resets_done = 0;
    while (steps.size() < NUM_STEPS) begin
      int slot = rnd(2);
      int m = code_m[slot];
      int t = code_t[slot];
      int active = 1 + rnd(NP);
      int offset = (rnd(4) == 0) ? rnd(32) : rnd(3);
      int len = (rnd(3) == 0) ? 1 + rnd(m) : 1 + rnd(4 * M_MAX);
      int gap_pct = (rnd(2) == 0) ? 0 : ((rnd(2) == 0) ? 5 : 30);
      int idx = 0;
      int since = 0;
      bit erase = 0;
      int reset_at = -1;
      if (RESET_MODE != 0 && resets_done < 2 && steps.size() > NUM_STEPS / (3 - resets_done)) begin
        len = LAT + 60;
        gap_pct = 0;
        reset_at = LAT + 10 + rnd(30);
        active = NP;
      end
      for (int k = 0; k < len && steps.size() < NUM_STEPS; k++) begin
        llr_step_t step = '0;
        if (k == reset_at) begin
          reset_start.push_back(cyc);
          reset_len.push_back(1 + rnd(4));
          cyc += reset_len[$] + 1 + rnd(3);
          resets_done++;
          break;
        end
        if (k > 0 && rnd(150) == 0) begin
          idx += 1 + rnd(m);
          since = 0;
          erase = 1;
        end
        if (gap_pct != 0 && rnd(100) < gap_pct) begin
          cyc += 1 + ((rnd(12) == 0) ? rnd(2 * M_MAX) : rnd(4));
        end
        step.ctx.slot   = slot;
        step.ctx.phase  = idx % t;
        step.ctx.period = (idx / t) % 128;
        step.ctx.since  = since;
        step.ctx.active = active;
        step.ctx.offset = offset;
        step.ctx.erase  = erase;
        step.ctx.fresh  = (k == 0);
        add_llrs(step);
        steps.push_back(step);
        entry.push_back(cyc);
        cyc++;
        idx++;
        if (since < M_MAX) since++;
        if (since == M_MAX) erase = 0;
      end
      if (rnd(3) != 0) cyc += rnd(20);
    end
  endtask

  // MODEL
  int stored_results = 0;
  int bypass_results = 0;
  int late_results = 0;
  msgs_t exp_msgs[];  // per processor and step, index p * N + i
  bits_t exp_hard_u[];
  bits_t exp_hard_v[];
  bit exp_conflict[];

  // Values that depend on a never-written pre-store word are unknown to
  // the model. Each carries a taint bit, per edge or per decision, and
  // the checker skips tainted values.
  bit [5:0] exp_msg_taint[];
  bit exp_hard_u_taint[];
  bit exp_hard_v_taint[];

  function automatic int sat127(input int value);
    return (value > 127) ? 127 : (value < -127) ? -127 : value;
  endfunction

  function automatic int s8(input logic [7:0] value);
    return int'(signed'(value));
  endfunction

  function automatic bit killed(input int from, input int to);
    for (int r = 0; r < reset_start.size(); r++) begin
      if (reset_start[r] + reset_len[r] - 1 >= from && reset_start[r] <= to - 1) return 1;
    end
    return 0;
  endfunction

  task automatic run_model();
    int n = steps.size();
    msgs_t in_msgs[];
    bits_t in_hard_u[];
    bits_t in_hard_v[];
    msgs_t c2v[];
    bit [5:0] in_taint[];
    bit in_hard_u_taint[];
    bit in_hard_v_taint[];
    bit [5:0] c2v_taint[];
    bit [3:0] write_dropped[];
    in_msgs = new[n];
    in_hard_u = new[n];
    in_hard_v = new[n];
    c2v = new[n];
    in_taint = new[n];
    in_hard_u_taint = new[n];
    in_hard_v_taint = new[n];
    c2v_taint = new[n];
    write_dropped = new[n];
    exp_msgs = new[NP * n];
    exp_hard_u = new[NP * n];
    exp_hard_v = new[NP * n];
    exp_msg_taint = new[NP * n];
    exp_hard_u_taint = new[NP * n];
    exp_hard_v_taint = new[NP * n];
    exp_conflict = new[n];
    for (int i = 0; i < n; i++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [7:0] u = 8'(signed'(steps[i].llr_u[lane]));
        logic [7:0] v = 8'(signed'(steps[i].llr_v[lane]));
        for (int e = 0; e < 3; e++) in_msgs[i][e][lane] = v;
        for (int e = 3; e < 6; e++) in_msgs[i][e][lane] = u;
        in_hard_u[i][lane] = u[7];
        in_hard_v[i][lane] = v[7];
      end
      exp_conflict[i] = |drop_mask(rows[steps[i].ctx.slot][steps[i].ctx.phase]);
      write_dropped[i] = drop_mask(rows[steps[i].ctx.slot][steps[i].ctx.phase]) [3:0];
      in_taint[i] = '0;
      in_hard_u_taint[i] = 0;
      in_hard_v_taint[i] = 0;
    end

    for (int p = 0; p < NP; p++) begin
      for (int i = 0; i < n; i++) begin
        c2v[i] = '0;
        c2v_taint[i] = '0;
      end

      // checks
      for (int i = 0; i < n; i++) begin
        int slot = steps[i].ctx.slot;
        int phase = steps[i].ctx.phase;
        int since = steps[i].ctx.since;
        bit [7:0] drop = drop_mask(rows[slot][phase]);
        int delay[6];
        bit masked[6];
        bit dropped[6];
        bit [5:0] taint;
        if (p >= steps[i].ctx.active) continue;
        delay[0] = 0;
        delay[1] = code_m[slot];
        for (int e = 2; e < 6; e++) delay[e] = delay_tab[slot][phase][e-2];
        for (int e = 0; e < 6; e++) begin
          masked[e]  = delay[e] > since;
          dropped[e] = (e >= 2) && drop[4+e-2];
          taint[e]   = 0;
          if (!masked[e] && !dropped[e]) begin
            taint[e] = in_taint[i-delay[e]][e] || (e >= 2 && write_dropped[i-delay[e]][e-2]);
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          int value[6];
          for (int e = 0; e < 6; e++) begin
            if (masked[e]) value[e] = steps[i].ctx.erase ? 0 : 127;
            else if (dropped[e]) value[e] = 0;
            else value[e] = s8(in_msgs[i-delay[e]][e][lane]);
          end
          for (int e = 0; e < 6; e++) begin
            int sign = 1;
            int least = 1000;
            int result;
            int target;
            for (int j = 0; j < 6; j++) begin
              if (j == e) continue;
              if (value[j] < 0) sign = -sign;
              if ((value[j] < 0 ? -value[j] : value[j]) < least)
                least = value[j] < 0 ? -value[j] : value[j];
            end
            result = sign * ((least > steps[i].ctx.offset) ? least - steps[i].ctx.offset : 0);
            if (masked[e] || dropped[e]) continue;
            target = i - delay[e];
            if (lane == 0 && e > 0) begin
              if (entry[i] - entry[target] > M_MAX) late_results++;
              else if (entry[i] - entry[target] > M_MAX - 3) bypass_results++;
              else stored_results++;
            end
            if (entry[i] - entry[target] > M_MAX) continue;
            c2v[target][e][lane] = 8'(result);
            c2v_taint[target][e] = |(taint & ~(6'b1 << e));
          end
        end
      end

      // variable nodes
      for (int i = 0; i < n; i++) begin
        bit act = p < steps[i].ctx.active;
        for (int lane = 0; lane < LANES; lane++) begin
          int lam_v = int'(signed'(steps[i].llr_v[lane]));
          int lam_u = int'(signed'(steps[i].llr_u[lane]));
          int c[6];
          for (int e = 0; e < 6; e++) c[e] = act ? s8(c2v[i][e][lane]) : 0;
          for (int e = 0; e < 3; e++) begin
            exp_msgs[p*n+i][e][lane]   = 8'(sat127(lam_v + c[0] + c[1] + c[2] - c[e]));
            exp_msgs[p*n+i][3+e][lane] = 8'(sat127(lam_u + c[3] + c[4] + c[5] - c[3+e]));
          end
          exp_hard_v[p*n+i][lane] = act ? (lam_v + c[0] + c[1] + c[2] < 0) : in_hard_v[i][lane];
          exp_hard_u[p*n+i][lane] = act ? (lam_u + c[3] + c[4] + c[5] < 0) : in_hard_u[i][lane];
        end
        for (int e = 0; e < 3; e++) begin
          exp_msg_taint[p*n+i][e]   = act && |(c2v_taint[i][2:0] & ~(3'b1 << e));
          exp_msg_taint[p*n+i][3+e] = act && |(c2v_taint[i][5:3] & ~(3'b1 << e));
        end
        exp_hard_v_taint[p*n+i] = act ? |c2v_taint[i][2:0] : in_hard_v_taint[i];
        exp_hard_u_taint[p*n+i] = act ? |c2v_taint[i][5:3] : in_hard_u_taint[i];
      end

      for (int i = 0; i < n; i++) begin
        in_msgs[i] = exp_msgs[p*n+i];
        in_hard_u[i] = exp_hard_u[p*n+i];
        in_hard_v[i] = exp_hard_v[p*n+i];
        in_taint[i] = exp_msg_taint[p*n+i];
        in_hard_u_taint[i] = exp_hard_u_taint[p*n+i];
        in_hard_v_taint[i] = exp_hard_v_taint[p*n+i];
      end
    end
  endtask

  // CHECKER
  int cycle = 0;
  int expect_at[int];  // output cycle of processor p to step index, key cycle * 16 + p
  int checked_steps = 0;
  int checked_links = 0;
  int conflict_events = 0;
  int expected_events = 0;
  int skipped_outputs = 0;  // outputs with a tainted decision

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit msgs_match(input msgs_t got, input msgs_t want, input bit [5:0] taint);
    for (int e = 0; e < 6; e++) begin
      if (!taint[e] && got[e] !== want[e]) return 0;
    end
    return 1;
  endfunction

  always @(negedge clk) begin
    if (rst_n && !done) begin
      for (int p = 0; p <= NP; p++) begin
        automatic int key = cycle * 16 + p;
        if (p == NP) begin
          if (expect_at.exists(key)) begin
            automatic int i = expect_at[key];
            automatic int n = steps.size();
            if (!out_valid) $fatal(1, "seed %0d step %0d: no output at cycle %0d", SEED, i, cycle);
            if ((!exp_hard_u_taint[(NP-1)*n+i] && out_hard_u !== exp_hard_u[(NP-1)*n+i]) ||
                (!exp_hard_v_taint[(NP-1)*n+i] && out_hard_v !== exp_hard_v[(NP-1)*n+i]))
              $fatal(
                  1,
                  "seed %0d step %0d cycle %0d: hard u %h v %h, expected u %h v %h",
                  SEED,
                  i,
                  cycle,
                  out_hard_u,
                  out_hard_v,
                  exp_hard_u[(NP-1)*n+i],
                  exp_hard_v[(NP-1)*n+i]
              );
            if (out_bank_conflict !== exp_conflict[i])
              $fatal(
                  1,
                  "seed %0d step %0d: bank conflict flag %b, expected %b",
                  SEED,
                  i,
                  out_bank_conflict,
                  exp_conflict[i]
              );
            if (exp_hard_u_taint[(NP-1)*n+i] || exp_hard_v_taint[(NP-1)*n+i]) skipped_outputs++;
            checked_steps++;
          end else if (out_valid !== 1'b0) begin
            $fatal(1, "seed %0d: unexpected output at cycle %0d", SEED, cycle);
          end
        end else begin
          logic link_valid;
          link_valid = dut.link[p+1].ctl.valid;
          if (expect_at.exists(key)) begin
            automatic int i = expect_at[key];
            automatic int n = steps.size();
            if (!link_valid)
              $fatal(
                  1,
                  "seed %0d step %0d: processor %0d gave no output at cycle %0d",
                  SEED,
                  i,
                  p,
                  cycle
              );
            if ((!exp_hard_u_taint[p*n+i] && dut.link[p+1].hard_u !== exp_hard_u[p*n+i]) ||
                (!exp_hard_v_taint[p*n+i] && dut.link[p+1].hard_v !== exp_hard_v[p*n+i]))
              $fatal(
                  1,
                  "seed %0d step %0d processor %0d: hard u %h v %h, expected u %h v %h",
                  SEED,
                  i,
                  p,
                  dut.link[p+1].hard_u,
                  dut.link[p+1].hard_v,
                  exp_hard_u[p*n+i],
                  exp_hard_v[p*n+i]
              );
            if (p < steps[i].ctx.active && !msgs_match(
                    dut.link[p+1].msg, exp_msgs[p*n+i], exp_msg_taint[p*n+i]
                ))
              $fatal(
                  1,
                  "seed %0d step %0d processor %0d: messages %h, expected %h",
                  SEED,
                  i,
                  p,
                  dut.link[p+1].msg,
                  exp_msgs[p*n+i]
              );
            checked_links++;
          end else if (link_valid !== 1'b0) begin
            $fatal(1, "seed %0d: processor %0d unexpected output at cycle %0d", SEED, p, cycle);
          end
        end
      end
      if (events.pulse[CNT_BANK_CONFLICT]) conflict_events++;
    end
  end

  // SEQUENCE
  int step_ptr = 0;
  int reset_ptr = 0;

  initial begin
    int last_cycle;
    bit made;
    done = 0;
    rst_n = 0;
    srst = 0;
    in_valid = 0;
    in_step = '0;
    rng_state = 32'h9e3779b9 ^ SEED;
    for (int slot = 0; slot < 2; slot++) begin
      automatic string name = (slot == 0) ? CODE0 : CODE1;
      if (name != "") begin
        if (!load_code(slot, name)) $fatal(1, "seed %0d: code %s not found", SEED, name);
        continue;
      end
      made = 0;
      for (int attempt = 0; attempt < 500 && !made; attempt++) begin
        automatic int m = (slot == 0) ? M_MAX : 6 + rnd(M_MAX - 5);
        automatic int t_top = (T_MAX < m - 1) ? T_MAX : m - 1;
        automatic int t = 2 + rnd(t_top - 1);
        made = make_code(slot, m, t);
      end
      if (!made) $fatal(1, "seed %0d: no code found for slot %0d", SEED, slot);
    end
    if (CONFLICT) add_conflicts(1);
    if (WRITE_DROP) add_write_drops(0);
    build_stimulus();
    run_model();
    for (int i = 0; i < steps.size(); i++) begin
      for (int p = 0; p < NP; p++) begin
        automatic int out_cycle = entry[i] + L_HEAD + (p + 1) * D_PROC;
        if (!killed(entry[i], out_cycle)) expect_at[out_cycle*16+p] = i;
      end
      if (!killed(entry[i], entry[i] + LAT)) expect_at[(entry[i]+LAT)*16+NP] = i;
      if (exp_conflict[i] && !killed(entry[i], entry[i] + 3)) expected_events++;
    end
    last_cycle = entry[$] + LAT + 20;

    repeat (3) @(negedge clk);
    rst_n = 1;
    while (cycle <= last_cycle) begin
      @(negedge clk);
      #1;
      in_valid = 0;
      in_step  = '0;
      if (reset_ptr < reset_start.size() && cycle == reset_start[reset_ptr]) begin
        if (RESET_MODE == 1) srst = 1;
        else rst_n = 0;
      end
      if (reset_ptr < reset_start.size() &&
          cycle == reset_start[reset_ptr] + reset_len[reset_ptr]) begin
        srst  = 0;
        rst_n = 1;
        reset_ptr++;
      end
      if (step_ptr < steps.size() && cycle == entry[step_ptr]) begin
        in_valid = 1;
        in_step  = steps[step_ptr];
        step_ptr++;
      end
    end
    if (step_ptr != steps.size()) $fatal(1, "seed %0d: stimulus not all sent", SEED);
    if (conflict_events != expected_events)
      $fatal(
          1,
          "seed %0d: %0d bank conflict events, expected %0d",
          SEED,
          conflict_events,
          expected_events
      );
    if (WRITE_DROP && (skipped_outputs == 0 || skipped_outputs * 4 > checked_steps * 3))
      $fatal(
          1,
          "seed %0d: %0d of %0d outputs depend on a dropped write, expected some and at most 3/4",
          SEED,
          skipped_outputs,
          checked_steps
      );
    $display(
        "run seed %0d lanes %0d num_proc %0d m_max %0d: %0d steps, %0d outputs (%0d with an unknown decision) and %0d links checked, %0d resets, %0d conflict events, results %0d stored %0d bypassed %0d late",
        SEED, LANES, NP, M_MAX, steps.size(), checked_steps, skipped_outputs, checked_links,
        reset_start.size(), conflict_events, stored_results, bypass_results, late_results);
    done = 1;
  end

endmodule
