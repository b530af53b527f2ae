// Random push, pop and clear traffic on pfc_desc_q at several depths against a queue model.
module tb_pfc_desc_q #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type desc_t = pfc_pkg::pfc_types#(CFG)::desc_t
);

  import pfc_pkg::*;

  localparam int unsigned RECORD_W = pfc_types#(CFG)::RECORD_W;
  localparam int unsigned T_W = pfc_types#(CFG)::T_W;
  localparam int unsigned PHASE_W = pfc_types#(CFG)::PHASE_W;
  localparam int unsigned PROC_W = pfc_types#(CFG)::PROC_W;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned NUM_DUT = 3;
  localparam int unsigned SHOW_EDGES = 5;  // push edge to the first edge of the head or next view
  localparam int unsigned MAX_ERRORS = 20;

  typedef struct {
    desc_t desc;
    logic [RECORD_W-1:0] record;
    logic fresh;
    logic [T_W-1:0] period_len;
    logic [PROC_W-1:0] active;
    logic [OFS_W-1:0] offset;
    int unsigned push_cycle;
  } entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned pops[NUM_DUT];
  int unsigned back_to_back[NUM_DUT];
  int unsigned full_seen[NUM_DUT];
  int push_pct = 50;
  int pop_pct = 50;
  int clear_pct = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic error(int dut, string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR dut %0d cycle %0d: %s", dut, cycle, message);
  endtask

  function automatic entry_t random_entry();
    entry_t entry;
    logic [63:0] bits;
    bits = {$urandom, $urandom};
    entry.desc = bits[$bits(desc_t)-1:0];
    case ($urandom_range(
        3
    ))
      0: entry.desc.length = LEN_W'($urandom_range(1, 40));
      1: entry.desc.length = LEN_W'({LEN_W{1'b1}} - LEN_W'($urandom_range(3)));
      default: entry.desc.length = LEN_W'($urandom_range(1, (1 << LEN_W) - 1));
    endcase
    entry.record = RECORD_W'($urandom);
    entry.fresh = 1'($urandom);
    entry.period_len = T_W'($urandom_range(2, CFG.t_max));
    entry.active = PROC_W'($urandom);
    entry.offset = OFS_W'($urandom);
    entry.push_cycle = cycle;
    return entry;
  endfunction

  // DUTS
  // Depth 8 is the build's, 3 and 2 put the RAM read two entries behind the
  // head onto the tail and the head themselves.
  for (genvar dut = 0; dut < NUM_DUT; dut++) begin : g_dut
    localparam int unsigned DEPTH = (dut == 0) ? 8 : (dut == 1) ? 3 : 2;

    logic clear;
    logic push_valid;
    entry_t push_entry;
    logic full;
    logic [7:0] level;
    logic head_valid;
    desc_t head_desc;
    logic [RECORD_W-1:0] head_record;
    logic head_fresh;
    logic [T_W-1:0] head_period_len;
    logic [PHASE_W-1:0] head_len_mod;
    logic [PERIOD_W-1:0] head_len_periods;
    logic [PROC_W-1:0] head_active;
    logic [OFS_W-1:0] head_offset;
    logic next_valid;
    desc_t next_desc;
    logic next_fresh;
    logic [PHASE_W-1:0] next_len_mod;
    logic pop;
    logic pop_last;
    entry_t model[$];

    pfc_desc_q #(
        .CFG  (CFG),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (clear),
        .push_valid      (push_valid),
        .push_desc       (push_entry.desc),
        .push_record     (push_entry.record),
        .push_fresh      (push_entry.fresh),
        .push_period_len (push_entry.period_len),
        .push_active     (push_entry.active),
        .push_offset     (push_entry.offset),
        .full            (full),
        .level           (level),
        .head_valid      (head_valid),
        .head_desc       (head_desc),
        .head_record     (head_record),
        .head_fresh      (head_fresh),
        .head_period_len (head_period_len),
        .head_len_mod    (head_len_mod),
        .head_len_periods(head_len_periods),
        .head_active     (head_active),
        .head_offset     (head_offset),
        .next_valid      (next_valid),
        .next_desc       (next_desc),
        .next_fresh      (next_fresh),
        .next_len_mod    (next_len_mod),
        .pop             (pop),
        .start           (pop)
    );

    // Check
    always @(posedge clk) begin
      if (rst_n && !clear) begin
        if (32'(level) != model.size()) begin
          error(dut, $sformatf("level %0d, model holds %0d", level, model.size()));
        end
        if (full != (model.size() == DEPTH)) error(dut, $sformatf("full %0d", full));
        if (full) full_seen[dut]++;

        if (head_valid) begin
          if (model.size() == 0) begin
            error(dut, "head valid on an empty queue");
          end else begin
            entry_t expected;
            expected = model[0];
            if (head_desc != expected.desc || head_record != expected.record ||
                head_fresh != expected.fresh || head_period_len != expected.period_len ||
                head_active != expected.active || head_offset != expected.offset) begin
              error(dut, $sformatf("head %h, expected %h", head_desc, expected.desc));
            end
            if (32'(head_len_mod) != 32'(expected.desc.length) % 32'(expected.period_len) ||
                32'(head_len_periods) != (32'(expected.desc.length) / 32'(expected.period_len)) % 128) begin
              error(dut, $sformatf(
                    "head remainder %0d periods %0d for length %0d, T %0d",
                    head_len_mod,
                    head_len_periods,
                    expected.desc.length,
                    expected.period_len
                    ));
            end
          end
        end else if (model.size() != 0 && cycle - model[0].push_cycle > SHOW_EDGES) begin
          error(dut, "head not shown at the fifth edge after its push");
        end

        if (next_valid) begin
          if (model.size() < 2) begin
            error(dut, "next valid with fewer than two entries");
          end else if (next_desc != model[1].desc || next_fresh != model[1].fresh ||
                       32'(next_len_mod) != 32'(model[1].desc.length) % 32'(model[1].period_len)) begin
            error(dut, $sformatf("next %h, expected %h", next_desc, model[1].desc));
          end
        end else if (model.size() > 1 && cycle - model[1].push_cycle > SHOW_EDGES) begin
          error(dut, "next not shown at the fifth edge after its push");
        end

        // Model update
        if (pop) begin
          void'(model.pop_front());
          pops[dut]++;
          if (pop_last) back_to_back[dut]++;
        end
        if (push_valid) model.push_back(push_entry);
      end
      if (!rst_n || clear) model.delete();
      pop_last <= pop;
    end

    // Drive
    always @(negedge clk) begin
      push_valid <= 1'b0;
      pop <= 1'b0;
      clear <= 1'b0;
      if (rst_n) begin
        if ($urandom_range(999) < clear_pct) begin
          clear <= 1'b1;
        end else begin
          if (!full && $urandom_range(99) < push_pct) begin
            push_valid <= 1'b1;
            push_entry <= random_entry();
          end
          if (head_valid && $urandom_range(99) < pop_pct) pop <= 1'b1;
        end
      end
    end
  end

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int step = 0; step < CYCLES; step++) begin
      if (step % 500 == 0) begin
        // Fill, drain and steady phases, pops in runs
        case ($urandom_range(
            3
        ))
          0: begin
            push_pct = 90;
            pop_pct  = 10;
          end
          1: begin
            push_pct = 10;
            pop_pct  = 95;
          end
          2: begin
            push_pct = 100;
            pop_pct  = 100;
          end
          default: begin
            push_pct = $urandom_range(100);
            pop_pct  = $urandom_range(100);
          end
        endcase
        clear_pct = ($urandom_range(3) == 0) ? 5 : 0;
      end

      // Hard reset in mid-traffic once
      if (step == CYCLES / 2) begin
        @(negedge clk);
        rst_n <= 1'b0;
        @(negedge clk);
        rst_n <= 1'b1;
      end
      @(posedge clk);
    end

    for (int dut = 0; dut < NUM_DUT; dut++) begin
      $display("tb_pfc_desc_q: dut %0d, %0d pops, %0d back to back, %0d cycles full", dut,
               pops[dut], back_to_back[dut], full_seen[dut]);
      if (pops[dut] < CYCLES / 8 || back_to_back[dut] < CYCLES / 50 || full_seen[dut] == 0) begin
        error(dut, "traffic too thin");
      end
    end
    if (errors == 0) $display("PASS tb_pfc_desc_q");
    else $display("FAIL tb_pfc_desc_q: %0d errors", errors);
    $finish;
  end

endmodule
