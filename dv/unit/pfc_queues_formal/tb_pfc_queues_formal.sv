// Random run of the queue proof harnesses, so that their properties also run as concurrent SVA.
module tb_pfc_queues_formal;
  import pfc_pkg::*;

  localparam int unsigned SEED = 32'h5f1f_0517;
  localparam int unsigned CYCLES = 200000;
  localparam int unsigned PHASE_CYCLES = 2000;
  localparam int unsigned MIN_RECORDS = 1000;  // tracked records checked per completion queue
  localparam int unsigned MIN_RACES = 100;  // dones in, just before and just after an abort
  localparam int unsigned MIN_RACE_RECORDS = 20;  // tracked records completed by such a done

  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned CMPL_DEPTH = 4;
  localparam int unsigned RECORD_W = 2;
  localparam int unsigned COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned NUM_QUEUES = 3;
  localparam int unsigned RACE = 2;  // the queue whose dones may meet an abort
  localparam int unsigned AFTER_CYCLES = 4;  // cycles after an abort that count as around it

  logic clk;
  logic rst_n;
  int unsigned cycle;

  // RATES OF THE CURRENT PHASE
  int unsigned push_pct;
  int unsigned pop_pct;
  int unsigned done_pct;
  int unsigned reset_permille;

  // DESCRIPTOR QUEUE
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [LEN_W-1:0] length;
    logic             term;
    pfc_rate_e        rate;
    logic             slot;
  } desc_t;

  logic desc_clear;
  logic desc_push_valid;
  desc_t desc_push;
  logic [RECORD_W-1:0] desc_push_record;
  logic desc_push_fresh;
  logic [3:0] desc_push_period_len;
  logic desc_push_active;
  logic [OFS_W-1:0] desc_push_offset;
  logic desc_pop;
  logic desc_start;
  logic [1:0] desc_pick;
  logic desc_full;
  logic desc_head_valid;
  logic [COUNT_W-1:0] desc_queued;
  logic [COUNT_W-1:0] desc_unstarted;

  int unsigned head_wait_max;
  int unsigned next_wait_max;

  int unsigned entries_checked;

  always @(posedge clk) begin
    if (rst_n && desc_pop && !desc_clear && u_desc.g_track[0].at_head)
      entries_checked <= entries_checked + 1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (32'(u_desc.head_wait_cycles) > head_wait_max)
        head_wait_max <= 32'(u_desc.head_wait_cycles);
      if (32'(u_desc.next_wait_cycles) > next_wait_max)
        next_wait_max <= 32'(u_desc.next_wait_cycles);
    end
  end

  pfc_formal_desc_q #(
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (desc_clear),
      .push_valid     (desc_push_valid),
      .push_desc      (desc_push),
      .push_record    (desc_push_record),
      .push_fresh     (desc_push_fresh),
      .push_period_len(desc_push_period_len),
      .push_active    (desc_push_active),
      .push_offset    (desc_push_offset),
      .pop            (desc_pop),
      .start          (desc_start),
      .pick           (desc_pick),
      .full           (desc_full),
      .head_valid     (desc_head_valid),
      .queued         (desc_queued),
      .unstarted      (desc_unstarted)
  );

  // COMPLETION QUEUES
  // Index 0 keeps no decoder counts (encoder path), index 1 keeps them, and
  // index 2 is the decoder path with a done allowed in a cycle of its soft
  // reset, as in the race proof.
  logic [NUM_QUEUES-1:0] abort_pending;
  logic [NUM_QUEUES-1:0] reserve_valid;
  logic [NUM_QUEUES-1:0][TAG_W-1:0] reserve_tag;
  logic [NUM_QUEUES-1:0] reserve_term;
  logic [NUM_QUEUES-1:0] reserve_slot;
  logic [NUM_QUEUES-1:0] note_valid;
  logic [NUM_QUEUES-1:0][RECORD_W-1:0] note_record;
  pfc_status_t [NUM_QUEUES-1:0] note_status;
  logic [NUM_QUEUES-1:0][31:0] note_steps;
  logic [NUM_QUEUES-1:0] done_valid;
  logic [NUM_QUEUES-1:0][RECORD_W-1:0] done_record;
  pfc_status_t [NUM_QUEUES-1:0] done_status;
  logic [NUM_QUEUES-1:0] done_stats_valid;
  logic [NUM_QUEUES-1:0][31:0] done_steps;
  logic [NUM_QUEUES-1:0][31:0] done_corrected;
  logic [NUM_QUEUES-1:0][31:0] done_unsat;
  logic [NUM_QUEUES-1:0] drop_valid;
  logic [NUM_QUEUES-1:0][RECORD_W-1:0] drop_record;
  pfc_status_t [NUM_QUEUES-1:0] drop_status;
  logic [NUM_QUEUES-1:0] cmpl_pop;
  logic [NUM_QUEUES-1:0][1:0] cmpl_pick;
  logic [NUM_QUEUES-1:0] cmpl_full;
  logic [NUM_QUEUES-1:0] head_ready;
  logic [NUM_QUEUES-1:0][CMPL_DEPTH-1:0] pending;
  logic [NUM_QUEUES-1:0][CMPL_DEPTH-1:0] noted;
  logic [NUM_QUEUES-1:0][RECORD_W-1:0] reserve_record;
  int unsigned records_checked[NUM_QUEUES];
  int unsigned aborted_checked[NUM_QUEUES];
  int unsigned raced_checked[NUM_QUEUES];  // completed by a done that met an abort

  for (genvar path = 0; path < NUM_QUEUES; path++) begin : g_cmpl
    logic [CMPL_DEPTH-1:0] raced;

    pfc_formal_cmpl_q #(
        .DEC_COUNTS      (path != 0),
        .DONE_MEETS_ABORT(path == RACE)
    ) u_cmpl (
        .clk             (clk),
        .rst_n           (rst_n),
        .abort_pending   (abort_pending[path]),
        .reserve_valid   (reserve_valid[path]),
        .reserve_tag     (reserve_tag[path]),
        .reserve_term    (reserve_term[path]),
        .reserve_slot    (reserve_slot[path]),
        .note_valid      (note_valid[path]),
        .note_record     (note_record[path]),
        .note_status     (note_status[path]),
        .note_steps      (note_steps[path]),
        .done_valid      (done_valid[path]),
        .done_record     (done_record[path]),
        .done_status     (done_status[path]),
        .done_stats_valid(done_stats_valid[path]),
        .done_steps      (done_steps[path]),
        .done_corrected  (done_corrected[path]),
        .done_unsat      (done_unsat[path]),
        .drop_valid      (drop_valid[path]),
        .drop_record     (drop_record[path]),
        .drop_status     (drop_status[path]),
        .pop             (cmpl_pop[path]),
        .pick            (cmpl_pick[path]),
        .full            (cmpl_full[path]),
        .head_ready      (head_ready[path]),
        .pending         (pending[path]),
        .noted           (noted[path]),
        .reserve_record  (reserve_record[path])
    );

    always @(posedge clk) begin
      for (int track = 0; track < 2; track++) begin
        if (rst_n && head_ready[path] && cmpl_pop[path] &&
            (track == 0 ? u_cmpl.g_track[0].at_head : u_cmpl.g_track[1].at_head)) begin
          records_checked[path] <= records_checked[path] + 1;
          if (track == 0 ? u_cmpl.g_track[0].aborted : u_cmpl.g_track[1].aborted)
            aborted_checked[path] <= aborted_checked[path] + 1;
          if (raced[u_cmpl.oldest]) raced_checked[path] <= raced_checked[path] + 1;
        end
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        raced <= '0;
      end else begin
        if (reserve_valid[path]) raced[reserve_record[path]] <= 1'b0;
        if (done_valid[path] && abort_pending[path]) raced[done_record[path]] <= 1'b1;
      end
    end
  end

  // RACE HITS
  int unsigned race_dones;  // dones in a cycle of an abort
  int unsigned dones_before_abort;  // dones in the cycle before an abort starts
  int unsigned dones_after_abort;  // dones up to AFTER_CYCLES after an abort ends
  logic race_done_last;
  logic race_abort_last;
  int unsigned race_abort_age;  // cycles since the last abort cycle, saturated

  always @(posedge clk) begin
    if (!rst_n) begin
      race_done_last  <= 1'b0;
      race_abort_last <= 1'b0;
      race_abort_age  <= AFTER_CYCLES;
    end else begin
      race_done_last  <= done_valid[RACE];
      race_abort_last <= abort_pending[RACE];
      if (abort_pending[RACE]) race_abort_age <= 0;
      else if (race_abort_age < AFTER_CYCLES) race_abort_age <= race_abort_age + 1;

      if (done_valid[RACE] && abort_pending[RACE]) race_dones <= race_dones + 1;
      if (abort_pending[RACE] && !race_abort_last && race_done_last)
        dones_before_abort <= dones_before_abort + 1;
      if (done_valid[RACE] && !abort_pending[RACE] && race_abort_age < AFTER_CYCLES)
        dones_after_abort <= dones_after_abort + 1;
    end
  end

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  function automatic bit chance(int unsigned pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  function automatic int pick_record(logic [CMPL_DEPTH-1:0] allowed);
    int count;
    int choice;
    count = $countones(allowed);
    if (count == 0) return -1;
    choice = $urandom_range(0, count - 1);
    for (int i = 0; i < CMPL_DEPTH; i++) begin
      if (allowed[i]) begin
        if (choice == 0) return i;
        choice--;
      end
    end
    return -1;
  endfunction

  function automatic logic [LEN_W-1:0] random_length();
    case ($urandom_range(
        0, 3
    ))
      0: return LEN_W'($urandom_range(1, 20));
      1: return LEN_W'($urandom_range(1, 1000));
      2: return LEN_W'((1 << LEN_W) - $urandom_range(1, 8));
      default: return LEN_W'($urandom());
    endcase
  endfunction

  function automatic pfc_status_t random_flags();
    pfc_status_t status;
    status = pfc_status_t'($urandom());
    if (chance(50)) status[11:3] = '0;
    return status;
  endfunction

  task automatic drive_desc();
    bit clear_now;
    clear_now = $urandom_range(0, 999) < reset_permille * 4;
    desc_clear = clear_now;
    desc_push_valid = !desc_full && !clear_now && chance(push_pct);
    desc_push.tag = TAG_W'($urandom());
    desc_push.length = random_length();
    desc_push.term = 1'($urandom());
    desc_push.rate = pfc_rate_e'($urandom_range(0, 3));
    desc_push.slot = 1'($urandom());
    desc_push_record = RECORD_W'($urandom());
    desc_push_fresh = 1'($urandom());
    desc_push_period_len = 4'($urandom_range(2, 8));
    desc_push_active = 1'($urandom());
    desc_push_offset = OFS_W'($urandom());
    desc_pop = desc_head_valid && !clear_now && chance(pop_pct);
    desc_start = !clear_now && (desc_unstarted != 0 || desc_pop) && chance(60);
    desc_pick = 2'($urandom_range(0, 3));
    if (chance(50)) desc_pick = '0;
  endtask

  task automatic drive_cmpl(int path);
    bit abort_now;
    int record;
    int unsigned abort_permille;

    // The race queue aborts more often, so that many aborts find records pending
    abort_permille = reset_permille * 2 + (path == RACE ? 10 : 0);
    abort_now = $urandom_range(0, 999) < abort_permille || (abort_pending[path] && chance(50));
    abort_pending[path] = abort_now;
    reserve_valid[path] = !cmpl_full[path] && !abort_now && chance(push_pct);
    reserve_tag[path] = TAG_W'($urandom());
    reserve_term[path] = 1'($urandom());
    reserve_slot[path] = 1'($urandom());
    cmpl_pick[path] = chance(40) ? 2'($urandom_range(1, 3)) : 2'b00;
    cmpl_pop[path] = head_ready[path] && chance(pop_pct);

    // Done, then a note and a drop on other records. On the race queue a
    // done may come in any cycle of an abort, but records are pending only
    // in its first cycle.
    done_valid[path] = 1'b0;
    record = pick_record(pending[path]);
    if (record >= 0 && (!abort_now || path == RACE) && chance(abort_now ? 50 : done_pct)) begin
      done_valid[path]  = 1'b1;
      done_record[path] = RECORD_W'(record);
    end
    done_status[path] = random_flags();
    done_stats_valid[path] = path != 0 || chance(30);
    done_steps[path] = $urandom_range(0, (1 << 25) - 1);
    done_corrected[path] = $urandom_range(0, (1 << 26) - 1);
    done_unsat[path] = $urandom_range(0, (1 << 25) - 1);

    note_valid[path] = 1'b0;
    record =
        pick_record(pending[path] & ~(done_valid[path] ? CMPL_DEPTH'(1) << done_record[path] : '0));
    if (record >= 0 && !abort_now && !(done_valid[path] && done_stats_valid[path]) && chance(
            30
        )) begin
      note_valid[path]  = 1'b1;
      note_record[path] = RECORD_W'(record);
    end
    note_status[path] = random_flags();
    note_steps[path] = $urandom_range(0, (1 << 25) - 1);

    drop_valid[path] = 1'b0;
    record = pick_record(pending[path] & ~noted[path] &
                         ~(done_valid[path] ? CMPL_DEPTH'(1) << done_record[path] : '0) &
                         ~(note_valid[path] ? CMPL_DEPTH'(1) << note_record[path] : '0));
    if (record >= 0 && !abort_now && chance(done_pct / 2)) begin
      drop_valid[path]  = 1'b1;
      drop_record[path] = RECORD_W'(record);
    end
    drop_status[path] = random_flags();
    drop_status[path].lost = 1'b1;
  endtask

  // Each phase sets new rates, so the queues sit empty, full and in
  // between for long stretches.
  task automatic new_phase();
    push_pct = $urandom_range(5, 95);
    pop_pct = $urandom_range(5, 95);
    done_pct = $urandom_range(5, 95);
    reset_permille = $urandom_range(0, 3);
  endtask

  initial begin
    void'($urandom(SEED));
    new_phase();
    rst_n = 1'b0;
    desc_clear = 1'b0;
    desc_push_valid = 1'b0;
    desc_pop = 1'b0;
    desc_start = 1'b0;
    abort_pending = '0;
    reserve_valid = '0;
    note_valid = '0;
    done_valid = '0;
    drop_valid = '0;
    cmpl_pop = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % PHASE_CYCLES == 0) new_phase();
      // Hard reset now and then, released after a cycle
      if (!rst_n) rst_n = 1'b1;
      else if ($urandom_range(0, 99999) < 5) rst_n = 1'b0;
      drive_desc();
      for (int path = 0; path < NUM_QUEUES; path++) drive_cmpl(path);
    end
    $display(
        "tb_pfc_queues_formal: descriptor queue: head view waited up to %0d cycles, next view %0d",
        head_wait_max, next_wait_max);
    $display("tb_pfc_queues_formal: descriptor queue: %0d tracked entries checked at the head",
             entries_checked);
    if (entries_checked < MIN_RECORDS)
      $fatal(1, "tb_pfc_queues_formal: too few tracked entries checked");
    for (int path = 0; path < NUM_QUEUES; path++) begin
      $display(
          "tb_pfc_queues_formal: completion queue %0d: %0d tracked records checked, %0d of them aborted, %0d completed by a done in an abort",
          path, records_checked[path], aborted_checked[path], raced_checked[path]);
      if (records_checked[path] < MIN_RECORDS || aborted_checked[path] == 0)
        $fatal(1, "tb_pfc_queues_formal: too few tracked records checked");
    end
    $display(
        "tb_pfc_queues_formal: race queue: %0d dones in an abort, %0d in the cycle before one, %0d in the %0d cycles after one",
        race_dones, dones_before_abort, dones_after_abort, AFTER_CYCLES);
    if (race_dones < MIN_RACES || dones_before_abort < MIN_RACES ||
        dones_after_abort < MIN_RACES || raced_checked[RACE] < MIN_RACE_RECORDS)
      $fatal(1, "tb_pfc_queues_formal: the race of a done and an abort was reached too rarely");
    $display("PASS tb_pfc_queues_formal");
    $finish;
  end

endmodule
