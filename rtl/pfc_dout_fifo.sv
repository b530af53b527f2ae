// Decoded-out FIFO in RAM with a registered port stage and a wait stamp per beat.
module pfc_dout_fifo #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    localparam int unsigned LEVEL_W = $clog2(CFG.out_fifo_depth + 1)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic clear,

    // Write side
    input logic write,
    input logic [CFG.lanes-1:0] write_data,
    input logic write_marker,
    input logic write_sof,
    input logic write_err,
    input logic write_last,
    input logic write_close,  // closing beat, no decoded step
    input logic [pfc_pkg::WAIT_W-1:0] write_wait,
    input logic [pfc_pkg::TAG_W-1:0] write_tag,
    output logic [LEVEL_W-1:0] held,  // written and not taken before this cycle

    // Decoded out
    output logic [          CFG.lanes-1:0] m_dec_tdata,
    output logic [pfc_pkg::DEC_USER_W-1:0] m_dec_tuser,
    output logic                           m_dec_tlast,
    output logic                           m_dec_tvalid,
    input  logic                           m_dec_tready
);

  localparam int unsigned DEPTH = CFG.out_fifo_depth;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WAIT_W = pfc_pkg::WAIT_W;
  localparam int unsigned TAG_W = pfc_pkg::TAG_W;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned PORT_ENTRIES = 3;  // output register and two skid entries
  localparam logic [WAIT_W-1:0] WAIT_CLOSE = '1;  // marks a closing beat
  localparam logic [WAIT_W-1:0] WAIT_MAX = WAIT_CLOSE - WAIT_W'(1);

  typedef struct packed {
    logic [CFG.lanes-1:0] data;
    logic                 marker;
    logic                 sof;
    logic                 err;
    logic                 last;
    logic                 close;
    logic [TAG_W-1:0]     tag;
    logic [STAMP_W-1:0]   due;     // load cycle at which the wait field is zero
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // CYCLE COUNT
  logic [STAMP_W-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_q <= '0;
    else cycle_q <= cycle_q + STAMP_W'(1);
  end

  // STORAGE
  logic [ADDR_W-1:0] write_ptr_q;
  logic [ADDR_W-1:0] read_ptr_q;
  logic [LEVEL_W-1:0] stored_q;  // in the RAM and not yet read
  logic read_pending_q;  // read data arrives in this cycle
  logic ram_write;
  logic ram_read;
  logic port_room;
  entry_t write_entry;
  logic [ENTRY_W-1:0] read_word;
  entry_t read_entry;

  // The stamp folds the write cycle, the fall-through time and the wait
  // already carried, so the port needs one subtraction.
  always_comb begin
    write_entry.data = write_data;
    write_entry.marker = write_marker;
    write_entry.sof = write_sof;
    write_entry.err = write_err;
    write_entry.last = write_last;
    write_entry.close = write_close;
    write_entry.tag = write_tag;
    write_entry.due = cycle_q + STAMP_W'(pfc_pkg::D_OUT - 1) - STAMP_W'(write_wait);
  end

  logic out_valid_q;
  logic [1:0] skid_valid_q;

  assign ram_write = write && !clear;
  assign port_room = (32'(out_valid_q) + 32'(skid_valid_q[0]) + 32'(skid_valid_q[1])
      + 32'(read_pending_q)) < PORT_ENTRIES;
  assign ram_read = (stored_q != '0) && port_room && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
    end else if (clear) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_write) write_ptr_q <= (write_ptr_q == LAST_ADDR) ? '0 : write_ptr_q + ADDR_W'(1);
      if (ram_read) read_ptr_q <= (read_ptr_q == LAST_ADDR) ? '0 : read_ptr_q + ADDR_W'(1);
      stored_q <= stored_q + LEVEL_W'(ram_write) - LEVEL_W'(ram_read);
      read_pending_q <= ram_read;
    end
  end

  pfc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W),
      .READ_HOLD(1'b0)
  ) u_ram (
      .clk  (clk),
      .we   (ram_write),
      .waddr(write_ptr_q),
      .wdata(write_entry),
      .re   (ram_read),
      .raddr(read_ptr_q),
      .rdata(read_word)
  );

  assign read_entry = entry_t'(read_word);

  // PORT STAGE
  // Decoded TREADY only steers these registers. Reads are issued while the
  // port stage has room for every word in flight, so the RAM side never
  // waits on the sink in the same cycle.
  entry_t [1:0] skid_q;
  logic take;
  logic take_q;
  logic out_free;
  logic load_out;
  entry_t load_entry;
  logic [STAMP_W-1:0] elapsed;
  logic [WAIT_W-1:0] wait_field;

  assign take = m_dec_tvalid && m_dec_tready;
  assign out_free = !out_valid_q || m_dec_tready;
  assign load_out = out_free && (skid_valid_q[0] || read_pending_q);
  assign load_entry = skid_valid_q[0] ? skid_q[0] : read_entry;

  // The wait is fixed here, when the beat is first offered. A data beat
  // saturates one below all ones, which a closing beat keeps for itself.
  assign elapsed = cycle_q - load_entry.due;
  assign wait_field = ((elapsed > STAMP_W'(WAIT_MAX)) ? WAIT_MAX : WAIT_W'(elapsed))
      | {WAIT_W{load_entry.close}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= '0;
      m_dec_tdata  <= '0;
      m_dec_tuser  <= '0;
      m_dec_tlast  <= 1'b0;
    end else if (clear) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= '0;
    end else begin
      if (out_free) out_valid_q <= load_out;
      if (load_out) begin
        m_dec_tdata <= load_entry.data;
        m_dec_tlast <= load_entry.last;
        m_dec_tuser <= {
          load_entry.tag, wait_field, load_entry.err, load_entry.sof, load_entry.marker
        };
      end

      // Skid entries, oldest in entry 0
      if (out_free && skid_valid_q[0]) begin
        skid_valid_q[0] <= skid_valid_q[1] || read_pending_q;
        skid_valid_q[1] <= skid_valid_q[1] && read_pending_q;
      end else if (!out_free && read_pending_q) begin
        skid_valid_q[0] <= 1'b1;
        skid_valid_q[1] <= skid_valid_q[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && skid_valid_q[0]) begin
      skid_q[0] <= skid_valid_q[1] ? skid_q[1] : read_entry;
      skid_q[1] <= read_entry;
    end else if (!out_free && read_pending_q) begin
      if (skid_valid_q[0]) skid_q[1] <= read_entry;
      else skid_q[0] <= read_entry;
    end
  end

  // A soft reset is seen at the port from the cycle after the register write
  // that sets it, so the beat on offer in that cycle may still transfer.
  assign m_dec_tvalid = out_valid_q;

  // OCCUPANCY
  // A beat counts until the cycle after it is taken. The take is registered
  // first, so decoded TREADY never reaches the count or the write decision.
  logic [LEVEL_W-1:0] held_lag_q;  // written before this cycle, minus taken before the last one

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      held_lag_q <= '0;
    end else if (clear) begin
      take_q <= 1'b0;
      held_lag_q <= '0;
    end else begin
      take_q <= take;
      held_lag_q <= held_lag_q + LEVEL_W'(ram_write) - LEVEL_W'(take_q);
    end
  end

  assign held = held_lag_q - LEVEL_W'(take_q);

  // ASSERTIONS
  // verilator lint_off CMPCONST
  // The bound is constant when DEPTH + 1 is a power of two.
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) write |-> held < LEVEL_W'(DEPTH))
  else $error("pfc_dout_fifo: write with %0d entries held", held);

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_lag_q <= LEVEL_W'(DEPTH))
  else $error("pfc_dout_fifo: count %0d above depth", held_lag_q);
  // verilator lint_on CMPCONST

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !out_free && read_pending_q |-> !skid_valid_q[1])
  else $error("pfc_dout_fifo: read data with no free port entry");

  a_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      write && write_close |-> write_last && write_err && write_data == '0 && !write_sof && !write_marker)
  else $error("pfc_dout_fifo: closing beat with data or without TLAST and err");

  a_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q[1] |-> skid_valid_q[0])
  else $error("pfc_dout_fifo: skid entries out of order");

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      32'(held) == 32'(stored_q) + 32'(read_pending_q) + 32'(skid_valid_q[0]) + 32'(skid_valid_q[1])
      + 32'(out_valid_q))
  else $error("pfc_dout_fifo: occupancy %0d differs from the entries held", held);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      m_dec_tvalid && !m_dec_tready |=> m_dec_tvalid && $stable(
      {m_dec_tdata, m_dec_tuser, m_dec_tlast}
  ))
  else $error("pfc_dout_fifo: decoded beat changed while stalled");

endmodule
