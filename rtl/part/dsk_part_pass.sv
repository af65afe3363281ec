// =============================================================================
// dsk_part_pass.sv : key and row passes over the runs in N lanes
// =============================================================================

module dsk_part_pass
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    localparam int unsigned NB         = $clog2(N_CLUSTERS),
    localparam int unsigned CLI_W      = NB,
    localparam int unsigned WORDS      = WINDOW_NNZ / N_CLUSTERS,
    localparam int unsigned WADDR_W    = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // pass
    input  logic                                        i_start,
    input  dsk_part_pass_e                              i_kind,
    input  logic           [     CNT_W-1:0]             i_nnz,
    input  logic           [      EW_W-1:0]             i_ew,
    input  logic           [          15:0]             i_lambda,
    input  logic           [          15:0]             i_move_cost,
    input  logic           [     CAP_W-1:0]             i_limit,
    input  logic           [     CNT_W-1:0]             i_hub,
    input  logic           [N_CLUSTERS-1:0][ROOM_W-1:0] i_room,
    output logic                                        o_busy,
    output logic                                        o_done,

    // cluster state and its changes
    input  logic [N_CLUSTERS-1:0][LOAD_W-1:0] i_load,
    input  logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_used,
    output logic [N_CLUSTERS-1:0][LOAD_W-1:0] o_load_add,
    output logic [N_CLUSTERS-1:0][LOAD_W-1:0] o_load_sub,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_rows_add,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_rows_sub,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_used_add,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_used_sub,
    output logic [       CLI_W:0]             o_commits,

    // runs
    output logic                           o_run_rd_en,
    output logic          [   WADDR_W-1:0] o_run_rd_addr,
    input  dsk_part_run_t [N_CLUSTERS-1:0] i_run_rd_data,

    // tables
    output logic            [N_CLUSTERS-1:0]                 o_place_re,
    input  dsk_part_place_t [N_CLUSTERS-1:0][N_CLUSTERS-1:0] i_place_rdata,
    output logic            [N_CLUSTERS-1:0]                 o_home_re,
    input  dsk_part_home_t  [N_CLUSTERS-1:0][N_CLUSTERS-1:0] i_home_rdata,
    output logic                                             o_place_we,
    output logic                                             o_home_we,
    output logic            [   WADDR_W-1:0]                 o_waddr,
    output dsk_part_place_t [N_CLUSTERS-1:0]                 o_place_wdata,
    output dsk_part_home_t  [N_CLUSTERS-1:0]                 o_home_wdata
);

  localparam int unsigned N = N_CLUSTERS;
  // stages from the run read to the commit
  localparam int unsigned DEPTH = 9;

  typedef struct packed {
    logic            valid;
    logic [ID_W-1:0] vertex;
  } lane_t;

  logic                       row_kind_r;
  logic                       refine_r;
  dsk_part_pass_e             kind_r;
  logic           [CNT_W-1:0] groups;
  logic           [CNT_W-1:0] issue_r;
  logic                       issuing_r;
  logic                       flush_wr_r;
  logic           [DEPTH-1:0] pipe_r;
  logic           [DEPTH-1:0] pipe_last_r;

  assign groups = CNT_W'((32'(i_nnz) + N - 1) >> NB);

  // A seed key pass measures the loads against SHARE, which equals the
  // group count, whatever limit dsk_part gives the pass.
  logic [CAP_W-1:0] gain_limit_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      gain_limit_r <= (i_kind == PASS_SEED_KEY) ? CAP_W'(groups) : i_limit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      kind_r     <= i_kind;
      row_kind_r <= (i_kind == PASS_SEED_ROW) || (i_kind == PASS_REF_ROW);
      refine_r   <= (i_kind == PASS_REF_ROW) || (i_kind == PASS_REF_KEY);
    end
  end

  // ---------------------------------------------------------------------------
  // Group issue and stage valids
  // ---------------------------------------------------------------------------
  assign o_run_rd_en   = issuing_r;
  assign o_run_rd_addr = WADDR_W'(issue_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      issuing_r   <= 1'b0;
      pipe_r      <= '0;
      pipe_last_r <= '0;
    end else begin
      if (i_start) begin
        issuing_r <= 1'b1;
      end else if (issuing_r && ((issue_r + 1'b1) >= groups)) begin
        issuing_r <= 1'b0;
      end
      pipe_r      <= {pipe_r[DEPTH-2:0], issuing_r};
      pipe_last_r <= {pipe_last_r[DEPTH-2:0], issuing_r && ((issue_r + 1'b1) >= groups)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      issue_r <= '0;
    end else if (issuing_r) begin
      issue_r <= issue_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: run entries, label and own-vertex reads
  // ---------------------------------------------------------------------------
  // dsk_part addresses the table reads straight from the run entries, so
  // that the run read data does not pass through this module to an output.
  logic  [CNT_W-1:0]         group1_r;
  lane_t [    N-1:0]         lane1;
  lane_t [    N-1:0]         lane2_r;
  logic  [    N-1:0][NB-1:0] label_slot2_r;
  logic  [    N-1:0][NB-1:0] own_slot2_r;

  always_comb begin
    for (int l = 0; l < int'(N); l++) begin
      lane1[l].valid  = (32'(group1_r) * N + l) < 32'(i_nnz);
      lane1[l].vertex = i_run_rd_data[l].vertex;
      o_place_re[l]   = pipe_r[0];
      o_home_re[l]    = pipe_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (issuing_r) begin
      group1_r <= issue_r;
    end
    lane2_r <= lane1;
    for (int l = 0; l < int'(N); l++) begin
      own_slot2_r[l]   <= NB'(i_run_rd_data[l].vertex);
      label_slot2_r[l] <= NB'(i_run_rd_data[l].other);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: vertex ends and the segmented histogram
  // ---------------------------------------------------------------------------
  logic            [N-1:0]                       label_valid;
  logic            [N-1:0][CLI_W-1:0]            label;
  logic            [N-1:0]                       vertex_end;
  dsk_part_place_t [N-1:0]                       own_place;
  dsk_part_home_t  [N-1:0]                       own_home;
  logic            [N-1:0]                       lane_valid2;
  logic            [N-1:0][ ID_W-1:0]            lane_vertex2;
  logic            [N-1:0][    N-1:0][CNT_W-1:0] hist;
  logic            [N-1:0][CNT_W-1:0]            degree;

  always_comb begin
    for (int l = 0; l < int'(N); l++) begin
      dsk_part_place_t pl;
      dsk_part_home_t  hm;
      pl              = i_place_rdata[l][row_kind_r?own_slot2_r[l] : label_slot2_r[l]];
      hm              = i_home_rdata[l][row_kind_r?label_slot2_r[l] : own_slot2_r[l]];
      own_place[l]    = pl;
      own_home[l]     = hm;
      lane_valid2[l]  = lane2_r[l].valid;
      lane_vertex2[l] = lane2_r[l].vertex;
      if (row_kind_r) begin
        label_valid[l] = hm.valid;
        label[l]       = CLI_W'(hm.cluster);
      end else begin
        label_valid[l] = pl.placed;
        label[l]       = CLI_W'(pl.cluster);
      end
      if (l == int'(N) - 1) begin
        vertex_end[l] = lane2_r[l].valid
                        && (!pipe_r[0] || !lane1[0].valid || (lane1[0].vertex != lane2_r[l].vertex));
      end else begin
        vertex_end[l] = lane2_r[l].valid
                        && (!lane2_r[l+1].valid || (lane2_r[l+1].vertex != lane2_r[l].vertex));
      end
    end
  end

  dsk_part_hist #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_hist (
      .i_clk        (i_clk),
      .i_clear      (i_start),
      .i_advance    (pipe_r[1]),
      .i_valid      (lane_valid2),
      .i_vertex     (lane_vertex2),
      .i_label_valid(label_valid),
      .i_label      (label),
      .o_hist       (hist),
      .o_degree     (degree)
  );

  // ---------------------------------------------------------------------------
  // Cluster state at the boundary
  // ---------------------------------------------------------------------------
  // The changes leave through registers, and dsk_part adds them to its
  // loads and room used one edge later. So the inputs lack the batch of the
  // previous cycle, which is still in the output registers. The base
  // registers below add the batch before that one, and the rule adds the
  // pending batch from the output registers. Every batch is then decided
  // against the state after the batch before it, no batch waits, and no
  // input port reaches an output.
  logic        [  N-1:0][LOAD_W-1:0] load_add;
  logic        [  N-1:0][LOAD_W-1:0] load_sub;
  logic        [  N-1:0][ROOM_W-1:0] used_add;
  logic        [  N-1:0][ROOM_W-1:0] used_sub;
  logic        [  N-1:0][ROOM_W-1:0] rows_add;
  logic        [  N-1:0][ROOM_W-1:0] rows_sub;
  logic        [  N-1:0][LOAD_W-1:0] load_add_r;
  logic        [  N-1:0][LOAD_W-1:0] load_sub_r;
  logic        [  N-1:0][ROOM_W-1:0] used_add_r;
  logic        [  N-1:0][ROOM_W-1:0] used_sub_r;
  logic        [  N-1:0][ROOM_W-1:0] rows_add_r;
  logic        [  N-1:0][ROOM_W-1:0] rows_sub_r;
  logic        [CLI_W:0]             commits;
  logic        [CLI_W:0]             commits_r;
  logic        [  N-1:0][LOAD_W-1:0] load_base_r;
  logic        [  N-1:0][ROOM_W-1:0] used_base_r;
  logic signed [  N-1:0][ CAP_W+1:0] load_left_base_r;
  logic signed [  N-1:0][ROOM_W+1:0] room_left_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      load_add_r <= '0;
      load_sub_r <= '0;
      used_add_r <= '0;
      used_sub_r <= '0;
      rows_add_r <= '0;
      rows_sub_r <= '0;
      commits_r  <= '0;
    end else begin
      load_add_r <= load_add;
      load_sub_r <= load_sub;
      used_add_r <= used_add;
      used_sub_r <= used_sub;
      rows_add_r <= rows_add;
      rows_sub_r <= rows_sub;
      commits_r  <= commits;
    end
  end

  // L and U after every batch but the pending one, and their headroom to
  // the limit and to the room
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < int'(N); c++) begin
      logic [LOAD_W-1:0] load;
      logic [ROOM_W-1:0] used;
      load = i_load[c] + load_add_r[c] - load_sub_r[c];
      used = i_used[c] + used_add_r[c] - used_sub_r[c];
      load_base_r[c] <= load;
      used_base_r[c] <= used;
      load_left_base_r[c] <= $signed((CAP_W + 2)'(i_limit)) - $signed((CAP_W + 2)'(load));
      room_left_base_r[c] <= $signed((ROOM_W + 2)'(i_room[c])) - $signed((ROOM_W + 2)'(used));
    end
  end

  // the same with the pending batch
  logic        [N-1:0][LOAD_W-1:0] load_now;
  logic        [N-1:0][ROOM_W-1:0] used_now;
  logic signed [N-1:0][ CAP_W+1:0] load_left;
  logic signed [N-1:0][ROOM_W+1:0] room_left;

  always_comb begin
    for (int c = 0; c < int'(N); c++) begin
      load_now[c] = load_base_r[c] + load_add_r[c] - load_sub_r[c];
      used_now[c] = used_base_r[c] + used_add_r[c] - used_sub_r[c];
      load_left[c] = $signed(load_left_base_r[c]) - $signed((CAP_W + 2)'(load_add_r[c])) +
          $signed((CAP_W + 2)'(load_sub_r[c]));
      room_left[c] = $signed(room_left_base_r[c]) - $signed((ROOM_W + 2)'(used_add_r[c])) +
          $signed((ROOM_W + 2)'(used_sub_r[c]));
    end
  end

  // The weights are constant for the window. They are registered here,
  // because the input delay and the fan-out to every lane's products left
  // the balance product short of the clock at product size.
  logic [EW_W-1:0] ew_r;
  logic [    15:0] lambda_r;
  logic [    15:0] move_cost_r;

  always_ff @(posedge i_clk) begin
    ew_r        <= i_ew;
    lambda_r    <= i_lambda;
    move_cost_r <= i_move_cost;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: decisions in every lane
  // ---------------------------------------------------------------------------
  logic            [N-1:0]                         end3_r;
  logic            [N-1:0][   ID_W-1:0]            vertex3_r;
  logic            [N-1:0][      N-1:0][CNT_W-1:0] hist3_r;
  logic            [N-1:0][  CNT_W-1:0]            degree3_r;
  dsk_part_place_t [N-1:0]                         place3_r;
  dsk_part_home_t  [N-1:0]                         home3_r;
  logic            [N-1:0]                         cand;
  logic            [N-1:0][  CLI_W-1:0]            target;
  logic signed     [N-1:0][DELTA_W-1:0]            lag_delta;
  logic signed     [N-1:0][  EFF_W-1:0]            lag_eff;
  logic            [N-1:0][SLACK_W-1:0]            lag_slack;

  always_ff @(posedge i_clk) begin
    end3_r    <= pipe_r[1] ? vertex_end : '0;
    vertex3_r <= lane_vertex2;
    hist3_r   <= hist;
    degree3_r <= degree;
    place3_r  <= own_place;
    home3_r   <= own_home;
  end

  for (genvar l = 0; l < int'(N); l++) begin : g_gain
    dsk_part_gain #(
        .N_CLUSTERS(N_CLUSTERS)
    ) u_gain (
        .i_clk      (i_clk),
        .i_kind     (kind_r),
        .i_ew       (ew_r),
        .i_lambda   (lambda_r),
        .i_move_cost(move_cost_r),
        .i_limit    (gain_limit_r),
        .i_hub      (i_hub),
        .i_room     (i_room),
        .i_load     (load_now),
        .i_used     (used_now),
        .i_end      (end3_r[l]),
        .i_hist     (hist3_r[l]),
        .i_degree   (degree3_r[l]),
        .i_place    (place3_r[l]),
        .i_home     (home3_r[l]),
        .o_cand     (cand[l]),
        .o_target   (target[l]),
        .o_delta    (lag_delta[l]),
        .o_eff      (lag_eff[l]),
        .o_slack    (lag_slack[l])
    );
  end

  // the vertex fields wait five cycles for their decision
  localparam int unsigned WAIT = 5;

  logic            [WAIT-1:0][N-1:0]            end_q_r;
  logic            [WAIT-1:0][N-1:0][ ID_W-1:0] vertex_q_r;
  logic            [WAIT-1:0][N-1:0][CNT_W-1:0] degree_q_r;
  dsk_part_place_t [WAIT-1:0][N-1:0]            place_q_r;
  dsk_part_home_t  [WAIT-1:0][N-1:0]            home_q_r;

  always_ff @(posedge i_clk) begin
    end_q_r    <= {end_q_r[WAIT-2:0], end3_r};
    vertex_q_r <= {vertex_q_r[WAIT-2:0], vertex3_r};
    degree_q_r <= {degree_q_r[WAIT-2:0], degree3_r};
    place_q_r  <= {place_q_r[WAIT-2:0], place3_r};
    home_q_r   <= {home_q_r[WAIT-2:0], home3_r};
  end

  // ---------------------------------------------------------------------------
  // Stage 8: batch rule against the exact state
  // ---------------------------------------------------------------------------
  logic            [N-1:0]            c_end;
  logic            [N-1:0][ ID_W-1:0] c_vertex;
  logic            [N-1:0][CNT_W-1:0] c_degree;
  dsk_part_place_t [N-1:0]            c_place;
  dsk_part_home_t  [N-1:0]            c_home;
  logic            [N-1:0]            accept;
  dsk_part_place_t [N-1:0]            new_place;
  dsk_part_home_t  [N-1:0]            new_home;
  logic                               commit_valid;

  assign commit_valid = pipe_r[DEPTH-2];
  assign c_end        = commit_valid ? end_q_r[WAIT-1] : '0;
  assign c_vertex     = vertex_q_r[WAIT-1];
  assign c_degree     = degree_q_r[WAIT-1];
  assign c_place      = place_q_r[WAIT-1];
  assign c_home       = home_q_r[WAIT-1];

  // Each lane adds the earlier candidates of the batch on its own target.
  // A rejected candidate still counts, so a batch never takes a cluster
  // past its limit or its room in total. A batch holds distinct vertices,
  // so its degrees sum to at most W and the sums fit in CNT_W bits.
  logic [N-1:0]            active;
  logic [N-1:0][CLI_W-1:0] source;
  logic [N-1:0]            use_to;
  logic [N-1:0]            use_from;

  always_comb begin
    for (int k = 0; k < int'(N); k++) begin
      active[k]   = c_end[k] && cand[k];
      source[k]   = CLI_W'(c_place[k].cluster);
      use_to[k]   = !(c_place[k].carried && (CLI_W'(c_place[k].aff) == target[k]));
      use_from[k] = !(c_place[k].carried && (c_place[k].aff == c_place[k].cluster));
    end
  end

  // A refinement move also needs its target's lead over the source, with
  // every earlier candidate of the batch into the target and out of the
  // source counted as committed, to exceed the lagged lead by no more than
  // the slack that its lagged gain pays for. Its gain against the loads that
  // the earlier commits leave then stays positive, whichever of them commit.
  logic [N-1:0][CNT_W-1:0] prefix_load;
  logic [N-1:0][CNT_W-1:0] prefix_leave;
  logic [N-1:0]            lead_ok;

  always_comb begin
    for (int k = 0; k < int'(N); k++) begin
      logic        [TREE_N-1:0][CNT_W-1:0] degree_before;
      logic        [TREE_N-1:0][CNT_W-1:0] degree_leave;
      logic        [     N-1:0]            used_before;
      logic        [       4:0]            prefix_used;
      logic signed [ CAP_W+1:0]            lead_left;
      logic                                fits;
      degree_before = '0;
      degree_leave  = '0;
      for (int q = 0; q < int'(N); q++) begin
        logic same;
        logic leave;
        same             = (q <= k) && active[q] && (target[q] == target[k]);
        leave            = (q < k) && active[q] && (source[q] == source[k]);
        degree_before[q] = same ? c_degree[q] : '0;
        degree_leave[q]  = leave ? c_degree[q] : '0;
        used_before[q]   = same && use_to[q];
      end
      prefix_load[k] = sum_count(degree_before);
      prefix_leave[k] = sum_count(degree_leave);
      prefix_used = count_ones(TREE_N'(used_before));
      fits = ($signed((CAP_W + 2)'(prefix_load[k])) <= $signed(load_left[target[k]])) &&
          ($signed((ROOM_W + 2)'(prefix_used)) <= $signed(room_left[target[k]]));
      lead_left = (CAP_W + 2)'($signed(lag_delta[k])) - $signed((CAP_W + 2)'(load_now[target[k]])) +
          $signed((CAP_W + 2)'(load_now[source[k]])) + $signed((CAP_W + 2)'(lag_slack[k]));
      lead_ok[k] = ($signed((CAP_W + 2)'(prefix_load[k])) +
                    $signed((CAP_W + 2)'(prefix_leave[k]))) <= lead_left;
      if (row_kind_r) begin
        accept[k] = active[k] && fits && (!refine_r || lead_ok[k]);
      end else begin
        accept[k] = active[k];
      end
    end
  end

  always_comb begin
    new_place = c_place;
    new_home  = c_home;
    for (int k = 0; k < int'(N); k++) begin
      if (accept[k]) begin
        if (row_kind_r) begin
          new_place[k].placed  = 1'b1;
          new_place[k].cluster = CL_W'(target[k]);
        end else begin
          new_home[k].valid   = 1'b1;
          new_home[k].cluster = CL_W'(target[k]);
        end
      end
    end
    commits = (CLI_W + 1)'(count_ones(TREE_N'(accept)));
  end

  // cluster changes by tree
  always_comb begin
    for (int c = 0; c < int'(N); c++) begin
      logic [TREE_N-1:0][CNT_W-1:0] degree_to;
      logic [TREE_N-1:0][CNT_W-1:0] degree_from;
      logic [     N-1:0]            move_to;
      logic [     N-1:0]            move_from;
      degree_to   = '0;
      degree_from = '0;
      for (int k = 0; k < int'(N); k++) begin
        move_to[k]     = row_kind_r && accept[k] && (32'(target[k]) == c);
        move_from[k]   = row_kind_r && accept[k] && c_place[k].placed && (32'(source[k]) == c);
        degree_to[k]   = move_to[k] ? c_degree[k] : '0;
        degree_from[k] = move_from[k] ? c_degree[k] : '0;
      end
      load_add[c] = LOAD_W'(sum_count(degree_to));
      load_sub[c] = LOAD_W'(sum_count(degree_from));
      used_add[c] = ROOM_W'(count_ones(TREE_N'(move_to & use_to)));
      used_sub[c] = ROOM_W'(count_ones(TREE_N'(move_from & use_from)));
      rows_add[c] = ROOM_W'(count_ones(TREE_N'(move_to)));
      rows_sub[c] = ROOM_W'(count_ones(TREE_N'(move_from)));
    end
  end

  assign o_load_add = load_add_r;
  assign o_load_sub = load_sub_r;
  assign o_used_add = used_add_r;
  assign o_used_sub = used_sub_r;
  assign o_rows_add = rows_add_r;
  assign o_rows_sub = rows_sub_r;
  assign o_commits  = commits_r;

  // ---------------------------------------------------------------------------
  // Word assembly: a batch holds consecutive vertices, so at most one word
  // completes per cycle
  // ---------------------------------------------------------------------------
  typedef logic [$bits(dsk_part_place_t)-1:0] entry_t;

  entry_t [      N-1:0] cur_r;
  entry_t [      N-1:0] cur_nxt;
  entry_t [      N-1:0] next_nxt;
  logic                 cur_used_r;
  logic                 cur_used_nxt;
  logic                 next_used;
  logic   [WADDR_W-1:0] word_r;
  logic                 complete;

  always_comb begin
    cur_nxt      = cur_r;
    next_nxt     = '0;
    cur_used_nxt = cur_used_r;
    next_used    = 1'b0;
    complete     = 1'b0;
    for (int k = 0; k < int'(N); k++) begin
      entry_t e;
      e = row_kind_r ? entry_t'(new_place[k]) : entry_t'(new_home[k]);
      if (c_end[k]) begin
        if (WADDR_W'(c_vertex[k] >> NB) == word_r) begin
          cur_nxt[NB'(c_vertex[k])] = e;
          cur_used_nxt = 1'b1;
          if (NB'(c_vertex[k]) == NB'(N - 1)) begin
            complete = 1'b1;
          end
        end else begin
          next_nxt[NB'(c_vertex[k])] = e;
          next_used = 1'b1;
        end
      end
    end
  end

  logic                 wr_valid_r;
  logic                 commit_last;
  logic   [WADDR_W-1:0] wr_word_r;
  entry_t [      N-1:0] wr_data_r;

  assign commit_last = commit_valid && pipe_last_r[DEPTH-2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_valid_r <= 1'b0;
      flush_wr_r <= 1'b0;
    end else begin
      wr_valid_r <= (commit_valid && complete) || flush_wr_r;
      flush_wr_r <= commit_last && (complete ? next_used : cur_used_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      word_r     <= '0;
      cur_r      <= '0;
      cur_used_r <= 1'b0;
    end else if (commit_valid) begin
      if (complete) begin
        word_r     <= word_r + 1'b1;
        cur_r      <= next_nxt;
        cur_used_r <= next_used;
      end else begin
        cur_r      <= cur_nxt;
        cur_used_r <= cur_used_nxt;
      end
    end
    if (flush_wr_r) begin
      wr_word_r <= word_r;
      wr_data_r <= cur_r;
    end else begin
      wr_word_r <= word_r;
      wr_data_r <= cur_nxt;
    end
  end

  assign o_waddr    = wr_word_r;
  assign o_place_we = wr_valid_r && row_kind_r;
  assign o_home_we  = wr_valid_r && !row_kind_r;

  always_comb begin
    for (int s = 0; s < int'(N); s++) begin
      o_place_wdata[s] = dsk_part_place_t'(wr_data_r[s]);
      o_home_wdata[s]  = dsk_part_home_t'(wr_data_r[s][$bits(dsk_part_home_t)-1:0]);
    end
  end

  assign o_busy = issuing_r || (pipe_r != '0) || wr_valid_r || flush_wr_r;

  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= o_busy || i_start;
    end
  end

  assign o_done = busy_r && !o_busy;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> !o_busy);
  a_batch_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (commit_valid && next_used) |-> complete);
  a_single_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    flush_wr_r |-> !(commit_valid && complete));
  a_start_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> !busy_r);

`ifndef FORMAL
  // Objective of refinement: 256 x F less PART_MOVE_COST per row off its
  // affinity, with the homes of the pass. Each commit's gain is taken
  // against the loads that the commits before it in the batch leave. The
  // proofs hold PART_BUDGET at zero, so these checks stay out of them.
  localparam int unsigned GAIN_W = 64;

  logic signed [     N-1:0][GAIN_W-1:0] commit_gain;
  logic signed [GAIN_W-1:0]             batch_gain;
  logic signed [GAIN_W-1:0]             pass_gain_r;

  always_comb begin
    batch_gain = '0;
    for (int k = 0; k < int'(N); k++) begin
      logic signed [GAIN_W-1:0] target_load;
      logic signed [GAIN_W-1:0] source_load;
      logic signed [GAIN_W-1:0] exact_lead;
      target_load = GAIN_W'(load_now[target[k]]);
      source_load = GAIN_W'(load_now[source[k]]);
      for (int q = 0; q < k; q++) begin
        if (accept[q]) begin
          if (target[q] == target[k]) target_load += GAIN_W'(c_degree[q]);
          if (source[q] == target[k]) target_load -= GAIN_W'(c_degree[q]);
          if (target[q] == source[k]) source_load += GAIN_W'(c_degree[q]);
          if (source[q] == source[k]) source_load -= GAIN_W'(c_degree[q]);
        end
      end
      exact_lead = target_load - source_load + GAIN_W'(c_degree[k]);
      if (row_kind_r) begin
        commit_gain[k] = GAIN_W'(lag_eff[k]) -
            $signed(GAIN_W'(2 * lambda_r * c_degree[k])) * (exact_lead - GAIN_W'(lag_delta[k]));
      end else begin
        commit_gain[k] = $signed(GAIN_W'(ew_r)) * GAIN_W'(lag_eff[k]);
      end
      if (refine_r && accept[k]) begin
        batch_gain += commit_gain[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      pass_gain_r <= '0;
    end else if (commit_valid) begin
      pass_gain_r <= pass_gain_r + batch_gain;
    end
  end

  for (genvar k = 0; k < int'(N); k++) begin : g_commit_checks
    a_commit_gains :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (commit_valid && refine_r && accept[k]) |-> (commit_gain[k] > 0));
  end

  a_objective_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (commit_valid && refine_r) |-> ((pass_gain_r + batch_gain) >= pass_gain_r));
`endif
`endif

endmodule
