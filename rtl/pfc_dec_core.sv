// Decoder core: head, shared controller and the chain of processors.
module pfc_dec_core #(
    parameter pfc_pkg::pfc_cfg_t CFG = pfc_pkg::PFC_CFG_DEFAULT,
    parameter type llr_step_t = pfc_pkg::pfc_types#(CFG)::llr_step_t,
    parameter type tbl_row_t = pfc_pkg::pfc_types#(CFG)::tbl_row_t,
    parameter type tbl_code_t = pfc_pkg::pfc_types#(CFG)::tbl_code_t
) (
    input  logic                                                         clk,
    // verilator lint_off SYNCASYNCNET
    // Lint counts the disable iff of the assertions as a synchronous use.
    input  logic                                                         rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                         srst,
    input  logic                                                         in_valid,
    input  llr_step_t                                                    in_step,
    output logic                                                         rd_slot,
    output logic                 [pfc_pkg::pfc_types#(CFG)::PHASE_W-1:0] rd_phase,
    input  tbl_row_t                                                     rd_row,
    input  tbl_code_t            [                                  1:0] code,
    output logic                                                         out_valid,
    output logic                 [                        CFG.lanes-1:0] out_hard_u,
    output logic                 [                        CFG.lanes-1:0] out_hard_v,
    output logic                                                         out_bank_conflict,
    output pfc_pkg::pfc_events_t                                         events
);

  import pfc_pkg::*;
  import pfc_dec_pkg::*;

  localparam int unsigned CORE_LATENCY = L_HEAD + CFG.num_proc * (CFG.m_max + P_PROC);
  localparam int unsigned NUM_PROC = CFG.num_proc;

  typedef pfc_dec_types#(CFG)::ctl_t ctl_t;
  typedef pfc_dec_types#(CFG)::link_t link_t;

  logic conflict_event;
  link_t [NUM_PROC:0] link;

  // HEAD
  pfc_dec_head #(
      .CFG   (CFG),
      .link_t(link_t)
  ) u_head (
      .clk               (clk),
      .rst_n             (rst_n),
      .srst              (srst),
      .in_valid          (in_valid),
      .in_step           (in_step),
      .rd_slot           (rd_slot),
      .rd_phase          (rd_phase),
      .rd_row            (rd_row),
      .code              (code),
      .out_link          (link[0]),
      .out_conflict_event(conflict_event)
  );

  // PROCESSORS
  for (genvar proc = 0; proc < NUM_PROC; proc++) begin : g_proc
    pfc_dproc #(
        .CFG   (CFG),
        .INDEX (proc),
        .ctl_t (ctl_t),
        .link_t(link_t)
    ) u_dproc (
        .clk     (clk),
        .rst_n   (rst_n),
        .srst    (srst),
        .in_link (link[proc]),
        .out_link(link[proc+1])
    );
  end

  // OUTPUT
  assign out_valid         = link[NUM_PROC].ctl.valid;
  assign out_hard_u        = link[NUM_PROC].hard_u;
  assign out_hard_v        = link[NUM_PROC].hard_v;
  assign out_bank_conflict = link[NUM_PROC].ctl.conflict;

  always_comb begin
    events = '0;
    events.pulse[CNT_BANK_CONFLICT] = conflict_event;
  end

  // ASSERTIONS
  // The word into processor 0 meets the controller's guarantee. This is the
  // base of the proof by induction over the chain, and pfc_dproc checks the
  // same of every link in simulation.
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!link[0].ctl.valid || pfc_dec_types#(CFG)::guarantee(link[0].ctl));
    end
  end
`else
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || srst)
      in_valid |-> ##CORE_LATENCY out_valid);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));
`endif

endmodule
