// =============================================================================
// tb_dsk_part.sv : dsk_part testbench with window and directory models
// =============================================================================

module tb_dsk_part;
  import dsk_pkg::*;

  parameter int unsigned N_CLUSTERS = 8;
  parameter int unsigned WINDOW_NNZ = 2048;
  localparam int unsigned N_PORTS = 2;
  localparam int unsigned NB = $clog2(N_CLUSTERS);
  localparam int unsigned HUB = WINDOW_NNZ / N_CLUSTERS;
  localparam int unsigned MAX_LIST = (WINDOW_NNZ < 512) ? WINDOW_NNZ : 512;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                         clk;
  logic                         rst_n;
  dsk_job_cfg_t                 cfg;
  logic                         job_start;
  dsk_part_regs_t               regs;
  logic                         stop;
  logic                         flush;
  logic                         win_valid;
  logic                         win_ready;
  dsk_win_info_t                win;
  logic           [N_PORTS-1:0] row_rd_en;
  dsk_win_rd_t    [N_PORTS-1:0] row_rd;
  dsk_row_info_t  [N_PORTS-1:0] row_rd_data;
  logic           [N_PORTS-1:0] key_rd_en;
  dsk_win_rd_t    [N_PORTS-1:0] key_rd;
  dsk_key_info_t  [N_PORTS-1:0] key_rd_data;
  logic                         tap_valid;
  logic                         tap_buf;
  logic           [   ID_W-1:0] tap_index;
  logic           [   ID_W-1:0] tap_row_id;
  logic           [   ID_W-1:0] tap_key_id;
  logic                         tap_link;
  logic           [   ID_W-1:0] tap_tail;
  logic                         tap_key_link;
  logic           [   ID_W-1:0] tap_key_tail;
  logic                         res_rd_en;
  logic           [  KEY_W-1:0] res_rd_okey;
  logic                         res_rd_hit;
  logic           [   CL_W-1:0] res_rd_cluster;
  logic                         out_valid;
  logic                         out_ready;
  dsk_part_out_t                out;
  logic                         list_rd_en;
  dsk_list_rd_t                 list_rd;
  logic           [   ID_W-1:0] list_rd_data;
  logic                         compute_waiting;

  dsk_part #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ),
      .N_PORTS   (N_PORTS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_job_start      (job_start),
      .i_regs           (regs),
      .i_stop           (stop),
      .i_flush          (flush),
      .i_win_valid      (win_valid),
      .o_win_ready      (win_ready),
      .i_win            (win),
      .o_row_rd_en      (row_rd_en),
      .o_row_rd         (row_rd),
      .i_row_rd_data    (row_rd_data),
      .o_key_rd_en      (key_rd_en),
      .o_key_rd         (key_rd),
      .i_key_rd_data    (key_rd_data),
      .i_tap_valid      (tap_valid),
      .i_tap_buf        (tap_buf),
      .i_tap_index      (tap_index),
      .i_tap_row_id     (tap_row_id),
      .i_tap_key_id     (tap_key_id),
      .i_tap_link       (tap_link),
      .i_tap_tail       (tap_tail),
      .i_tap_key_link   (tap_key_link),
      .i_tap_key_tail   (tap_key_tail),
      .o_res_rd_en      (res_rd_en),
      .o_res_rd_okey    (res_rd_okey),
      .i_res_rd_hit     (res_rd_hit),
      .i_res_rd_cluster (res_rd_cluster),
      .o_out_valid      (out_valid),
      .i_out_ready      (out_ready),
      .o_out            (out),
      .i_list_rd_en     (list_rd_en),
      .i_list_rd        (list_rd),
      .o_list_rd_data   (list_rd_data),
      .i_compute_waiting(compute_waiting)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int cycle_count;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  // ---------------------------------------------------------------------------
  // Window buffer model, read latency WIN_RD_LAT
  // ---------------------------------------------------------------------------
  dsk_row_info_t row_mem [2][WINDOW_NNZ];
  dsk_key_info_t key_mem [2][WINDOW_NNZ];
  int            buf_rows[2];
  int            buf_keys[2];
  dsk_row_info_t row_pipe[N_PORTS][WIN_RD_LAT];
  dsk_key_info_t key_pipe[N_PORTS][WIN_RD_LAT];
  int            errors;
  int            checks;
  string         group;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $display("ERROR: %s: %s (window %0d)", group, what, window_no);
    end
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < int'(N_PORTS); p++) begin
      for (int s = int'(WIN_RD_LAT) - 1; s > 0; s--) begin
        row_pipe[p][s] <= row_pipe[p][s-1];
        key_pipe[p][s] <= key_pipe[p][s-1];
      end
      row_pipe[p][0] <= 'x;
      key_pipe[p][0] <= 'x;
      if (rst_n && row_rd_en[p]) begin
        check(int'(row_rd[p].addr) < buf_rows[row_rd[p].buf_sel], "row read inside the window");
        row_pipe[p][0] <= row_mem[row_rd[p].buf_sel][row_rd[p].addr];
      end
      if (rst_n && key_rd_en[p]) begin
        check(int'(key_rd[p].addr) < buf_keys[key_rd[p].buf_sel], "key read inside the window");
        key_pipe[p][0] <= key_mem[key_rd[p].buf_sel][key_rd[p].addr];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < int'(N_PORTS); p++) begin
      row_rd_data[p] = row_pipe[p][WIN_RD_LAT-1];
      key_rd_data[p] = key_pipe[p][WIN_RD_LAT-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Record tap model
  // ---------------------------------------------------------------------------
  // A window's records enter through the tap in index order before the window
  // is offered. While a window is partitioned, random records go to the other
  // buffer, which must leave the window's own records untouched.
  typedef struct {
    int index;
    int row_id;
    int key_id;
    bit link;
    int tail;
    bit key_link;
    int key_tail;
  } tap_rec_t;

  tap_rec_t tap_fill_q[$];
  int       tap_fill_buf;
  // The tap draws from its own seed, so the windows of the test sequence do
  // not depend on how many cycles the design takes.
  int       tap_seed = 32'h7a9e_11c3;
  bit       tap_noise;
  int       tap_noise_buf;
  int       tap_noise_count;

  // draw from 0 to n - 1 on the tap's own seed
  function automatic int tap_draw(input int n);
    int v;
    v = $random(tap_seed) & 32'h7fff_ffff;
    return v % n;
  endfunction

  // Handshake delays draw from a seed of their own too, because their
  // number follows the result lengths.
  int handshake_seed = 32'h51d0_4be7;

  function automatic int handshake_draw(input int n);
    int v;
    v = $random(handshake_seed) & 32'h7fff_ffff;
    return v % n;
  endfunction

  always @(posedge clk) begin
    tap_valid <= 1'b0;
    tap_buf   <= 'x;
    tap_index <= 'x;
    if (rst_n && tap_fill_q.size() > 0 && tap_draw(8) != 0) begin
      tap_rec_t t;
      t = tap_fill_q.pop_front();
      tap_valid    <= 1'b1;
      tap_buf      <= tap_fill_buf[0];
      tap_index    <= ID_W'(t.index);
      tap_row_id   <= ID_W'(t.row_id);
      tap_key_id   <= ID_W'(t.key_id);
      tap_link     <= t.link;
      tap_tail     <= ID_W'(t.tail);
      tap_key_link <= t.key_link;
      tap_key_tail <= ID_W'(t.key_tail);
    end else if (rst_n && tap_noise && tap_draw(2) == 0) begin
      int index;
      index = tap_draw(WINDOW_NNZ);
      tap_valid    <= 1'b1;
      tap_buf      <= tap_noise_buf[0];
      tap_index    <= ID_W'(index);
      tap_row_id   <= ID_W'(tap_draw(WINDOW_NNZ));
      tap_key_id   <= ID_W'(tap_draw(WINDOW_NNZ));
      tap_link     <= (index > 0) && (tap_draw(2) != 0);
      tap_tail     <= ID_W'((index > 0) ? tap_draw(index) : 0);
      tap_key_link <= (index > 0) && (tap_draw(2) != 0);
      tap_key_tail <= ID_W'((index > 0) ? tap_draw(index) : 0);
      tap_noise_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // Resident-row directory model, latency RES_RD_LAT
  // ---------------------------------------------------------------------------
  int                   resident[longint];
  logic [RES_RD_LAT-1:0] res_valid_pipe;
  logic [RES_RD_LAT-1:0] res_hit_pipe;
  int                   res_cluster_pipe[RES_RD_LAT];
  int                   lookups;

  always @(posedge clk) begin
    for (int s = int'(RES_RD_LAT) - 1; s > 0; s--) begin
      res_valid_pipe[s]   <= res_valid_pipe[s-1];
      res_hit_pipe[s]     <= res_hit_pipe[s-1];
      res_cluster_pipe[s] <= res_cluster_pipe[s-1];
    end
    res_valid_pipe[0]   <= rst_n && res_rd_en;
    res_hit_pipe[0]     <= 1'b0;
    res_cluster_pipe[0] <= 0;
    if (rst_n && res_rd_en) begin
      lookups++;
      if (resident.exists(longint'(res_rd_okey))) begin
        res_hit_pipe[0]     <= 1'b1;
        res_cluster_pipe[0] <= resident[longint'(res_rd_okey)];
      end
    end
  end

  assign res_rd_hit     = res_valid_pipe[RES_RD_LAT-1] && res_hit_pipe[RES_RD_LAT-1];
  assign res_rd_cluster = CL_W'(res_cluster_pipe[RES_RD_LAT-1]);

  // ---------------------------------------------------------------------------
  // Phase monitors
  // ---------------------------------------------------------------------------
  bit seed_cut;
  bit refine_cut;
  bit refine_yield;
  int seed_cycles;
  int refine_cycles;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_engine.u_seed.seed_stop) seed_cut = 1'b1;
    if (rst_n && u_dut.u_engine.u_refine.rf_stop) begin
      refine_cut = 1'b1;
      if (regs.yield_en && compute_waiting) refine_yield = 1'b1;
    end
    if (rst_n && u_dut.seed_active) seed_cycles++;
    if (rst_n && u_dut.refine_active) refine_cycles++;
  end

  // ---------------------------------------------------------------------------
  // Current window
  // ---------------------------------------------------------------------------
  int      nnz;
  int      nrows;
  int      nkeys;
  int      row_of  [WINDOW_NNZ];
  int      key_of  [WINDOW_NNZ];
  longint  row_okey[WINDOW_NNZ];
  int      degree  [WINDOW_NNZ];
  int      kdegree [WINDOW_NNZ];
  int      row_chain[WINDOW_NNZ][$];
  int      key_chain[WINDOW_NNZ][$];
  bit      carried [WINDOW_NNZ];
  int      prev_row[WINDOW_NNZ];
  bit      aff_valid[WINDOW_NNZ];
  int      aff     [WINDOW_NNZ];

  // job and previous window
  int      cap;
  int      c_lines;
  int      window_no;
  bit      have_prev;
  int      prev_nrows;
  longint  prev_okey[WINDOW_NNZ];
  int      prev_cluster[WINDOW_NNZ];
  int      prev_rows_on[N_CLUSTERS];
  longint  older_okeys[$];
  longint  next_okey;

  // results of the last window
  int      got_cluster[WINDOW_NNZ];
  int      got_list[2][N_CLUSTERS][$];
  longint  last_f_hw;
  longint  last_f_ref;
  int      last_cycles;
  int      last_deadline;
  int      last_moves;
  bit      last_exact;
  int      converged_windows;

  // Skewed pick from 0 to n - 1, lower indices more likely for skew above 1
  function automatic int pick(input int n, input real skew);
    real u;
    int  v;
    u = real'($urandom) / 4294967296.0;
    v = int'($floor(real'(n) * (u ** skew)));
    if (v >= n) v = n - 1;
    return v;
  endfunction

  // Build ids, degrees and chains from a stream of (row label, key label).
  task automatic compact(input int n, input int row_label[WINDOW_NNZ],
                         input int key_label[WINDOW_NNZ], input longint label_okey[$]);
    int row_id[int];
    int key_id[int];
    int prev_index[longint];
    nnz   = n;
    nrows = 0;
    nkeys = 0;
    for (int i = 0; i < n; i++) begin
      if (!row_id.exists(row_label[i])) begin
        row_id[row_label[i]] = nrows;
        row_okey[nrows]      = label_okey[row_label[i]];
        row_chain[nrows].delete();
        degree[nrows] = 0;
        nrows++;
      end
      if (!key_id.exists(key_label[i])) begin
        key_id[key_label[i]] = nkeys;
        key_chain[nkeys].delete();
        kdegree[nkeys] = 0;
        nkeys++;
      end
      row_of[i] = row_id[row_label[i]];
      key_of[i] = key_id[key_label[i]];
      row_chain[row_of[i]].push_back(i);
      key_chain[key_of[i]].push_back(i);
      degree[row_of[i]]++;
      kdegree[key_of[i]]++;
    end
    for (int q = 0; q < prev_nrows && have_prev; q++) prev_index[prev_okey[q]] = q;
    for (int r = 0; r < nrows; r++) begin
      carried[r]  = 1'b0;
      prev_row[r] = 0;
      if (have_prev && prev_index.exists(row_okey[r])) begin
        carried[r]  = 1'b1;
        prev_row[r] = prev_index[row_okey[r]];
      end
      aff_valid[r] = carried[r];
      aff[r]       = carried[r] ? prev_cluster[prev_row[r]] : 0;
      if (!carried[r] && resident.exists(row_okey[r])) begin
        aff_valid[r] = 1'b1;
        aff[r]       = resident[row_okey[r]];
      end
    end
  endtask

  // Random window: rows drawn from the previous window, older windows and
  // fresh keys, nonzeros spread over them with the given skews.
  task automatic gen_window(input int rows_target, input int n, input int key_pool,
                            input real row_skew, input real key_skew, input int carry_pct,
                            input int old_pct);
    int     row_label[WINDOW_NNZ];
    int     key_label[WINDOW_NNZ];
    longint label_okey[$];
    longint used[longint];
    for (int r = 0; r < rows_target; r++) begin
      longint okey;
      int     draw;
      okey = -1;
      draw = $urandom_range(99);
      if (have_prev && draw < carry_pct) begin
        okey = prev_okey[$urandom_range(prev_nrows - 1)];
      end else if (older_okeys.size() > 0 && draw < carry_pct + old_pct) begin
        okey = older_okeys[$urandom_range(older_okeys.size() - 1)];
      end
      if (okey < 0 || used.exists(okey)) begin
        okey = next_okey;
        next_okey++;
      end
      used[okey] = 1;
      label_okey.push_back(okey);
    end
    for (int i = 0; i < n; i++) begin
      row_label[i] = (i < rows_target && n >= rows_target) ? i : pick(rows_target, row_skew);
      key_label[i] = pick(key_pool, key_skew);
    end
    // shuffle the stream so first appearances interleave
    for (int i = n - 1; i > 0; i--) begin
      int j;
      int t;
      j            = $urandom_range(i);
      t            = row_label[i];
      row_label[i] = row_label[j];
      row_label[j] = t;
    end
    compact(n, row_label, key_label, label_okey);
  endtask

  // ---------------------------------------------------------------------------
  // Reference partition, written from the partitioner's specification
  // ---------------------------------------------------------------------------
  int ref_p[WINDOW_NNZ];
  int ref_h[WINDOW_NNZ];
  longint ref_l[N_CLUSTERS];
  int ref_n[N_CLUSTERS];
  int ref_u[N_CLUSTERS];
  int ref_room[N_CLUSTERS];
  int ref_moves;
  int ref_unplaced;

  function automatic int use_room(input int r, input int j);
    return (carried[r] && aff_valid[r] && aff[r] == j) ? 0 : 1;
  endfunction

  function automatic bit fits(input int r, input int j);
    return ref_u[j] + use_room(r, j) <= ref_room[j];
  endfunction

  function automatic void ref_place(input int r, input int j);
    ref_p[r] = j;
    ref_l[j] += degree[r];
    ref_n[j]++;
    ref_u[j] += use_room(r, j);
  endfunction

  // A refinement cut short by the deadline, the budget or YIELD has made a
  // prefix of the unbudgeted move sequence, so max_moves stops the reference
  // after the same number of moves (-1 for none).
  task automatic ref_partition(input bit refine_on, input int max_moves = -1);
    int     queue[N_CLUSTERS][$];
    int     qhead[N_CLUSTERS];
    int     seed_pos[N_CLUSTERS];
    int     s_regions;
    longint share;
    longint capload;
    longint ew;
    longint lb;
    longint mc;
    int     region;
    for (int j = 0; j < int'(N_CLUSTERS); j++) begin
      ref_l[j]    = 0;
      ref_n[j]    = 0;
      ref_u[j]    = 0;
      qhead[j]    = 0;
      ref_room[j] = cap - (have_prev ? prev_rows_on[j] : 0);
      seed_pos[j] = (j * nrows) >> NB;
    end
    for (int r = 0; r < nrows; r++) ref_p[r] = -1;
    for (int c = 0; c < nkeys; c++) ref_h[c] = -1;
    s_regions = (nrows < int'(N_CLUSTERS)) ? nrows : int'(N_CLUSTERS);
    share     = (nnz + N_CLUSTERS - 1) >> NB;
    capload   = (longint'(regs.cap) * nnz) >> (8 + NB);
    ew        = longint'(regs.alpha) + longint'(regs.lambda_cut);
    lb        = longint'(regs.lambda_bal);
    mc        = longint'(regs.move_cost);

    // load: affinity rows, then seeds of empty regions
    ref_unplaced = 0;
    for (int r = 0; r < nrows; r++) begin
      int to;
      to = -1;
      if (carried[r]) begin
        to = aff[r];
      end else if (aff_valid[r] && fits(r, aff[r])) begin
        to = aff[r];
      end else begin
        for (int g = 0; g < s_regions && to < 0; g++) begin
          if (ref_n[g] == 0 && seed_pos[g] <= r && fits(r, g)) to = g;
        end
      end
      if (to >= 0) begin
        ref_place(r, to);
        queue[to].push_back(r);
      end else begin
        ref_unplaced++;
      end
    end

    // BFS turns
    region = N_CLUSTERS - 1;
    forever begin
      int g;
      int r;
      g = -1;
      for (int d = 1; d <= int'(N_CLUSTERS) && g < 0; d++) begin
        int t;
        t = (region + d) % N_CLUSTERS;
        if (qhead[t] < queue[t].size() && ref_l[t] < share && ref_u[t] < ref_room[t]) g = t;
      end
      if (g < 0) break;
      region = g;
      r = queue[g][qhead[g]];
      qhead[g]++;
      foreach (row_chain[r][e]) begin
        int c;
        c = key_of[row_chain[r][e]];
        if (ref_h[c] < 0 && kdegree[c] <= int'(HUB)) begin
          ref_h[c] = g;
          foreach (key_chain[c][f]) begin
            int r2;
            r2 = row_of[key_chain[c][f]];
            if (ref_p[r2] < 0 && ref_l[g] + degree[r2] <= share && fits(r2, g)) begin
              ref_place(r2, g);
              queue[g].push_back(r2);
            end
          end
        end
      end
    end

    // leftover rows
    for (int r = 0; r < nrows; r++) begin
      if (ref_p[r] < 0) begin
        int best;
        best = -1;
        for (int set = 0; set < 3 && best < 0; set++) begin
          for (int j = 0; j < int'(N_CLUSTERS); j++) begin
            bit ok;
            case (set)
              0: ok = fits(r, j) && (ref_l[j] + degree[r] <= capload);
              1: ok = fits(r, j);
              default: ok = ref_n[j] < cap;
            endcase
            if (ok && (best < 0 || ref_l[j] < ref_l[best])) best = j;
          end
        end
        ref_place(r, best);
      end
    end

    // refinement passes until none moves
    ref_moves = 0;
    while (refine_on) begin
      bit moved;
      moved = 1'b0;
      for (int r = 0; r < nrows; r++) begin
        longint hist[N_CLUSTERS];
        longint best_eff;
        int     best;
        int     i;
        i = ref_p[r];
        for (int j = 0; j < int'(N_CLUSTERS); j++) hist[j] = 0;
        foreach (row_chain[r][e]) begin
          int c;
          c = key_of[row_chain[r][e]];
          if (ref_h[c] >= 0) hist[ref_h[c]]++;
        end
        best     = -1;
        best_eff = 0;
        for (int j = 0; j < int'(N_CLUSTERS); j++) begin
          longint eff;
          if (j == i || !fits(r, j) || ref_l[j] + degree[r] > capload) continue;
          eff = ew * (hist[j] - hist[i])
                - 2 * lb * degree[r] * (ref_l[j] - ref_l[i] + degree[r]);
          if (aff_valid[r]) eff -= mc * ((j != aff[r]) - (i != aff[r]));
          if (best < 0 || eff > best_eff) begin
            best     = j;
            best_eff = eff;
          end
        end
        if (max_moves >= 0 && ref_moves >= max_moves) break;
        if (best >= 0 && best_eff > 0) begin
          ref_l[i] -= degree[r];
          ref_n[i]--;
          ref_u[i] -= use_room(r, i);
          ref_place(r, best);
          moved = 1'b1;
          ref_moves++;
        end
      end
      for (int c = 0; c < nkeys; c++) begin
        int hist[N_CLUSTERS];
        int best;
        for (int j = 0; j < int'(N_CLUSTERS); j++) hist[j] = 0;
        foreach (key_chain[c][f]) hist[ref_p[row_of[key_chain[c][f]]]]++;
        best = 0;
        for (int j = 1; j < int'(N_CLUSTERS); j++) if (hist[j] > hist[best]) best = j;
        if (max_moves >= 0 && ref_moves >= max_moves) break;
        if (ew > 0 && (ref_h[c] < 0 || hist[best] > hist[ref_h[c]])) begin
          ref_h[c] = best;
          moved = 1'b1;
          ref_moves++;
        end
      end
      if (!moved || (max_moves >= 0 && ref_moves >= max_moves)) break;
    end
  endtask

  // 256 x N x F with each key at its best home
  function automatic longint objective(input int p[WINDOW_NNZ]);
    longint internal;
    longint load[N_CLUSTERS];
    longint sq;
    for (int j = 0; j < int'(N_CLUSTERS); j++) load[j] = 0;
    for (int r = 0; r < nrows; r++) load[p[r]] += degree[r];
    internal = 0;
    for (int c = 0; c < nkeys; c++) begin
      int hist[N_CLUSTERS];
      int best;
      for (int j = 0; j < int'(N_CLUSTERS); j++) hist[j] = 0;
      foreach (key_chain[c][f]) hist[p[row_of[key_chain[c][f]]]]++;
      best = 0;
      for (int j = 0; j < int'(N_CLUSTERS); j++) if (hist[j] > best) best = hist[j];
      internal += best;
    end
    sq = 0;
    for (int j = 0; j < int'(N_CLUSTERS); j++) sq += load[j] * load[j];
    return N_CLUSTERS * (longint'(regs.alpha) * internal
                         - longint'(regs.lambda_cut) * (nnz - internal))
           - longint'(regs.lambda_bal) * (N_CLUSTERS * sq - longint'(nnz) * nnz);
  endfunction

  // ---------------------------------------------------------------------------
  // Drive one window and check the result
  // ---------------------------------------------------------------------------
  task automatic load_buffer(input int b);
    for (int r = 0; r < nrows; r++) begin
      row_mem[b][r]          = '0;
      row_mem[b][r].okey     = KEY_W'(row_okey[r]);
      row_mem[b][r].degree   = CNT_W'(degree[r]);
      row_mem[b][r].head     = ID_W'(row_chain[r][0]);
      row_mem[b][r].carry    = carried[r];
      row_mem[b][r].prev_row = ID_W'(prev_row[r]);
    end
    for (int c = 0; c < nkeys; c++) begin
      key_mem[b][c].ckey   = KEY_W'(c * 3 + 1);
      key_mem[b][c].degree = CNT_W'(kdegree[c]);
      key_mem[b][c].head   = ID_W'(key_chain[c][0]);
    end
    buf_rows[b] = nrows;
    buf_keys[b] = nkeys;

    // records through the tap, each linked to the last one of its row and key
    begin
      int row_tail[int];
      int key_tail[int];
      tap_fill_buf = b;
      for (int i = 0; i < nnz; i++) begin
        tap_rec_t t;
        t.index    = i;
        t.row_id   = row_of[i];
        t.key_id   = key_of[i];
        t.link     = row_tail.exists(row_of[i]);
        t.tail     = t.link ? row_tail[row_of[i]] : 0;
        t.key_link = key_tail.exists(key_of[i]);
        t.key_tail = t.key_link ? key_tail[key_of[i]] : 0;
        row_tail[row_of[i]] = i;
        key_tail[key_of[i]] = i;
        tap_fill_q.push_back(t);
      end
    end
    while (tap_fill_q.size() > 0) @(posedge clk);
    @(posedge clk);
  endtask

  // Capture list data LIST_RD_LAT cycles after each read
  logic [LIST_RD_LAT:1]           lt_valid;
  logic [LIST_RD_LAT:1]           lt_leave;
  logic [LIST_RD_LAT:1][CL_W-1:0] lt_cluster;

  always @(posedge clk) begin
    lt_valid[1]   <= list_rd_en;
    lt_leave[1]   <= list_rd.leave;
    lt_cluster[1] <= list_rd.cluster;
    for (int s = 2; s <= int'(LIST_RD_LAT); s++) begin
      lt_valid[s]   <= lt_valid[s-1];
      lt_leave[s]   <= lt_leave[s-1];
      lt_cluster[s] <= lt_cluster[s-1];
    end
    if (lt_valid[LIST_RD_LAT]) begin
      got_list[lt_leave[LIST_RD_LAT]][lt_cluster[LIST_RD_LAT]].push_back(int'(list_rd_data));
    end
  end

  task automatic read_lists(input int buf_sel, input dsk_part_out_t result);
    for (int l = 0; l < 2; l++) for (int c = 0; c < int'(N_CLUSTERS); c++) got_list[l][c].delete();
    for (int l = 0; l < 2; l++) begin
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        int len;
        len = (l == 0) ? int'(result.rows[c]) : int'(result.leaving[c]);
        for (int i = 0; i < len; i++) begin
          @(posedge clk);
          list_rd_en      <= 1'b1;
          list_rd.buf_sel <= buf_sel[0];
          list_rd.leave   <= l[0];
          list_rd.cluster <= CL_W'(c);
          list_rd.index   <= SLOT_W'(i);
          if (handshake_draw(4) == 0) begin
            @(posedge clk);
            list_rd_en <= 1'b0;
          end
        end
      end
    end
    @(posedge clk);
    list_rd_en <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Deadline of the specification for the current window
  function automatic int deadline();
    int fill;
    int compute;
    int longer;
    fill    = nnz;
    compute = ((c_lines * nnz) >> NB) >> cfg.prod_log2;
    longer  = (compute > fill) ? compute : fill;
    return 2 * longer - fill - (fill >> NB);
  endfunction

  // exact: the result must equal the reference (no cut by deadline or budget)
  task automatic run_window(input bit room_rule = 1'b1, input int yield_after = -1);
    int            buf_sel;
    int            start_cycle;
    int            seen[WINDOW_NNZ];
    int            used[N_CLUSTERS];
    int            room[N_CLUSTERS];
    int            load_bound;
    bit            exact;
    dsk_win_info_t info;
    dsk_part_out_t result;

    buf_sel = window_no % 2;
    load_buffer(buf_sel);
    info          = '0;
    info.buf_sel  = buf_sel[0];
    info.window   = WIN_W'(window_no);
    info.nnz      = CNT_W'(nnz);
    info.nrows    = CNT_W'(nrows);
    info.nkeys    = CNT_W'(nkeys);
    info.cause    = CLOSE_NNZ;
    info.has_prev = have_prev;

    seed_cut      = 1'b0;
    refine_cut    = 1'b0;
    refine_yield  = 1'b0;
    seed_cycles   = 0;
    refine_cycles = 0;
    @(posedge clk);
    win_valid <= 1'b1;
    win       <= info;
    do @(posedge clk); while (!win_ready);
    start_cycle = cycle_count;
    win_valid <= 1'b0;
    tap_noise_buf = 1 - buf_sel;
    tap_noise     = 1'b1;

    if (yield_after >= 0) begin
      while (!u_dut.refine_active) @(posedge clk);
      repeat (yield_after) @(posedge clk);
      compute_waiting <= 1'b1;
      @(posedge clk);
      @(posedge clk);
      check(!u_dut.refine_active || !regs.yield_en, "refinement yields within two cycles");
    end

    while (!out_valid) @(posedge clk);
    last_cycles = cycle_count - start_cycle;
    tap_noise = 1'b0;
    compute_waiting <= 1'b0;
    repeat (handshake_draw(4)) @(posedge clk);
    result = out;
    out_ready <= 1'b1;
    @(posedge clk);
    out_ready <= 1'b0;
    read_lists(buf_sel, result);
    last_moves = int'(u_dut.moves);

    // every row on exactly one row list, carried rows kept first
    check(result.win == info, "window info passed through");
    for (int r = 0; r < nrows; r++) seen[r] = 0;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      int kept;
      int last_kept;
      int last_other;
      kept       = 0;
      last_kept  = -1;
      last_other = -1;
      used[c]    = 0;
      check(got_list[0][c].size() == int'(result.rows[c]), "row list length matches count");
      check(int'(result.rows[c]) <= cap, "rows within c_rows_cap");
      for (int i = 0; i < got_list[0][c].size(); i++) begin
        int r;
        r = got_list[0][c][i];
        if (r < 0 || r >= nrows) begin
          check(1'b0, "list entry names a row of the window");
          continue;
        end
        seen[r]++;
        got_cluster[r] = c;
        if (i < int'(result.carried[c])) begin
          check(aff_valid[r] && aff[r] == c, "head of the list holds rows kept on their affinity");
          check(r > last_kept, "kept rows in row order");
          last_kept = r;
          kept++;
          if (!carried[r]) used[c]++;
        end else begin
          check(!(aff_valid[r] && aff[r] == c), "kept rows only at the head");
          check(r > last_other, "other rows in row order");
          last_other = r;
          used[c]++;
        end
      end
      check(kept == int'(result.carried[c]), "carried count matches");
    end
    for (int r = 0; r < nrows; r++) check(seen[r] == 1, "row placed exactly once");

    // leaving lists: every row placed away from its affinity, in row order
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      int expect_leave[$];
      for (int r = 0; r < nrows; r++) begin
        if (aff_valid[r] && aff[r] == c && seen[r] == 1 && got_cluster[r] != c) begin
          expect_leave.push_back(r);
        end
      end
      check(got_list[1][c].size() == int'(result.leaving[c]), "leaving list length matches");
      check(got_list[1][c] == expect_leave, "leaving list holds the moved rows");
    end

    // row room: rows of the previous window on a cluster cannot be evicted
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      room[c] = cap - (have_prev ? prev_rows_on[c] : 0);
      if (room_rule) check(used[c] <= room[c], "cluster within its row room");
    end

    // reference result: the whole refinement, or as many moves as were made
    exact = !seed_cut;
    if (exact) begin
      bit same;
      ref_partition(1'b1, refine_cut ? last_moves : -1);
      same = 1'b1;
      for (int r = 0; r < nrows; r++) if (ref_p[r] != got_cluster[r]) same = 1'b0;
      check(same, "placement equals the reference partition");
      check(ref_moves == last_moves, "move count equals the reference");
      exact_windows++;
      if (!refine_cut) converged_windows++;
    end
    ref_partition(1'b1);
    last_exact = exact;
    last_f_hw  = objective(got_cluster);
    last_f_ref = objective(ref_p);
    f_hw_sum += last_f_hw;
    f_ref_sum += last_f_ref;

    // cycle bound: the result by T, unless the load, the leftover list and
    // the list pass alone run past it
    last_deadline = deadline();
    load_bound = nrows;
    if ((nkeys + 1) / 2 > load_bound) load_bound = (nkeys + 1) / 2;
    load_bound += 9 + 2 * ref_unplaced + nrows + 16;
    check(last_cycles <= ((last_deadline > load_bound) ? last_deadline : load_bound) + 6,
          "result offered within the window period");

    // keep this window as the previous one
    for (int r = 0; r < nrows; r++) begin
      prev_okey[r]    = row_okey[r];
      prev_cluster[r] = got_cluster[r];
    end
    for (int c = 0; c < int'(N_CLUSTERS); c++) prev_rows_on[c] = int'(result.rows[c]);
    prev_nrows = nrows;
    have_prev  = 1'b1;
    window_no++;
  endtask

  // After a window: its rows become resident, and some older rows leave.
  task automatic age_residents(input int evict_pct);
    longint keys[$];
    foreach (resident[k]) keys.push_back(k);
    foreach (keys[i]) if ($urandom_range(99) < evict_pct) resident.delete(keys[i]);
    for (int r = 0; r < nrows; r++) begin
      resident[row_okey[r]] = got_cluster[r];
      older_okeys.push_back(row_okey[r]);
    end
    while (older_okeys.size() > 4 * WINDOW_NNZ) void'(older_okeys.pop_front());
  endtask

  task automatic new_job(input int new_cap, input int new_c_lines);
    cap         = new_cap;
    c_lines     = new_c_lines;
    cfg            = '0;
    cfg.k          = K_W'(new_c_lines * 16);
    cfg.c_lines    = LPR_W'(new_c_lines);
    cfg.c_rows_cap = (SLOT_W + 1)'(new_cap);
    have_prev   = 1'b0;
    prev_nrows  = 0;
    window_no   = 0;
    resident.delete();
    older_okeys.delete();
    for (int c = 0; c < int'(N_CLUSTERS); c++) prev_rows_on[c] = 0;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  function automatic dsk_part_regs_t reset_regs();
    dsk_part_regs_t v;
    v.alpha      = PART_ALPHA_RST;
    v.lambda_cut = PART_LCUT_RST;
    v.lambda_bal = PART_LBAL_RST;
    v.budget     = PART_BUDGET_RST;
    v.cap        = PART_CAP_RST;
    v.yield_en   = 1'b0;
    v.move_cost  = PART_MOVE_RST;
    return v;
  endfunction

  // Unbudgeted settings: the deadline of k = 512 and the largest budget
  function automatic dsk_part_regs_t open_regs();
    dsk_part_regs_t v;
    v        = reset_regs();
    v.budget = 16'hFFFF;
    return v;
  endfunction

  int     c0;
  int     e0;
  int     exact_windows;
  longint f_hw_sum;
  longint f_ref_sum;

  task automatic begin_group(input string name);
    group = name;
    c0    = checks;
    e0    = errors;
  endtask

  task automatic end_group();
    $display("%-44s %7d checks %4d errors", group, checks - c0, errors - e0);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  `include "tb_dsk_part_cases.svh"

  initial begin
    #400_000_000;
    $fatal(1, "tb_dsk_part: time-out");
  end

endmodule
