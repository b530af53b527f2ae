// One leap-ahead step of the selectable PRBS: the next LANES bits and the state after them.
module pfc_prbs_step #(
    parameter int unsigned LANES = 32
) (
    input  logic [      1:0] sel,
    input  logic             load,       // start a frame from seed and tag
    input  logic [     30:0] seed,
    input  logic [     15:0] tag,
    input  logic [     30:0] state,
    output logic [LANES-1:0] bits,
    output logic [     30:0] next_state
);

  localparam int unsigned STATE_W = 31;
  localparam int unsigned WINDOW_W = LANES + STATE_W;

  typedef logic [WINDOW_W-1:0] window_t;

  // Sequence bits b(0..WINDOW_W-1) of x^n + x^m + 1 from the first n bits
  function automatic window_t unroll(input logic [STATE_W-1:0] start, input int unsigned n,
                                     input int unsigned m);
    window_t window;
    window = '0;
    for (int unsigned k = 0; k < WINDOW_W; k++) begin
      if (k < n) begin
        window[k] = start[k];
      end else begin
        window[k] = window[k-n] ^ window[k-m];
      end
    end
    return window;
  endfunction

  // FRAME START STATE
  logic [STATE_W-1:0] mixed;
  logic [STATE_W-1:0] masked;
  logic [STATE_W-1:0] seeded;
  logic [STATE_W-1:0] start;

  assign mixed = seed ^ {tag[14:0], 16'h0000} ^ {15'h0000, tag};

  always_comb begin
    unique case (sel)
      2'd0: masked = {24'h0, mixed[6:0]};
      2'd1: masked = {16'h0, mixed[14:0]};
      2'd2: masked = {8'h0, mixed[22:0]};
      default: masked = mixed;
    endcase
  end

  assign seeded = (masked == '0) ? STATE_W'(1) : masked;
  assign start  = load ? seeded : state;

  // LEAP AHEAD
  window_t window;

  always_comb begin
    unique case (sel)
      2'd0: window = unroll(start, 7, 6);
      2'd1: window = unroll(start, 15, 14);
      2'd2: window = unroll(start, 23, 18);
      default: window = unroll(start, 31, 28);
    endcase
  end

  assign bits = window[LANES-1:0];

  always_comb begin
    unique case (sel)
      2'd0: next_state = {24'h0, window[LANES+:7]};
      2'd1: next_state = {16'h0, window[LANES+:15]};
      2'd2: next_state = {8'h0, window[LANES+:23]};
      default: next_state = window[LANES+:31];
    endcase
  end

endmodule
