// Shared configuration, enumerations and interface structs of Prehnite-FEC.
package pfc_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned lanes;           // lockstep lanes, 1 to 32
    int unsigned num_proc;        // decoder processors, 1 to 12
    int unsigned m_max;           // largest code memory, power of two, 16 to 128
    int unsigned t_max;           // largest code period, min(64, m_max/2)
    int unsigned n_pre_banks;     // pre-store banks per processor
    int unsigned enc_desc_depth;  // encoder descriptor queue entries
    int unsigned dec_desc_depth;  // decoder descriptor queue entries
    int unsigned cmpl_depth;      // completion entries per path
    int unsigned llr_buf_depth;   // LLR input buffer, in beats
    int unsigned out_fifo_depth;  // decoded output FIFO, in steps
  } pfc_cfg_t;

  localparam pfc_cfg_t PFC_CFG_DEFAULT = '{
      lanes: 32,
      num_proc: 12,
      m_max: 128,
      t_max: 64,
      n_pre_banks: 12,
      enc_desc_depth: 8,
      dec_desc_depth: 8,
      cmpl_depth: 16,
      llr_buf_depth: 16,
      out_fifo_depth: 64
  };

  // verilator lint_off UNUSEDPARAM
  // Used by the layout build only.
  localparam pfc_cfg_t PFC_CFG_PNR = '{
      lanes: 4,
      num_proc: 2,
      m_max: 32,
      t_max: 16,
      n_pre_banks: 12,
      enc_desc_depth: 8,
      dec_desc_depth: 8,
      cmpl_depth: 16,
      llr_buf_depth: 16,
      out_fifo_depth: 64
  };
  // verilator lint_on UNUSEDPARAM

  // FIXED WIDTHS
  localparam int unsigned LEN_W = 24;  // frame length in information steps
  localparam int unsigned TAG_W = 16;  // frame tag
  localparam int unsigned LLR_W = 6;  // channel LLR
  localparam int unsigned MSG_W = 8;  // decoder message
  localparam int unsigned OFS_W = 5;  // min-sum offset
  localparam int unsigned WAIT_W = 12;  // decoded-out wait field
  localparam int unsigned TAIL_W = 9;  // tail length
  localparam int unsigned PERIOD_W = 7;  // period count kept modulo 128

  // Packed-stream TUSER (coded out and LLR in)
  localparam int unsigned PK_USER_W = 7 + 2 * TAG_W;
  // Decoded-out TUSER
  localparam int unsigned DEC_USER_W = 3 + WAIT_W + TAG_W;

  // ENUMERATIONS
  typedef enum logic [1:0] {
    RATE_1_2 = 2'd0,
    RATE_2_3 = 2'd1,
    RATE_3_4 = 2'd2,
    RATE_4_5 = 2'd3
  } pfc_rate_e;

  // Completion status bits
  typedef struct packed {
    logic bank_conflict;   // pre-store access dropped in this frame
    logic underrun;        // gap inside the chain during this frame
    logic overrun;         // LLR beat dropped in this frame
    logic lost;            // descriptor skipped, its frame never arrived
    logic ofifo_overflow;  // output dropped, frame closed early
    logic aborted;         // path soft reset before completion
    logic term_fail;       // encoder state nonzero at tail end
    logic long_frame;      // input ran past the descriptor length
    logic short_frame;     // input ended before the descriptor length
    logic frame_err;       // any of the above
    logic terminated;      // copy of the descriptor flag
    logic valid;           // record present
  } pfc_status_t;

  // Interrupt status bits
  typedef enum int unsigned {
    IRQ_ENC_DONE      = 0,
    IRQ_DEC_DONE      = 1,
    IRQ_DESC_REFUSED  = 2,
    IRQ_SLOT_LOCKED   = 3,
    IRQ_OVERRUN       = 4,
    IRQ_NO_DESC       = 5,
    IRQ_UNDERRUN      = 6,
    IRQ_BANK_CONFLICT = 7,
    IRQ_TERM_FAIL     = 8,
    IRQ_OFIFO_OVF     = 9,
    IRQ_ENC_SHORT     = 10,
    IRQ_ENC_LONG      = 11,
    IRQ_DEC_SHORT     = 12,
    IRQ_DEC_LONG      = 13,
    IRQ_DEC_LOST      = 14
  } pfc_irq_e;
  localparam int unsigned IRQ_W = 15;

  // Event counters, in register order
  typedef enum int unsigned {
    CNT_ENC_FRAMES    = 0,
    CNT_DEC_FRAMES    = 1,
    CNT_DESC_REFUSED  = 2,
    CNT_SLOT_LOCKED   = 3,
    CNT_OVERRUN       = 4,
    CNT_NO_DESC       = 5,
    CNT_UNDERRUN      = 6,
    CNT_BANK_CONFLICT = 7,
    CNT_TERM_FAIL     = 8,
    CNT_OFIFO_OVF     = 9,
    CNT_ENC_SHORT     = 10,
    CNT_ENC_LONG      = 11,
    CNT_DEC_SHORT     = 12,
    CNT_DEC_LONG      = 13,
    CNT_DEC_LOST      = 14,
    CNT_CORRECTED     = 15,
    CNT_UNSAT         = 16
  } pfc_cnt_e;
  localparam int unsigned NUM_CNT = 17;

  // Pre-store access order inside a bank-map row
  typedef enum logic [1:0] {
    EDGE_DA = 2'd0,
    EDGE_U1 = 2'd1,
    EDGE_U2 = 2'd2,
    EDGE_U3 = 2'd3
  } pfc_pre_edge_e;

  // Bank-map entry of one pre-store access
  typedef struct packed {
    logic [6:0] q;       // period offset of a read against its write
    logic [2:0] log2_w;  // window of live periods
    logic [7:0] base;    // first word in the bank
    logic [3:0] bank;
  } pfc_bank_entry_t;

  // Event pulses toward the counters and interrupt status. Units drive
  // their own bits, and the top ORs the vectors together.
  typedef struct packed {
    logic               dec_short_two;     // CNT_DEC_SHORT adds two on its pulse
    logic [31:0]        corrected_amount;  // added to CNT_CORRECTED on its pulse
    logic [31:0]        unsat_amount;      // added to CNT_UNSAT on its pulse
    logic [NUM_CNT-1:0] pulse;             // indexed by pfc_cnt_e
  } pfc_events_t;

  // TIMING CONSTANTS OF THE SPECIFICATION
  localparam int unsigned D_RX = 7;  // LLR beat to head entry, packing allowance included
  localparam int unsigned L_HEAD = 4;  // head entry to processor 0
  localparam int unsigned P_PROC = 6;  // processor delay beyond m_max
  localparam int unsigned L_TAIL = 4;  // last processor to FIFO write
  localparam int unsigned D_OUT = 3;  // FIFO write to decoded beat
  localparam int unsigned LAT_ENC = 5;  // info beat to coded beat

  // Only num_proc and m_max set the latency.
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned dec_latency(input pfc_cfg_t cfg);
    return L_HEAD + cfg.num_proc * (cfg.m_max + P_PROC) + L_TAIL;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // WIDTHS DERIVED FROM THE CONFIGURATION
  function automatic int unsigned clog2_min1(input int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  // INTERFACE TYPES
  // verilator lint_off DECLFILENAME
  // The type class belongs with the package it parameterizes.
  class pfc_types #(
      pfc_cfg_t CFG = PFC_CFG_DEFAULT
  );
    localparam int unsigned LANES = CFG.lanes;
    localparam int unsigned PHASE_W = clog2_min1(CFG.t_max);
    localparam int unsigned T_W = $clog2(CFG.t_max + 1);
    localparam int unsigned DELAY_W = $clog2(CFG.m_max);
    localparam int unsigned M_W = $clog2(CFG.m_max + 1);
    localparam int unsigned PROC_W = $clog2(CFG.num_proc + 1);
    localparam int unsigned RECORD_W = clog2_min1(CFG.cmpl_depth);

    typedef logic [LANES-1:0] lane_bits_t;
    typedef logic [LANES-1:0][LLR_W-1:0] lane_llr_t;

    // Table row of one phase, as every reader sees it
    typedef struct packed {
      pfc_bank_entry_t [7:0]   bankmap;  // k = 0..3 entry writes, 4..7 check reads
      logic [CFG.m_max-1:0]    tmask;
      logic [TAIL_W-1:0]       tail;
      logic [3:0][DELAY_W-1:0] fwd;      // fa, fb1, fb2, fb3 at index 0..3
      logic [3:0][DELAY_W-1:0] delay;    // a, b1, b2, b3 at index 0..3
    } tbl_row_t;

    // Per-slot code parameters
    typedef struct packed {
      logic [3:0][3:0] punct;  // pattern per pfc_rate_e
      logic [T_W-1:0]  t;
      logic [M_W-1:0]  m;
    } tbl_code_t;

    // Host descriptor, the same on both paths
    typedef struct packed {
      logic [TAG_W-1:0] tag;
      logic [LEN_W-1:0] length;  // information steps, tail excluded
      logic             term;    // 1 terminated, 0 continuous
      pfc_rate_e        rate;
      logic             slot;
    } desc_t;

    // Completion record
    typedef struct packed {
      logic [TAG_W-1:0] tag;
      pfc_status_t      status;
      logic [31:0]      steps;      // steps sent or decoded, tail included
      logic [31:0]      corrected;  // decoder only
      logic [31:0]      unsat;      // decoder only
    } cmpl_t;

    // Per-step context from pfc_sched
    typedef struct packed {
      logic [TAG_W-1:0]    tag;
      logic [RECORD_W-1:0] record;       // completion entry reserved for the frame
      logic                slot;
      pfc_rate_e           rate;
      logic [1:0]          punct_index;  // step within the frame modulo the pattern period
      logic [PHASE_W-1:0]  phase;
      logic [PERIOD_W-1:0] period;       // periods since the fresh start, modulo 128
      logic [M_W-1:0]      since;        // steps since the fresh start, saturating at m_max
      logic [PROC_W-1:0]   active;       // active processors, sampled at the fresh start
      logic [OFS_W-1:0]    offset;       // min-sum offset, sampled at the fresh start
      logic                erase;        // masked edges are erasures after a broken chain
      logic                fresh;        // first step of a chain
      logic                first;        // first step of a frame
      logic                last_data;    // last information step of a frame
      logic                last;         // last step of a frame, tail included
      logic                tail;         // termination step
      logic                term;         // frame is terminated
    } ctx_t;

    // Encoder input step
    typedef struct packed {
      ctx_t       ctx;
      logic       marker;
      lane_bits_t u;       // zero on tail and fill steps
    } enc_step_t;

    // Encoder output step
    typedef struct packed {
      ctx_t       ctx;
      logic       marker;
      logic       term_fail;  // valid on the last tail step
      lane_bits_t u;
      lane_bits_t v;
    } code_step_t;

    // Depunctured decoder input step
    typedef struct packed {
      ctx_t              ctx;
      logic              marker;
      logic [WAIT_W-1:0] wait_cycles;  // slot minus arrival
      lane_llr_t         llr_u;
      lane_llr_t         llr_v;
    } llr_step_t;

    // Decoded step
    typedef struct packed {
      ctx_t              ctx;
      logic              marker;
      logic [WAIT_W-1:0] wait_cycles;
      lane_bits_t        hard_u;
      lane_bits_t        hard_v;
      lane_llr_t         llr_u;        // channel values, for the corrected-bit count
      lane_llr_t         llr_v;
    } dec_step_t;
  endclass
  // verilator lint_on DECLFILENAME

endpackage
