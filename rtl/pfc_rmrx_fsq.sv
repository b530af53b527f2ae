// Frame starts of the beats in the LLR buffer RAM, with the stale-frame skip of the read side.
module pfc_rmrx_fsq #(
    parameter int unsigned DEPTH = 20,  // buffer words
    parameter int unsigned PTR_W = $clog2(DEPTH),
    parameter int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic srst,

    // Descriptor head and the entry behind it
    input logic                      compare_empty,  // the comparisons acted on found none
    input logic                      head_valid,
    input logic [pfc_pkg::TAG_W-1:0] head_tag,
    input logic                      next_valid,
    input logic [pfc_pkg::TAG_W-1:0] next_tag,

    // Beat of the older arrival stage
    input logic [      1:0]                     beat_sof,     // per half, partial masked
    input logic [      1:0][pfc_pkg::TAG_W-1:0] beat_tag,
    input logic                                 write,        // into the RAM word
    input logic [PTR_W-1:0]                     write_word,
    input logic                                 beat_stored,  // kept in the RAM
    input logic                                 bypass,       // kept, straight to the window

    // Read side
    input  logic [  PTR_W-1:0] read_word,
    input  logic [LEVEL_W-1:0] level,
    input  logic               read,          // of read_addr
    input  logic               hold,          // no skip in this cycle
    output logic [LEVEL_W-1:0] skip_words,
    output logic               skip_sof,      // a skipped word holds a frame start
    output logic [  PTR_W-1:0] read_addr,
    output logic [        1:0] read_dead,     // of the word read in the last cycle
    output logic               context_stale, // of the last half that went to the window

    // First frame start past the window that can meet a descriptor, a cycle late
    output logic ahead_valid,
    output logic ahead_behind,
    output logic ahead_behind_next
);

  localparam int unsigned TAG_W = pfc_pkg::TAG_W;

  function automatic logic older(input logic [TAG_W-1:0] tag, input logic valid,
                                 input logic [TAG_W-1:0] desc_tag);
    logic [TAG_W-1:0] distance;
    distance = tag - desc_tag;
    return valid && distance[TAG_W-1];
  endfunction

  function automatic logic behind(input logic [TAG_W-1:0] tag, input logic valid,
                                  input logic [TAG_W-1:0] desc_tag);
    logic [TAG_W-1:0] distance;
    distance = tag - desc_tag;
    return valid && (distance != '0) && !distance[TAG_W-1];
  endfunction

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] word,
                                               input logic [LEVEL_W-1:0] count);
    logic [PTR_W:0] sum;
    sum = (PTR_W + 1)'(word) + (PTR_W + 1)'(count);
    return (sum >= (PTR_W + 1)'(DEPTH)) ? PTR_W'(sum - (PTR_W + 1)'(DEPTH)) : PTR_W'(sum);
  endfunction

  // FRAME STARTS PER WORD
  // A frame start older than a valid head can never meet a descriptor,
  // because pushed tags increase and the head only moves on to later ones.
  // Its stale flag is therefore sticky and refreshed on the head of every
  // cycle. A frame start in the RAM cannot be bound, so its own descriptor
  // never turns it stale. Every stored frame start also turns stale when
  // the comparisons found no open descriptor, since that was its own
  // comparison.
  logic [DEPTH-1:0][1:0] sof_q;
  logic [DEPTH-1:0][1:0][TAG_W-1:0] tag_q;
  logic [DEPTH-1:0][1:0] stale_q;
  logic [DEPTH-1:0] all_stale;  // every frame start of the word is stale
  logic [1:0] beat_stale;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      beat_stale[h] = older(beat_tag[h], head_valid, head_tag);
    end
    for (int w = 0; w < DEPTH; w++) begin
      all_stale[w] = !(sof_q[w][0] && !stale_q[w][0]) && !(sof_q[w][1] && !stale_q[w][1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_q   <= '0;
      tag_q   <= '0;
      stale_q <= '0;
    end else begin
      for (int w = 0; w < DEPTH; w++) begin
        for (int h = 0; h < 2; h++) begin
          stale_q[w][h] <= stale_q[w][h] || older(tag_q[w][h], head_valid, head_tag) ||
              compare_empty;
        end
      end
      if (write) begin
        sof_q[write_word]   <= beat_sof;
        tag_q[write_word]   <= beat_tag;
        stale_q[write_word] <= beat_stale;
      end
    end
  end

  // STALE RUN AHEAD
  // Words whose frame starts are all stale lead the stored beats up to the
  // first frame start that can still meet a descriptor.
  logic [LEVEL_W-1:0] lead;
  logic               lead_sof;
  logic [  PTR_W-1:0] first_word;

  always_comb begin
    logic open;
    logic [PTR_W-1:0] word;
    lead = '0;
    lead_sof = 1'b0;
    open = 1'b1;
    word = read_word;
    for (int k = 0; k < DEPTH; k++) begin
      if (open && k < int'(level) && all_stale[word]) begin
        lead = lead + 1'b1;
        lead_sof = lead_sof || (sof_q[word] != '0);
      end else begin
        open = 1'b0;
      end
      word = (word == PTR_W'(DEPTH - 1)) ? '0 : word + 1'b1;
    end
    first_word = advance(read_word, lead);
  end

  // READ SIDE
  // Behind a stale frame the leading stale words are skipped, because every
  // half of them would be dropped for want of a descriptor. The frame of the
  // last half that went to the window is tracked for that, and its stale
  // flag is taken when it leaves the RAM and not refreshed later, since the
  // frame may bind after that.
  logic context_stale_q;
  logic [1:0] read_sof;
  logic [1:0] read_stale;

  assign skip_words = (context_stale_q && !srst && !hold) ? lead : '0;
  assign context_stale = context_stale_q && !srst;
  assign skip_sof = lead_sof;
  assign read_addr = advance(read_word, skip_words);
  assign read_sof = sof_q[read_addr];
  assign read_stale = stale_q[read_addr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_dead <= '0;
    end else if (read) begin
      read_dead <= read_stale | {2{compare_empty}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_stale_q <= 1'b0;
    end else if (srst) begin
      context_stale_q <= 1'b0;
    end else if (read && read_sof != '0) begin
      context_stale_q <= read_sof[1] ? read_stale[1] : read_stale[0];
    end else if (bypass && beat_sof != '0) begin
      context_stale_q <= beat_sof[1] ? beat_stale[1] : beat_stale[0];
    end
  end

  // FIRST FRAME START THAT CAN MEET
  // The word read in this cycle and every later one are still past the
  // window in the next cycle, and so is a beat stored now. The stored beat
  // is compared whether or not it is kept and selected a cycle later,
  // because the overrun decision settles late in the cycle.
  logic             ram_found;
  logic [TAG_W-1:0] ram_tag;
  logic             beat_found;
  logic [TAG_W-1:0] beat_found_tag;
  logic             ram_found_q;
  logic             ram_behind_q;
  logic             ram_behind_next_q;
  logic             beat_found_q;  // and the beat was kept in the RAM
  logic             beat_behind_q;
  logic             beat_behind_next_q;

  assign ram_found = (lead < level);
  assign ram_tag = (sof_q[first_word][0] && !stale_q[first_word][0]) ? tag_q[first_word][0] :
      tag_q[first_word][1];
  assign beat_found = (beat_sof[0] && !beat_stale[0]) || (beat_sof[1] && !beat_stale[1]);
  assign beat_found_tag = (beat_sof[0] && !beat_stale[0]) ? beat_tag[0] : beat_tag[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_found_q <= 1'b0;
      ram_behind_q <= 1'b0;
      ram_behind_next_q <= 1'b0;
      beat_found_q <= 1'b0;
      beat_behind_q <= 1'b0;
      beat_behind_next_q <= 1'b0;
    end else begin
      ram_found_q <= ram_found && !srst;
      ram_behind_q <= behind(ram_tag, head_valid, head_tag);
      ram_behind_next_q <= behind(ram_tag, next_valid, next_tag);
      beat_found_q <= beat_found && beat_stored && !srst;
      beat_behind_q <= behind(beat_found_tag, head_valid, head_tag);
      beat_behind_next_q <= behind(beat_found_tag, next_valid, next_tag);
    end
  end

  assign ahead_valid = ram_found_q || beat_found_q;
  assign ahead_behind = ram_found_q ? ram_behind_q : beat_behind_q;
  assign ahead_behind_next = ram_found_q ? ram_behind_next_q : beat_behind_next_q;

  // ASSERTIONS
  a_skip_level :
  assert property (@(posedge clk) disable iff (!rst_n) skip_words <= level)
  else $error("pfc_rmrx_fsq: skipped more words than stored");

  a_read_stored :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> skip_words < level)
  else $error("pfc_rmrx_fsq: read of a word that is not stored");

endmodule
