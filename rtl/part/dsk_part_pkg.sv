// =============================================================================
// dsk_part_pkg.sv : partitioner types, status and phase codes
// =============================================================================

package dsk_part_pkg;

  import dsk_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned PCYC_W = 16;
  localparam int unsigned LOAD_W = CNT_W;
  localparam int unsigned ROOM_W = SLOT_W + 1;
  localparam int unsigned CAP_W = 20;
  localparam int unsigned TIME_W = 20;
  localparam int unsigned BACK_W = 16;
  localparam int unsigned EDGE_W = 24;
  localparam int unsigned ISSUE_W = 3;

  // Gain terms, all exact
  localparam int unsigned EW_W = 17;
  localparam int unsigned HDIFF_W = CNT_W + 1;
  localparam int unsigned DELTA_W = CNT_W + 2;
  localparam int unsigned EWH_W = 30;
  localparam int unsigned LBD_W = 28;
  localparam int unsigned BAL_W = 43;
  localparam int unsigned EFF_W = 45;
  localparam int unsigned SLACK_W = CNT_W + 1;
  localparam int unsigned SLACK_MAX = (1 << SLACK_W) - 1;

  // ---------------------------------------------------------------------------
  // Phases and stop codes
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    PH_IDLE      = 4'd0,
    PH_BUILD     = 4'd1,
    PH_SCATTER   = 4'd2,
    PH_SEED_ROWS = 4'd3,
    PH_SEED_KEY  = 4'd4,
    PH_SEED_ROW  = 4'd5,
    PH_LEFT      = 4'd6,
    PH_REF_KEY   = 4'd7,
    PH_REF_ROW   = 4'd8,
    PH_OUT       = 4'd9,
    PH_OFFER     = 4'd10
  } dsk_part_phase_e;

  typedef enum logic [2:0] {
    STOP_NONE     = 3'd0,
    STOP_BUDGET   = 3'd1,
    STOP_NO_GAIN  = 3'd2,
    STOP_DEADLINE = 3'd3,
    STOP_HANDOVER = 3'd4,
    STOP_YIELD    = 3'd5,
    STOP_FLUSH    = 3'd6
  } dsk_part_stop_e;

  // Pass kinds of the edge-pass engine
  typedef enum logic [1:0] {
    PASS_SEED_KEY = 2'd0,
    PASS_SEED_ROW = 2'd1,
    PASS_REF_KEY  = 2'd2,
    PASS_REF_ROW  = 2'd3
  } dsk_part_pass_e;

  // ---------------------------------------------------------------------------
  // Copy entries
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ID_W-1:0] row;
    logic [ID_W-1:0] key;
    logic [ID_W-1:0] row_rank;
    logic [ID_W-1:0] key_rank;
  } dsk_part_rec_t;

  typedef struct packed {
    logic [CNT_W-1:0] degree;
    logic             carry;
    logic [ID_W-1:0]  prev_row;
    logic             hit;
    logic [CL_W-1:0]  cluster;
  } dsk_part_row_t;

  // One run entry: the vertex of the run and its neighbour
  typedef struct packed {
    logic [ID_W-1:0] vertex;
    logic [ID_W-1:0] other;
  } dsk_part_run_t;

  typedef struct packed {
    logic            placed;
    logic [CL_W-1:0] cluster;
    logic            aff_valid;
    logic [CL_W-1:0] aff;
    logic            carried;
  } dsk_part_place_t;

  typedef struct packed {
    logic            valid;
    logic [CL_W-1:0] cluster;
  } dsk_part_home_t;

  // A heavy row kept by the load for the seed
  typedef struct packed {
    logic             valid;
    logic [ID_W-1:0]  row;
    logic [CNT_W-1:0] degree;
    logic             carried;
    logic [CL_W-1:0]  aff;
  } dsk_part_top_t;

  // ---------------------------------------------------------------------------
  // Status of a partitioned window
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PCYC_W-1:0] build_cycles;
    logic [PCYC_W-1:0] scatter_cycles;
    logic [PCYC_W-1:0] seed_cycles;
    logic [PCYC_W-1:0] left_cycles;
    logic [PCYC_W-1:0] refine_cycles;
    logic [PCYC_W-1:0] out_cycles;
    logic [PCYC_W-1:0] pass_cycles;
    logic [7:0]        seed_levels;
    logic [7:0]        refine_passes;
    logic [PCYC_W-1:0] row_moves;
    logic [PCYC_W-1:0] key_moves;
    logic [EDGE_W-1:0] edges;
    logic [TIME_W-1:0] deadline;
    dsk_part_stop_e    stop;
  } dsk_part_stat_t;

  // ---------------------------------------------------------------------------
  // Balanced trees over lanes
  // ---------------------------------------------------------------------------
  // Sums are formed pairwise so that eight lanes take three adder levels
  // rather than a chain of seven. Unused inputs are zero. The width is the
  // most clusters that CL_W allows, which keeps the product dsk_part_pass
  // within the loop-unroll limit of the synthesis front end.
  localparam int unsigned TREE_N = 1 << CL_W;

  function automatic logic [4:0] count_ones(input logic [TREE_N-1:0] bits);
    logic [TREE_N-1:0][4:0] node;
    for (int i = 0; i < int'(TREE_N); i++) begin
      node[i] = 5'(bits[i]);
    end
    for (int span = 1; span < int'(TREE_N); span = span * 2) begin
      for (int i = 0; i + span < int'(TREE_N); i = i + 2 * span) begin
        node[i] = node[i] + node[i+span];
      end
    end
    return node[0];
  endfunction

  function automatic logic [CAP_W-1:0] sum_tree(input logic [TREE_N-1:0][CAP_W-1:0] term);
    logic [TREE_N-1:0][CAP_W-1:0] node;
    node = term;
    for (int span = 1; span < int'(TREE_N); span = span * 2) begin
      for (int i = 0; i + span < int'(TREE_N); i = i + 2 * span) begin
        node[i] = node[i] + node[i+span];
      end
    end
    return node[0];
  endfunction

  function automatic logic [CNT_W-1:0] sum_count(input logic [TREE_N-1:0][CNT_W-1:0] term);
    logic [TREE_N-1:0][CNT_W-1:0] node;
    node = term;
    for (int span = 1; span < int'(TREE_N); span = span * 2) begin
      for (int i = 0; i + span < int'(TREE_N); i = i + 2 * span) begin
        node[i] = node[i] + node[i+span];
      end
    end
    return node[0];
  endfunction

endpackage
