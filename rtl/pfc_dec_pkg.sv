// Step control word and processor link of the decoder core.
package pfc_dec_pkg;

  import pfc_pkg::*;

  // MESSAGE ORDER
  // Edge messages of one bit on the processor link and at the CNU, v edges
  // first. The post store keeps every edge except D0, in the same order.
  localparam int unsigned NUM_EDGES = 6;
  localparam int unsigned MSG_D0 = 0;
  localparam int unsigned MSG_DM = 1;
  localparam int unsigned MSG_DA = 2;
  localparam int unsigned MSG_U1 = 3;
  localparam int unsigned MSG_U2 = 4;
  localparam int unsigned MSG_U3 = 5;

  localparam int unsigned NUM_POST = NUM_EDGES - 1;  // DM, DA, U1, U2, U3
  localparam int unsigned NUM_PRE = 8;  // entry writes 0..3, check reads 4..7
  localparam int unsigned NUM_PRE_EDGES = 4;  // DA, U1, U2, U3
  localparam int unsigned BANK_W = 4;

  // POST STORE
  // Each class has POST_BANKS single-port banks of m_max/2 words.
  localparam int unsigned POST_BANKS = 3;
  localparam int unsigned POST_BANK_W = 2;

  // VNU BYPASS
  // Check results of the last three cycles before a bit's VNU are too late
  // for the post store and are taken straight from the CNU.
  localparam int unsigned BYPASS_DEPTH = 3;

  // verilator lint_off DECLFILENAME
  // The type class belongs with the package it parameterizes.
  class pfc_dec_types #(
      pfc_cfg_t CFG = PFC_CFG_DEFAULT
  );
    localparam int unsigned LANES = CFG.lanes;
    localparam int unsigned IDX_W = $clog2(CFG.m_max);  // step index modulo m_max
    localparam int unsigned PROC_W = $clog2(CFG.num_proc + 1);

    typedef logic [LANES-1:0] lane_bits_t;
    typedef logic [LANES-1:0][LLR_W-1:0] lane_llr_t;
    typedef logic [LANES-1:0][MSG_W-1:0] lane_msg_t;

    // One pre-store access of a step
    typedef struct packed {
      logic              en;    // issued, not dropped and not masked
      logic [BANK_W-1:0] bank;
      logic [IDX_W-1:0]  addr;
    } pre_access_t;

    // One check edge that can reach an earlier bit
    typedef struct packed {
      logic [IDX_W-1:0] target;   // step index of the bit the edge reaches
      logic             sub;      // CNU input replaced
      logic             sub_pos;  // replacement is +127, else 0
      logic             store;    // result is written into the post store
      logic             bypass;   // result meets its bit at the VNU
    } edge_ctl_t;

    typedef struct packed {
      logic                      valid;
      logic                      conflict;  // a pre-store access of the step was dropped
      logic [PROC_W-1:0]         active;
      logic [OFS_W-1:0]          offset;
      logic [IDX_W-1:0]          seq;       // step index of the step
      logic [IDX_W-1:0]          dm_addr;   // step index of v(t-M)
      pre_access_t [NUM_PRE-1:0] pre;
      edge_ctl_t [NUM_POST-1:0]  edges;     // DM, DA, U1, U2, U3
    } ctl_t;

    typedef struct packed {
      ctl_t                      ctl;
      lane_llr_t                 lambda_u;
      lane_llr_t                 lambda_v;
      lane_bits_t                hard_u;
      lane_bits_t                hard_v;
      lane_msg_t [NUM_EDGES-1:0] msg;       // variable-to-check, in MSG_* order
    } link_t;

    // CONTROLLER GUARANTEE
    // Every valid word that pfc_dctl builds meets this, and a processor
    // passes the word on unchanged. No two enabled pre-store accesses name
    // one bank, the entry writes are all enabled unless the step carries a
    // conflict, a check read is enabled exactly for an edge that is not
    // substituted, and a substituted edge is neither stored nor bypassed.
    // verilator lint_off UNUSEDSIGNAL
    // The guarantee reads the access and edge fields only.
    static function automatic logic guarantee(ctl_t ctl);
      logic ok;
      ok = 1'b1;
      for (int access = 0; access < NUM_PRE; access ++) begin
        for (int earlier = 0; earlier < access; earlier++) begin
          if (ctl.pre[earlier].en && ctl.pre[access].en
              && ctl.pre[earlier].bank == ctl.pre[access].bank) begin
            ok = 1'b0;
          end
        end
        if (access < NUM_PRE_EDGES && !ctl.pre[access].en && !ctl.conflict) begin
          ok = 1'b0;
        end
      end
      for (int edge_i = 0; edge_i < NUM_POST; edge_i++) begin
        if (ctl.edges[edge_i].store && ctl.edges[edge_i].bypass) begin
          ok = 1'b0;
        end
        if (ctl.edges[edge_i].sub && (ctl.edges[edge_i].store || ctl.edges[edge_i].bypass)) begin
          ok = 1'b0;
        end
        if (ctl.edges[edge_i].sub_pos && !ctl.edges[edge_i].sub) begin
          ok = 1'b0;
        end
        if (edge_i > 0 && ctl.pre[NUM_PRE_EDGES+edge_i-1].en == ctl.edges[edge_i].sub) begin
          ok = 1'b0;
        end
      end
      return ok;
    endfunction
    // verilator lint_on UNUSEDSIGNAL
  endclass
  // verilator lint_on DECLFILENAME

endpackage
