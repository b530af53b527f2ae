// One processor with a free input link that meets the controller's guarantee.
module pfc_formal_dproc #(
    parameter int unsigned NUM_PROC = 2,
    parameter int unsigned INDEX = 1,
    localparam pfc_pkg::pfc_cfg_t CFG = '{
        lanes: 1,
        num_proc: NUM_PROC,
        m_max: 16,
        t_max: 8,
        n_pre_banks: 12,
        enc_desc_depth: 8,
        dec_desc_depth: 8,
        cmpl_depth: 16,
        llr_buf_depth: 16,
        out_fifo_depth: 64
    },
    parameter type ctl_t = pfc_dec_pkg::pfc_dec_types#(CFG)::ctl_t,
    parameter type link_t = pfc_dec_pkg::pfc_dec_types#(CFG)::link_t
) (
    input logic  clk,
    input logic  rst_n,
    input logic  srst,
    input link_t in_link
);

  // Only the assertions read the output link, so the solver keeps the
  // control path and drops the message datapath.
  link_t out_link;

  pfc_dproc #(
      .CFG   (CFG),
      .INDEX (INDEX),
      .ctl_t (ctl_t),
      .link_t(link_t)
  ) u_dproc (
      .clk     (clk),
      .rst_n   (rst_n),
      .srst    (srst),
      .in_link (in_link),
      .out_link(out_link)
  );

  // RESET AT START
  // verilator lint_off PROCASSINIT
  // The initial value is for the solver only, which has no reset of its own.
  logic started_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // INPUT WORD
  always_comb begin
    assume (!in_link.ctl.valid || pfc_dec_pkg::pfc_dec_types#(CFG)::guarantee(in_link.ctl));
  end

  // OUTPUT WORD
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!out_link.ctl.valid || pfc_dec_pkg::pfc_dec_types#(CFG)::guarantee(out_link.ctl));
    end
  end

endmodule
