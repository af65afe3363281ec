// =============================================================================
// dsk_part_engine.sv : partition phases, placement and cluster counters
// =============================================================================

module dsk_part_engine
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    localparam int unsigned CL_IDX_W   = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1,
    localparam int unsigned WIN_IDX_W  = $clog2(WINDOW_NNZ),
    localparam int unsigned ROOM_W     = SLOT_W + 1,
    localparam int unsigned CAP_W      = 20,
    localparam int unsigned KINFO_W    = WIN_IDX_W + CNT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_stop,

    // window constants, stable from i_start to the next i_start
    input logic                              i_start,
    input logic [     CNT_W-1:0]             i_nrows,
    input logic [     CNT_W-1:0]             i_nkeys,
    input logic [     CNT_W-1:0]             i_share,
    input logic [     CAP_W-1:0]             i_capload,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_room,
    input logic [    ROOM_W-1:0]             i_rows_cap,
    input logic [          16:0]             i_edge_weight,
    input logic [          15:0]             i_lambda_bal,
    input logic [          15:0]             i_move_cost,
    input logic [          15:0]             i_budget,
    input logic                              i_yield_en,
    input logic                              i_compute_waiting,
    input logic                              i_deadline,

    // record tap, either buffer
    input logic                 i_buf_sel,
    input logic                 i_tap_we,
    input logic                 i_tap_buf,
    input logic [WIN_IDX_W-1:0] i_tap_index,
    input logic [WIN_IDX_W-1:0] i_tap_row_id,
    input logic [WIN_IDX_W-1:0] i_tap_key_id,
    input logic                 i_tap_link,
    input logic [WIN_IDX_W-1:0] i_tap_tail,
    input logic                 i_tap_key_link,
    input logic [WIN_IDX_W-1:0] i_tap_key_tail,

    // load: keys two per cycle, rows one per cycle
    input logic [           1:0]                i_key_we,
    input logic [           1:0][WIN_IDX_W-1:0] i_key_waddr,
    input logic [           1:0][  KINFO_W-1:0] i_key_wdata,
    input logic                                 i_row_valid,
    input logic [ WIN_IDX_W-1:0]                i_row_id,
    input logic [ WIN_IDX_W-1:0]                i_row_head,
    input logic [     CNT_W-1:0]                i_row_degree,
    input logic                                 i_row_carried,
    input logic                                 i_row_aff_valid,
    input logic [  CL_IDX_W-1:0]                i_row_aff,
    input logic [N_CLUSTERS-1:0]                i_row_aff_hot,
    input logic [N_CLUSTERS-1:0]                i_row_seed_ok,
    input logic                                 i_load_done,

    // placement reads for the output pass, one-cycle latency
    input  logic                 i_out_rd_en,
    input  logic [WIN_IDX_W-1:0] i_out_rd_row,
    output logic [ CL_IDX_W-1:0] o_out_cluster,
    output logic                 o_out_aff_valid,
    output logic [ CL_IDX_W-1:0] o_out_aff,

    output logic                              o_done,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_rows,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_kept,
    output logic [N_CLUSTERS-1:0][ CNT_W-1:0] o_load,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_used,
    output logic [       CNT_W:0]             o_pending,
    output logic                              o_seed_active,
    output logic                              o_refine_active,
    output logic [          15:0]             o_moves
);
  localparam int unsigned LIST_DEPTH = ((1 << SLOT_W) < WINDOW_NNZ) ? (1 << SLOT_W) : WINDOW_NNZ;
  localparam int unsigned LIST_IDX_W = $clog2(LIST_DEPTH);
  localparam int unsigned QUEUE_IDX_W = $clog2((1 << CL_IDX_W) * LIST_DEPTH);
  localparam int unsigned PLACE_W = 1 + CL_IDX_W;

  typedef enum logic [2:0] {
    E_IDLE,
    E_LOAD,
    E_SEED,
    E_LEFT,
    E_REFINE,
    E_DONE
  } phase_e;

  // ---------------------------------------------------------------------------
  // Phase and cluster state
  // ---------------------------------------------------------------------------
  phase_e                                  phase_r;
  logic   [ N_CLUSTERS-1:0][    CNT_W-1:0] load_r;
  logic   [ N_CLUSTERS-1:0][   ROOM_W-1:0] count_r;
  logic   [ N_CLUSTERS-1:0][   ROOM_W-1:0] used_r;
  logic   [ N_CLUSTERS-1:0][   ROOM_W-1:0] kept_r;
  logic                                    start_take;
  logic                                    seed_enter;
  logic                                    seed_done;
  logic                                    left_done;
  logic                                    refine_done;

  // One placement per cycle: load rows, seed rows, leftover rows and moves
  logic                                    place_we;
  logic   [  WIN_IDX_W-1:0]                place_row;
  logic   [   CL_IDX_W-1:0]                place_to;
  logic                                    place_valid;
  logic                                    place_from_valid;
  logic   [   CL_IDX_W-1:0]                place_from;
  logic   [      CNT_W-1:0]                place_degree;
  logic                                    place_carried;
  logic                                    place_aff_valid;
  logic   [   CL_IDX_W-1:0]                place_aff;
  logic                                    place_queue;
  logic   [ LIST_IDX_W-1:0]                queue_index;

  // ---------------------------------------------------------------------------
  // Arrays and chain walker
  // ---------------------------------------------------------------------------
  logic                                    rinfo_re;
  logic   [  WIN_IDX_W-1:0]                rinfo_raddr;
  logic                                    kinfo_re;
  logic   [  WIN_IDX_W-1:0]                kinfo_raddr;
  logic                                    home_re;
  logic   [  WIN_IDX_W-1:0]                home_raddr;
  logic   [            1:0]                home_we;
  logic   [            1:0][WIN_IDX_W-1:0] home_waddr;
  logic   [            1:0][  PLACE_W-1:0] home_wdata;
  logic                                    plc_re;
  logic   [  WIN_IDX_W-1:0]                plc_raddr;
  logic                                    queue_re;
  logic   [QUEUE_IDX_W-1:0]                queue_raddr;
  logic   [  WIN_IDX_W-1:0]                queue_rdata;
  logic   [  WIN_IDX_W-1:0]                row_head;
  logic   [      CNT_W-1:0]                row_degree;
  logic                                    row_carried;
  logic                                    row_aff_valid;
  logic   [   CL_IDX_W-1:0]                row_aff;
  logic   [  WIN_IDX_W-1:0]                key_head;
  logic   [      CNT_W-1:0]                key_degree;
  logic                                    home_valid;
  logic   [   CL_IDX_W-1:0]                home_cluster;
  logic                                    plc_valid;
  logic   [   CL_IDX_W-1:0]                plc_cluster;
  logic                                    walk_start;
  logic                                    walk_start_row;
  logic   [  WIN_IDX_W-1:0]                walk_start_ptr;
  logic   [      CNT_W-1:0]                walk_start_count;
  logic                                    walk_kill;
  logic                                    walk_busy;
  logic                                    e1_valid;
  logic                                    e1_row;
  logic                                    e1_end;
  logic   [  WIN_IDX_W-1:0]                e1_id;
  logic                                    e2_valid;
  logic                                    e2_row;
  logic   [  WIN_IDX_W-1:0]                e2_id;
  logic   [  WIN_IDX_W-1:0]                e2_next;
  logic   [      CNT_W-1:0]                e2_left;
  logic                                    e2_end;
  logic                                    e2_key_free;
  logic                                    e2_key_small;
  logic                                    e2_row_placed;

  dsk_part_walk #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_walk (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_buf_sel         (i_buf_sel),
      .i_tap_we          (i_tap_we),
      .i_tap_buf         (i_tap_buf),
      .i_tap_index       (i_tap_index),
      .i_tap_row_id      (i_tap_row_id),
      .i_tap_key_id      (i_tap_key_id),
      .i_tap_link        (i_tap_link),
      .i_tap_tail        (i_tap_tail),
      .i_tap_key_link    (i_tap_key_link),
      .i_tap_key_tail    (i_tap_key_tail),
      .i_key_we          (i_key_we),
      .i_key_waddr       (i_key_waddr),
      .i_key_wdata       (i_key_wdata),
      .i_row_we          ((phase_r == E_LOAD) && i_row_valid),
      .i_row_waddr       (i_row_id),
      .i_row_head        (i_row_head),
      .i_row_degree      (i_row_degree),
      .i_row_carried     (i_row_carried),
      .i_row_aff_valid   (i_row_aff_valid),
      .i_row_aff         (i_row_aff),
      .i_home_we         (home_we),
      .i_home_waddr      (home_waddr),
      .i_home_wdata      (home_wdata),
      .i_place_we        (place_we),
      .i_place_row       (place_row),
      .i_place_valid     (place_valid),
      .i_place_to        (place_to),
      .i_queue_we        (place_we && place_valid && place_queue),
      .i_queue_waddr     ({place_to, queue_index}),
      .i_rinfo_re        (rinfo_re),
      .i_rinfo_raddr     (rinfo_raddr),
      .o_row_head        (row_head),
      .o_row_degree      (row_degree),
      .o_row_carried     (row_carried),
      .o_row_aff_valid   (row_aff_valid),
      .o_row_aff         (row_aff),
      .i_kinfo_re        (kinfo_re),
      .i_kinfo_raddr     (kinfo_raddr),
      .o_key_head        (key_head),
      .o_key_degree      (key_degree),
      .i_home_re         (home_re),
      .i_home_raddr      (home_raddr),
      .o_home_valid      (home_valid),
      .o_home_cluster    (home_cluster),
      .i_plc_re          (plc_re),
      .i_plc_raddr       (plc_raddr),
      .o_plc_valid       (plc_valid),
      .o_plc_cluster     (plc_cluster),
      .i_queue_re        (queue_re),
      .i_queue_raddr     (queue_raddr),
      .o_queue_rdata     (queue_rdata),
      .i_walk_start      (walk_start),
      .i_walk_start_row  (walk_start_row),
      .i_walk_start_ptr  (walk_start_ptr),
      .i_walk_start_count(walk_start_count),
      .i_walk_kill       (walk_kill),
      .o_e1_valid        (e1_valid),
      .o_e1_row          (e1_row),
      .o_e1_end          (e1_end),
      .o_e1_id           (e1_id),
      .o_e2_valid        (e2_valid),
      .o_e2_row          (e2_row),
      .o_e2_id           (e2_id),
      .o_e2_next         (e2_next),
      .o_e2_left         (e2_left),
      .o_e2_end          (e2_end),
      .o_e2_key_free     (e2_key_free),
      .o_e2_key_small    (e2_key_small),
      .o_e2_row_placed   (e2_row_placed),
      .o_walk_busy       (walk_busy)
  );

  // ---------------------------------------------------------------------------
  // Load and seed
  // ---------------------------------------------------------------------------
  logic                   load_seed_valid;
  logic [   CL_IDX_W-1:0] load_seed;
  logic [ N_CLUSTERS-1:0] load_seed_hot;
  logic                   seed_queue_re;
  logic [QUEUE_IDX_W-1:0] seed_queue_raddr;
  logic                   seed_rinfo_re;
  logic [  WIN_IDX_W-1:0] seed_rinfo_raddr;
  logic                   seed_walk_start;
  logic                   seed_walk_start_row;
  logic [  WIN_IDX_W-1:0] seed_walk_start_ptr;
  logic [      CNT_W-1:0] seed_walk_start_count;
  logic                   seed_walk_kill;
  logic                   seed_claim;
  logic                   seed_place;
  logic [   CL_IDX_W-1:0] region;

  assign seed_enter = (phase_r == E_LOAD) && i_load_done;

  dsk_part_seed #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_seed (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_stop            (i_stop),
      .i_start           (i_start),
      .i_enter           (seed_enter),
      .i_active          (phase_r == E_SEED),
      .i_deadline        (i_deadline),
      .o_done            (seed_done),
      .i_share           (i_share),
      .i_room            (i_room),
      .i_load            (load_r),
      .i_count           (count_r),
      .i_used            (used_r),
      .i_load_seed_ok    (i_row_seed_ok),
      .o_load_seed_valid (load_seed_valid),
      .o_load_seed       (load_seed),
      .o_load_seed_hot   (load_seed_hot),
      .i_e1_valid        (e1_valid),
      .i_e1_row          (e1_row),
      .i_e1_end          (e1_end),
      .i_e2_valid        (e2_valid),
      .i_e2_row          (e2_row),
      .i_e2_next         (e2_next),
      .i_e2_left         (e2_left),
      .i_e2_end          (e2_end),
      .i_e2_key_free     (e2_key_free),
      .i_e2_key_small    (e2_key_small),
      .i_e2_row_placed   (e2_row_placed),
      .i_walk_busy       (walk_busy),
      .i_row_head        (row_head),
      .i_row_degree      (row_degree),
      .i_key_head        (key_head),
      .i_key_degree      (key_degree),
      .i_queue_rdata     (queue_rdata),
      .o_queue_re        (seed_queue_re),
      .o_queue_raddr     (seed_queue_raddr),
      .o_rinfo_re        (seed_rinfo_re),
      .o_rinfo_raddr     (seed_rinfo_raddr),
      .o_walk_start      (seed_walk_start),
      .o_walk_start_row  (seed_walk_start_row),
      .o_walk_start_ptr  (seed_walk_start_ptr),
      .o_walk_start_count(seed_walk_start_count),
      .o_walk_kill       (seed_walk_kill),
      .o_claim           (seed_claim),
      .o_place           (seed_place),
      .o_region          (region)
  );

  // ---------------------------------------------------------------------------
  // Leftover rows
  // ---------------------------------------------------------------------------
  logic                 left_rd_en;
  logic [WIN_IDX_W-1:0] left_rd_row;
  logic                 left_place_we;
  logic [WIN_IDX_W-1:0] left_place_row;
  logic [ CL_IDX_W-1:0] left_place_to;
  logic [    CNT_W-1:0] left_place_degree;
  logic                 left_place_carried;
  logic                 left_place_aff_valid;
  logic [ CL_IDX_W-1:0] left_place_aff;
  logic                 load_unplaced;
  // The list length is read only by an assertion.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    CNT_W-1:0] left_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign load_unplaced = (phase_r == E_LOAD) && i_row_valid && !place_valid;

  dsk_part_left #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_left (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_start          (i_start),
      .i_list_we        (load_unplaced),
      .i_list_row       (i_row_id),
      .o_list_count     (left_count),
      .i_enter          (seed_done),
      .i_active         (phase_r == E_LEFT),
      .o_done           (left_done),
      .i_capload        (i_capload),
      .i_room           (i_room),
      .i_rows_cap       (i_rows_cap),
      .i_load           (load_r),
      .i_count          (count_r),
      .i_used           (used_r),
      .o_rd_en          (left_rd_en),
      .o_rd_row         (left_rd_row),
      .i_row_degree     (row_degree),
      .i_row_carried    (row_carried),
      .i_row_aff_valid  (row_aff_valid),
      .i_row_aff        (row_aff),
      .i_plc_valid      (plc_valid),
      .o_place_we       (left_place_we),
      .o_place_row      (left_place_row),
      .o_place_to       (left_place_to),
      .o_place_degree   (left_place_degree),
      .o_place_carried  (left_place_carried),
      .o_place_aff_valid(left_place_aff_valid),
      .o_place_aff      (left_place_aff)
  );

  // ---------------------------------------------------------------------------
  // Refinement
  // ---------------------------------------------------------------------------
  logic                 rf_row_rd_en;
  logic                 rf_key_rd_en;
  logic [WIN_IDX_W-1:0] rf_rd_index;
  logic [WIN_IDX_W-1:0] rf_commit_index;
  logic                 rf_walk_start;
  logic                 rf_walk_start_row;
  logic [WIN_IDX_W-1:0] rf_walk_start_ptr;
  logic [    CNT_W-1:0] rf_walk_start_count;
  logic                 rf_walk_kill;
  logic                 rf_place_we;
  logic [ CL_IDX_W-1:0] rf_place_to;
  logic [ CL_IDX_W-1:0] rf_place_from;
  logic [    CNT_W-1:0] rf_place_degree;
  logic                 rf_place_carried;
  logic                 rf_place_aff_valid;
  logic [ CL_IDX_W-1:0] rf_place_aff;
  logic                 rf_home_set;
  logic [ CL_IDX_W-1:0] rf_home_cluster;

  assign start_take = i_start && ((phase_r == E_IDLE) || (phase_r == E_DONE));

  dsk_part_refine #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_refine (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_clear           (start_take),
      .i_enter           (left_done),
      .i_active          (phase_r == E_REFINE),
      .o_done            (refine_done),
      .o_moves           (o_moves),
      .i_nrows           (i_nrows),
      .i_nkeys           (i_nkeys),
      .i_capload         (i_capload),
      .i_room            (i_room),
      .i_edge_weight     (i_edge_weight),
      .i_lambda_bal      (i_lambda_bal),
      .i_move_cost       (i_move_cost),
      .i_budget          (i_budget),
      .i_yield_en        (i_yield_en),
      .i_compute_waiting (i_compute_waiting),
      .i_deadline        (i_deadline),
      .i_load            (load_r),
      .i_used            (used_r),
      .i_e2_valid        (e2_valid),
      .i_e2_row          (e2_row),
      .i_e2_end          (e2_end),
      .i_row_head        (row_head),
      .i_row_degree      (row_degree),
      .i_row_carried     (row_carried),
      .i_row_aff_valid   (row_aff_valid),
      .i_row_aff         (row_aff),
      .i_key_head        (key_head),
      .i_key_degree      (key_degree),
      .i_home_valid      (home_valid),
      .i_home_cluster    (home_cluster),
      .i_plc_valid       (plc_valid),
      .i_plc_cluster     (plc_cluster),
      .o_row_rd_en       (rf_row_rd_en),
      .o_key_rd_en       (rf_key_rd_en),
      .o_rd_index        (rf_rd_index),
      .o_commit_index    (rf_commit_index),
      .o_walk_start      (rf_walk_start),
      .o_walk_start_row  (rf_walk_start_row),
      .o_walk_start_ptr  (rf_walk_start_ptr),
      .o_walk_start_count(rf_walk_start_count),
      .o_walk_kill       (rf_walk_kill),
      .o_place_we        (rf_place_we),
      .o_place_to        (rf_place_to),
      .o_place_from      (rf_place_from),
      .o_place_degree    (rf_place_degree),
      .o_place_carried   (rf_place_carried),
      .o_place_aff_valid (rf_place_aff_valid),
      .o_place_aff       (rf_place_aff),
      .o_home_set        (rf_home_set),
      .o_home_cluster    (rf_home_cluster)
  );

  // ---------------------------------------------------------------------------
  // Walker starts and kills
  // ---------------------------------------------------------------------------
  always_comb begin
    walk_start       = 1'b0;
    walk_start_row   = 1'b1;
    walk_start_ptr   = '0;
    walk_start_count = '0;
    walk_kill        = 1'b0;
    if (phase_r == E_SEED) begin
      walk_start       = seed_walk_start;
      walk_start_row   = seed_walk_start_row;
      walk_start_ptr   = seed_walk_start_ptr;
      walk_start_count = seed_walk_start_count;
      walk_kill        = seed_walk_kill;
    end else if (phase_r == E_REFINE) begin
      walk_start       = rf_walk_start;
      walk_start_row   = rf_walk_start_row;
      walk_start_ptr   = rf_walk_start_ptr;
      walk_start_count = rf_walk_start_count;
      walk_kill        = rf_walk_kill;
    end
  end

  // ---------------------------------------------------------------------------
  // Read port selection
  // ---------------------------------------------------------------------------
  assign queue_re    = seed_queue_re;
  assign queue_raddr = seed_queue_raddr;

  always_comb begin
    rinfo_re    = 1'b0;
    rinfo_raddr = e1_id;
    plc_re      = 1'b0;
    plc_raddr   = e1_id;
    kinfo_re    = 1'b0;
    kinfo_raddr = e1_id;
    home_re     = 1'b0;
    home_raddr  = e1_id;

    if (e1_valid && !e1_row) begin
      rinfo_re = 1'b1;
      plc_re   = 1'b1;
    end
    if (e1_valid && e1_row) begin
      kinfo_re = 1'b1;
      home_re  = 1'b1;
    end

    unique case (phase_r)
      E_SEED: begin
        if (seed_rinfo_re) begin
          rinfo_re    = 1'b1;
          rinfo_raddr = seed_rinfo_raddr;
        end
      end
      E_LEFT: begin
        if (left_rd_en) begin
          rinfo_re    = 1'b1;
          plc_re      = 1'b1;
          rinfo_raddr = left_rd_row;
          plc_raddr   = left_rd_row;
        end
      end
      E_REFINE: begin
        if (rf_key_rd_en) begin
          kinfo_re    = 1'b1;
          home_re     = 1'b1;
          kinfo_raddr = rf_rd_index;
          home_raddr  = rf_rd_index;
        end else if (rf_row_rd_en) begin
          rinfo_re    = 1'b1;
          plc_re      = 1'b1;
          rinfo_raddr = rf_rd_index;
          plc_raddr   = rf_rd_index;
        end
      end
      E_DONE: begin
        rinfo_re    = i_out_rd_en;
        plc_re      = i_out_rd_en;
        rinfo_raddr = i_out_rd_row;
        plc_raddr   = i_out_rd_row;
      end
      default: begin
      end
    endcase
  end

  assign o_out_cluster   = plc_cluster;
  assign o_out_aff_valid = row_aff_valid;
  assign o_out_aff       = row_aff;

  // ---------------------------------------------------------------------------
  // Placement write
  // ---------------------------------------------------------------------------
  // The data of a placement is chosen by the phase alone and only the enable
  // waits for the decision, because the row and cluster fan out to every
  // counter and to the placement and queue arrays.
  logic [N_CLUSTERS-1:0] cluster_fit;
  logic                  load_aff_take;

  always_comb begin
    for (int g = 0; g < int'(N_CLUSTERS); g++) begin
      cluster_fit[g] = used_r[g] < i_room[g];
    end
  end

  assign load_aff_take = i_row_aff_valid && (i_row_carried || (|(i_row_aff_hot & cluster_fit)));

  always_comb begin
    place_we         = 1'b0;
    place_row        = '0;
    place_to         = '0;
    place_valid      = 1'b1;
    place_from_valid = 1'b0;
    place_from       = '0;
    place_degree     = '0;
    place_carried    = 1'b0;
    place_aff_valid  = 1'b0;
    place_aff        = '0;
    place_queue      = 1'b0;

    unique case (phase_r)
      E_LOAD: begin
        place_we        = i_row_valid;
        place_row       = i_row_id;
        place_degree    = i_row_degree;
        place_carried   = i_row_carried;
        place_aff_valid = i_row_aff_valid;
        place_aff       = i_row_aff;
        place_queue     = 1'b1;
        if (load_aff_take) begin
          place_to = i_row_aff;
        end else if (load_seed_valid) begin
          place_to = load_seed;
        end else begin
          place_valid = 1'b0;
        end
      end
      E_SEED: begin
        place_we     = seed_place;
        place_row    = e2_id;
        place_to     = region;
        place_degree = row_degree;
        place_queue  = 1'b1;
      end
      E_LEFT: begin
        place_we        = left_place_we;
        place_row       = left_place_row;
        place_to        = left_place_to;
        place_degree    = left_place_degree;
        place_carried   = left_place_carried;
        place_aff_valid = left_place_aff_valid;
        place_aff       = left_place_aff;
      end
      E_REFINE: begin
        place_we         = rf_place_we;
        place_row        = rf_commit_index;
        place_to         = rf_place_to;
        place_from_valid = 1'b1;
        place_from       = rf_place_from;
        place_degree     = rf_place_degree;
        place_carried    = rf_place_carried;
        place_aff_valid  = rf_place_aff_valid;
        place_aff        = rf_place_aff;
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Home writes: cleared by the key load, set by claims and key moves
  // ---------------------------------------------------------------------------
  logic                 home_set;
  logic [WIN_IDX_W-1:0] home_set_key;
  logic [ CL_IDX_W-1:0] home_set_cluster;

  assign home_set         = seed_claim || rf_home_set;
  assign home_set_key     = seed_claim ? e2_id : rf_commit_index;
  assign home_set_cluster = seed_claim ? region : rf_home_cluster;

  always_comb begin
    home_we    = '0;
    home_waddr = i_key_waddr;
    home_wdata = '0;
    if (phase_r == E_LOAD) begin
      home_we = i_key_we;
    end else if (home_set) begin
      home_we[home_set_key[0]]    = 1'b1;
      home_waddr[home_set_key[0]] = home_set_key;
      home_wdata[home_set_key[0]] = {1'b1, home_set_cluster};
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r <= E_IDLE;
    end else begin
      unique case (phase_r)
        E_IDLE:   if (i_start) phase_r <= E_LOAD;
        E_LOAD:   if (i_load_done) phase_r <= E_SEED;
        E_SEED:   if (seed_done) phase_r <= E_LEFT;
        E_LEFT:   if (left_done) phase_r <= E_REFINE;
        E_REFINE: if (refine_done) phase_r <= E_DONE;
        E_DONE:   if (i_start) phase_r <= E_LOAD;
        default:  phase_r <= E_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Cluster counters
  // ---------------------------------------------------------------------------
  // The counters take one-hot clusters. A load row's cluster comes from the
  // one-hot affinity and seed choice, so no encode and decode sits between
  // the decision and the counter enables.
  logic [N_CLUSTERS-1:0] to_hot;
  logic [N_CLUSTERS-1:0] from_hot;
  logic [N_CLUSTERS-1:0] aff_hot;
  logic                  place_commit;

  always_comb begin
    for (int g = 0; g < int'(N_CLUSTERS); g++) begin
      to_hot[g]   = place_to == CL_IDX_W'(g);
      from_hot[g] = place_from_valid && (place_from == CL_IDX_W'(g));
      aff_hot[g]  = place_aff_valid && (place_aff == CL_IDX_W'(g));
    end
    if (phase_r == E_LOAD) begin
      to_hot  = load_aff_take ? i_row_aff_hot : load_seed_hot;
      aff_hot = i_row_aff_hot;
    end
  end

  assign place_commit = place_we && place_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      load_r  <= '0;
      count_r <= '0;
      used_r  <= '0;
      kept_r  <= '0;
    end else if (place_commit) begin
      for (int g = 0; g < int'(N_CLUSTERS); g++) begin
        logic uses_room;
        uses_room = !(place_carried && aff_hot[g]);
        if (to_hot[g]) begin
          load_r[g]  <= load_r[g] + place_degree;
          count_r[g] <= count_r[g] + 1'b1;
          used_r[g]  <= used_r[g] + ROOM_W'(uses_room);
          kept_r[g]  <= kept_r[g] + ROOM_W'(aff_hot[g]);
        end else if (from_hot[g]) begin
          load_r[g]  <= load_r[g] - place_degree;
          count_r[g] <= count_r[g] - 1'b1;
          used_r[g]  <= used_r[g] - ROOM_W'(uses_room);
          kept_r[g]  <= kept_r[g] - ROOM_W'(aff_hot[g]);
        end
      end
    end
  end

  // queue slot of the placed row
  always_comb begin
    queue_index = '0;
    for (int g = 0; g < int'(N_CLUSTERS); g++) begin
      if (to_hot[g]) begin
        queue_index = queue_index | count_r[g][LIST_IDX_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rows still ahead of the leftover pass
  // ---------------------------------------------------------------------------
  // Each load row left unplaced costs the leftover pass one list entry and,
  // until a seed turn places it, one placement. The count bounds the
  // leftover pass, so the stop of the seed leaves room for it.
  logic [CNT_W:0] pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start || seed_done) begin
      pending_r <= '0;
    end else if (load_unplaced) begin
      pending_r <= pending_r + (CNT_W + 1)'(2);
    end else if (seed_place) begin
      pending_r <= pending_r - 1'b1;
    end
  end

  assign o_pending       = pending_r;
  assign o_done          = (phase_r == E_DONE);
  assign o_rows          = count_r;
  assign o_kept          = kept_r;
  assign o_load          = load_r;
  assign o_used          = used_r;
  assign o_seed_active   = (phase_r == E_SEED);
  assign o_refine_active = (phase_r == E_REFINE);

`ifndef SYNTHESIS
  a_place_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (place_we && place_valid && (phase_r != E_LEFT))
    |-> ((32'(used_r[place_to])
          + 32'(!(place_carried && place_aff_valid && (place_aff == place_to))))
         <= 32'(i_room[place_to])));
  a_count_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (place_we && place_valid) |-> (count_r[place_to] < i_rows_cap));
  a_to_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) place_commit |-> ($onehot(
      to_hot
  ) && to_hot[place_to]));
  a_pending_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    seed_enter |-> (pending_r == {left_count, 1'b0}));
  a_seed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    seed_place |-> (phase_r == E_SEED) && (place_we));
`endif

endmodule
