// =============================================================================
// dsk_part.sv : window output rows onto clusters in parallel lanes
// =============================================================================

module dsk_part
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8,
    parameter int unsigned WINDOW_NNZ = 2048
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input dsk_job_cfg_t   i_cfg,
    input logic           i_job_start,
    input dsk_part_regs_t i_regs,
    input logic           i_stop,
    input logic           i_flush,

    // closed window in
    input  logic          i_win_valid,
    output logic          o_win_ready,
    input  dsk_win_info_t i_win,

    // record tap of the window fill
    input logic     i_tap_valid,
    input dsk_tap_t i_tap,

    // resident-row directory of dsk_sched
    output logic             o_res_rd_en,
    output logic [KEY_W-1:0] o_res_rd_okey,
    input  logic             i_res_rd_hit,
    input  logic [ CL_W-1:0] i_res_rd_cluster,

    // partitioned window out
    output logic            o_out_valid,
    input  logic            i_out_ready,
    output dsk_part_out_t   o_out,
    output dsk_part_stat_t  o_stat,
    output dsk_part_phase_e o_phase,

    // per-cluster row and leaving lists
    input  logic         [N_CLUSTERS-1:0]           i_list_rd_en,
    input  dsk_list_rd_t [N_CLUSTERS-1:0]           i_list_rd,
    output logic         [N_CLUSTERS-1:0][ID_W-1:0] o_list_rd_data,

    // compute backlog, B lines owed by the row cache and YIELD
    input logic      [N_CLUSTERS-1:0][ISSUE_W-1:0] i_issue_count,
    input dsk_owed_t [           1:0]              i_owed_lines,
    input logic                                    i_compute_waiting
);

  localparam int unsigned N = N_CLUSTERS;
  localparam int unsigned NB = $clog2(N_CLUSTERS);
  localparam int unsigned CLI_W = NB;
  localparam int unsigned WORDS = WINDOW_NNZ / N_CLUSTERS;
  localparam int unsigned WADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned HUB = WINDOW_NNZ >> NB;

  // ---------------------------------------------------------------------------
  // Window intake and build engine
  // ---------------------------------------------------------------------------
  dsk_part_phase_e       phase;
  dsk_win_info_t         next_win_r;
  logic                  next_valid_r;
  logic                  next_built;
  logic                  next_scattered;
  logic                  win_load;
  logic                  win_take;
  logic                  build_start;
  logic                  scatter_start;
  logic                  build_done;
  logic                  scatter_done;
  logic                  lane_built;
  logic                  lane_scattered;
  logic            [1:0] fill_pending;
  logic            [1:0] fill_pending_next;
  logic                  enter;
  dsk_win_info_t         win_r;

  dsk_part_intake #(
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_intake (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_stop          (i_stop),
      .i_flush         (i_flush),
      .i_win_valid     (i_win_valid),
      .o_win_ready     (o_win_ready),
      .i_win           (i_win),
      .i_fill_pending  (fill_pending),
      .i_fill_next     (fill_pending_next),
      .o_load          (win_load),
      .o_next_valid    (next_valid_r),
      .o_next_win      (next_win_r),
      .o_next_built    (next_built),
      .o_next_scattered(next_scattered),
      .i_win_take      (win_take),
      .o_build_start   (build_start),
      .o_scatter_start (scatter_start),
      .i_build_done    (build_done),
      .i_scatter_done  (scatter_done),
      .o_lane_built    (lane_built),
      .o_lane_scattered(lane_scattered),
      .i_lanes_active  (phase != PH_IDLE),
      .i_lane_buf      (win_r.buf_sel),
      .i_tap_valid     (i_tap_valid),
      .i_tap_buf       (i_tap.buf_sel)
  );

  // ---------------------------------------------------------------------------
  // Window take by the lanes and per-window constants
  // ---------------------------------------------------------------------------
  assign win_take = (phase == PH_IDLE) && next_valid_r && !i_stop && !i_flush;

  assign o_phase  = phase;

  always_ff @(posedge i_clk) begin
    if (win_take) begin
      win_r <= next_win_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Cluster state: loads, rows and room used
  // ---------------------------------------------------------------------------
  logic [      N-1:0][LOAD_W-1:0] load_r;
  logic [      N-1:0][ROOM_W-1:0] rows_r;
  logic [      N-1:0][ROOM_W-1:0] used_r;
  logic [      N-1:0][ROOM_W-1:0] room_r;
  logic [      N-1:0][LOAD_W-1:0] build_load_add;
  logic [      N-1:0][ROOM_W-1:0] build_rows_add;
  logic [      N-1:0][ROOM_W-1:0] build_used_add;
  logic [      N-1:0][LOAD_W-1:0] seed_load_add;
  logic [      N-1:0][ROOM_W-1:0] seed_rows_add;
  logic [      N-1:0][LOAD_W-1:0] seed_load_sub;
  logic [      N-1:0][ROOM_W-1:0] seed_rows_sub;
  logic [      N-1:0][ROOM_W-1:0] seed_used_sub;
  logic [      N-1:0][LOAD_W-1:0] pass_load_add;
  logic [      N-1:0][LOAD_W-1:0] pass_load_sub;
  logic [      N-1:0][ROOM_W-1:0] pass_rows_add;
  logic [      N-1:0][ROOM_W-1:0] pass_rows_sub;
  logic [      N-1:0][ROOM_W-1:0] pass_used_add;
  logic [      N-1:0][ROOM_W-1:0] pass_used_sub;
  logic [      N-1:0][LOAD_W-1:0] left_load_add;
  logic [      N-1:0][ROOM_W-1:0] left_rows_add;
  logic [  CNT_W-1:0]             placed;
  logic                           pass_busy;
  logic                           out_take;
  logic [ ROOM_W-1:0]             rows_cap_r;
  logic [  LPR_W-1:0]             c_lines_r;
  logic [        1:0]             prod_log2_r;
  logic [   EW_W-1:0]             ew_r;
  logic [       15:0]             lambda_r;
  logic [       15:0]             move_cost_r;
  logic [       15:0]             budget_r;
  logic                           yield_en_r;
  logic [  CNT_W-1:0]             share_r;
  logic [  CAP_W-1:0]             capload_r;
  logic                           home_clear_we;
  logic [WADDR_W-1:0]             home_clear_r;
  logic [      N-1:0][ROOM_W-1:0] out_listed;

  // The outputs of dsk_part_state and dsk_part_intake come from their
  // registers and keep the register names here.
  dsk_part_state #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_state (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_job_start     (i_job_start),
      .i_cfg           (i_cfg),
      .i_regs          (i_regs),
      .i_load          (win_load),
      .i_win_take      (win_take),
      .i_has_prev      (next_win_r.has_prev),
      .i_nnz           (win_r.nnz),
      .i_out_take      (out_take),
      .o_rows_cap      (rows_cap_r),
      .o_c_lines       (c_lines_r),
      .o_prod_log2     (prod_log2_r),
      .o_ew            (ew_r),
      .o_lambda        (lambda_r),
      .o_move_cost     (move_cost_r),
      .o_budget        (budget_r),
      .o_yield_en      (yield_en_r),
      .o_share         (share_r),
      .o_capload       (capload_r),
      .i_build_load_add(build_load_add),
      .i_build_rows_add(build_rows_add),
      .i_build_used_add(build_used_add),
      .i_seed_load_add (seed_load_add),
      .i_seed_rows_add (seed_rows_add),
      .i_seed_load_sub (seed_load_sub),
      .i_seed_rows_sub (seed_rows_sub),
      .i_seed_used_sub (seed_used_sub),
      .i_pass_load_add (pass_load_add),
      .i_pass_load_sub (pass_load_sub),
      .i_pass_rows_add (pass_rows_add),
      .i_pass_rows_sub (pass_rows_sub),
      .i_pass_used_add (pass_used_add),
      .i_pass_used_sub (pass_used_sub),
      .i_left_load_add (left_load_add),
      .i_left_rows_add (left_rows_add),
      .i_pass_busy     (pass_busy),
      .o_load          (load_r),
      .o_rows          (rows_r),
      .o_used          (used_r),
      .o_room          (room_r),
      .o_placed        (placed),
      .i_clear_phase   (((phase == PH_BUILD) && !enter) || (phase == PH_SCATTER)),
      .i_nkeys         (win_r.nkeys),
      .o_home_clear_we (home_clear_we),
      .o_home_clear    (home_clear_r),
      .i_offer         (phase == PH_OFFER),
      .i_listed        (out_listed)
  );

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  logic                                       lane_build_start;
  logic                                       load_start;
  logic                                       load_done;
  logic                                       pass_start;
  dsk_part_pass_e                             pass_kind;
  logic                                       pass_done;
  logic            [    CLI_W:0]              pass_commits;
  logic                                       left_start;
  logic                                       left_done;
  logic                                       out_start;
  logic                                       out_done;

  logic                                       fill_row_rd_en;
  logic            [WADDR_W-1:0]              fill_row_rd_addr;
  dsk_part_row_t   [      N-1:0]              fill_row_rd_data;
  logic                                       fill_key_rd_en;
  logic            [WADDR_W-1:0]              fill_key_rd_addr;
  logic            [      N-1:0][  CNT_W-1:0] fill_key_rd_data;
  logic                                       fill_rec_rd_en;
  logic            [WADDR_W-1:0]              fill_rec_rd_addr;
  dsk_part_rec_t   [      N-1:0]              fill_rec_rd_data;
  logic                                       load_rd_en;
  logic            [WADDR_W-1:0]              load_rd_addr;
  logic                                       lane_row_rd_en;
  logic            [WADDR_W-1:0]              lane_row_rd_addr;
  dsk_part_row_t   [      N-1:0]              lane_row_rd_data;
  logic                                       out_row_rd_en;
  logic            [WADDR_W-1:0]              out_row_rd_addr;

  logic            [      N-1:0]              asg_rd_en;
  logic            [      N-1:0][WADDR_W-1:0] asg_rd_addr;
  logic            [      N-1:0][   CL_W-1:0] asg_rd_data;

  logic                                       build_place_we;
  logic            [WADDR_W-1:0]              build_place_waddr;
  dsk_part_place_t [      N-1:0]              build_place_wdata;
  dsk_part_top_t   [      N-1:0]              top;

  logic                                       run_rd_en;
  logic            [WADDR_W-1:0]              run_rd_addr;
  dsk_part_run_t   [      N-1:0]              row_run_rd_data;
  dsk_part_run_t   [      N-1:0]              key_run_rd_data;
  dsk_part_run_t   [      N-1:0]              run_rd_data;

  logic            [      N-1:0]              pass_place_re;
  logic            [      N-1:0][WADDR_W-1:0] pass_place_raddr;
  logic            [      N-1:0]              pass_home_re;
  logic            [      N-1:0][WADDR_W-1:0] pass_home_raddr;
  logic                                       pass_place_we;
  logic                                       pass_home_we;
  logic            [WADDR_W-1:0]              pass_waddr;
  dsk_part_place_t [      N-1:0]              pass_place_wdata;
  dsk_part_home_t  [      N-1:0]              pass_home_wdata;

  logic                                       out_place_re;
  logic            [WADDR_W-1:0]              out_place_raddr;
  logic                                       out_place_we;
  logic            [WADDR_W-1:0]              out_place_waddr;
  dsk_part_place_t [      N-1:0]              out_place_wdata;
  logic            [      N-1:0][ ROOM_W-1:0] out_kept;
  logic            [      N-1:0][ ROOM_W-1:0] out_leaving;

  logic                                       seed_place_re;
  logic            [WADDR_W-1:0]              seed_place_raddr;
  logic                                       seed_place_we_r;
  logic            [WADDR_W-1:0]              seed_place_waddr_r;
  dsk_part_place_t [      N-1:0]              seed_place_wdata_r;
  logic                                       seed_rows_done;

  dsk_part_stat_t                             stat_live;


  logic                                       place_we;
  logic            [WADDR_W-1:0]              place_waddr;
  dsk_part_place_t [      N-1:0]              place_wdata;
  logic            [      N-1:0]              place_re;
  logic            [      N-1:0][WADDR_W-1:0] place_raddr;
  dsk_part_place_t [      N-1:0][      N-1:0] place_rdata;
  logic                                       home_we;
  logic            [WADDR_W-1:0]              home_waddr;
  dsk_part_home_t  [      N-1:0]              home_wdata;
  dsk_part_home_t  [      N-1:0][      N-1:0] home_rdata;

  logic                                       pass_phase;

  assign pass_phase = (phase == PH_SEED_KEY) || (phase == PH_SEED_ROW)
                      || (phase == PH_REF_KEY) || (phase == PH_REF_ROW);

  // The row load and the output sweeps read the row words of the lanes'
  // window in phases of their own.
  assign lane_row_rd_en = load_rd_en || out_row_rd_en;
  assign lane_row_rd_addr = load_rd_en ? load_rd_addr : out_row_rd_addr;

  dsk_part_fill #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_fill (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stop            (i_stop),
      .i_tap_valid       (i_tap_valid),
      .i_tap             (i_tap),
      .o_res_rd_en       (o_res_rd_en),
      .o_res_rd_okey     (o_res_rd_okey),
      .i_res_rd_hit      (i_res_rd_hit),
      .i_res_rd_cluster  (i_res_rd_cluster),
      .i_build_buf       (next_win_r.buf_sel),
      .i_row_rd_en       (fill_row_rd_en),
      .i_row_rd_addr     (fill_row_rd_addr),
      .o_row_rd_data     (fill_row_rd_data),
      .i_key_rd_en       (fill_key_rd_en),
      .i_key_rd_addr     (fill_key_rd_addr),
      .o_key_rd_data     (fill_key_rd_data),
      .i_rec_rd_en       (fill_rec_rd_en),
      .i_rec_rd_addr     (fill_rec_rd_addr),
      .o_rec_rd_data     (fill_rec_rd_data),
      .i_lane_buf        (win_r.buf_sel),
      .i_lane_row_rd_en  (lane_row_rd_en),
      .i_lane_row_rd_addr(lane_row_rd_addr),
      .o_lane_row_rd_data(lane_row_rd_data),
      .o_pending         (fill_pending),
      .o_pending_next    (fill_pending_next)
  );

  dsk_part_build #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_build (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_build_start    (build_start),
      .i_scatter_start  (scatter_start),
      .i_nnz            (next_win_r.nnz),
      .i_nrows          (next_win_r.nrows),
      .i_nkeys          (next_win_r.nkeys),
      .i_build_buf      (next_win_r.buf_sel),
      .o_build_done     (build_done),
      .o_scatter_done   (scatter_done),
      .i_load_start     (load_start),
      .i_load_nrows     (win_r.nrows),
      .i_has_prev       (win_r.has_prev),
      .i_lane_buf       (win_r.buf_sel),
      .i_lanes_busy     ((phase != PH_IDLE) && next_valid_r),
      .o_load_done      (load_done),
      .o_row_rd_en      (fill_row_rd_en),
      .o_row_rd_addr    (fill_row_rd_addr),
      .i_row_rd_data    (fill_row_rd_data),
      .o_key_rd_en      (fill_key_rd_en),
      .o_key_rd_addr    (fill_key_rd_addr),
      .i_key_rd_data    (fill_key_rd_data),
      .o_rec_rd_en      (fill_rec_rd_en),
      .o_rec_rd_addr    (fill_rec_rd_addr),
      .i_rec_rd_data    (fill_rec_rd_data),
      .o_load_rd_en     (load_rd_en),
      .o_load_rd_addr   (load_rd_addr),
      .i_load_rd_data   (lane_row_rd_data),
      .o_asg_rd_en      (asg_rd_en),
      .o_asg_rd_addr    (asg_rd_addr),
      .i_asg_rd_data    (asg_rd_data),
      .o_place_we       (build_place_we),
      .o_place_waddr    (build_place_waddr),
      .o_place_wdata    (build_place_wdata),
      .o_load_add       (build_load_add),
      .o_rows_add       (build_rows_add),
      .o_used_add       (build_used_add),
      .i_room           (room_r),
      .i_used           (used_r),
      .o_top            (top),
      .i_row_run_rd_en  (run_rd_en),
      .i_row_run_rd_addr(run_rd_addr),
      .o_row_run_rd_data(row_run_rd_data),
      .i_key_run_rd_en  (run_rd_en),
      .i_key_run_rd_addr(run_rd_addr),
      .o_key_run_rd_data(key_run_rd_data)
  );

  logic row_pass_r;

  always_ff @(posedge i_clk) begin
    if (pass_start) begin
      row_pass_r <= (pass_kind == PASS_SEED_ROW) || (pass_kind == PASS_REF_ROW);
    end
  end

  assign run_rd_data = row_pass_r ? row_run_rd_data : key_run_rd_data;

  // The lanes' table reads are addressed by the words of their run entries,
  // the entry's own vertex and its neighbour.
  always_comb begin
    for (int l = 0; l < int'(N); l++) begin
      if (row_pass_r) begin
        pass_place_raddr[l] = WADDR_W'(run_rd_data[l].vertex >> NB);
        pass_home_raddr[l]  = WADDR_W'(run_rd_data[l].other >> NB);
      end else begin
        pass_place_raddr[l] = WADDR_W'(run_rd_data[l].other >> NB);
        pass_home_raddr[l]  = WADDR_W'(run_rd_data[l].vertex >> NB);
      end
    end
  end

  dsk_part_pass #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_pass (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_start      (pass_start),
      .i_kind       (pass_kind),
      .i_nnz        (win_r.nnz),
      .i_ew         (ew_r),
      .i_lambda     (lambda_r),
      .i_move_cost  (move_cost_r),
      .i_limit      ((phase == PH_SEED_ROW) ? CAP_W'(share_r) : capload_r),
      .i_hub        (CNT_W'(HUB)),
      .i_room       (room_r),
      .o_busy       (pass_busy),
      .o_done       (pass_done),
      .i_load       (load_r),
      .i_used       (used_r),
      .o_load_add   (pass_load_add),
      .o_load_sub   (pass_load_sub),
      .o_rows_add   (pass_rows_add),
      .o_rows_sub   (pass_rows_sub),
      .o_used_add   (pass_used_add),
      .o_used_sub   (pass_used_sub),
      .o_commits    (pass_commits),
      .o_run_rd_en  (run_rd_en),
      .o_run_rd_addr(run_rd_addr),
      .i_run_rd_data(run_rd_data),
      .o_place_re   (pass_place_re),
      .i_place_rdata(place_rdata),
      .o_home_re    (pass_home_re),
      .i_home_rdata (home_rdata),
      .o_place_we   (pass_place_we),
      .o_home_we    (pass_home_we),
      .o_waddr      (pass_waddr),
      .o_place_wdata(pass_place_wdata),
      .o_home_wdata (pass_home_wdata)
  );

  dsk_part_out #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_left_start  (left_start),
      .o_left_done   (left_done),
      .i_out_start   (out_start),
      .o_out_done    (out_done),
      .i_nrows       (win_r.nrows),
      .i_buf         (win_r.buf_sel),
      .i_rows_cap    (rows_cap_r),
      .i_share       (share_r),
      .i_room        (room_r),
      .i_load        (load_r),
      .i_used        (used_r),
      .i_rows        (rows_r),
      .o_load_add    (left_load_add),
      .o_rows_add    (left_rows_add),
      .o_place_re    (out_place_re),
      .o_place_raddr (out_place_raddr),
      .i_place_rdata (place_rdata[0]),
      .o_place_we    (out_place_we),
      .o_place_waddr (out_place_waddr),
      .o_place_wdata (out_place_wdata),
      .o_row_rd_en   (out_row_rd_en),
      .o_row_rd_addr (out_row_rd_addr),
      .i_row_rd_data (lane_row_rd_data),
      .i_asg_rd_en   (asg_rd_en),
      .i_asg_rd_addr (asg_rd_addr),
      .o_asg_rd_data (asg_rd_data),
      .o_listed      (out_listed),
      .o_kept        (out_kept),
      .o_leaving     (out_leaving),
      .i_list_rd_en  (i_list_rd_en),
      .i_list_rd     (i_list_rd),
      .o_list_rd_data(o_list_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Table ports: the active phase owns them
  // ---------------------------------------------------------------------------
  always_comb begin
    place_we    = build_place_we || seed_place_we_r || pass_place_we || out_place_we;
    place_waddr = build_place_waddr;
    place_wdata = build_place_wdata;
    if (seed_place_we_r) begin
      place_waddr = seed_place_waddr_r;
      place_wdata = seed_place_wdata_r;
    end else if (pass_place_we) begin
      place_waddr = pass_waddr;
      place_wdata = pass_place_wdata;
    end else if (out_place_we) begin
      place_waddr = out_place_waddr;
      place_wdata = out_place_wdata;
    end

    home_we    = home_clear_we || pass_home_we;
    home_waddr = home_clear_we ? home_clear_r : pass_waddr;
    home_wdata = home_clear_we ? '0 : pass_home_wdata;

    if (pass_phase) begin
      place_re    = pass_place_re;
      place_raddr = pass_place_raddr;
    end else begin
      place_re       = '0;
      place_raddr    = '0;
      place_re[0]    = seed_place_re || out_place_re;
      place_raddr[0] = seed_place_re ? seed_place_raddr : out_place_raddr;
    end
  end

  dsk_part_tables #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_tables (
      .i_clk        (i_clk),
      .i_place_we   (place_we),
      .i_place_waddr(place_waddr),
      .i_place_wdata(place_wdata),
      .i_place_re   (place_re),
      .i_place_raddr(place_raddr),
      .o_place_rdata(place_rdata),
      .i_home_we    (home_we),
      .i_home_waddr (home_waddr),
      .i_home_wdata (home_wdata),
      .i_home_re    (pass_home_re),
      .i_home_raddr (pass_home_raddr),
      .o_home_rdata (home_rdata)
  );

  // ---------------------------------------------------------------------------
  // Seed rows, phase sequence, deadline and stops
  // ---------------------------------------------------------------------------
  dsk_part_seed #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_seed (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_seed_phase (phase == PH_SEED_ROWS),
      .i_enter      (enter),
      .o_done       (seed_rows_done),
      .i_top        (top),
      .i_share      (share_r),
      .i_lambda     (lambda_r),
      .i_move_cost  (move_cost_r),
      .i_room       (room_r),
      .i_load       (load_r),
      .i_used       (used_r),
      .o_load_add   (seed_load_add),
      .o_rows_add   (seed_rows_add),
      .o_load_sub   (seed_load_sub),
      .o_rows_sub   (seed_rows_sub),
      .o_used_sub   (seed_used_sub),
      .o_place_re   (seed_place_re),
      .o_place_raddr(seed_place_raddr),
      .i_place_rdata(place_rdata[0]),
      .o_place_we   (seed_place_we_r),
      .o_place_waddr(seed_place_waddr_r),
      .o_place_wdata(seed_place_wdata_r)
  );

  dsk_part_stop #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_stop (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_job_start      (i_job_start),
      .i_win_take       (win_take),
      .i_nnz            (win_r.nnz),
      .i_nrows          (win_r.nrows),
      .i_last           (win_r.last),
      .i_c_lines        (c_lines_r),
      .i_prod_log2      (prod_log2_r),
      .i_budget         (budget_r),
      .i_yield_en       (yield_en_r),
      .o_phase          (phase),
      .o_enter          (enter),
      .o_build_start    (lane_build_start),
      .o_scatter_start  (load_start),
      .o_left_start     (left_start),
      .o_out_start      (out_start),
      .o_pass_start     (pass_start),
      .o_pass_kind      (pass_kind),
      .i_build_done     (lane_built),
      .i_scatter_done   (lane_scattered && load_done && !home_clear_we),
      .i_seed_done      (seed_rows_done && !seed_place_we_r),
      .i_pass_done      (pass_done),
      .i_pass_commits   (pass_commits),
      .i_all_placed     (32'(placed) >= 32'(win_r.nrows)),
      .i_left_done      (left_done),
      .i_out_done       (out_done),
      .i_win_valid      (i_win_valid || next_valid_r),
      .i_next_nnz       (next_valid_r ? next_win_r.nnz : i_win.nnz),
      .i_next_rows      (next_valid_r ? next_win_r.nrows : i_win.nrows),
      .i_next_built     (next_built),
      .i_next_scattered (next_scattered),
      .i_compute_waiting(i_compute_waiting),
      .i_issue_count    (i_issue_count),
      .i_out_take       (out_take),
      .i_load           (load_r),
      .i_owed_lines     (i_owed_lines),
      .i_win_parity     (next_win_r.window[0]),
      .o_stat           (stat_live)
  );

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  logic out_valid_r;

  assign out_take = out_valid_r && i_out_ready;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else if ((phase == PH_OUT) && !enter && out_done) begin
      out_valid_r <= 1'b1;
    end else if (i_out_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((phase == PH_OUT) && !enter && out_done) begin
      o_out.win     <= win_r;
      o_out.rows    <= '0;
      o_out.carried <= '0;
      o_out.leaving <= '0;
      for (int c = 0; c < int'(N); c++) begin
        o_out.rows[c]    <= out_listed[c];
        o_out.carried[c] <= out_kept[c];
        o_out.leaving[c] <= out_leaving[c];
      end
      o_stat <= stat_live;
    end
  end

  assign o_out_valid = out_valid_r;

  // List ports carry no cluster bits above the build.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_tap.value, lane_build_start};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_pass_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) pass_start |-> !pass_busy);
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
      o_out
  )));
  a_tap_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_tap_valid && (phase != PH_IDLE)) |-> (i_tap.buf_sel != win_r.buf_sel));
  a_lane_window_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (phase == PH_SEED_ROWS) |-> lane_scattered);
  a_all_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    out_start |-> (32'(placed) == 32'(win_r.nrows)));
`endif

endmodule
