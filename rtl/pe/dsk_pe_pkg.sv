// =============================================================================
// dsk_pe_pkg.sv : lane timing constants and helper functions
// =============================================================================

package dsk_pe_pkg;

  import dsk_pkg::*;

  // ---------------------------------------------------------------------------
  // Lane pipeline
  // ---------------------------------------------------------------------------
  // Beat registers r1 to r12. r0 is the cluster issue register.
  localparam int unsigned READ_STAGE = 5;  // accumulator read from r5
  localparam int unsigned ACC_STAGE = 7;  // accumulator data meets r7
  localparam int unsigned LANE_STAGES = 12;  // result in r12
  localparam int unsigned L_ADD = LANE_STAGES - READ_STAGE;

  // Same-line distance. The addend enters the adder at r8, and a result in
  // r12 or the cycle after is forwarded there, so two beats on one line
  // need only the adder's own latency between their reads.
  localparam int unsigned SAME_LINE_DIST = LANE_STAGES - ACC_STAGE;
  localparam int unsigned FWD_TAPS = L_ADD - SAME_LINE_DIST;

  localparam int unsigned EXP_W = 12;  // signed product exponents
  localparam int unsigned MUL_W = 12;  // one multiplier block port
  localparam int unsigned N_BLOCKS = 4;  // 12 x 12 blocks per lane
  localparam int unsigned FP_PROD = 2;  // float products per lane
  localparam int unsigned PRE_W = 28;  // dot2 pre-add window
  localparam int unsigned SUM_W = 52;  // final add window

  // Multiplier blocks: LL, LH, HL, HH of the 24 x 24 product
  localparam int unsigned BLK_LL = 0;
  localparam int unsigned BLK_LH = 1;
  localparam int unsigned BLK_HL = 2;
  localparam int unsigned BLK_HH = 3;

  typedef logic signed [EXP_W-1:0] exp_t;

  // Products of one operation
  localparam int unsigned PROD_W = $clog2(MAX_PROD);

  // Row reads of one MAC operation, queued for the request generator
  typedef struct packed {
    logic                          wpar;
    logic [MAX_PROD-1:0][ID_W-1:0] key;
    logic [MAX_PROD-1:0]           mask;
  } fetch_job_t;

  // Beats of one MAC operation: up to MAX_PROD products of LPR_W lines
  localparam int unsigned BEAT_W = LPR_W + 2;

  // One entry of the cluster's operation buffer. The kind and slot lead,
  // because the top-level testbench reads both from the buffer's top bits.
  typedef struct packed {
    dsk_op_kind_e        kind;
    logic [SLOT_W-1:0]   slot;
    logic [MAX_PROD-1:0] valid;
    logic [PROD_W:0]     n_valid;
    logic [BEAT_W-1:0]   length;
    logic [VAL_W-1:0]    value;
    logic [KEY_W-1:0]    okey;
    logic [WIN_W-1:0]    window;
    logic [WIN_W-1:0]    first_window;
    logic                last;
  } issue_op_t;

  // Special-value summary that rides beside a partial result
  typedef struct packed {
    logic nan;
    logic infinity;
    logic infinity_sign;
  } special_t;

  localparam logic [31:0] QNAN = 32'h7FC0_0000;
  localparam logic [30:0] INF_MAG = 31'h7F80_0000;

  // ---------------------------------------------------------------------------
  // Leading zeros of a left-aligned 64-bit field, 64 for zero
  // ---------------------------------------------------------------------------
  function automatic logic [6:0] lzc64(input logic [63:0] value);
    logic [6:0] count;
    logic       found;
    count = 7'd64;
    found = 1'b0;
    for (int i = 63; i >= 0; i--) begin
      if (!found && value[i]) begin
        count = 7'(63 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Lowest product of mask at or above index from, MAX_PROD for none
  // ---------------------------------------------------------------------------
  function automatic logic [PROD_W:0] next_product(input logic [MAX_PROD-1:0] mask,
                                                   input logic [PROD_W:0] from);
    logic [PROD_W:0] found;
    found = (PROD_W + 1)'(MAX_PROD);
    for (int p = MAX_PROD - 1; p >= 0; p--) begin
      if (mask[p] && ((PROD_W + 1)'(p) >= from)) begin
        found = (PROD_W + 1)'(p);
      end
    end
    return found;
  endfunction

endpackage
