// LLR input buffer and unpack window of pfc_rmrx, with the overrun decision.
module pfc_rmrx_buf #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type half_t = logic,
    parameter int unsigned WINDOW = 12,  // halves
    parameter int unsigned TIME_W = pfc_pkg::WAIT_W + 1,
    parameter int unsigned HALVES = 64  // half store
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic srst,
    input logic [TIME_W-1:0] cycle,

    // LLR in
    input logic [2*CFG.lanes*pfc_pkg::LLR_W-1:0] s_llr_tdata,
    input logic [        pfc_pkg::PK_USER_W-1:0] s_llr_tuser,
    input logic                                  s_llr_tvalid,

    // Descriptor head and the entry behind it, compared with every held frame start
    input logic                      compare_empty,  // the comparisons acted on found none
    input logic                      head_valid,
    input logic [pfc_pkg::TAG_W-1:0] head_tag,
    input logic                      next_valid,
    input logic [pfc_pkg::TAG_W-1:0] next_tag,

    // Window toward the decision
    output half_t window_q[WINDOW],
    output logic [$clog2(WINDOW+1)-1:0] window_count_q,
    input logic [$clog2(WINDOW+1)-1:0] consume,
    input logic bind_one_half,  // a bind of the first window half alone, and a drop run from half 1

    output logic drop_beat,  // counts as OVERRUN

    // Half store write, before the drop decision
    output logic                                  store_write,
    output logic                                  store_partial,
    output logic [            $clog2(HALVES)-1:0] store_index,
    output logic [2*CFG.lanes*pfc_pkg::LLR_W-1:0] store_llr,
    output logic [                           1:0] store_mrk,
    output logic [                    TIME_W-1:0] store_arrival,

    // Skipped stale beats freed in the last cycle, for the NO_DESC count
    output logic [$clog2(CFG.llr_buf_depth+5)-1:0] skip_free,

    // First frame start past the window that can meet a descriptor
    output logic ahead_valid,
    output logic ahead_behind,
    output logic ahead_behind_next
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LLR_W = pfc_pkg::LLR_W;
  localparam int unsigned HALF_W = LANES * LLR_W;
  localparam int unsigned BUF_DEPTH = CFG.llr_buf_depth;
  localparam int unsigned WIN_W = $clog2(WINDOW + 1);
  // Beats that wait for their drop decision need room beyond the held ones.
  localparam int unsigned RAM_DEPTH = BUF_DEPTH + 4;
  localparam int unsigned RAM_PTR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_LEVEL_W = $clog2(RAM_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(RAM_DEPTH + WINDOW + 4) + 1;
  localparam int unsigned TAG_W = pfc_pkg::TAG_W;
  localparam int unsigned INDEX_W = $clog2(HALVES);
  localparam int unsigned SKIP_W = $bits(skip_free);

  // The comparisons are registered with the halves, so the decision acts on
  // the head of the previous cycle and the head never reaches a counter.
  function automatic logic [1:0] compare(input logic [TAG_W-1:0] tag, input logic valid,
                                         input logic [TAG_W-1:0] desc_tag);
    logic [TAG_W-1:0] distance;
    distance = tag - desc_tag;
    return {valid && (distance != '0) && !distance[TAG_W-1], valid && (distance == '0)};
  endfunction

  function automatic logic older(input logic [TAG_W-1:0] tag, input logic valid,
                                 input logic [TAG_W-1:0] desc_tag);
    logic [TAG_W-1:0] distance;
    distance = tag - desc_tag;
    return valid && distance[TAG_W-1];
  endfunction

  function automatic half_t with_compare(input half_t half);
    half_t result;
    result = half;
    {result.behind, result.match} = compare(half.tag, head_valid, head_tag);
    {result.behind_next, result.match_next} = compare(half.tag, next_valid, next_tag);
    return result;
  endfunction

  // Packed-stream TUSER, bit 0 (partial) last
  typedef struct packed {
    logic [TAG_W-1:0] tag1;
    logic [TAG_W-1:0] tag0;
    logic [1:0]       mrk;
    logic [1:0]       eof;
    logic [1:0]       sof;
    logic             partial;
  } pk_user_t;

  typedef struct packed {
    pk_user_t           user;
    logic [INDEX_W-1:0] index;  // of half 0 in the half store
    logic               cut;    // a later beat of the stream was dropped
  } beat_ctrl_t;

  typedef struct packed {
    logic [2*HALF_W-1:0] data;
    logic [TIME_W-1:0]   arrival;
    beat_ctrl_t          ctrl;
  } beat_t;

  // ARRIVAL STAGES
  // A beat is stored two cycles after it is taken, once the decisions that
  // tell whether the buffer can hold it are made.
  beat_t arrive_q      [2];
  logic  arrive_valid_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid_q[0] <= 1'b0;
      arrive_valid_q[1] <= 1'b0;
    end else begin
      arrive_valid_q[0] <= s_llr_tvalid && !srst;
      arrive_valid_q[1] <= arrive_valid_q[0] && !srst;
    end
  end

  always_ff @(posedge clk) begin
    arrive_q[0] <= '{
        data: s_llr_tdata,
        arrival: cycle,
        ctrl: '{user: pk_user_t'(s_llr_tuser), index: '0, cut: 1'b0}
    };
    arrive_q[1] <= arrive_q[0];
  end

  // BUFFER AND WINDOW SIGNALS
  logic [RAM_DEPTH-1:0] buf_cut_q;  // per buffer word, set after the write
  logic read_cut_q;
  logic [RAM_PTR_W-1:0] buf_wr_q;
  logic [RAM_PTR_W-1:0] buf_rd_q;
  logic [RAM_PTR_W-1:0] read_addr;  // past the skipped words
  logic [RAM_LEVEL_W-1:0] buf_level_q;
  logic buf_write;
  logic ram_write;
  logic buf_read;
  beat_ctrl_t buf_rdata;
  beat_ctrl_t write_ctrl;
  logic [INDEX_W-1:0] half_wr_q;
  beat_ctrl_t read_ctrl;
  logic read_pending_q;
  logic bypass;
  logic ram_empty;  // after the skipped words
  logic [WIN_W:0] carrier;  // line entry after the last half that went to the window
  logic skip_sof;
  logic [RAM_PTR_W-1:0] skip_last;  // last skipped word
  logic skip_hold;
  half_t window_next[WINDOW];
  logic [WIN_W-1:0] count_base;  // held halves after consume, with the read ones
  half_t append_half[4];
  half_t read_half[2];
  half_t bypass_half[2];
  logic [1:0] read_count;
  logic [1:0] bypass_size;
  logic [WIN_W+1:0] window_need;
  logic [WIN_W+1:0] window_over;  // halves that a read or bypass needs consumed
  logic window_room;
  logic bypass_skip;  // the bypass beat is skipped
  logic [SKIP_W-1:0] skip_beats;  // in the RAM and on the bypass
  logic context_stale;  // the last half that went to the window is of a stale frame

  // OCCUPANCY
  // A beat is held until all its halves are consumed, and a step is consumed
  // three cycles after its slot. The drop decision for a beat taken in cycle
  // c is made in cycle c + 2 against the accepted beats before it less those
  // consumed by the end of that cycle, which are the beats held in cycle c.
  logic [COUNT_W-1:0] accepted_q;
  logic [COUNT_W-1:0] finished_q;
  logic [COUNT_W-1:0] finished_next;
  logic [COUNT_W-1:0] held_before;  // before this cycle's consume
  logic [COUNT_W-1:0] finished_now;
  logic decide;
  logic drop;
  logic dead_q;  // a beat was dropped, no frame start since
  logic arrive_sof;
  logic accept;
  logic [RAM_PTR_W-1:0] prev_idx_q;  // buffer word of the last accepted beat
  logic prev_unread_q;  // it is still in the buffer
  logic cut_ram;
  logic cut_read;
  logic cut_line;  // the last accepted beat is in the window or arriving
  logic prev_skipped;  // or it is skipped now, and the cut goes to the carrier of the skip
  logic full;
  logic frees_oldest;
  logic [COUNT_W-1:0] finished_at[WINDOW+1];
  logic [SKIP_W-1:0] skipped_at[WINDOW+1];
  logic [SKIP_W-1:0] skip_words;
  logic skip_direct;  // no half is left to carry the skipped beats
  logic [COUNT_W-1:0] finished_base;
  logic [COUNT_W-1:0] finished_alt;
  logic [COUNT_W-1:0] finished_skip;  // with the RAM skip alone

  // A half that carries skipped beats ends its beat, so they are freed with it.
  always_comb begin
    finished_at[0] = '0;
    skipped_at[0]  = '0;
    for (int i = 0; i < WINDOW; i++) begin
      finished_at[i+1] = finished_at[i] + COUNT_W'(window_q[i].beat_last) +
          COUNT_W'(window_q[i].skipped);
      skipped_at[i+1] = skipped_at[i] + SKIP_W'(window_q[i].skipped);
    end
  end

  assign held_before = accepted_q - finished_q;
  assign finished_now = finished_at[consume];
  // The skipped beats freed at once are added before the consume select.
  assign finished_base = finished_q + ((carrier == '0) ? COUNT_W'(skip_words) : '0);
  // The bypass skip settles late, so both sums are ready before it selects.
  assign finished_alt = bypass_skip ? finished_skip + 1'b1 : finished_skip;
  assign finished_skip = finished_q + COUNT_W'(skip_words);
  assign finished_next = ((skip_direct && carrier != '0) ? finished_alt : finished_base) +
      finished_now;

  // Beats after a dropped one are discarded here up to the next frame start,
  // so that they are never held and never count as OVERRUN.
  assign arrive_sof = arrive_q[1].ctrl.user.sof[0] ||
      (arrive_q[1].ctrl.user.sof[1] && !arrive_q[1].ctrl.user.partial);
  assign decide = arrive_valid_q[1] && !srst && (!dead_q || arrive_sof);

  // OVERRUN DECISION
  // The buffer never holds more than BUF_DEPTH beats, so a full buffer takes
  // the beat exactly when this cycle's consume frees its oldest beat. That
  // beat ends in window entry 0 or 1, so consume is compared with 1 or 2
  // only, and the full flag comes from registers. A frame start that a drop
  // run passes in the cycle of the bind ahead of it has its comparison in
  // that slot, so it is held one slot more, and its half does not free the
  // oldest beat now.
  assign full = held_before >= COUNT_W'(BUF_DEPTH);
  assign frees_oldest = window_q[0].beat_last ? (consume != '0) :
      ((consume > WIN_W'(1)) && !bind_one_half);
  assign drop = decide && full && !frees_oldest;
  assign accept = decide && !drop;
  assign drop_beat = drop;

  // A dropped beat ends the frame at the last accepted beat, which is still
  // held and so cannot have left the window.
  assign cut_read = drop && prev_unread_q && buf_read && (read_addr == prev_idx_q);
  // Every stored word is skipped only when the last accepted beat is one of them.
  assign prev_skipped = prev_unread_q && ram_empty;
  assign cut_ram = drop && prev_unread_q && !prev_skipped && !cut_read;
  assign cut_line = drop && (!prev_unread_q || prev_skipped);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
      finished_q <= '0;
      prev_idx_q <= '0;
      prev_unread_q <= 1'b0;
      dead_q <= 1'b1;
    end else if (srst) begin
      accepted_q <= '0;
      finished_q <= '0;
      prev_unread_q <= 1'b0;
      dead_q <= 1'b1;
    end else begin
      finished_q <= finished_next;
      if (drop) begin
        dead_q <= 1'b1;
      end else if (accept) begin
        dead_q <= 1'b0;
      end
      if (accept) begin
        accepted_q <= accepted_q + 1'b1;
        prev_idx_q <= buf_wr_q;
        prev_unread_q <= buf_write;
      end else if (prev_skipped || (prev_unread_q && buf_read && (read_addr == prev_idx_q))) begin
        prev_unread_q <= 1'b0;
      end
    end
  end

  // INPUT BUFFER
  // A read or a bypass is started only when its halves fit after this
  // cycle's consume, so the window never overflows. Consume counts because a
  // drop run can empty a full window, and the steps behind it must not wait
  // for a refill. The compare with consume is a few bits wide and drives only
  // enables. The RAM write is decided without it and may go to a word that
  // is not kept. Words that are skipped in this cycle do not hold back a
  // bypass.
  assign window_need = (WIN_W + 2)'(window_count_q) + (read_pending_q ? 'd2 : 'd0) + 'd2;
  assign window_over = (window_need > (WIN_W + 2)'(WINDOW)) ? window_need - (WIN_W + 2)'(WINDOW) :
      '0;
  assign window_room = ((WIN_W + 2)'(consume) >= window_over);
  assign ram_empty = (buf_level_q == RAM_LEVEL_W'(skip_words));
  assign buf_read = !srst && !ram_empty && window_room;
  assign bypass = accept && ram_empty && window_room;
  assign buf_write = accept && !bypass;

  // A beat that only continues a stale frame or starts stale ones is skipped
  // on its way to the window, like the stale words of the RAM, so that a run
  // of stale frames never fills the window and sends the beats behind it
  // through the RAM. Its stale flags come from the head of the last cycle,
  // which holds because the head only moves on to later tags. The first beat
  // after a dropped one goes to the window, where the decision ends the cut
  // at its frame start.
  logic [1:0] early_sof;  // beat of the younger arrival stage
  logic early_all_stale;
  logic arrive_all_stale_q;

  assign early_sof = {
    arrive_q[0].ctrl.user.sof[1] && !arrive_q[0].ctrl.user.partial, arrive_q[0].ctrl.user.sof[0]
  };
  assign early_all_stale = !(early_sof[0] && !older(
      arrive_q[0].ctrl.user.tag0, head_valid, head_tag
  )) && !(early_sof[1] && !older(
      arrive_q[0].ctrl.user.tag1, head_valid, head_tag
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_all_stale_q <= 1'b0;
    end else begin
      arrive_all_stale_q <= early_all_stale;
    end
  end

  assign bypass_skip = bypass && context_stale && arrive_all_stale_q && (carrier != '0) && !dead_q;
  assign skip_beats  = skip_words + SKIP_W'(bypass_skip);
  // The RAM takes every beat that would be stored, before the drop decision,
  // and only the write pointer waits for it. A dropped beat lands in the free
  // word that the next stored beat overwrites.
  assign ram_write   = decide && !(ram_empty && (window_need <= (WIN_W + 2)'(WINDOW)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_q <= '0;
      buf_rd_q <= '0;
      buf_level_q <= '0;
      read_pending_q <= 1'b0;
    end else if (srst) begin
      buf_wr_q <= '0;
      buf_rd_q <= '0;
      buf_level_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (buf_write) begin
        buf_wr_q <= (buf_wr_q == RAM_PTR_W'(RAM_DEPTH - 1)) ? '0 : buf_wr_q + 1'b1;
      end
      if (buf_read) begin
        buf_rd_q <= (read_addr == RAM_PTR_W'(RAM_DEPTH - 1)) ? '0 : read_addr + 1'b1;
      end else begin
        buf_rd_q <= read_addr;
      end
      buf_level_q <= buf_level_q + RAM_LEVEL_W'(buf_write) - RAM_LEVEL_W'(buf_read) -
          RAM_LEVEL_W'(skip_words);
      read_pending_q <= buf_read;
    end
  end

  // STALE FRAMES IN THE RAM
  logic [1:0] arrive_sof_half;
  logic [1:0] read_dead;  // per half of the word read in the last cycle

  assign arrive_sof_half = {
    arrive_q[1].ctrl.user.sof[1] && !arrive_q[1].ctrl.user.partial, arrive_q[1].ctrl.user.sof[0]
  };

  pfc_rmrx_fsq #(
      .DEPTH  (RAM_DEPTH),
      .PTR_W  (RAM_PTR_W),
      .LEVEL_W(RAM_LEVEL_W)
  ) u_fsq (
      .clk              (clk),
      .rst_n            (rst_n),
      .srst             (srst),
      .compare_empty    (compare_empty),
      .head_valid       (head_valid),
      .head_tag         (head_tag),
      .next_valid       (next_valid),
      .next_tag         (next_tag),
      .beat_sof         (arrive_sof_half),
      .beat_tag         ({arrive_q[1].ctrl.user.tag1, arrive_q[1].ctrl.user.tag0}),
      .write            (ram_write),
      .write_word       (buf_wr_q),
      .beat_stored      (buf_write),
      .bypass           (bypass),
      .read_word        (buf_rd_q),
      .level            (buf_level_q),
      .read             (buf_read),
      .hold             (skip_hold),
      .skip_words       (skip_words),
      .skip_sof         (skip_sof),
      .read_addr        (read_addr),
      .read_dead        (read_dead),
      .context_stale    (context_stale),
      .ahead_valid      (ahead_valid),
      .ahead_behind     (ahead_behind),
      .ahead_behind_next(ahead_behind_next)
  );

  // The cut flag of a stored beat is set after its write, so it stays in
  // flops beside the RAM word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_cut_q  <= '0;
      read_cut_q <= 1'b0;
    end else begin
      if (ram_write) begin
        buf_cut_q[buf_wr_q] <= 1'b0;
      end
      if (cut_ram) begin
        buf_cut_q[prev_idx_q] <= 1'b1;
      end
      if (buf_read) begin
        read_cut_q <= buf_cut_q[read_addr] || cut_read;
      end
    end
  end

  // HALF STORE WRITE
  // The LLRs go to the half store at the next free index whether or not the
  // beat is dropped, and only the index waits for the drop decision. A
  // dropped beat lands on halves that the next beat overwrites.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_wr_q <= '0;
    end else if (srst) begin
      half_wr_q <= '0;
    end else if (accept) begin
      half_wr_q <= half_wr_q + (arrive_q[1].ctrl.user.partial ? INDEX_W'(1) : INDEX_W'(2));
    end
  end

  assign store_write = decide;
  assign store_partial = arrive_q[1].ctrl.user.partial;
  assign store_index = half_wr_q;
  assign store_llr = arrive_q[1].data;
  assign store_mrk = arrive_q[1].ctrl.user.mrk;
  assign store_arrival = arrive_q[1].arrival;

  always_comb begin
    write_ctrl = arrive_q[1].ctrl;
    write_ctrl.index = half_wr_q;
  end

  // The word is taken only in the cycle after its read.
  pfc_ram_1r1w #(
      .DEPTH    (RAM_DEPTH),
      .WIDTH    ($bits(beat_ctrl_t)),
      .READ_HOLD(1'b0)
  ) u_buffer (
      .clk  (clk),
      .we   (ram_write),
      .waddr(buf_wr_q),
      .wdata(write_ctrl),
      .re   (buf_read),
      .raddr(read_addr),
      .rdata(buf_rdata)
  );

  always_comb begin
    read_ctrl = buf_rdata;
    read_ctrl.cut = read_cut_q;
  end

  // UNPACK WINDOW
  function automatic half_t make_half(input beat_ctrl_t ctrl, input logic second,
                                      input logic entered, input logic dead);
    half_t half;
    half.index = ctrl.index + INDEX_W'(second);
    half.sof = ctrl.user.sof[second];
    half.eof = ctrl.user.eof[second];
    half.tag = second ? ctrl.user.tag1 : ctrl.user.tag0;
    half.cut = ctrl.cut && (second || ctrl.user.partial);
    half.beat_first = !second;
    half.beat_last = second || ctrl.user.partial;
    half.entered = entered;
    half.skipped = '0;
    half.dead = dead;
    return with_compare(half);
  endfunction

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      read_half[k]   = make_half(read_ctrl, k[0], 1'b0, read_dead[k] || compare_empty);
      bypass_half[k] = make_half(write_ctrl, k[0], 1'b1, 1'b0);
    end
    read_count = !read_pending_q ? 2'd0 : read_ctrl.user.partial ? 2'd1 : 2'd2;
    bypass_size = arrive_q[1].ctrl.user.partial ? 2'd1 : 2'd2;
    // Read halves first, then bypass halves
    append_half[0] = (read_count != 2'd0) ? read_half[0] : bypass_half[0];
    append_half[1] = (read_count == 2'd2) ? read_half[1] :
        (read_count == 2'd1) ? bypass_half[0] : bypass_half[1];
    append_half[2] = (read_count == 2'd2) ? bypass_half[0] : bypass_half[1];
    append_half[3] = bypass_half[1];
  end


  half_t window_compare[WINDOW];

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      window_compare[i] = with_compare(window_q[i]);
      window_compare[i].entered = 1'b0;
      window_compare[i].dead = window_q[i].dead || compare_empty;
    end
  end

  // WINDOW SHIFT
  // The appended halves are placed behind the held ones on the registered
  // count, and the joined line is shifted by the consume count in a
  // logarithmic shifter, so that consume passes only the shift stages. The
  // drop decision stays out of the line. A bypass beat is placed before it
  // is decided and only counted when kept, and the cut of a drop is set
  // after the shifter on the marked entry.
  localparam int unsigned LINE = WINDOW + 4;
  localparam int unsigned SHIFT_STAGES = $clog2(WINDOW + 1);

  typedef struct packed {
    half_t half;
    logic  last_kept;  // last half of the last accepted beat
  } entry_t;

  entry_t line[SHIFT_STAGES+1][LINE];

  // SKIPPED BEATS
  // The beats skipped in the RAM follow the last half that went to the
  // window, and they are freed and counted when it is consumed. When that
  // half is gone or consumed now, they are freed at once. The carrier is
  // marked before the shifter whether or not it is consumed, so that consume
  // stays off the marking. The carrier also takes over the cut state at the
  // end of the skipped words, so that the halves after them are live exactly
  // when they continue a skipped frame.
  logic [SKIP_W-1:0] skip_free_next;

  assign carrier = (WIN_W + 1)'(window_count_q) + (WIN_W + 1)'(read_count);
  assign skip_last = (read_addr == '0) ? RAM_PTR_W'(RAM_DEPTH - 1) : read_addr - 1'b1;
  // With no carrier a drop in this cycle would find no half for its cut, so
  // the skip waits.
  assign skip_hold = (carrier == '0) && decide && full;
  assign skip_direct = (carrier == '0) || ((read_count == '0) && (consume == window_count_q));
  assign skip_free_next = skipped_at[consume] + (skip_direct ? skip_beats : '0);


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_free <= '0;
    end else begin
      skip_free <= skip_free_next;
    end
  end

  always_comb begin
    logic [SKIP_W-1:0] carrier_skipped;  // after the RAM skip
    carrier_skipped = '0;
    for (int i = 0; i < LINE; i++) begin
      line[0][i] = '{half: append_half[0], last_kept: (i + 1 == int'(carrier))};
      if (i < WINDOW && i < int'(window_count_q)) begin
        line[0][i].half = window_compare[i];
      end else begin
        for (int k = 0; k < 4; k++) begin
          if (i == int'(window_count_q) + k) begin
            line[0][i].half = append_half[k];
          end
        end
      end
      if (i + 1 == int'(carrier) && skip_words != '0) begin
        line[0][i].half.cut = buf_cut_q[skip_last] || (line[0][i].half.cut && !skip_sof);
      end
      if (i + 1 == int'(carrier) && bypass_skip && arrive_sof_half != '0) begin
        line[0][i].half.cut = 1'b0;
      end
      if (i + 1 == int'(carrier)) begin
        carrier_skipped = line[0][i].half.skipped + skip_words;
        line[0][i].half.skipped = bypass_skip ? carrier_skipped + 1'b1 : carrier_skipped;
      end
    end
    for (int stage = 0; stage < SHIFT_STAGES; stage++) begin
      for (int i = 0; i < LINE; i++) begin
        line[stage+1][i] = line[stage][i];
        if (consume[stage] && i + (1 << stage) < LINE) begin
          line[stage+1][i] = line[stage][i+(1<<stage)];
        end
      end
    end
    for (int slot = 0; slot < WINDOW; slot++) begin
      window_next[slot] = line[SHIFT_STAGES][slot].half;
      if (cut_line && line[SHIFT_STAGES][slot].last_kept) begin
        window_next[slot].cut = 1'b1;
      end
    end
  end

  assign count_base = window_count_q - WIN_W'(consume) + WIN_W'(read_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
    end else if (srst) begin
      window_count_q <= '0;
    end else begin
      window_count_q <= (bypass && !bypass_skip) ? count_base + WIN_W'(bypass_size) : count_base;
    end
  end

  // The records are reset, so that a netlist started from X never decides
  // on unknown bits beyond the count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        window_q[slot] <= '0;
      end
    end else begin
      window_q <= window_next;
    end
  end


  // ASSERTIONS
  a_free_word :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> buf_level_q < RAM_LEVEL_W'(RAM_DEPTH))
  else $error("pfc_rmrx_buf: RAM write onto an unread word");

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) buf_write |-> buf_level_q < RAM_LEVEL_W'(RAM_DEPTH))
  else $error("pfc_rmrx_buf: write into a full LLR buffer");

  // A drop beside a bind that passes only stale frames has nothing to cut.
  a_cut_target :
  assert property (@(posedge clk) disable iff (!rst_n) cut_line && !bind_one_half |->
      carrier > (WIN_W + 1)'(consume))
  else $error("pfc_rmrx_buf: dropped beat with no held beat before it");

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_before <= COUNT_W'(BUF_DEPTH))
  else $error("pfc_rmrx_buf: more beats held than the buffer depth");

  a_oldest_beat :
  assert property (@(posedge clk) disable iff (!rst_n) window_count_q > WIN_W'(1) |->
      window_q[0].beat_last || window_q[1].beat_last)
  else $error("pfc_rmrx_buf: oldest beat does not end in the first two window entries");

  a_overrun_rule :
  assert property (@(posedge clk) disable iff (!rst_n) decide |->
      drop == ((held_before - (bind_one_half ? finished_at[1] : finished_now)) >=
               COUNT_W'(BUF_DEPTH)))
  else $error("pfc_rmrx_buf: overrun decision differs from the held count after consume");

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) window_count_q <= WIN_W'(WINDOW))
  else $error("pfc_rmrx_buf: window overflow");

  a_consume_bound :
  assert property (@(posedge clk) disable iff (!rst_n) WIN_W'(consume) <= window_count_q)
  else $error("pfc_rmrx_buf: consumed more halves than held");

endmodule
