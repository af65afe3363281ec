// =============================================================================
// dsk_part_stop.sv : phase sequence, deadline, stop rules and status
// =============================================================================

module dsk_part_stop
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    localparam int unsigned NB         = $clog2(N_CLUSTERS),
    localparam int unsigned CLI_W      = NB
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_job_start,

    // window and its constants, registered when it is taken
    input logic             i_win_take,
    input logic [CNT_W-1:0] i_nnz,
    input logic [CNT_W-1:0] i_nrows,
    input logic             i_last,
    input logic [LPR_W-1:0] i_c_lines,
    input logic [      1:0] i_prod_log2,
    input logic [     15:0] i_budget,
    input logic             i_yield_en,

    // phase sequence
    output dsk_part_phase_e           o_phase,
    output logic                      o_enter,
    output logic                      o_build_start,
    output logic                      o_scatter_start,
    output logic                      o_left_start,
    output logic                      o_out_start,
    output logic                      o_pass_start,
    output dsk_part_pass_e            o_pass_kind,
    input  logic                      i_build_done,
    input  logic                      i_scatter_done,
    input  logic                      i_seed_done,
    input  logic                      i_pass_done,
    input  logic            [CLI_W:0] i_pass_commits,
    input  logic                      i_all_placed,
    input  logic                      i_left_done,
    input  logic                      i_out_done,

    // window waiting for the lanes
    input logic             i_win_valid,
    input logic [CNT_W-1:0] i_next_nnz,
    input logic [CNT_W-1:0] i_next_rows,
    input logic             i_next_built,
    input logic             i_next_scattered,

    // compute side
    input logic                               i_compute_waiting,
    input logic [N_CLUSTERS-1:0][ISSUE_W-1:0] i_issue_count,
    input logic                               i_out_take,
    input logic [N_CLUSTERS-1:0][ LOAD_W-1:0] i_load,

    // row cache: B lines owed to each window parity, and the parity of the
    // window taken
    input dsk_owed_t [1:0] i_owed_lines,
    input logic            i_win_parity,

    // status of the window, complete when the output phase ends
    output dsk_part_stat_t o_stat
);

  localparam int unsigned N = N_CLUSTERS;
  // output sweeps and schedule stage left out of the deadline
  localparam int unsigned RES_FIXED = 16;
  // fixed cycles of the waiting window's phases and of this window's output
  localparam int unsigned NEXT_FIXED = 64;

  // Pairwise trees over the clusters
  function automatic logic [TIME_W-1:0] min_time(input logic [N-1:0][TIME_W-1:0] term);
    logic [TREE_N-1:0][TIME_W-1:0] node;
    node = '1;
    for (int c = 0; c < int'(N); c++) begin
      node[c] = term[c];
    end
    for (int span = 1; span < int'(TREE_N); span = span * 2) begin
      for (int i = 0; i + span < int'(TREE_N); i = i + 2 * span) begin
        if (node[i+span] < node[i]) begin
          node[i] = node[i+span];
        end
      end
    end
    return node[0];
  endfunction

  function automatic logic [TIME_W-1:0] max_time(input logic [N-1:0][TIME_W-1:0] term);
    logic [TREE_N-1:0][TIME_W-1:0] node;
    node = '0;
    for (int c = 0; c < int'(N); c++) begin
      node[c] = term[c];
    end
    for (int span = 1; span < int'(TREE_N); span = span * 2) begin
      for (int i = 0; i + span < int'(TREE_N); i = i + 2 * span) begin
        if (node[i+span] > node[i]) begin
          node[i] = node[i+span];
        end
      end
    end
    return node[0];
  endfunction

  dsk_part_phase_e phase_r;
  logic            enter_r;
  logic            pass_phase;
  logic            settled;
  logic            late_stop;
  logic            ref_go;
  logic            to_out;

  assign pass_phase = (phase_r == PH_SEED_KEY) || (phase_r == PH_SEED_ROW)
                      || (phase_r == PH_REF_KEY) || (phase_r == PH_REF_ROW);

  // ---------------------------------------------------------------------------
  // Compute side: products queued per cluster, oldest window first
  // ---------------------------------------------------------------------------
  // A cluster issues its windows in order, so its issued products come off
  // the oldest window first. The oldest window leaves when every cluster
  // has issued all of its products. dsk_sched admits a window only while at
  // most one other is there; where a harness admits more, a third window
  // joins the younger one.
  logic [N-1:0][BACK_W-1:0] queue_old_r;
  logic [N-1:0][BACK_W-1:0] queue_new_r;
  logic [  1:0]             windows_r;
  logic                     waiting_r;
  logic [N-1:0][BACK_W-1:0] old_left;
  logic [N-1:0][BACK_W-1:0] new_left;
  logic                     old_done;

  always_comb begin
    old_done = 1'b1;
    for (int c = 0; c < int'(N); c++) begin
      logic [BACK_W-1:0] issued;
      logic [BACK_W-1:0] from_old;
      logic [BACK_W-1:0] spill;
      issued      = BACK_W'(i_issue_count[c]);
      from_old    = (issued < queue_old_r[c]) ? issued : queue_old_r[c];
      spill       = issued - from_old;
      old_left[c] = queue_old_r[c] - from_old;
      new_left[c] = (spill < queue_new_r[c]) ? queue_new_r[c] - spill : '0;
      if (old_left[c] != '0) begin
        old_done = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_job_start) begin
      queue_old_r <= '0;
      queue_new_r <= '0;
      windows_r   <= '0;
      waiting_r   <= 1'b1;
    end else begin
      logic [N-1:0][BACK_W-1:0] old_next;
      logic [N-1:0][BACK_W-1:0] new_next;
      logic [  1:0]             windows;
      logic                     idle;
      old_next = old_left;
      new_next = new_left;
      windows  = windows_r;
      if ((windows_r != '0) && old_done) begin
        old_next = new_left;
        new_next = '0;
        windows  = windows_r - 1'b1;
      end
      if (i_out_take) begin
        for (int c = 0; c < int'(N); c++) begin
          if (windows == '0) begin
            old_next[c] = old_next[c] + BACK_W'(i_load[c]);
          end else begin
            new_next[c] = new_next[c] + BACK_W'(i_load[c]);
          end
        end
        windows = (windows == 2'd2) ? 2'd2 : windows + 1'b1;
      end
      idle = 1'b0;
      for (int c = 0; c < int'(N); c++) begin
        if ((queue_old_r[c] == '0) && (queue_new_r[c] == '0)) begin
          idle = 1'b1;
        end
      end
      queue_old_r <= old_next;
      queue_new_r <= new_next;
      windows_r   <= windows;
      waiting_r   <= idle;
    end
  end

  // ---------------------------------------------------------------------------
  // Deadline of the window taken
  // ---------------------------------------------------------------------------
  // The queues are sampled in the cycle the window is taken. A cluster runs
  // out of work no earlier than its queued operations take to compute, and
  // the window cannot enter the compute side before every cluster has
  // issued the oldest of two windows there, nor before the read port has
  // delivered the B lines still owed to that window, those of its fetches
  // and those of its rows that are certain to miss. The oldest of two
  // windows is two ahead of the one taken, so it has the same parity.
  logic [     N-1:0][BACK_W-1:0] snap_old_r;
  logic [     N-1:0][BACK_W-1:0] snap_all_r;
  logic                          snap_two_r;
  logic [TIME_W-1:0]             snap_owed_r;
  logic [     N-1:0][TIME_W-1:0] bound_all_r;
  logic [     N-1:0][TIME_W-1:0] bound_old_r;
  logic [TIME_W-1:0]             first_out_r;
  logic [TIME_W-1:0]             last_old_r;
  logic [TIME_W-1:0]             need_r;
  logic [TIME_W-1:0]             reserve_r;
  logic [TIME_W-1:0]             deadline_r;
  logic [TIME_W-1:0]             elapsed_r;

  always_ff @(posedge i_clk) begin
    if (i_win_take) begin
      snap_old_r <= queue_old_r;
      snap_two_r <= (windows_r == 2'd2);
      snap_owed_r <= TIME_W'(i_owed_lines[i_win_parity].fetched)
                     + TIME_W'(i_owed_lines[i_win_parity].ahead);
      for (int c = 0; c < int'(N); c++) begin
        snap_all_r[c] <= queue_old_r[c] + queue_new_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic [CNT_W-1:0] wider;
    for (int c = 0; c < int'(N); c++) begin
      bound_all_r[c] <= (TIME_W'(snap_all_r[c]) * TIME_W'(i_c_lines)) >> i_prod_log2;
      bound_old_r[c] <= (TIME_W'(snap_old_r[c]) * TIME_W'(i_c_lines)) >> i_prod_log2;
    end
    first_out_r <= min_time(bound_all_r);
    last_old_r  <= max_time(bound_old_r);
    if (!snap_two_r) begin
      need_r <= first_out_r;
    end else if ((last_old_r >= snap_owed_r) && (last_old_r > first_out_r)) begin
      need_r <= last_old_r;
    end else if (snap_owed_r > first_out_r) begin
      need_r <= snap_owed_r;
    end else begin
      need_r <= first_out_r;
    end
    wider = (i_nnz > i_nrows) ? i_nnz : i_nrows;
    reserve_r <= (TIME_W'((32'(i_nrows) + N - 1) >> NB) << 1)
                 + TIME_W'((32'(wider) + N - 1) >> NB) + TIME_W'(RES_FIXED);
  end

  // The deadline is taken once, a few cycles into the build.
  logic [2:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (i_win_take) begin
      settle_r <= '0;
    end else if (settle_r != 3'd7) begin
      settle_r <= settle_r + 1'b1;
    end
    if (settle_r == 3'd3) begin
      deadline_r <= (need_r > reserve_r) ? need_r - reserve_r : '0;
    end
  end

  assign settled = (settle_r == 3'd7);

  // A refinement pass starts only if it can end by the deadline, and a seed
  // level only if it and the first refinement round can. The test is
  // registered, so it counts the cycle that it lags by.
  logic [TIME_W-1:0] pass_max_r;
  logic              near_deadline_r;

  always_ff @(posedge i_clk) begin
    logic [TIME_W+1:0] span;
    pass_max_r <= TIME_W'((32'(i_nnz) + N - 1) >> NB) + TIME_W'(11);
    span = (phase_r == PH_SEED_ROW) ? ((TIME_W + 2)'(pass_max_r) << 2) : (TIME_W + 2)'(pass_max_r);
    near_deadline_r <= ((TIME_W + 2)'(elapsed_r) + span + 1'b1) > (TIME_W + 2)'(deadline_r);
  end

  always_ff @(posedge i_clk) begin
    if (i_win_take) begin
      elapsed_r <= '0;
    end else if (elapsed_r != '1) begin
      elapsed_r <= elapsed_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Time left to a waiting window
  // ---------------------------------------------------------------------------
  // The window waiting for the lanes is needed when the first cluster runs
  // out of its queue and of this window's loads, and no earlier than every
  // cluster has issued the windows ahead of this one. It must fit this
  // window's output, then what is left of its build and scatter, its row
  // load, seed, one seed level, one round, output and schedule. The test
  // runs on counters four cycles old.
  logic [     N-1:0][TIME_W-1:0] next_all_r;
  logic [     N-1:0][TIME_W-1:0] next_old_r;
  logic [TIME_W-1:0]             next_first_r;
  logic [TIME_W-1:0]             next_last_r;
  logic [TIME_W-1:0]             next_need_r;
  logic                          next_short_r;

  always_ff @(posedge i_clk) begin
    logic [CNT_W-1:0] wider;
    logic [  CNT_W:0] row_words;
    logic [  CNT_W:0] wide_words;
    for (int c = 0; c < int'(N); c++) begin
      logic [BACK_W:0] ahead;
      logic [BACK_W:0] earlier;
      ahead  = (BACK_W + 1)'(queue_old_r[c]) + (BACK_W + 1)'(queue_new_r[c])
               + (BACK_W + 1)'(i_load[c]);
      earlier = (BACK_W + 1)'(queue_old_r[c])
               + ((windows_r == 2'd2) ? (BACK_W + 1)'(queue_new_r[c]) : '0);
      next_all_r[c] <= (TIME_W'(ahead) * TIME_W'(i_c_lines)) >> i_prod_log2;
      next_old_r[c] <= (windows_r == '0) ? '0
                       : (TIME_W'(earlier) * TIME_W'(i_c_lines)) >> i_prod_log2;
    end
    next_first_r <= min_time(next_all_r);
    next_last_r  <= max_time(next_old_r);
    wider      = (i_next_nnz > i_next_rows) ? i_next_nnz : i_next_rows;
    row_words  = (CNT_W + 1)'((32'(i_next_rows) + N - 1) >> NB);
    wide_words = (CNT_W + 1)'((32'(wider) + N - 1) >> NB);
    next_need_r <= TIME_W'(row_words) * TIME_W'(7) + TIME_W'(wide_words) * TIME_W'(5)
                   + (i_next_built ? '0 : TIME_W'(wide_words))
                   + (i_next_scattered ? '0 : TIME_W'(wide_words))
                   + TIME_W'((32'(i_nrows) + N - 1) >> NB) * TIME_W'(2)
                   + TIME_W'(5 * N + NEXT_FIXED);
    next_short_r <= ((next_last_r > next_first_r) ? next_last_r : next_first_r) < next_need_r;
  end

  // ---------------------------------------------------------------------------
  // Stops at pass boundaries
  // ---------------------------------------------------------------------------
  logic           [       7:0] seed_levels_r;
  logic           [       7:0] ref_passes_r;
  logic           [PCYC_W-1:0] ref_cycles_r;
  logic           [PCYC_W-1:0] level_commits_r;
  logic           [PCYC_W-1:0] round_moves_r;
  logic           [PCYC_W-1:0] row_moves_r;
  logic           [PCYC_W-1:0] key_moves_r;
  dsk_part_stop_e              stop_r;
  dsk_part_stop_e              late_code;
  dsk_part_stop_e              ref_code;

  always_comb begin
    late_stop = 1'b0;
    late_code = STOP_NONE;
    if (near_deadline_r && (!i_last || waiting_r)) begin
      late_stop = 1'b1;
      late_code = STOP_DEADLINE;
    end else if (!i_last && i_win_valid && next_short_r) begin
      late_stop = 1'b1;
      late_code = STOP_HANDOVER;
    end else if (i_yield_en && i_compute_waiting) begin
      late_stop = 1'b1;
      late_code = STOP_YIELD;
    end
  end

  // ref_go is evaluated in the cycle a refinement pass would start, which
  // is the done cycle of the pass before, so that pass is counted here.
  logic [7:0] passes_now;

  always_comb begin
    logic round_edge;
    passes_now = ref_passes_r + 8'((i_pass_done && ((phase_r == PH_REF_KEY)
                                                    || (phase_r == PH_REF_ROW))) ? 1 : 0);
    round_edge = !passes_now[0];
    ref_code = STOP_NONE;
    if (32'(ref_cycles_r) >= 32'(i_budget)) begin
      ref_code = STOP_BUDGET;
    end else if (round_edge && (passes_now != '0) && (round_moves_r == '0)) begin
      ref_code = STOP_NO_GAIN;
    end else if ((passes_now >= 8'd2) && late_stop) begin
      ref_code = late_code;
    end
    ref_go = (ref_code == STOP_NONE);
  end

  // ---------------------------------------------------------------------------
  // Phase sequence
  // ---------------------------------------------------------------------------
  assign to_out   = !ref_go && (((phase_r == PH_LEFT) && !enter_r && i_left_done)
                               || (((phase_r == PH_REF_KEY) || (phase_r == PH_REF_ROW))
                                   && i_pass_done));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r <= PH_IDLE;
      enter_r <= 1'b0;
    end else begin
      enter_r <= 1'b0;
      unique case (phase_r)
        PH_IDLE: begin
          if (i_win_take) begin
            phase_r <= PH_BUILD;
            enter_r <= 1'b1;
          end
        end
        PH_BUILD: begin
          if (!enter_r && i_build_done && settled) begin
            phase_r <= PH_SCATTER;
            enter_r <= 1'b1;
          end
        end
        PH_SCATTER: begin
          if (!enter_r && i_scatter_done) begin
            phase_r <= PH_SEED_ROWS;
            enter_r <= 1'b1;
          end
        end
        PH_SEED_ROWS: begin
          if (!enter_r && i_seed_done) begin
            phase_r <= PH_SEED_KEY;
            enter_r <= 1'b1;
          end
        end
        PH_SEED_KEY: begin
          if (i_pass_done) begin
            phase_r <= PH_SEED_ROW;
            enter_r <= 1'b1;
          end
        end
        PH_SEED_ROW: begin
          if (i_pass_done) begin
            enter_r <= 1'b1;
            if ((level_commits_r == '0) || i_all_placed || late_stop) begin
              phase_r <= PH_LEFT;
            end else begin
              phase_r <= PH_SEED_KEY;
            end
          end
        end
        PH_LEFT: begin
          if (!enter_r && i_left_done) begin
            enter_r <= 1'b1;
            phase_r <= ref_go ? PH_REF_KEY : PH_OUT;
          end
        end
        PH_REF_KEY: begin
          if (i_pass_done) begin
            enter_r <= 1'b1;
            phase_r <= ref_go ? PH_REF_ROW : PH_OUT;
          end
        end
        PH_REF_ROW: begin
          if (i_pass_done) begin
            enter_r <= 1'b1;
            phase_r <= ref_go ? PH_REF_KEY : PH_OUT;
          end
        end
        PH_OUT: begin
          if (!enter_r && i_out_done) begin
            phase_r <= PH_OFFER;
          end
        end
        PH_OFFER: begin
          if (i_out_take) begin
            phase_r <= PH_IDLE;
          end
        end
        default: phase_r <= PH_IDLE;
      endcase
    end
  end

  assign o_build_start   = enter_r && (phase_r == PH_BUILD);
  assign o_scatter_start = enter_r && (phase_r == PH_SCATTER);
  assign o_left_start    = enter_r && (phase_r == PH_LEFT);
  assign o_out_start     = enter_r && (phase_r == PH_OUT);
  assign o_pass_start    = enter_r && pass_phase;

  always_comb begin
    unique case (phase_r)
      PH_SEED_KEY: o_pass_kind = PASS_SEED_KEY;
      PH_SEED_ROW: o_pass_kind = PASS_SEED_ROW;
      PH_REF_KEY:  o_pass_kind = PASS_REF_KEY;
      default:     o_pass_kind = PASS_REF_ROW;
    endcase
  end

  assign o_phase = phase_r;
  assign o_enter = enter_r;

  // ---------------------------------------------------------------------------
  // Status counters
  // ---------------------------------------------------------------------------
  dsk_part_stat_t stat_r;
  logic [PCYC_W-1:0] pass_len_r;

  always_ff @(posedge i_clk) begin
    if (i_win_take) begin
      stat_r          <= '0;
      seed_levels_r   <= '0;
      ref_passes_r    <= '0;
      ref_cycles_r    <= '0;
      level_commits_r <= '0;
      round_moves_r   <= '0;
      row_moves_r     <= '0;
      key_moves_r     <= '0;
      stop_r          <= STOP_NONE;
      pass_len_r      <= '0;
    end else begin
      unique case (phase_r)
        PH_BUILD: stat_r.build_cycles <= stat_r.build_cycles + 1'b1;
        PH_SCATTER: stat_r.scatter_cycles <= stat_r.scatter_cycles + 1'b1;
        PH_SEED_ROWS, PH_SEED_KEY, PH_SEED_ROW: stat_r.seed_cycles <= stat_r.seed_cycles + 1'b1;
        PH_LEFT: stat_r.left_cycles <= stat_r.left_cycles + 1'b1;
        PH_REF_KEY, PH_REF_ROW: begin
          stat_r.refine_cycles <= stat_r.refine_cycles + 1'b1;
          ref_cycles_r         <= ref_cycles_r + 1'b1;
        end
        PH_OUT: stat_r.out_cycles <= stat_r.out_cycles + 1'b1;
        default: ;
      endcase

      if (o_pass_start) begin
        pass_len_r <= '0;
      end else if (pass_phase) begin
        pass_len_r <= pass_len_r + 1'b1;
      end

      if (o_pass_start && (phase_r == PH_SEED_ROW)) begin
        level_commits_r <= '0;
      end else if (phase_r == PH_SEED_ROW) begin
        level_commits_r <= level_commits_r + PCYC_W'(i_pass_commits);
      end

      if (o_pass_start && (phase_r == PH_REF_KEY)) begin
        round_moves_r <= '0;
      end else if ((phase_r == PH_REF_KEY) || (phase_r == PH_REF_ROW)) begin
        round_moves_r <= round_moves_r + PCYC_W'(i_pass_commits);
      end

      if (phase_r == PH_REF_ROW) begin
        row_moves_r <= row_moves_r + PCYC_W'(i_pass_commits);
      end
      if (phase_r == PH_REF_KEY) begin
        key_moves_r <= key_moves_r + PCYC_W'(i_pass_commits);
      end

      if (i_pass_done) begin
        stat_r.pass_cycles <= pass_len_r + 1'b1;
        stat_r.edges       <= stat_r.edges + EDGE_W'(i_nnz);
        if (phase_r == PH_SEED_ROW) begin
          seed_levels_r <= seed_levels_r + 1'b1;
        end
        if ((phase_r == PH_REF_KEY) || (phase_r == PH_REF_ROW)) begin
          ref_passes_r <= ref_passes_r + 1'b1;
        end
      end

      if (to_out) begin
        stop_r <= ref_code;
      end
    end
  end

  always_comb begin
    o_stat               = stat_r;
    o_stat.seed_levels   = seed_levels_r;
    o_stat.refine_passes = ref_passes_r;
    o_stat.row_moves     = row_moves_r;
    o_stat.key_moves     = key_moves_r;
    o_stat.deadline      = deadline_r;
    o_stat.stop          = stop_r;
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A window leaves refinement with the code of a stop that held.
  a_stop_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    to_out |-> (ref_code != STOP_NONE));
  a_windows_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) windows_r != 2'd3);
  // The last window of a job stops on its deadline only while a cluster
  // waits, and never hands the lanes over.
  a_last_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (to_out && i_last) |-> ((ref_code != STOP_HANDOVER)
                            && ((ref_code != STOP_DEADLINE) || waiting_r)));
  // The engine scatters a held window only after its prefix sums.
  a_next_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_next_scattered |-> (i_next_built && i_win_valid));
  a_pass_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_pass_done && (phase_r == PH_REF_KEY)) |-> !ref_passes_r[0]);
`endif

endmodule
