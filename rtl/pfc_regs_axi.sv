// AXI4-Lite channel buffers in front of the register file.
module pfc_regs_axi (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The ready outputs are gated by rst_n so that nothing is taken in
    // reset, and the assertions use it in disable iff.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // AXI4-Lite slave
    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // Register accesses, one write and one read per cycle
    output logic        write_exec,
    output logic [15:0] write_addr,
    output logic [ 3:0] write_strb,
    output logic [31:0] write_data,
    input  logic [ 1:0] write_resp,
    output logic        read_exec,
    output logic [15:0] read_addr,
    input  logic [ 1:0] read_resp,
    input  logic [31:0] read_data
);

  typedef logic [15:0] axi_addr_t;

  typedef struct packed {
    logic [3:0]  strb;
    logic [31:0] data;
  } axi_wbeat_t;

  // CHANNEL BUFFERS
  // Two entries per channel take one transfer per cycle. The request
  // channels use FIFOs, and each response channel has an output register
  // and one skid entry so that its valid and payload come from flops.
  axi_wbeat_t w_beat;
  logic aw_in_ready;
  logic w_in_ready;
  logic ar_in_ready;
  logic aw_valid;
  logic w_valid;
  logic ar_valid;
  logic b_in_ready;
  logic r_in_ready;

  // verilator lint_off PINCONNECTEMPTY
  // The channel levels are not needed.
  pfc_fifo #(
      .DEPTH (2),
      .data_t(axi_addr_t)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (s_axil_awvalid),
      .in_ready (aw_in_ready),
      .in_data  (s_axil_awaddr),
      .out_valid(aw_valid),
      .out_ready(write_exec),
      .out_data (write_addr),
      .level    ()
  );

  pfc_fifo #(
      .DEPTH (2),
      .data_t(axi_wbeat_t)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (s_axil_wvalid),
      .in_ready (w_in_ready),
      .in_data  ({s_axil_wstrb, s_axil_wdata}),
      .out_valid(w_valid),
      .out_ready(write_exec),
      .out_data (w_beat),
      .level    ()
  );

  pfc_fifo #(
      .DEPTH (2),
      .data_t(axi_addr_t)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (s_axil_arvalid),
      .in_ready (ar_in_ready),
      .in_data  (s_axil_araddr),
      .out_valid(ar_valid),
      .out_ready(read_exec),
      .out_data (read_addr),
      .level    ()
  );

  // verilator lint_on PINCONNECTEMPTY

  // The readies keep an AND with rst_n, because no transfer may be taken in
  // reset and every channel must take one in the first cycle after it.
  assign s_axil_awready = aw_in_ready && rst_n;
  assign s_axil_wready  = w_in_ready && rst_n;
  assign s_axil_arready = ar_in_ready && rst_n;

  // B CHANNEL
  logic       b_valid_q;
  logic [1:0] b_resp_q;
  logic       b_skid_valid_q;
  logic [1:0] b_skid_resp_q;

  assign b_in_ready = !b_skid_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q <= '0;
      b_skid_valid_q <= 1'b0;
      b_skid_resp_q <= '0;
    end else if (!b_valid_q || s_axil_bready) begin
      b_valid_q <= b_skid_valid_q || write_exec;
      if (b_skid_valid_q || write_exec) begin
        b_resp_q <= b_skid_valid_q ? b_skid_resp_q : write_resp;
      end
      b_skid_valid_q <= 1'b0;
    end else if (write_exec) begin
      b_skid_valid_q <= 1'b1;
      b_skid_resp_q  <= write_resp;
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp  = b_resp_q;

  // R CHANNEL
  logic        r_valid_q;
  logic [ 1:0] r_resp_q;
  logic [31:0] r_data_q;
  logic        r_skid_valid_q;
  logic [ 1:0] r_skid_resp_q;
  logic [31:0] r_skid_data_q;

  assign r_in_ready = !r_skid_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_resp_q <= '0;
      r_skid_valid_q <= 1'b0;
      r_skid_resp_q <= '0;
    end else if (!r_valid_q || s_axil_rready) begin
      r_valid_q <= r_skid_valid_q || read_exec;
      if (r_skid_valid_q || read_exec) begin
        r_resp_q <= r_skid_valid_q ? r_skid_resp_q : read_resp;
      end
      r_skid_valid_q <= 1'b0;
    end else if (read_exec) begin
      r_skid_valid_q <= 1'b1;
      r_skid_resp_q  <= read_resp;
    end
  end

  // Read data carries no reset
  always_ff @(posedge clk) begin
    if (!r_valid_q || s_axil_rready) begin
      if (r_skid_valid_q || read_exec) begin
        r_data_q <= r_skid_valid_q ? r_skid_data_q : read_data;
      end
    end else if (read_exec) begin
      r_skid_data_q <= read_data;
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = r_resp_q;

  assign write_exec = aw_valid && w_valid && b_in_ready;
  assign write_strb = w_beat.strb;
  assign write_data = w_beat.data;
  assign read_exec = ar_valid && r_in_ready;

  // ASSERTIONS
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("pfc_regs: B changed before it was taken");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rresp, s_axil_rdata}
  ))
  else $error("pfc_regs: R changed before it was taken");

endmodule
