// =============================================================================
// dsk_pkg.sv : shared types, sizes and codes
// =============================================================================

package dsk_pkg;

  // Each unit uses a subset of these constants.
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned KEY_W        = 48;
  localparam int unsigned IDX_W        = 32;
  localparam int unsigned ADDR_W       = 64;
  localparam int unsigned LINE_W       = 512;
  localparam int unsigned LINE_BYTES   = 64;
  localparam int unsigned WORD_W       = 32;
  localparam int unsigned LANES        = 16;
  localparam int unsigned MAX_ORDER    = 6;
  localparam int unsigned K_W          = 10;
  localparam int unsigned NNZ_W        = 32;
  localparam int unsigned VAL_W        = 32;
  localparam int unsigned MAX_PROD     = 4;
  localparam int unsigned MAX_CLUSTERS = 8;
  localparam int unsigned CL_W         = 3;

  // Window ids and counts are sized for the largest window.
  localparam int unsigned ID_W         = 11;
  localparam int unsigned CNT_W        = 12;
  localparam int unsigned WIN_W        = 16;

  // Row sizes in 64-byte lines (1 to 32)
  localparam int unsigned LPR_W        = 6;
  localparam int unsigned LINE_IDX_W   = 5;

  // Accumulator lines per cluster and row-cache lines, largest build
  localparam int unsigned SLOT_W       = 9;
  localparam int unsigned RC_LINE_W    = 12;

  localparam int unsigned GEN_W        = 8;

  // Fixed read latencies across unit boundaries, in cycles
  localparam int unsigned WIN_RD_LAT   = 2;
  localparam int unsigned LIST_RD_LAT  = 2;
  localparam int unsigned ACC_RD_LAT   = 2;
  localparam int unsigned L_ADD_MAX    = 8;

  // Row-cache requests a cluster may have outstanding
  localparam int unsigned RC_CREDITS   = 8;
  // B lines the row cache still owes a window: fetched, up to 32 MSHRs of
  // 32 lines, and still to fetch, up to the 4,096 lines of the store
  localparam int unsigned OWED_W       = 11;
  localparam int unsigned AHEAD_W      = 13;
  localparam int unsigned RES_RD_LAT   = 2;

  // AXI
  localparam int unsigned AXI_ID_W     = 6;
  localparam int unsigned LEN_W        = 6;
  localparam int unsigned TAG_W        = 8;
  localparam int unsigned STRB_W       = 64;

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FMT_FP32 = 3'd0,
    FMT_BF16 = 3'd1,
    FMT_FP16 = 3'd2,
    FMT_E4M3 = 3'd3,
    FMT_E5M2 = 3'd4,
    FMT_INT8 = 3'd5
  } dsk_fmt_e;

  typedef enum logic [3:0] {
    CAUSE_NONE  = 4'd0,
    CAUSE_DESC  = 4'd1,
    CAUSE_INDEX = 4'd2,
    CAUSE_RDERR = 4'd3,
    CAUSE_WRERR = 4'd4,
    CAUSE_ABORT = 4'd5
  } dsk_cause_e;

  // Descriptor field that failed its check
  typedef enum logic [7:0] {
    FIELD_NONE     = 8'd0,
    FIELD_ORDER    = 8'd1,
    FIELD_CMASK    = 8'd2,
    FIELD_EXTENT   = 8'd3,
    FIELD_KEYWIDTH = 8'd4,
    FIELD_K        = 8'd5,
    FIELD_FORMAT   = 8'd6,
    FIELD_ALIGN    = 8'd7,
    FIELD_STRIDE   = 8'd8,
    FIELD_ADDR     = 8'd9,
    FIELD_OVERLAP  = 8'd10
  } dsk_field_e;

  // Read streams of dsk_axi
  localparam int unsigned N_RD_STREAMS = 4;
  localparam int unsigned RD_DESC      = 0;
  localparam int unsigned RD_COORD     = 1;
  localparam int unsigned RD_ROW       = 2;
  localparam int unsigned RD_MERGE     = 3;

  // Write streams of dsk_axi
  localparam int unsigned N_WR_STREAMS = 2;
  localparam int unsigned WR_MERGE     = 0;
  localparam int unsigned WR_STATUS    = 1;

  // Error detail stream codes: reads 0 to 3, writes 4 and 5
  localparam logic [7:0] STREAM_WR_BASE = 8'd4;

  typedef enum logic [2:0] {
    CLOSE_NNZ  = 3'd0,
    CLOSE_BCAP = 3'd1,
    CLOSE_CCAP = 3'd2,
    CLOSE_HASH = 3'd3,
    CLOSE_END  = 3'd4
  } dsk_close_e;

  typedef enum logic [1:0] {
    OP_MAC   = 2'd0,
    OP_WEND  = 2'd1,
    OP_DRAIN = 2'd2,
    OP_MARK  = 2'd3
  } dsk_op_kind_e;

  // State of one cluster in one cycle, for the lane-idle counters
  typedef enum logic [2:0] {
    CL_BUSY  = 3'd0,
    CL_EMPTY = 3'd1,
    CL_WAITB = 3'd2,
    CL_HOLD  = 3'd3,
    CL_DRAIN = 3'd4,
    CL_SLOT  = 3'd5
  } dsk_cl_state_e;

  // ---------------------------------------------------------------------------
  // Descriptor layout, byte offsets within the 128-byte ring entry
  // ---------------------------------------------------------------------------
  localparam int unsigned DESC_BYTES      = 128;
  localparam int unsigned DESC_OFS_ORDER  = 'h00;
  localparam int unsigned DESC_OFS_FMT    = 'h01;
  localparam int unsigned DESC_OFS_CMASK  = 'h02;
  localparam int unsigned DESC_OFS_K      = 'h04;
  localparam int unsigned DESC_OFS_NNZ    = 'h08;
  localparam int unsigned DESC_OFS_STATUS = 'h0C;
  localparam int unsigned DESC_OFS_EXTENT = 'h10;
  localparam int unsigned DESC_OFS_VAL    = 'h28;
  localparam int unsigned DESC_OFS_BBASE  = 'h30;
  localparam int unsigned DESC_OFS_BSTR   = 'h38;
  localparam int unsigned DESC_OFS_CBASE  = 'h40;
  localparam int unsigned DESC_OFS_CSTR   = 'h48;
  localparam int unsigned DESC_OFS_IDX    = 'h50;
  localparam int unsigned RING_ENTRIES    = 64;

  // ---------------------------------------------------------------------------
  // CSR map, byte offsets
  // ---------------------------------------------------------------------------
  localparam logic [11:0] CSR_ID          = 12'h000;
  localparam logic [11:0] CSR_VERSION     = 12'h004;
  localparam logic [11:0] CSR_CTRL        = 12'h008;
  localparam logic [11:0] CSR_STATUS      = 12'h00C;
  localparam logic [11:0] CSR_RING_LO     = 12'h010;
  localparam logic [11:0] CSR_RING_HI     = 12'h014;
  localparam logic [11:0] CSR_RING_HEAD   = 12'h018;
  localparam logic [11:0] CSR_RING_TAIL   = 12'h01C;
  localparam logic [11:0] CSR_IRQ_STATUS  = 12'h020;
  localparam logic [11:0] CSR_IRQ_ENABLE  = 12'h024;
  localparam logic [11:0] CSR_ERR_CAUSE   = 12'h030;
  localparam logic [11:0] CSR_ERR_ADDR_LO = 12'h034;
  localparam logic [11:0] CSR_ERR_ADDR_HI = 12'h038;
  localparam logic [11:0] CSR_ERR_NNZ     = 12'h03C;
  localparam logic [11:0] CSR_PART_ALPHA  = 12'h040;
  localparam logic [11:0] CSR_PART_LCUT   = 12'h044;
  localparam logic [11:0] CSR_PART_LBAL   = 12'h048;
  localparam logic [11:0] CSR_PART_BUDGET = 12'h04C;
  localparam logic [11:0] CSR_PART_CAP    = 12'h050;
  localparam logic [11:0] CSR_PART_CTRL   = 12'h054;
  localparam logic [11:0] CSR_PART_MOVE   = 12'h058;
  localparam logic [11:0] CSR_WIN_CTRL    = 12'h05C;
  localparam logic [11:0] CSR_CNT_BASE    = 12'h100;

  localparam logic [31:0] ID_VALUE        = 32'h4453_4B54;
  localparam logic [31:0] VERSION_VALUE   = 32'h0001_0000;

  // Performance counters, 64 bits each at CSR_CNT_BASE + 8 x index
  typedef enum logic [4:0] {
    CNT_CYCLES       = 5'd0,
    CNT_ACTIVE       = 5'd1,
    CNT_LANE_BUSY    = 5'd2,
    CNT_B_ROWS       = 5'd3,
    CNT_B_LINES      = 5'd4,
    CNT_WIN_KEYS     = 5'd5,
    CNT_WINDOWS      = 5'd6,
    CNT_CLOSE_NNZ    = 5'd7,
    CNT_CLOSE_BCAP   = 5'd8,
    CNT_CLOSE_CCAP   = 5'd9,
    CNT_CLOSE_HASH   = 5'd10,
    CNT_STALL_COORD  = 5'd11,
    CNT_STALL_QUEUE  = 5'd12,
    CNT_STALL_SLOT   = 5'd13,
    CNT_STALL_ROW    = 5'd14,
    CNT_STALL_DRAIN  = 5'd15,
    CNT_MERGES       = 5'd16,
    CNT_RD_BEATS     = 5'd17,
    CNT_IDLE_WINDOW  = 5'd18,
    CNT_IDLE_TAIL    = 5'd19,
    CNT_IDLE_BLINE   = 5'd20,
    CNT_IDLE_HOLD    = 5'd21,
    CNT_IDLE_DRAIN   = 5'd22,
    CNT_C_EVICT      = 5'd23,
    CNT_C_MOVE       = 5'd24,
    CNT_IDLE_SLOT    = 5'd25
  } dsk_cnt_e;
  localparam int unsigned N_COUNTERS = 26;

  // ---------------------------------------------------------------------------
  // Job configuration, decoded once per job by dsk_cmd
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0]                          order;
    logic [MAX_ORDER-1:0]                cmask;
    dsk_fmt_e                            fmt;
    logic [K_W-1:0]                      k;
    logic [NNZ_W-1:0]                    nnz;
    logic [MAX_ORDER-1:0][IDX_W-1:0]     extent;
    logic [MAX_ORDER-1:0][ADDR_W-1:0]    idx_base;
    logic [ADDR_W-1:0]                   val_base;
    logic [ADDR_W-1:0]                   b_base;
    logic [ADDR_W-1:0]                   b_stride;
    logic [ADDR_W-1:0]                   c_base;
    logic [ADDR_W-1:0]                   c_stride;
    logic [ADDR_W-1:0]                   desc_addr;
    // Place value of each mode within its own key, zero above the order
    logic [MAX_ORDER-1:0][KEY_W-1:0]     place;
    logic [1:0]                          val_bytes_log2;
    logic [1:0]                          prod_log2;
    logic [LPR_W-1:0]                    b_lines;
    logic [LPR_W-1:0]                    c_lines;
    logic [RC_LINE_W:0]                  b_rows_cap;
    logic [SLOT_W:0]                     c_rows_cap;
    // Per-cluster C-row level of a window, floor(c_rows_cap x C_LEVEL / 8)
    logic [SLOT_W:0]                     c_rows_level;
  } dsk_job_cfg_t;

  // Partition registers
  typedef struct packed {
    logic [15:0] alpha;
    logic [15:0] lambda_cut;
    logic [15:0] lambda_bal;
    logic [15:0] budget;
    logic [15:0] cap;
    logic        yield_en;
    logic [15:0] move_cost;
  } dsk_part_regs_t;

  localparam logic [15:0] PART_ALPHA_RST  = 16'h0100;
  localparam logic [15:0] PART_LCUT_RST   = 16'h0100;
  localparam logic [15:0] PART_LBAL_RST   = 16'h0004;
  localparam logic [15:0] PART_BUDGET_RST = 16'h2000;
  localparam logic [15:0] PART_CAP_RST    = 16'h0126;
  localparam logic [15:0] PART_MOVE_RST   = 16'h0400;
  localparam logic [3:0]  C_LEVEL_RST     = 4'd4;

  // ---------------------------------------------------------------------------
  // dsk_coord to dsk_window
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [KEY_W-1:0] ckey;
    logic [KEY_W-1:0] okey;
    logic [VAL_W-1:0] value;
    logic [NNZ_W-1:0] seq;
    logic             last;
  } dsk_nz_t;

  // ---------------------------------------------------------------------------
  // Window buffer contents and hand-over
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             buf_sel;
    logic [WIN_W-1:0] window;
    logic [CNT_W-1:0] nnz;
    logic [CNT_W-1:0] nrows;
    logic [CNT_W-1:0] nkeys;
    dsk_close_e       cause;
    logic             last;
    logic             has_prev;
  } dsk_win_info_t;

  typedef struct packed {
    logic [KEY_W-1:0] ckey;
    logic [CNT_W-1:0] degree;
  } dsk_key_info_t;

  typedef struct packed {
    logic            buf_sel;
    logic [ID_W-1:0] addr;
  } dsk_win_rd_t;

  // Record tap of dsk_window, one record per cycle as it is inserted. The
  // row fields (okey, carry, prev_row) are those of the record's row and
  // are meaningful on every record, so a reader can take them from the
  // record that opens the row (row_link clear).
  typedef struct packed {
    logic             buf_sel;
    logic [ID_W-1:0]  index;
    logic [ID_W-1:0]  row_id;
    logic [ID_W-1:0]  key_id;
    logic [VAL_W-1:0] value;
    logic             row_link;
    logic [ID_W-1:0]  row_tail;
    logic             key_link;
    logic [ID_W-1:0]  key_tail;
    logic [KEY_W-1:0] okey;
    logic             carry;
    logic [ID_W-1:0]  prev_row;
  } dsk_tap_t;

  // ---------------------------------------------------------------------------
  // dsk_part to dsk_sched
  // ---------------------------------------------------------------------------
  typedef struct packed {
    dsk_win_info_t                      win;
    logic [MAX_CLUSTERS-1:0][SLOT_W:0]  rows;
    logic [MAX_CLUSTERS-1:0][SLOT_W:0]  carried;
    // Rows of this window that leave a cluster where they are resident
    logic [MAX_CLUSTERS-1:0][SLOT_W:0]  leaving;
  } dsk_part_out_t;

  typedef struct packed {
    logic            buf_sel;
    logic            leave;
    logic [CL_W-1:0] cluster;
    logic [SLOT_W-1:0] index;
  } dsk_list_rd_t;

  // ---------------------------------------------------------------------------
  // dsk_rowcache to dsk_part: B lines owed to one window parity
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [AHEAD_W-1:0] ahead;
    logic [OWED_W-1:0]  fetched;
  } dsk_owed_t;

  // ---------------------------------------------------------------------------
  // dsk_sched to dsk_rowcache: keys of a window entering the compute side
  // ---------------------------------------------------------------------------
  // A beat carries KEY_LANES consecutive key ids from an even key_id, lane l
  // holding key_id + l. Lane 0 is valid on every beat, and a window of an
  // odd key count ends on a beat with lane 1 clear.
  localparam int unsigned KEY_LANES = 2;

  typedef struct packed {
    logic             valid;
    logic [KEY_W-1:0] ckey;
    logic [CNT_W-1:0] degree;
  } dsk_key_lane_t;

  typedef struct packed {
    logic                          wpar;
    logic [ID_W-1:0]               key_id;
    dsk_key_lane_t [KEY_LANES-1:0] lane;
    logic                          last;
  } dsk_win_key_t;

  // ---------------------------------------------------------------------------
  // dsk_sched to dsk_pe: one operation-queue entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    dsk_op_kind_e                     kind;
    logic                             wpar;
    logic [WIN_W-1:0]                 window;
    logic [SLOT_W-1:0]                slot;
    logic [MAX_PROD-1:0]              valid;
    logic [VAL_W-1:0]                 value;
    logic [MAX_PROD-1:0][ID_W-1:0]    key_id;
    logic [KEY_W-1:0]                 okey;
    logic [WIN_W-1:0]                 first_window;
    logic                             last;
  } dsk_op_t;

  // ---------------------------------------------------------------------------
  // dsk_pe to dsk_rowcache, one request per B line
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  wpar;
    logic [ID_W-1:0]       key_id;
    logic [LINE_IDX_W-1:0] line;
    logic                  last_use;
  } dsk_rc_req_t;

  // ---------------------------------------------------------------------------
  // dsk_pe to dsk_acc
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SLOT_W-1:0] line;
    logic [LINE_W-1:0] data;
  } dsk_acc_wr_t;

  typedef struct packed {
    logic              mark;
    logic [SLOT_W-1:0] slot;
    logic [KEY_W-1:0]  okey;
    logic [WIN_W-1:0]  window;
    logic [WIN_W-1:0]  first_window;
    logic              last;
  } dsk_drain_req_t;

  // ---------------------------------------------------------------------------
  // dsk_acc to dsk_wb, one line of a drained row or a window mark
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  mark;
    logic [CL_W-1:0]       cluster;
    logic [KEY_W-1:0]      okey;
    logic [WIN_W-1:0]      window;
    logic [WIN_W-1:0]      first_window;
    logic [LINE_IDX_W-1:0] line;
    logic                  last;
    logic [LINE_W-1:0]     data;
  } dsk_drain_t;

  // ---------------------------------------------------------------------------
  // dsk_axi client side
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
    logic [TAG_W-1:0]  tag;
  } dsk_mreq_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [LEN_W-1:0]  beat;
    logic              last;
    logic              err;
    logic [LINE_W-1:0] data;
  } dsk_rrsp_t;

  typedef struct packed {
    logic [LINE_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } dsk_wdat_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             err;
  } dsk_wrsp_t;

  typedef struct packed {
    logic              write;
    logic [1:0]        stream;
    logic [1:0]        resp;
    logic [ADDR_W-1:0] addr;
  } dsk_axi_err_t;

  // ---------------------------------------------------------------------------
  // Performance events into dsk_cmd, one cycle each
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   issue;
    logic [7:0]             lane_busy;
    logic                   row_fetch;
    logic [LPR_W-1:0]       line_fetch;
    logic                   win_close;
    dsk_close_e             close_cause;
    logic [CNT_W-1:0]       win_keys;
    logic                   stall_coord;
    logic                   stall_queue;
    logic                   stall_slot;
    logic                   stall_row;
    logic                   stall_drain;
    logic                   merge_write;
    logic                   rd_beat;
    logic                   c_evict;
    logic                   c_move;
    dsk_cl_state_e [MAX_CLUSTERS-1:0] cl_state;
  } dsk_perf_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
