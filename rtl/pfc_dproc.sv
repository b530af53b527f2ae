// One decoder processor, a single flooding iteration with a fixed delay.
module pfc_dproc #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter int unsigned INDEX = 0,
    parameter type ctl_t = logic,
    parameter type link_t = logic
) (
    input  logic  clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input  logic  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic  srst,
    input  link_t in_link,
    output link_t out_link
);

  import pfc_pkg::*;
  import pfc_dec_pkg::*;

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned M_MAX = CFG.m_max;
  localparam int unsigned IDX_W = $clog2(M_MAX);
  localparam int unsigned PROC_W = $clog2(CFG.num_proc + 1);
  localparam int unsigned WORD_W = LANES * MSG_W;
  localparam int unsigned D_PROC = M_MAX + P_PROC;

  // Step control travels beside the data in a RAM line from the entry
  // stage to three cycles before the VNU, where the post store is read.
  localparam int unsigned LINE_DELAY = M_MAX + 1;
  localparam int unsigned D0_DELAY = M_MAX;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [LANES-1:0][MSG_W-1:0] lane_msg_t;
  typedef logic [IDX_W-1:0] index_t;

  typedef struct packed {
    ctl_t                        ctl;
    logic [LANES-1:0][LLR_W-1:0] lambda_u;
    logic [LANES-1:0][LLR_W-1:0] lambda_v;
    logic [LANES-1:0]            hard_u;
    logic [LANES-1:0]            hard_v;
  } line_t;

  typedef struct packed {
    index_t target;
    logic   store;
    logic   bypass;
  } result_ctl_t;

  // ENTRY SIDE
  logic s1_valid_q;
  logic s1_go_q;
  link_t s1_link_q;
  line_t line_in;

  logic [NUM_PRE-1:0] pre_en;
  logic [NUM_PRE-1:0][BANK_W-1:0] pre_bank;
  index_t [NUM_PRE-1:0] pre_addr;
  word_t [NUM_PRE_EDGES-1:0] pre_wdata;
  word_t [NUM_PRE_EDGES-1:0] pre_rdata;
  logic dm_read;
  word_t dm_rdata;

  logic s2_go_q;
  word_t s2_d0_q;
  word_t s2_dm_q;
  logic [OFS_W-1:0] s2_offset_q;
  logic [NUM_POST-1:0] s2_sub_q;
  logic [NUM_POST-1:0] s2_sub_pos_q;
  result_ctl_t [NUM_POST-1:0] s2_result_q;

  lane_msg_t [NUM_EDGES-1:0] cnu_in_d;
  lane_msg_t [NUM_EDGES-1:0] cnu_in_q;
  logic [OFS_W-1:0] s3_offset_q;
  logic s3_go_q;
  result_ctl_t [NUM_POST-1:0] s3_result_q;
  logic s4_go_q;
  result_ctl_t [NUM_POST-1:0] s4_result_q;
  logic s5_go_q;
  result_ctl_t [NUM_POST-1:0] s5_result_q;
  lane_msg_t [NUM_EDGES-1:0] cn_out;

  logic [NUM_POST-1:0] age1_valid_q;
  index_t [NUM_POST-1:0] age1_target_q;
  word_t [NUM_POST-1:0] age1_data_q;
  word_t [NUM_POST-1:0] age2_data_q;

  // EXIT SIDE
  line_t line_out;
  logic line_filled;
  logic e2_valid_q;
  line_t e2_line_q;
  logic e1_valid_q;
  line_t e1_line_q;
  logic e0_valid_q;
  line_t e0_line_q;
  logic e0_active;
  logic [NUM_POST-1:0][BYPASS_DEPTH-1:0] bypass_match_d;
  logic [NUM_POST-1:0][BYPASS_DEPTH-1:0] bypass_match_q;
  logic [NUM_POST-1:0] post_hit;
  word_t [NUM_POST-1:0] post_rdata;
  word_t d0_line_out;
  logic d0_line_filled;
  lane_msg_t [NUM_EDGES-1:0] c2v;
  lane_msg_t [2:0] v2c_v;
  lane_msg_t [2:0] v2c_u;
  logic [LANES-1:0] vnu_hard_v;
  logic [LANES-1:0] vnu_hard_u;
  logic out_valid_q;
  link_t out_link_q;

  function automatic logic is_active(input logic [PROC_W-1:0] active);
    return active > PROC_W'(INDEX);
  endfunction

  // S0: INPUT STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_go_q    <= 1'b0;
    end else begin
      s1_valid_q <= in_link.ctl.valid && !srst;
      s1_go_q    <= in_link.ctl.valid && is_active(in_link.ctl.active) && !srst;
    end
  end

  always_ff @(posedge clk) begin
    s1_link_q <= in_link;
  end

  // S1: PRE STORE, DM STORE AND LINE WRITE
  always_comb begin
    for (int access = 0; access < NUM_PRE; access ++) begin
      pre_en[access]   = s1_go_q && s1_link_q.ctl.pre[access].en;
      pre_bank[access] = s1_link_q.ctl.pre[access].bank;
      pre_addr[access] = s1_link_q.ctl.pre[access].addr;
    end
    for (int edge_i = 0; edge_i < NUM_PRE_EDGES; edge_i++) begin
      pre_wdata[edge_i] = s1_link_q.msg[MSG_DA+edge_i];
    end
  end

  pfc_pre_store #(
      .CFG(CFG)
  ) u_pre_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .access_en  (pre_en),
      .access_bank(pre_bank),
      .access_addr(pre_addr),
      .wr_data    (pre_wdata),
      .rd_data    (pre_rdata)
  );

  // DM messages wait by step index until check t+M reads them. The read
  // is issued from the input link, a cycle before the step's own write,
  // because with M = m_max both name one word and the platform does not
  // define a read of the word written at the same edge. The write beside
  // the read is that of the previous step, which meets it only for M = 1
  // or m_max + 1.
  assign dm_read = in_link.ctl.valid && is_active(in_link.ctl.active) && !in_link.ctl.edges[0].sub;

  pfc_ram_1r1w #(
      .DEPTH    (M_MAX),
      .WIDTH    (WORD_W),
      .READ_HOLD(1'b0)
  ) u_dm_store (
      .clk  (clk),
      .we   (s1_go_q),
      .waddr(s1_link_q.ctl.seq),
      .wdata(s1_link_q.msg[MSG_DM]),
      .re   (dm_read),
      .raddr(in_link.ctl.dm_addr),
      .rdata(dm_rdata)
  );

  always_comb begin
    line_in           = '0;
    line_in.ctl       = s1_link_q.ctl;
    line_in.ctl.valid = s1_valid_q;
    line_in.lambda_u  = s1_link_q.lambda_u;
    line_in.lambda_v  = s1_link_q.lambda_v;
    line_in.hard_u    = s1_link_q.hard_u;
    line_in.hard_v    = s1_link_q.hard_v;
  end

  pfc_dline #(
      .DELAY(LINE_DELAY),
      .WIDTH($bits(line_t))
  ) u_line (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_data   (line_in),
      .out_data  (line_out),
      .out_filled(line_filled)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_go_q <= 1'b0;
    end else begin
      s2_go_q <= s1_go_q && !srst;
    end
  end

  always_ff @(posedge clk) begin
    s2_d0_q     <= s1_link_q.msg[MSG_D0];
    s2_dm_q     <= dm_rdata;
    s2_offset_q <= s1_link_q.ctl.offset;
    for (int edge_i = 0; edge_i < NUM_POST; edge_i++) begin
      s2_sub_q[edge_i]           <= s1_link_q.ctl.edges[edge_i].sub;
      s2_sub_pos_q[edge_i]       <= s1_link_q.ctl.edges[edge_i].sub_pos;
      s2_result_q[edge_i].target <= s1_link_q.ctl.edges[edge_i].target;
      s2_result_q[edge_i].store  <= s1_link_q.ctl.edges[edge_i].store;
      s2_result_q[edge_i].bypass <= s1_link_q.ctl.edges[edge_i].bypass;
    end
  end

  // S2: SWITCH OUT AND EDGE MASKS
  always_comb begin
    word_t [NUM_POST-1:0] stored;
    stored[0] = s2_dm_q;
    for (int edge_i = 1; edge_i < NUM_POST; edge_i++) begin
      stored[edge_i] = pre_rdata[edge_i-1];
    end
    cnu_in_d[MSG_D0] = s2_d0_q;
    for (int edge_i = 0; edge_i < NUM_POST; edge_i++) begin
      if (s2_sub_q[edge_i]) begin
        cnu_in_d[edge_i+1] = {LANES{s2_sub_pos_q[edge_i] ? 8'sd127 : 8'sd0}};
      end else begin
        cnu_in_d[edge_i+1] = stored[edge_i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_go_q <= 1'b0;
      s4_go_q <= 1'b0;
      s5_go_q <= 1'b0;
    end else begin
      s3_go_q <= s2_go_q && !srst;
      s4_go_q <= s3_go_q && !srst;
      s5_go_q <= s4_go_q && !srst;
    end
  end

  always_ff @(posedge clk) begin
    cnu_in_q    <= cnu_in_d;
    s3_offset_q <= s2_offset_q;
    s3_result_q <= s2_result_q;
    s4_result_q <= s3_result_q;
    s5_result_q <= s4_result_q;
  end

  // S3, S4: CHECK NODE
  pfc_cnu #(
      .CFG(CFG)
  ) u_cnu (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_msg   (cnu_in_q),
      .in_offset(s3_offset_q),
      .out_msg  (cn_out)
  );

  // S5: RESULTS TO THE D0 LINE, POST STORE AND BYPASS
  pfc_dline #(
      .DELAY(D0_DELAY),
      .WIDTH(WORD_W)
  ) u_d0_line (
      .clk       (clk),
      .rst_n     (rst_n),
      .srst      (srst),
      .in_data   (cn_out[MSG_D0]),
      .out_data  (d0_line_out),
      .out_filled(d0_line_filled)
  );

  for (genvar post = 0; post < NUM_POST; post++) begin : g_post
    pfc_post_store #(
        .CFG(CFG)
    ) u_post_store (
        .clk     (clk),
        .rst_n   (rst_n),
        .srst    (srst),
        .wr_valid(s5_go_q && s5_result_q[post].store),
        .wr_index(s5_result_q[post].target),
        .wr_data (cn_out[post+1]),
        .rd_valid(e2_valid_q),
        .rd_index(e2_line_q.ctl.seq),
        .rd_hit  (post_hit[post]),
        .rd_data (post_rdata[post])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age1_valid_q <= '0;
    end else begin
      for (int post = 0; post < NUM_POST; post++) begin
        age1_valid_q[post] <= s5_go_q && s5_result_q[post].bypass && !srst;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int post = 0; post < NUM_POST; post++) begin
      age1_target_q[post] <= s5_result_q[post].target;
      age1_data_q[post]   <= cn_out[post+1];
      age2_data_q[post]   <= age1_data_q[post];
    end
  end

  // EXIT: V-2, POST STORE READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_valid_q <= 1'b0;
      e1_valid_q <= 1'b0;
      e0_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= line_out.ctl.valid && line_filled && !srst;
      e1_valid_q <= e2_valid_q && !srst;
      e0_valid_q <= e1_valid_q && !srst;
    end
  end

  always_ff @(posedge clk) begin
    e2_line_q <= line_out;
    e1_line_q <= e2_line_q;
    e0_line_q <= e1_line_q;
  end

  // EXIT: V-1, BYPASS MATCH
  // The match is decided a cycle ahead against the results that will be
  // zero, one and two cycles old when the bit reaches the VNU.
  always_comb begin
    for (int post = 0; post < NUM_POST; post++) begin
      bypass_match_d[post][0] = s4_go_q && s4_result_q[post].bypass
          && s4_result_q[post].target == e1_line_q.ctl.seq;
      bypass_match_d[post][1] = s5_go_q && s5_result_q[post].bypass
          && s5_result_q[post].target == e1_line_q.ctl.seq;
      bypass_match_d[post][2] = age1_valid_q[post] && age1_target_q[post] == e1_line_q.ctl.seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_match_q <= '0;
    end else begin
      bypass_match_q <= e1_valid_q ? bypass_match_d : '0;
    end
  end

  // EXIT: V, VARIABLE NODE
  assign e0_active = is_active(e0_line_q.ctl.active);

  always_comb begin
    c2v[MSG_D0] = (e0_active && d0_line_filled) ? d0_line_out : '0;
    for (int post = 0; post < NUM_POST; post++) begin
      word_t chosen;
      unique casez (bypass_match_q[post])
        3'b??1:  chosen = cn_out[post+1];
        3'b?10:  chosen = age1_data_q[post];
        3'b100:  chosen = age2_data_q[post];
        default: chosen = post_rdata[post];
      endcase
      c2v[post+1] = e0_active ? chosen : '0;
    end
  end

  pfc_vnu #(
      .CFG(CFG)
  ) u_vnu_v (
      .lambda(e0_line_q.lambda_v),
      .c2v   (c2v[MSG_DA:MSG_D0]),
      .v2c   (v2c_v),
      .hard  (vnu_hard_v)
  );

  pfc_vnu #(
      .CFG(CFG)
  ) u_vnu_u (
      .lambda(e0_line_q.lambda_u),
      .c2v   (c2v[MSG_U3:MSG_U1]),
      .v2c   (v2c_u),
      .hard  (vnu_hard_u)
  );

  // OUTPUT LINK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= e0_valid_q && !srst;
    end
  end

  always_ff @(posedge clk) begin
    out_link_q.ctl      <= e0_line_q.ctl;
    out_link_q.lambda_u <= e0_line_q.lambda_u;
    out_link_q.lambda_v <= e0_line_q.lambda_v;
    out_link_q.hard_u   <= e0_active ? vnu_hard_u : e0_line_q.hard_u;
    out_link_q.hard_v   <= e0_active ? vnu_hard_v : e0_line_q.hard_v;
    out_link_q.msg      <= {v2c_u, v2c_v};
  end

  always_comb begin
    out_link           = out_link_q;
    out_link.ctl.valid = out_valid_q;
  end

  // ASSERTIONS
  // Simulation only. The proof flow reads the one-expression bank
  // assertions of pfc_bank and cannot parse these.
`ifndef FORMAL
  a_fixed_delay :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      in_link.ctl.valid |-> ##D_PROC out_link.ctl.valid);

  // verilator lint_off TICKCOUNT
  // One bit of history per cycle in simulation, nothing in the netlist.
  a_no_extra_output :
  assert property (@(posedge clk) disable iff (!rst_n) out_link.ctl.valid |-> $past(
      in_link.ctl.valid, D_PROC
  ));

  for (genvar post_g = 0; post_g < NUM_POST; post_g++) begin : g_check
    a_one_source :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {bypass_match_q[post_g], post_hit[post_g]}
    ));
  end

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_link.ctl.valid));

  // The proof of one processor assumes the first and proves the second.
  logic in_guaranteed;
  logic out_guaranteed;
  assign in_guaranteed  = pfc_dec_types#(CFG)::guarantee(in_link.ctl);
  assign out_guaranteed = pfc_dec_types#(CFG)::guarantee(out_link.ctl);

  a_in_guarantee :
  assert property (@(posedge clk) disable iff (!rst_n) in_link.ctl.valid |-> in_guaranteed);

  a_out_guarantee :
  assert property (@(posedge clk) disable iff (!rst_n) out_link.ctl.valid |-> out_guaranteed);
`endif

endmodule
