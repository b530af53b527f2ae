module pfc_tb_protocol #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [                   15:0] s_axil_awaddr,
    input logic                           s_axil_awvalid,
    input logic                           s_axil_awready,
    input logic [                   31:0] s_axil_wdata,
    input logic [                    3:0] s_axil_wstrb,
    input logic                           s_axil_wvalid,
    input logic                           s_axil_wready,
    input logic [                    1:0] s_axil_bresp,
    input logic                           s_axil_bvalid,
    input logic                           s_axil_bready,
    input logic [                   15:0] s_axil_araddr,
    input logic                           s_axil_arvalid,
    input logic                           s_axil_arready,
    input logic [                   31:0] s_axil_rdata,
    input logic [                    1:0] s_axil_rresp,
    input logic                           s_axil_rvalid,
    input logic                           s_axil_rready,
    input logic                           irq,
    input logic [          CFG.lanes-1:0] s_info_tdata,
    input logic                           s_info_tuser,
    input logic                           s_info_tlast,
    input logic                           s_info_tvalid,
    input logic                           s_info_tready,
    input logic [        2*CFG.lanes-1:0] m_coded_tdata,
    input logic [ pfc_pkg::PK_USER_W-1:0] m_coded_tuser,
    input logic                           m_coded_tlast,
    input logic                           m_coded_tvalid,
    input logic                           m_coded_tready,
    input logic [ pfc_pkg::PK_USER_W-1:0] s_llr_tuser,
    input logic                           s_llr_tlast,
    input logic                           s_llr_tvalid,
    input logic [          CFG.lanes-1:0] m_dec_tdata,
    input logic [pfc_pkg::DEC_USER_W-1:0] m_dec_tuser,
    input logic                           m_dec_tlast,
    input logic                           m_dec_tvalid,
    input logic                           m_dec_tready
);
  import pfc_pkg::*;

  localparam logic [15:0] CTRL_ADDR = 16'h010;
  localparam logic [15:0] IRQ_STATUS_ADDR = 16'h020;
  localparam logic [15:0] IRQ_ENABLE_ADDR = 16'h024;

  // AXI4-LITE BOOKKEEPING
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;
  int aw_open;  // address handshakes waiting for their response
  int w_open;
  int ar_open;
  logic [15:0] aw_addr_queue[$];
  logic [31:0] w_data_queue[$];
  logic [15:0] ar_addr_queue[$];
  logic [1:0] ctrl_shadow;  // CTRL as last written with OKAY
  logic [IRQ_W-1:0] enable_shadow;
  logic ctrl_write_open;  // a write to CTRL is on its way
  logic irq_write_open;
  logic quiet_writes;

  assign aw_hs = s_axil_awvalid && s_axil_awready;
  assign w_hs  = s_axil_wvalid && s_axil_wready;
  assign b_hs  = s_axil_bvalid && s_axil_bready;
  assign ar_hs = s_axil_arvalid && s_axil_arready;
  assign r_hs  = s_axil_rvalid && s_axil_rready;

  always_comb begin
    ctrl_write_open = s_axil_awvalid && s_axil_awaddr == CTRL_ADDR;
    irq_write_open  = s_axil_awvalid && s_axil_awaddr inside {IRQ_STATUS_ADDR, IRQ_ENABLE_ADDR};
    foreach (aw_addr_queue[i]) begin
      if (aw_addr_queue[i] == CTRL_ADDR) ctrl_write_open = 1'b1;
      if (aw_addr_queue[i] inside {IRQ_STATUS_ADDR, IRQ_ENABLE_ADDR}) irq_write_open = 1'b1;
    end
    quiet_writes = !s_axil_awvalid && !s_axil_wvalid && aw_open == 0 && w_open == 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 0;
      w_open  <= 0;
      ar_open <= 0;
      aw_addr_queue.delete();
      w_data_queue.delete();
      ar_addr_queue.delete();
      ctrl_shadow   <= '0;
      enable_shadow <= '0;
    end else begin
      aw_open <= aw_open + int'(aw_hs) - int'(b_hs);
      w_open  <= w_open + int'(w_hs) - int'(b_hs);
      ar_open <= ar_open + int'(ar_hs) - int'(r_hs);
      if (aw_hs) aw_addr_queue.push_back(s_axil_awaddr);
      if (w_hs) w_data_queue.push_back(s_axil_wdata);
      if (ar_hs) ar_addr_queue.push_back(s_axil_araddr);
      if (b_hs && aw_addr_queue.size() != 0 && w_data_queue.size() != 0) begin
        if (s_axil_bresp == 2'd0 && aw_addr_queue[0] == CTRL_ADDR)
          ctrl_shadow <= w_data_queue[0][1:0];
        if (s_axil_bresp == 2'd0 && aw_addr_queue[0] == IRQ_ENABLE_ADDR)
          enable_shadow <= w_data_queue[0][IRQ_W-1:0];
        void'(aw_addr_queue.pop_front());
        void'(w_data_queue.pop_front());
      end
      if (r_hs && ar_addr_queue.size() != 0) void'(ar_addr_queue.pop_front());
    end
  end

  // Soft reset windows where a stream may drop TVALID without a handshake
  logic enc_srst_near;
  logic dec_srst_near;
  logic enc_srst_held;
  logic dec_srst_held;

  logic ctrl_write_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctrl_write_open_q <= 1'b0;
    else ctrl_write_open_q <= ctrl_write_open;
  end

  assign enc_srst_near = ctrl_shadow[0] || ctrl_write_open || ctrl_write_open_q;
  assign dec_srst_near = ctrl_shadow[1] || ctrl_write_open || ctrl_write_open_q;
  assign enc_srst_held = ctrl_shadow[0] && quiet_writes && !ctrl_write_open;
  assign dec_srst_held = ctrl_shadow[1] && quiet_writes && !ctrl_write_open;

  // PACKED-STREAM FRAMING
  logic coded_in_frame;
  logic coded_frame_error;
  logic llr_in_frame;
  logic llr_frame_error;
  logic dec_in_frame;
  logic dec_frame_error;

  function automatic logic [1:0] frame_walk(input logic in_frame, input logic [PK_USER_W-1:0] user,
                                            input logic sof_restarts);
    logic state;
    logic error;
    state = in_frame;
    error = 1'b0;
    for (int h = 0; h < 2; h++) begin
      if (h == 0 || !user[0]) begin
        if (user[1+h]) begin
          if (state && !sof_restarts) error = 1'b1;
          state = 1'b1;
        end
        if (user[3+h]) begin
          if (!state) error = 1'b1;
          state = 1'b0;
        end
      end
    end
    return {error, state};
  endfunction

  always_comb begin
    logic [1:0] walk;
    walk = frame_walk(coded_in_frame, m_coded_tuser, 1'b0);
    coded_frame_error = m_coded_tvalid && m_coded_tready && walk[1];
    walk = frame_walk(llr_in_frame, s_llr_tuser, 1'b1);
    llr_frame_error = s_llr_tvalid && walk[1];
    dec_frame_error = m_dec_tvalid && m_dec_tready && !m_dec_tuser[2] &&
        (m_dec_tuser[1] == dec_in_frame);
  end

  // A reset can cut a coded frame, and LLR stimulus may leave out an eof on
  // purpose, so the LLR walk restarts at every sof. The walks restart only
  // while a soft reset is set, because a CTRL write for the other path must
  // not end a frame.
  always_ff @(posedge clk or negedge rst_n) begin
    logic [1:0] walk;
    if (!rst_n) begin
      coded_in_frame <= 1'b0;
      llr_in_frame   <= 1'b0;
      dec_in_frame   <= 1'b0;
    end else begin
      if (ctrl_shadow[0]) coded_in_frame <= 1'b0;
      else if (m_coded_tvalid && m_coded_tready) begin
        walk = frame_walk(coded_in_frame, m_coded_tuser, 1'b0);
        coded_in_frame <= walk[0];
      end
      if (s_llr_tvalid) begin
        walk = frame_walk(llr_in_frame, s_llr_tuser, 1'b1);
        llr_in_frame <= walk[0];
      end
      if (ctrl_shadow[1]) dec_in_frame <= 1'b0;
      else if (m_dec_tvalid && m_dec_tready) dec_in_frame <= !m_dec_tlast;
    end
  end

  // AXI4-LITE PROPERTIES
  a_awvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_wvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_arvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_b_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open > 0 && w_open > 0);
  a_r_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open > 0);
  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp inside {2'd0, 2'd2});
  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp inside {2'd0, 2'd2});
  a_slverr_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == 2'd2 |-> s_axil_rdata == '0);

  // STREAM PROPERTIES
  a_info_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_info_tvalid && !s_info_tready |=> s_info_tvalid && $stable(
      s_info_tdata
  ) && $stable(
      s_info_tuser
  ) && $stable(
      s_info_tlast
  ));
  a_coded_held :
  assert property (@(posedge clk) disable iff (!rst_n || enc_srst_near)
      m_coded_tvalid && !m_coded_tready |=> m_coded_tvalid && $stable(
      m_coded_tdata
  ) && $stable(
      m_coded_tuser
  ) && $stable(
      m_coded_tlast
  ));
  a_dec_held :
  assert property (@(posedge clk) disable iff (!rst_n || dec_srst_near)
      m_dec_tvalid && !m_dec_tready |=> m_dec_tvalid && $stable(
      m_dec_tdata
  ) && $stable(
      m_dec_tuser
  ) && $stable(
      m_dec_tlast
  ));

  a_coded_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_coded_tvalid |-> m_coded_tlast == |m_coded_tuser[4:3]);
  a_llr_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_llr_tvalid |-> s_llr_tlast == |s_llr_tuser[4:3]);
  a_coded_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_coded_tvalid && m_coded_tuser[0] |-> !m_coded_tuser[2] && !m_coded_tuser[4] &&
      !m_coded_tuser[6] && m_coded_tuser[38:23] == '0);
  a_llr_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_llr_tvalid && s_llr_tuser[0] |-> !s_llr_tuser[2] && !s_llr_tuser[4] && !s_llr_tuser[6] &&
      s_llr_tuser[38:23] == '0);
  a_coded_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_coded_tvalid |-> (m_coded_tuser[1] || m_coded_tuser[22:7] == '0) &&
      (m_coded_tuser[2] || m_coded_tuser[38:23] == '0));
  a_coded_framing :
  assert property (@(posedge clk) disable iff (!rst_n) !coded_frame_error);
  a_llr_framing :
  assert property (@(posedge clk) disable iff (!rst_n) !llr_frame_error);
  a_dec_framing :
  assert property (@(posedge clk) disable iff (!rst_n || dec_srst_near) !dec_frame_error);
  // A short frame ends with err on its last data beat, so only TLAST goes with err
  // here. The checker tells closing beats from data beats.
  a_dec_err_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_tvalid && m_dec_tuser[2] |-> m_dec_tlast);

  // RESETS
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !s_info_tready && !m_coded_tvalid && !m_dec_tvalid && !irq);
  a_enc_srst_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_srst_held |-> !s_info_tready && !m_coded_tvalid);
  a_dec_srst_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) dec_srst_held |-> !m_dec_tvalid);

  // IRQ AGAINST THE STATUS READ BACK
  // A status bit is cleared only by a host write, so an enabled bit that reads
  // as set must still drive irq when no status or enable write is on its way.
  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_hs && s_axil_rresp == 2'd0 && ar_addr_queue.size() != 0 &&
      ar_addr_queue[0] == IRQ_STATUS_ADDR && !irq_write_open &&
      |(s_axil_rdata[IRQ_W-1:0] & enable_shadow) |-> irq);

endmodule
