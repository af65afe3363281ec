// =============================================================================
// tb_dsk_sched.sv : dsk_sched testbench with window and cluster models
// =============================================================================

module tb_dsk_sched;
  import dsk_pkg::*;

  parameter int unsigned N_CLUSTERS = 8;
  parameter int unsigned WINDOW_NNZ = 2048;
  parameter int unsigned ACC_LINES = 512;

  localparam int unsigned OPEN_ROWS = 8;
  localparam int unsigned IDX_SETS = ACC_LINES / 4;
  localparam int unsigned SET_W = $clog2(IDX_SETS);

  // Schedule budget of a full window at k = 128 FP32: two compute times
  // (2 x 2,048 / 8 operations x 8 cycles) less the fill (2,048), the seed
  // budget (2,048 / 2 + 64) and the default PART_BUDGET (512).
  localparam int unsigned SCHED_BUDGET = 2 * 2048 - 2048 - (2048 / 2 + 64) - 512;

  // ---------------------------------------------------------------------------
  // Reference window: rows, keys, records, placement and observed slots
  // ---------------------------------------------------------------------------
  class win_model;
    int     window;
    int     nnz;
    int     nrows;
    int     nkeys;
    bit     last;
    longint row_okey           [];
    int     row_degree         [];
    int     row_head           [];
    int     row_cluster        [];
    bit     row_carry          [];
    int     row_prev           [];
    bit     row_carried_on     [];
    int     row_slot           [];
    int     row_partial        [];
    int     row_last_pos       [];
    int     row_seen           [];
    int     nz_row             [];
    int     nz_key             [];
    int     nz_value           [];
    int     nz_row_next        [];
    bit     nz_row_end         [];
    int     nz_key_next        [];
    bit     nz_key_end         [];
    bit     nz_seen            [];
    longint key_ckey           [];
    int     key_degree         [];
    int     nz_lookup[longint];
    int     row_home           [];
    int     list               [N_CLUSTERS] [$];
    int     leave              [N_CLUSTERS] [$];
    bit     leave_okey         [N_CLUSTERS] [longint];
    int     carried            [N_CLUSTERS];
  endclass

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                       clk;
  logic                                       rst_n;
  dsk_job_cfg_t                               cfg;
  logic                                       job_start;
  logic                                       stop;
  logic                                       flush;
  logic                                       part_valid;
  logic                                       part_ready;
  dsk_part_out_t                              part;
  logic          [N_CLUSTERS-1:0]             list_rd_en;
  dsk_list_rd_t  [N_CLUSTERS-1:0]             list_rd;
  logic          [N_CLUSTERS-1:0][ID_W-1:0]   list_rd_data;
  logic                                       compute_waiting;
  logic                                       key_rd_en;
  dsk_win_rd_t                                key_rd;
  dsk_key_info_t [KEY_LANES-1:0]              key_rd_data;
  logic                                       release_valid;
  logic                                       release_buf;
  logic                                       key_valid;
  logic                                       key_ready;
  dsk_win_key_t                               key;
  logic          [N_CLUSTERS-1:0]             op_valid;
  logic          [N_CLUSTERS-1:0]             op_ready;
  dsk_op_t       [N_CLUSTERS-1:0]             op;
  logic          [N_CLUSTERS-1:0]             wend_valid;
  logic          [N_CLUSTERS-1:0]             slot_free_valid;
  logic          [N_CLUSTERS-1:0][SLOT_W-1:0] slot_free;
  logic                                       perf_stall_queue;
  logic                                       perf_stall_slot;
  logic                                       perf_c_evict;
  logic                                       perf_c_move;
  logic                                       res_rd_en;
  logic          [     KEY_W-1:0]             res_rd_okey;
  logic                                       res_rd_hit;
  logic          [      CL_W-1:0]             res_rd_cluster;
  logic                                       tap_valid;
  dsk_tap_t                                   tap;

  dsk_sched #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ),
      .ACC_LINES (ACC_LINES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_job_start       (job_start),
      .i_stop            (stop),
      .i_flush           (flush),
      .i_part_valid      (part_valid),
      .o_part_ready      (part_ready),
      .i_part            (part),
      .o_list_rd_en      (list_rd_en),
      .o_list_rd         (list_rd),
      .i_list_rd_data    (list_rd_data),
      .o_compute_waiting (compute_waiting),
      .i_res_rd_en       (res_rd_en),
      .i_res_rd_okey     (res_rd_okey),
      .o_res_rd_hit      (res_rd_hit),
      .o_res_rd_cluster  (res_rd_cluster),
      .o_key_rd_en       (key_rd_en),
      .o_key_rd          (key_rd),
      .i_key_rd_data     (key_rd_data),
      .o_release_valid   (release_valid),
      .o_release_buf     (release_buf),
      .i_tap_valid       (tap_valid),
      .i_tap             (tap),
      .o_key_valid       (key_valid),
      .i_key_ready       (key_ready),
      .o_key             (key),
      .o_op_valid        (op_valid),
      .i_op_ready        (op_ready),
      .o_op              (op),
      .i_wend_valid      (wend_valid),
      .i_slot_free_valid (slot_free_valid),
      .i_slot_free       (slot_free),
      .o_perf_stall_queue(perf_stall_queue),
      .o_perf_stall_slot (perf_stall_slot),
      .o_perf_c_evict    (perf_c_evict),
      .o_perf_c_move     (perf_c_move)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int errors;
  int checks;
  int group_checks[string];
  int group_errors[string];

  function automatic void check(input bit ok, input string group, input string what);
    checks++;
    group_checks[group] = group_checks.exists(group) ? group_checks[group] + 1 : 1;
    if (!group_errors.exists(group)) group_errors[group] = 0;
    if (!ok) begin
      errors++;
      group_errors[group]++;
      if (errors <= 30) $display("ERROR %0d: %s: %s", cycle, group, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------
  win_model                 wins           [int];
  win_model                 buf_win        [          2];
  bit                       buf_live       [          2];
  int                       prod_log2;
  int                       bytes_log2;
  int                       c_lines;
  int                       cap;
  int                       ready_pct;
  int                       free_delay_max;
  int                       key_ready_pct;
  int                       accepted;
  int                       released;
  int                       wend_seen      [ N_CLUSTERS];
  int                       last_window;
  int                       key_window_q   [          $];
  int                       key_next;
  longint                   next_okey;

  // ---------------------------------------------------------------------------
  // Window buffer and list port models, fixed read latency
  // ---------------------------------------------------------------------------
  dsk_key_info_t [KEY_LANES-1:0] key_pipe[WIN_RD_LAT];
  logic          [ID_W-1:0] list_pipe      [N_CLUSTERS] [LIST_RD_LAT];

  function automatic bit buf_ok(input int b, input string port);
    if (!buf_live[b] || buf_win[b] == null) begin
      check(1'b0, "buffer release", {port, " read of a released or empty buffer"});
      return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    dsk_key_info_t [KEY_LANES-1:0]            ki;
    logic          [      ID_W-1:0]            li;
    win_model                                  m;
    ki = 'x;
    // KEY_LANES consecutive ids from an even address, the ids past the
    // window's last key read as unknown
    if (rst_n && key_rd_en && buf_ok(key_rd.buf_sel, "key")) begin
      m = buf_win[key_rd.buf_sel];
      check(int'(key_rd.addr) % int'(KEY_LANES) == 0, "key list", "key pair read from an even id");
      if (int'(key_rd.addr) < m.nkeys) begin
        for (int l = 0; l < int'(KEY_LANES); l++) begin
          int a;
          a = int'(key_rd.addr) + l;
          if (a < m.nkeys) begin
            ki[l].ckey   = m.key_ckey[a];
            ki[l].degree = CNT_W'(m.key_degree[a]);
          end
        end
      end else begin
        check(1'b0, "key list", "key read past the window");
      end
    end
    for (int s = WIN_RD_LAT - 1; s > 0; s--) key_pipe[s] <= key_pipe[s-1];
    key_pipe[0] <= ki;

    // one list port per cluster, each addressing its own cluster's lists
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      li = 'x;
      if (rst_n && list_rd_en[c] && buf_ok(list_rd[c].buf_sel, "list")) begin
        m = buf_win[list_rd[c].buf_sel];
        check(int'(list_rd[c].cluster) == c, "buffer release", "list port names its own cluster");
        if (list_rd[c].leave) begin
          if (int'(list_rd[c].index) < m.leave[c].size()) begin
            li = ID_W'(m.leave[c][list_rd[c].index]);
          end else begin
            check(1'b0, "buffer release", "list read past the cluster's leaving rows");
          end
        end else if (int'(list_rd[c].index) < m.list[c].size()) begin
          li = ID_W'(m.list[c][list_rd[c].index]);
        end else begin
          check(1'b0, "buffer release", "list read past the cluster's rows");
        end
      end
      for (int s = LIST_RD_LAT - 1; s > 0; s--) list_pipe[c][s] <= list_pipe[c][s-1];
      list_pipe[c][0] <= li;
    end
  end

  assign key_rd_data = key_pipe[WIN_RD_LAT-1];
  for (genvar c = 0; c < int'(N_CLUSTERS); c++) begin : g_list
    assign list_rd_data[c] = list_pipe[c][LIST_RD_LAT-1];
  end

  // ---------------------------------------------------------------------------
  // Window generation
  // ---------------------------------------------------------------------------
  typedef enum int {
    PLACE_RANDOM,
    PLACE_ONE,
    PLACE_BALANCED
  } place_e;

  function automatic int serial_limit();
    return (bytes_log2 == 0) ? 256 : 65536;
  endfunction

  function automatic win_model gen_window(input int w, input int nnz, input int nrows,
                                          input int nkeys, input int carry_pct, input int recur_pct,
                                          input bit last);
    win_model m;
    win_model prev;
    int       label_of_row[];
    int       labels      [$         ];
    int       label_id    [];
    longint   label_okey  [];
    int       label_degree[];
    bit       label_carry [];
    int       label_prev  [];
    int       serial      [];
    int       last_in_row [];
    int       last_in_key [];
    int       pool        [$         ];
    longint   used_okeys  [longint];
    int       next_id;

    m        = new();
    m.window = w;
    m.last   = last;
    prev     = wins.exists(w - 1) ? wins[w-1] : null;
    if (nnz > int'(WINDOW_NNZ)) nnz = WINDOW_NNZ;
    if (nrows > int'(N_CLUSTERS) * row_limit()) nrows = N_CLUSTERS * row_limit();
    if (nrows > nnz) nrows = nnz;
    if (nkeys > nnz) nkeys = nnz;
    if ((nnz + nkeys - 1) / nkeys > serial_limit())
      nkeys = (nnz + serial_limit() - 1) / serial_limit();
    m.nnz = nnz;
    m.nrows = nrows;
    m.nkeys = nkeys;

    // rows by label: okey, carry, degree
    label_okey = new[nrows];
    label_degree = new[nrows];
    label_carry = new[nrows];
    label_prev = new[nrows];
    if (prev != null) begin
      for (int r = 0; r < prev.nrows; r++) pool.push_back(r);
      pool.shuffle();
      for (int r = 0; r < prev.nrows; r++) used_okeys[prev.row_okey[r]] = 1;
    end
    for (int l = 0; l < nrows; l++) begin
      label_carry[l] = 1'b0;
      label_prev[l]  = 0;
      if (prev != null && pool.size() > 0 && $urandom_range(99) < carry_pct) begin
        label_prev[l]  = pool.pop_front();
        label_carry[l] = 1'b1;
        label_okey[l]  = prev.row_okey[label_prev[l]];
      end else if (w >= 2 && $urandom_range(99) < recur_pct) begin
        // a row of an older window that is absent from w - 1 comes back
        win_model old;
        longint   cand;
        old  = wins[w-2-$urandom_range((w >= 5) ? 3 : w - 2)];
        cand = old.row_okey[$urandom_range(old.nrows - 1)];
        if (used_okeys.exists(cand)) cand = new_okey();
        label_okey[l] = cand;
      end else begin
        label_okey[l] = new_okey();
      end
      used_okeys[label_okey[l]] = 1;
      label_degree[l] = 1;
    end
    for (int i = nrows; i < nnz; i++) begin
      int l;
      // skew degrees so some rows are heavy
      l = ($urandom_range(3) == 0) ? $urandom_range(nrows - 1) % ((nrows + 7) / 8) :
          $urandom_range(nrows - 1);
      label_degree[l]++;
    end

    // stream order, rows numbered by first appearance
    for (int l = 0; l < nrows; l++) begin
      for (int d = 0; d < label_degree[l]; d++) labels.push_back(l);
    end
    labels.shuffle();
    label_id = new[nrows];
    foreach (label_id[l]) label_id[l] = -1;
    next_id = 0;
    foreach (labels[i]) begin
      if (label_id[labels[i]] < 0) label_id[labels[i]] = next_id++;
    end

    m.row_okey       = new[nrows];
    m.row_degree     = new[nrows];
    m.row_head       = new[nrows];
    m.row_cluster    = new[nrows];
    m.row_carry      = new[nrows];
    m.row_prev       = new[nrows];
    m.row_carried_on = new[nrows];
    m.row_slot       = new[nrows];
    m.row_partial    = new[nrows];
    m.row_last_pos   = new[nrows];
    m.row_seen       = new[nrows];
    m.row_home       = new[nrows];
    for (int l = 0; l < nrows; l++) begin
      int r;
      r                   = label_id[l];
      m.row_okey[r]       = label_okey[l];
      m.row_degree[r]     = label_degree[l];
      m.row_carry[r]      = label_carry[l];
      m.row_prev[r]       = label_prev[l];
      m.row_carried_on[r] = 1'b0;
      m.row_slot[r]       = -1;
      m.row_partial[r]    = 0;
      m.row_last_pos[r]   = -1;
      m.row_seen[r]       = 0;
      m.row_home[r]       = -1;
      if (label_carry[l]) prev.row_carried_on[label_prev[l]] = 1'b1;
    end

    // records: keys by first appearance, per-key serial in the low value bits
    m.nz_row      = new[nnz];
    m.nz_key      = new[nnz];
    m.nz_value    = new[nnz];
    m.nz_row_next = new[nnz];
    m.nz_row_end  = new[nnz];
    m.nz_key_next = new[nnz];
    m.nz_key_end  = new[nnz];
    m.nz_seen     = new[nnz];
    m.key_ckey    = new[nkeys];
    m.key_degree  = new[nkeys];
    serial        = new[nkeys];
    last_in_row   = new[nrows];
    last_in_key   = new[nkeys];
    foreach (last_in_row[r]) last_in_row[r] = -1;
    for (int k = 0; k < nkeys; k++) begin
      m.key_ckey[k]   = {$urandom(), $urandom()} & 48'hFFFF_FFFF_FFFF;
      m.key_degree[k] = 0;
      serial[k]       = 0;
      last_in_key[k]  = -1;
    end
    for (int i = 0; i < nnz; i++) begin
      int r;
      int k;
      int v;
      r = label_id[labels[i]];
      k = (i < nkeys) ? i : $urandom_range(nkeys - 1);
      while (serial[k] >= serial_limit()) k = (k + 1) % nkeys;
      v = $urandom();
      unique case (bytes_log2)
        0: v[7:0] = serial[k][7:0];
        default: v[15:0] = serial[k][15:0];
      endcase
      m.nz_row[i] = r;
      m.nz_key[i] = k;
      m.nz_value[i] = v;
      m.nz_seen[i] = 1'b0;
      m.nz_lookup[{32'(k), 32'(serial[k])}] = i;
      serial[k]++;
      m.key_degree[k]++;
      if (last_in_row[r] < 0) m.row_head[r] = i;
      else m.nz_row_next[last_in_row[r]] = i;
      if (last_in_key[k] >= 0) m.nz_key_next[last_in_key[k]] = i;
      last_in_row[r]   = i;
      last_in_key[k]   = i;
      m.nz_row_end[i]  = 1'b0;
      m.nz_key_end[i]  = 1'b0;
      m.nz_row_next[i] = 0;
      m.nz_key_next[i] = 0;
    end
    foreach (last_in_row[r]) m.nz_row_end[last_in_row[r]] = 1'b1;
    foreach (last_in_key[k]) m.nz_key_end[last_in_key[k]] = 1'b1;
    return m;
  endfunction

  // Rows per cluster and window, so two consecutive windows always fit
  function automatic int row_limit();
    return (cap >= 2) ? cap / 2 : 1;
  endfunction

  // Output keys: fresh ones, or members of one index set pair when forced
  function automatic longint new_okey();
    if (force_set && $urandom_range(99) < force_pct) begin
      longint k;
      k = force_base;
      foreach (kernel[b]) if ($urandom_range(1)) k = k ^ kernel[b];
      if (!force_used.exists(k)) begin
        force_used[k] = 1;
        return k;
      end
    end
    return next_okey++;
  endfunction

  // ---------------------------------------------------------------------------
  // Resident-row index hashes, as the scheduler's notes define them
  // ---------------------------------------------------------------------------
  function automatic int hash_fold(input longint key);
    int acc;
    acc = 0;
    for (int b = 0; b < int'(KEY_W); b++) if (key[b]) acc = acc ^ (1 << (b % SET_W));
    return acc;
  endfunction

  function automatic int hash_pair(input longint key);
    longint mixed;
    key   = key & 48'hFFFF_FFFF_FFFF;
    mixed = ((key << 13) | (key >> 35)) & 48'hFFFF_FFFF_FFFF;
    mixed = mixed ^ (key >> 7);
    return (hash_fold(mixed) << SET_W) | hash_fold(key);
  endfunction

  // Keys whose hash pair is zero, by elimination over the unit keys
  function automatic void build_kernel();
    longint vec [KEY_W];
    longint comb[KEY_W];
    bit     used[KEY_W];
    kernel.delete();
    for (int b = 0; b < int'(KEY_W); b++) begin
      vec[b]  = hash_pair(longint'(1) << b);
      comb[b] = longint'(1) << b;
      used[b] = 1'b0;
    end
    for (int p = 0; p < 2 * int'(SET_W); p++) begin
      int piv;
      piv = -1;
      for (int b = 0; b < int'(KEY_W); b++) if (!used[b] && vec[b][p] && piv < 0) piv = b;
      if (piv < 0) continue;
      used[piv] = 1'b1;
      for (int b = 0; b < int'(KEY_W); b++) begin
        if (b != piv && vec[b][p]) begin
          vec[b]  = vec[b] ^ vec[piv];
          comb[b] = comb[b] ^ comb[piv];
        end
      end
    end
    for (int b = 0; b < int'(KEY_W); b++) if (vec[b] == 0) kernel.push_back(comb[b]);
  endfunction

  // Placement as dsk_part makes it: carried rows on their cluster, resident
  // rows on the cluster the directory names, a few moved to another one
  function automatic void place_window(input win_model m, input int move_pct, input place_e place);
    win_model prev;
    int       count [N_CLUSTERS];
    int       others[N_CLUSTERS] [$];
    int       load  [N_CLUSTERS];
    int       order [$];
    prev = wins.exists(m.window - 1) ? wins[m.window-1] : null;
    // balanced placement takes the heaviest rows first
    for (int r = 0; r < m.nrows; r++) order.push_back(r);
    if (place_shuffle) order.shuffle();
    if (place == PLACE_BALANCED) order.rsort(r) with (m.row_degree[r]);
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      count[c]     = 0;
      load[c]      = 0;
      m.carried[c] = 0;
      m.list[c].delete();
      m.leave[c].delete();
      m.leave_okey[c].delete();
    end
    // carried rows, then rows resident by the directory, then the rest
    for (int pass = 0; pass < 3; pass++) begin
      foreach (order[i]) begin
        int home;
        int c;
        int cls;
        int r;
        r   = order[i];
        cls = m.row_carry[r] ? 0 : (m.row_home[r] >= 0) ? 1 : 2;
        if (cls != pass) continue;
        home = m.row_carry[r] ? prev.row_cluster[m.row_prev[r]] : m.row_home[r];
        if (home >= 0) begin
          c = home;
          if ($urandom_range(99) < move_pct) c = $urandom_range(N_CLUSTERS - 1);
        end else if (place == PLACE_BALANCED) begin
          c = -1;
          for (int q = 0; q < int'(N_CLUSTERS); q++) begin
            if (count[q] < row_limit() && (c < 0 || load[q] < load[c])) c = q;
          end
        end else begin
          c = (place == PLACE_ONE) ? 0 : $urandom_range(N_CLUSTERS - 1);
        end
        while (count[c] >= row_limit()) c = (c + 1) % N_CLUSTERS;
        m.row_cluster[r] = c;
        count[c]++;
        load[c] += m.row_degree[r];
        if (home >= 0 && c == home) begin
          m.list[c].push_back(r);
          m.carried[c]++;
        end else begin
          others[c].push_back(r);
        end
        if (home >= 0 && c != home) begin
          m.leave[home].push_back(r);
          m.leave_okey[home][m.row_okey[r]] = 1'b1;
        end
      end
    end
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      foreach (others[c][i]) m.list[c].push_back(others[c][i]);
    end
  endfunction

  // Directory lookups of the rows that are not carried, one per cycle
  task automatic resolve_home(input win_model m);
    int req[$];
    for (int r = 0; r < m.nrows; r++) if (!m.row_carry[r]) req.push_back(r);
    for (int i = 0; i < req.size() + 3; i++) begin
      @(posedge clk);
      if (i >= 3) begin
        m.row_home[req[i-3]] = res_rd_hit ? int'(res_rd_cluster) : -1;
        if (res_rd_hit) begin
          check(int'(res_rd_cluster) < int'(N_CLUSTERS), "directory", "hit names a cluster");
          dir_hits++;
        end
      end
      res_rd_en   <= (i < req.size());
      res_rd_okey <= (i < req.size()) ? KEY_W'(m.row_okey[req[i]]) : '0;
    end
    res_rd_en <= 1'b0;
  endtask

  // Record tap of the window fill, as dsk_window drives it. Unused fields
  // and the tail of a row's first record carry random values.
  task automatic fill_tap(input win_model m);
    int last_in_row[];
    int last_in_key[];
    last_in_row = new[m.nrows];
    last_in_key = new[m.nkeys];
    foreach (last_in_row[r]) last_in_row[r] = -1;
    foreach (last_in_key[k]) last_in_key[k] = -1;
    for (int i = 0; i < m.nnz; i++) begin
      int       r;
      int       k;
      dsk_tap_t t;
      r          = m.nz_row[i];
      k          = m.nz_key[i];
      t          = dsk_tap_t'($bits(dsk_tap_t)'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()}));
      t.buf_sel  = m.window[0];
      t.index    = ID_W'(i);
      t.row_id   = ID_W'(r);
      t.key_id   = ID_W'(k);
      t.value    = m.nz_value[i];
      t.row_link = (last_in_row[r] >= 0);
      if (last_in_row[r] >= 0) t.row_tail = ID_W'(last_in_row[r]);
      t.key_link = (last_in_key[k] >= 0);
      if (last_in_key[k] >= 0) t.key_tail = ID_W'(last_in_key[k]);
      t.okey     = KEY_W'(m.row_okey[r]);
      t.carry    = m.row_carry[r];
      t.prev_row = ID_W'(m.row_prev[r]);
      last_in_row[r] = i;
      last_in_key[k] = i;
      @(posedge clk);
      tap_valid <= 1'b1;
      tap       <= t;
    end
    @(posedge clk);
    tap_valid <= 1'b0;
    tap       <= dsk_tap_t'($bits(dsk_tap_t)'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()}));
  endtask

  // ---------------------------------------------------------------------------
  // Per-cluster operation checks against a resident-row model
  // ---------------------------------------------------------------------------
  typedef enum int {
    SB_PRE,
    SB_MAC,
    SB_FLUSH,
    SB_DONE
  } sb_phase_e;

  typedef struct {
    longint okey;
    int     first;
    int     latest;
    int     part;
  } owner_t;

  typedef struct {
    int cluster;
    int first;
    bit drained;
    int mark_after;
    int evicted_in;
  } partial_t;

  sb_phase_e sb_phase      [N_CLUSTERS];
  int        sb_window     [N_CLUSTERS];
  int        sb_pos        [N_CLUSTERS];
  int        sb_spacing_q  [N_CLUSTERS] [$];
  owner_t    owner         [N_CLUSTERS] [int];
  int        res_slot      [N_CLUSTERS] [longint];
  bit        victim_wait   [N_CLUSTERS] [int];
  longint    await_okey    [N_CLUSTERS] [$];
  int        await_part    [N_CLUSTERS] [$];
  partial_t  partials      [longint] [$];
  int        free_due      [N_CLUSTERS] [$];
  int        free_slot_q   [N_CLUSTERS] [$];
  int        nz_issued;
  int        evict_seen;
  int        move_seen;
  int        move_either;
  int        unidx_seen;
  int        evict_pulses;
  int        move_pulses;
  int        confirm_miss;
  int        retouch;
  int        dir_hits;
  int        resident_reuse;

  function automatic void sb_reset();
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      sb_phase[c]  = SB_MAC;
      sb_window[c] = 0;
      sb_pos[c]    = 0;
      sb_spacing_q[c].delete();
      owner[c].delete();
      res_slot[c].delete();
      victim_wait[c].delete();
      await_okey[c].delete();
      await_part[c].delete();
      wend_seen[c] = 0;
    end
    partials.delete();
    evict_seen   = 0;
    move_seen    = 0;
    move_either  = 0;
    unidx_seen   = 0;
    evict_pulses = 0;
    move_pulses  = 0;
    confirm_miss = 0;
    retouch      = 0;
    dir_hits     = 0;
    resident_reuse = 0;
  endfunction

  // A DRAIN in section w of cluster c: a leaving row or an unindexed row of
  // w - 1 before MARK(w - 1), a victim of window w - 2 or older, or a row of
  // the final flush.
  function automatic void sb_drain(input int c, input dsk_op_t o);
    owner_t ow;
    int     s;
    int     w;
    string  kind;
    s = int'(o.slot);
    w = sb_window[c];
    if (!owner[c].exists(s)) begin
      check(1'b0, "drain key", "DRAIN of a slot that no row owns");
      return;
    end
    ow = owner[c][s];
    check(o.okey == ow.okey, "drain key", "DRAIN carries the row's output key");
    check(int'(o.window) == ow.latest, "drain key", "DRAIN carries the latest window");
    check(int'(o.first_window) == ow.first, "drain key", "DRAIN carries the first window");
    check(o.wpar == o.window[0], "drain key", "DRAIN window parity");
    if (sb_phase[c] == SB_FLUSH) begin
      kind = "flush";
    end else if (sb_phase[c] == SB_PRE && wins[w].leave_okey[c].exists(ow.okey)) begin
      // an unindexed row of w - 1 also drains here, and is no move
      kind = "move";
      if (ow.latest == w - 1) move_either++;
      else move_seen++;
    end else if (sb_phase[c] == SB_PRE && ow.latest == w - 1) begin
      kind = "unindexed";
      unidx_seen++;
    end else begin
      kind = "victim";
      check(ow.latest <= w - 2, "victims", "victim is no row of window w or w - 1");
      victim_wait[c][s] = 1'b1;
      evict_seen++;
      partials[ow.okey][ow.part].evicted_in = w;
    end
    partials[ow.okey][ow.part].drained = 1'b1;
    await_okey[c].push_back(ow.okey);
    await_part[c].push_back(ow.part);
    owner[c].delete(s);
    res_slot[c].delete(ow.okey);
    free_due[c].push_back(cycle + $urandom_range(free_delay_max, 1));
    free_slot_q[c].push_back(s);
  endfunction

  function automatic void sb_mark_passed(input int c, input int w);
    while (await_okey[c].size() > 0) begin
      longint k;
      int     p;
      k = await_okey[c].pop_front();
      p = await_part[c].pop_front();
      partials[k][p].mark_after = w;
    end
  endfunction

  function automatic void sb_mac(input int c, input dsk_op_t o);
    win_model m;
    int       w;
    int       row;
    int       nvalid;
    bit       prefix;
    w = sb_window[c];
    m = wins[w];
    check(int'(o.window) == w && o.wpar == o.window[0], "sequence", "MAC window number");
    row    = -1;
    nvalid = 0;
    prefix = 1'b1;
    for (int p = 0; p < int'(MAX_PROD); p++) begin
      if (o.valid[p]) begin
        int     serial;
        int     nz;
        longint tag;
        if (p != nvalid) prefix = 1'b0;
        nvalid++;
        unique case (bytes_log2)
          2: serial = int'(o.value[15:0]);
          1: serial = int'(o.value[16*p+:16]);
          default: serial = int'(o.value[8*p+:8]);
        endcase
        tag = {32'(o.key_id[p]), 32'(serial)};
        if (!m.nz_lookup.exists(tag)) begin
          check(1'b0, "MAC products", "product names no nonzero of the window");
          continue;
        end
        nz = m.nz_lookup[tag];
        check(!m.nz_seen[nz], "MAC products", "nonzero issued once");
        m.nz_seen[nz] = 1'b1;
        nz_issued++;
        unique case (bytes_log2)
          2: check(o.value == m.nz_value[nz], "MAC products", "FP32 value");
          1: check(o.value[16*p+:16] == m.nz_value[nz][15:0], "MAC products", "16-bit value");
          default: check(o.value[8*p+:8] == m.nz_value[nz][7:0], "MAC products", "8-bit value");
        endcase
        if (row < 0) row = m.nz_row[nz];
        check(m.nz_row[nz] == row, "grouping", "products of one operation share a row");
        check(m.row_cluster[row] == c, "MAC products", "row on its own cluster");
      end else begin
        check(
            o.key_id[p] == '0 && (prod_log2 == 0 || p >= (1 << prod_log2)
                                    || (bytes_log2 == 1 ? o.value[16*p+:16] == '0
                                                        : o.value[8*p+:8] == '0)),
            "grouping", "invalid product carries no data");
      end
    end
    check(nvalid >= 1 && nvalid <= (1 << prod_log2) && prefix, "grouping",
          "valid products form a prefix of the group size");
    if (row < 0) return;
    m.row_seen[row] += nvalid;
    if (nvalid < (1 << prod_log2)) m.row_partial[row]++;
    check(m.row_partial[row] <= 1, "grouping", "at most one partial group per row");

    // slot: reuse while resident on this cluster, else a slot no live row owns
    if (m.row_slot[row] < 0) begin
      int     s;
      longint k;
      s = int'(o.slot);
      k = m.row_okey[row];
      m.row_slot[row] = s;
      check(s % c_lines == 0 && s / c_lines < cap, "slots", "slot is a base line below the cap");
      if (res_slot[c].exists(k)) begin
        check(s == res_slot[c][k], "resident rows", "resident row keeps its slot");
        if (s == res_slot[c][k]) owner[c][s].latest = w;
        if (!m.row_carry[row]) resident_reuse++;
      end else begin
        partial_t p;
        owner_t   ow;
        check(!owner[c].exists(s), "slots", "no slot owned by two live rows");
        if (!m.row_carry[row] && m.row_home[row] == c) confirm_miss++;
        if (partials.exists(k) && partials[k].size() > 0
            && partials[k][$].evicted_in == w - 1) begin
          retouch++;
        end
        p = '{cluster: c, first: w, drained: 1'b0, mark_after: -1, evicted_in: -1};
        partials[k].push_back(p);
        ow = '{okey: k, first: w, latest: w, part: partials[k].size() - 1};
        owner[c][s] = ow;
        res_slot[c][k] = s;
        victim_wait[c].delete(s);
      end
    end else begin
      check(int'(o.slot) == m.row_slot[row], "slots", "one slot per row");
    end

    // spacing: a short distance is allowed only with few rows left
    if (m.row_last_pos[row] >= 0 && sb_pos[c] - m.row_last_pos[row] < int'(L_ADD_MAX)) begin
      sb_spacing_q[c].push_back(sb_pos[c]);
    end
    m.row_last_pos[row] = sb_pos[c];
    sb_pos[c]++;
  endfunction

  function automatic void sb_wend(input int c, input dsk_op_t o);
    win_model m;
    int       w;
    w = sb_window[c];
    m = wins[w];
    check(int'(o.window) == w, "sequence", "WEND window number");
    foreach (m.list[c][i]) begin
      int r;
      r = m.list[c][i];
      check(m.row_seen[r] == m.row_degree[r], "MAC products", "every nonzero of the row issued");
    end
    check(victim_wait[c].size() == 0, "victims", "a victim's slot goes to the new row at once");
    foreach (sb_spacing_q[c][i]) begin
      int p;
      int later;
      p     = sb_spacing_q[c][i];
      later = 0;
      foreach (m.list[c][j]) if (m.row_last_pos[m.list[c][j]] >= p) later++;
      check(later < int'(OPEN_ROWS), "spacing", "operations on one line 8 apart with enough rows");
    end
    sb_spacing_q[c].delete();
    sb_pos[c] = 0;
    wend_seen[c]++;
    if (m.last) begin
      sb_phase[c] = SB_FLUSH;
    end else begin
      sb_phase[c]  = SB_PRE;
      sb_window[c] = w + 1;
    end
  endfunction

  function automatic void sb_op(input int c, input dsk_op_t o);
    int w;
    w = sb_window[c];
    unique case (sb_phase[c])
      SB_PRE: begin
        if (!wins.exists(w)) begin
          check(1'b0, "sequence", "operation of a window not yet offered");
          return;
        end
        if (o.kind == OP_DRAIN) begin
          sb_drain(c, o);
        end else if (o.kind == OP_MARK) begin
          foreach (wins[w].leave_okey[c][k]) begin
            check(!res_slot[c].exists(k), "leaving rows", "leaving row drained before MARK");
          end
          check(int'(o.window) == w - 1 && !o.last, "sequence", "MARK names the previous window");
          sb_mark_passed(c, w - 1);
          sb_phase[c] = SB_MAC;
        end else begin
          check(1'b0, "sequence", $sformatf("expected DRAIN or MARK, got %s", o.kind.name()));
        end
      end
      SB_MAC: begin
        if (o.kind == OP_MAC) sb_mac(c, o);
        else if (o.kind == OP_WEND) sb_wend(c, o);
        else if (o.kind == OP_DRAIN) sb_drain(c, o);
        else check(1'b0, "sequence", $sformatf("expected MAC, DRAIN or WEND, got %s", o.kind.name()));
      end
      SB_FLUSH: begin
        if (o.kind == OP_DRAIN) begin
          sb_drain(c, o);
        end else if (o.kind == OP_MARK) begin
          check(owner[c].size() == 0, "final flush", "every resident row drains at the end");
          check(int'(o.window) == w && o.last, "final flush", "final MARK with last set");
          sb_mark_passed(c, w);
          sb_phase[c] = SB_DONE;
        end else begin
          check(1'b0, "final flush", $sformatf("expected DRAIN or MARK, got %s", o.kind.name()));
        end
      end
      default: check(1'b0, "sequence", "operation after the final MARK");
    endcase
  endfunction

  // Merge order: the DRAIN of a row's earlier partial precedes MARK(f - 1) on
  // its cluster, where f is the first window of the next partial.
  function automatic void sb_job_end(input string group);
    foreach (partials[k]) begin
      partial_t list[$];
      list = partials[k];
      list.sort(x) with (x.first);
      foreach (list[i]) begin
        check(list[i].drained && list[i].mark_after >= 0, "merge order", "every partial drains");
        if (i > 0) begin
          check(list[i-1].mark_after <= list[i].first - 1, "merge order",
                $sformatf("row %0h: partial of window %0d on cluster %0d drains before MARK(%0d) of cluster %0d, passed MARK(%0d) first",
                          k, list[i].first, list[i].cluster, list[i].first - 1,
                          list[i-1].cluster, list[i-1].mark_after));
        end
      end
    end
    check(evict_pulses == evict_seen, "counters",
          $sformatf("C_EVICT pulses %0d match victim drains %0d", evict_pulses, evict_seen));
    check(move_pulses >= move_seen && move_pulses <= move_seen + move_either, "counters",
          $sformatf("C_MOVE pulses %0d match leaving drains %0d (%0d more may be unindexed)",
                    move_pulses, move_seen, move_either));
    $display("%s: %0d evictions, %0d moves, %0d leaving or unindexed, %0d unindexed drains, %0d directory hits, %0d stale affinities, %0d rows back after eviction",
             group, evict_seen, move_seen, move_either, unidx_seen, dir_hits, confirm_miss, retouch);
  endfunction

  // ---------------------------------------------------------------------------
  // Cluster, row-cache and window-feed models
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < int'(N_CLUSTERS); c++) begin : g_cl
    assign wend_valid[c] = op_valid[c] && op_ready[c] && (op[c].kind == OP_WEND);

    always @(posedge clk) begin
      if (!rst_n) begin
        op_ready[c]        <= 1'b0;
        slot_free_valid[c] <= 1'b0;
      end else begin
        if (op_valid[c] && op_ready[c]) sb_op(c, op[c]);
        op_ready[c]        <= ($urandom_range(99) < ready_pct);
        slot_free_valid[c] <= 1'b0;
        if (free_due[c].size() > 0 && free_due[c][0] <= cycle) begin
          int s;
          void'(free_due[c].pop_front());
          s = free_slot_q[c].pop_front();
          slot_free_valid[c] <= 1'b1;
          slot_free[c]       <= SLOT_W'(s);
        end
      end
    end
  end

  // key stream
  always @(posedge clk) begin
    if (!rst_n) begin
      key_ready <= 1'b0;
    end else begin
      if (key_valid && key_ready) begin
        if (key_window_q.size() == 0) begin
          check(1'b0, "key list", "key outside any window");
        end else begin
          win_model m;
          m = wins[key_window_q[0]];
          check(int'(key.key_id) == key_next, "key list", "keys in key-id order");
          check(key.wpar == m.window[0], "key list", "key window parity");
          for (int l = 0; l < int'(KEY_LANES); l++) begin
            if (key_next < m.nkeys) begin
              check(key.lane[l].valid, "key list", "lane valid while keys are left");
              check(key.lane[l].ckey == m.key_ckey[key_next]
                    && int'(key.lane[l].degree) == m.key_degree[key_next],
                    "key list", "key and degree");
              key_next++;
            end else begin
              check(!key.lane[l].valid, "key list", "lane clear past the final key");
            end
          end
          check(key.last == (key_next == m.nkeys), "key list", "last on the final beat");
          if (key_next == m.nkeys) begin
            void'(key_window_q.pop_front());
            key_next = 0;
          end
        end
      end
      key_ready <= ($urandom_range(99) < key_ready_pct);
    end
  end

  // window acceptance, two-window limit and release
  int stall_queue_cycles;
  int stall_slot_cycles;
  always @(posedge clk) begin
    if (rst_n && perf_stall_queue) stall_queue_cycles++;
    if (rst_n && perf_stall_slot) stall_slot_cycles++;
    if (rst_n && perf_c_evict) evict_pulses++;
    if (rst_n && perf_c_move) move_pulses++;
  end

  int limit_waits;
  int accept_cycle[int];
  int sched_cycles[int];

  // Walk time, to the cycle in which the last cluster has written WEND to
  // its queue. It is read from the hierarchy for the report only, because
  // the queues hide it from the ports.
  int   walk_cycles[int];
  logic walk_done_r;
  always @(posedge clk) begin
    walk_done_r <= &u_dut.cl_wended;
    if (rst_n && (&u_dut.cl_wended) && !walk_done_r && accepted > 0) begin
      walk_cycles[accepted-1] = cycle - accept_cycle[accepted-1];
    end
  end

  always @(posedge clk) begin
    if (rst_n && part_valid && !part_ready && accepted >= 2) begin
      bit held;
      held = 1'b0;
      for (int c = 0; c < int'(N_CLUSTERS); c++) if (wend_seen[c] < accepted - 1) held = 1'b1;
      if (held) limit_waits++;
    end
    if (rst_n && part_valid && part_ready) begin
      int w;
      w = int'(part.win.window);
      check(w == accepted, "two-window limit", "windows accepted in order");
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        check(wend_seen[c] >= w - 1, "two-window limit", "window w + 2 waits for WEND(w)");
      end
      key_window_q.push_back(w);
      accept_cycle[w] = cycle;
      accepted++;
    end
    if (rst_n && release_valid) begin
      win_model m;
      m = wins.exists(released) ? wins[released] : null;
      check(m != null && released < accepted, "buffer release", "release of an accepted window");
      if (m != null) begin
        check(release_buf == m.window[0], "buffer release", "release names the window's buffer");
        check(key_window_q.size() == 0 || key_window_q[0] > released, "buffer release",
              "keys sent before release");
        buf_live[release_buf] = 1'b0;
        sched_cycles[released] = cycle - accept_cycle[released];
      end
      released++;
    end
  end

  task automatic offer(input win_model m, input int move_pct, input place_e place);
    int b;
    b = m.window % 2;
    while (buf_live[b]) @(posedge clk);
    wins[m.window] = m;
    resolve_home(m);
    place_window(m, move_pct, place);
    fill_tap(m);
    buf_win[b]  = m;
    buf_live[b] = 1'b1;
    @(posedge clk);
    part_valid        <= 1'b1;
    part.win          <= '0;
    part.win.buf_sel  <= b[0];
    part.win.window   <= WIN_W'(m.window);
    part.win.nnz      <= CNT_W'(m.nnz);
    part.win.nrows    <= CNT_W'(m.nrows);
    part.win.nkeys    <= CNT_W'(m.nkeys);
    part.win.last     <= m.last;
    part.win.has_prev <= (m.window > 0);
    for (int c = 0; c < int'(MAX_CLUSTERS); c++) begin
      part.rows[c]    <= (c < int'(N_CLUSTERS)) ? (SLOT_W + 1)'(m.list[c].size()) : '0;
      part.carried[c] <= (c < int'(N_CLUSTERS)) ? (SLOT_W + 1)'(m.carried[c]) : '0;
      part.leaving[c] <= (c < int'(N_CLUSTERS)) ? (SLOT_W + 1)'(m.leave[c].size()) : '0;
    end
    do @(posedge clk); while (!part_ready);
    part_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Job driver
  // ---------------------------------------------------------------------------
  typedef struct {
    int     windows;
    int     nnz;
    int     nrows;
    int     nkeys;
    int     carry_pct;
    int     recur_pct;
    int     move_pct;
    place_e place;
  } job_shape_t;

  longint kernel    [$];
  bit     place_shuffle;
  longint force_base;
  bit     force_set;
  int     force_pct;
  longint force_used[longint];
  int     wend_cycle[int][N_CLUSTERS];

  always @(posedge clk) begin
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      if (rst_n && wend_valid[c]) wend_cycle[int'(op[c].window)][c] = cycle;
    end
  end

  task automatic start_job(input int log2, input int lines);
    $display("cycle %0d: job with prod_log2 %0d, c_lines %0d", cycle, log2, lines);
    prod_log2 = log2;
    // dot2 jobs alternate between 16-bit and FP8 values
    bytes_log2 = (log2 == 0) ? 2 : (log2 == 2) ? 0 : int'($urandom_range(1));
    c_lines   = lines;
    cap       = ACC_LINES / lines;
    wins.delete();
    buf_win[0]  = null;
    buf_win[1]  = null;
    buf_live[0] = 1'b0;
    buf_live[1] = 1'b0;
    accepted    = 0;
    released    = 0;
    key_next    = 0;
    key_window_q.delete();
    accept_cycle.delete();
    sched_cycles.delete();
    walk_cycles.delete();
    wend_cycle.delete();
    force_used.delete();
    sb_reset();
    @(posedge clk);
    cfg            <= '0;
    cfg.prod_log2  <= 2'(log2);
    cfg.val_bytes_log2 <= 2'(bytes_log2);
    cfg.c_lines    <= LPR_W'(lines);
    cfg.c_rows_cap <= (SLOT_W + 1)'(ACC_LINES / lines);
    job_start      <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    repeat (3) @(posedge clk);
    check(compute_waiting, "compute waiting", "high while no window has arrived");
  endtask

  task automatic wait_job_end(input string group);
    int guard;
    bit all_done;
    guard = 0;
    do begin
      @(posedge clk);
      all_done = (released == accepted) && (key_window_q.size() == 0);
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        if (sb_phase[c] != SB_DONE || free_due[c].size() != 0) all_done = 1'b0;
      end
      guard++;
    end while (!all_done && guard < 400000);
    check(all_done, group, "job completes: final MARK on every cluster, every buffer released");
    check(!compute_waiting, "compute waiting", "low once the final window is taken");
    repeat (4) @(posedge clk);
    sb_job_end(group);
  endtask

  task automatic run_job(input string group, input int log2, input int lines,
                         input job_shape_t shape);
    start_job(log2, lines);
    for (int w = 0; w < shape.windows; w++) begin
      win_model m;
      m = gen_window(
          w,
          shape.nnz,
          shape.nrows,
          shape.nkeys,
          shape.carry_pct,
          shape.recur_pct,
          w == shape.windows - 1
      );
      offer(m, shape.move_pct, shape.place);
    end
    wait_job_end(group);
  endtask

  task automatic report();
    foreach (group_checks[g]) begin
      $display("%-24s %7d checks %4d errors", g, group_checks[g], group_errors[g]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  job_shape_t shape;

  task automatic run_functional();
    // FP32, random rows with carries, recurring rows and a few moves
    shape = '{
        windows: 6,
        nnz: 1500,
        nrows: 300,
        nkeys: 200,
        carry_pct: 40,
        recur_pct: 30,
        move_pct: 10,
        place: PLACE_RANDOM
    };
    run_job("job fp32", 0, 8, shape);

    // dot2 and dot4 grouping, odd degrees
    shape = '{
        windows: 5,
        nnz: 1800,
        nrows: 500,
        nkeys: 300,
        carry_pct: 30,
        recur_pct: 20,
        move_pct: 10,
        place: PLACE_RANDOM
    };
    run_job("job bf16", 1, 2, shape);
    shape.nnz   = 2048;
    shape.nrows = 700;
    shape.nkeys = 400;
    run_job("job int8", 2, 1, shape);

    // rows kept resident and found again windows later
    shape = '{
        windows: 8,
        nnz: 1200,
        nrows: 256,
        nkeys: 150,
        carry_pct: 30,
        recur_pct: 60,
        move_pct: 0,
        place: PLACE_RANDOM
    };
    run_job("resident reuse", 0, 8, shape);
    check(dir_hits > 0 && resident_reuse > 0, "resident rows",
          "rows of older windows found in the directory and their slots reused");

    // small accumulators: every window evicts, rows come back after eviction,
    // and rows the directory named are gone by the walk
    ready_pct = 30;
    free_delay_max = 80;
    shape = '{
        windows: 12,
        nnz: 600,
        nrows: 64,
        nkeys: 100,
        carry_pct: 20,
        recur_pct: 60,
        move_pct: 0,
        place: PLACE_RANDOM
    };
    run_job("eviction", 0, 32, shape);
    check(evict_seen > 0, "victims", "victims drained when slots run out");
    check(retouch > 0, "victims", "a row evicted in one window is touched in the next");
    check(confirm_miss > 0, "resident rows",
          "a row found resident at partition was evicted before its walk");

    // carried and resident rows moved by leaving lists
    ready_pct = 60;
    free_delay_max = 20;
    shape = '{
        windows: 8,
        nnz: 1000,
        nrows: 200,
        nkeys: 100,
        carry_pct: 50,
        recur_pct: 40,
        move_pct: 30,
        place: PLACE_RANDOM
    };
    run_job("moves", 1, 4, shape);
    check(move_seen + move_either > 0 && move_pulses > 0, "leaving rows",
          "rows drained from the cluster they leave");

    // output keys forced into one index set pair
    build_kernel();
    check(kernel.size() >= 8, "index sets", "enough keys share one set pair");
    force_base = 48'h1234_5678_9ABC;
    force_set  = 1'b1;
    force_pct  = 50;
    shape = '{
        windows: 6,
        nnz: 1000,
        nrows: 300,
        nkeys: 100,
        carry_pct: 30,
        recur_pct: 30,
        move_pct: 10,
        place: PLACE_RANDOM
    };
    run_job("one index set", 0, 1, shape);
    check(unidx_seen > 0, "index sets", "rows past a full set drain after their window");
    force_set = 1'b0;

    // slow slot return and slow clusters
    ready_pct = 30;
    free_delay_max = 300;
    stall_slot_cycles = 0;
    shape = '{
        windows: 8,
        nnz: 1000,
        nrows: 128,
        nkeys: 50,
        carry_pct: 0,
        recur_pct: 10,
        move_pct: 0,
        place: PLACE_RANDOM
    };
    run_job("small slots", 1, 32, shape);
    free_delay_max = 80;
    // clusters far slower than scheduling, so window w + 2 waits for WEND(w)
    ready_pct = 4;
    shape = '{
        windows: 6,
        nnz: 800,
        nrows: 160,
        nkeys: 100,
        carry_pct: 30,
        recur_pct: 30,
        move_pct: 10,
        place: PLACE_RANDOM
    };
    run_job("slow clusters", 0, 4, shape);
    check(limit_waits > 0, "two-window limit", "a window waited on the limit");
    ready_pct = 60;
    free_delay_max = 20;

    // corner windows: one output row, one key, one cluster, single window
    shape = '{
        windows: 3,
        nnz: 2048,
        nrows: 1,
        nkeys: 64,
        carry_pct: 100,
        recur_pct: 0,
        move_pct: 0,
        place: PLACE_RANDOM
    };
    run_job("one output row", 0, 8, shape);
    for (int w = 0; w < shape.windows; w++) begin
      $display("one output row: window %0d, %0d nonzeros on one row scheduled in %0d cycles", w,
               wins[w].nnz, sched_cycles[w]);
    end
    shape = '{
        windows: 3,
        nnz: 256,
        nrows: 40,
        nkeys: 1,
        carry_pct: 50,
        recur_pct: 0,
        move_pct: 20,
        place: PLACE_RANDOM
    };
    run_job("one key", 2, 1, shape);
    shape = '{
        windows: 4,
        nnz: 1200,
        nrows: 200,
        nkeys: 100,
        carry_pct: 50,
        recur_pct: 30,
        move_pct: 0,
        place: PLACE_ONE
    };
    ready_pct = 10;
    stall_queue_cycles = 0;
    run_job("one cluster", 0, 1, shape);
    check(stall_queue_cycles > 0, "counters", "queue stalls counted behind a full queue");
    ready_pct = 60;
    shape = '{
        windows: 1,
        nnz: 37,
        nrows: 9,
        nkeys: 5,
        carry_pct: 0,
        recur_pct: 0,
        move_pct: 0,
        place: PLACE_RANDOM
    };
    run_job("single window", 1, 4, shape);

    // reset in the middle of a job, then a clean job from the first cycle
    run_reset();

    // stop and flush in the middle of a job, then a clean job
    run_stop_flush();
  endtask

  task automatic run_stop_flush();
    win_model m;
    bit       quiet;
    ready_pct = 20;
    start_job(2, 1);
    m = gen_window(0, 1800, 300, 100, 0, 0, 1'b0);
    offer(m, 0, PLACE_RANDOM);
    repeat (200) @(posedge clk);
    stop <= 1'b1;
    // a row open already granted finishes its reads
    repeat (8) @(posedge clk);
    quiet = 1'b1;
    repeat (50) begin
      @(posedge clk);
      if (part_ready || (|list_rd_en) || key_rd_en) quiet = 1'b0;
    end
    check(quiet, "stop and flush", "no window taken and no buffer read while stopped");
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    stop  <= 1'b0;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      free_due[c].delete();
      free_slot_q[c].delete();
    end
    @(posedge clk);
    check(op_valid == '0 && !key_valid, "stop and flush", "queues and key list empty after flush");
    ready_pct = 60;
    shape = '{
        windows: 4,
        nnz: 900,
        nrows: 200,
        nkeys: 100,
        carry_pct: 40,
        recur_pct: 20,
        move_pct: 10,
        place: PLACE_RANDOM
    };
    run_job("stop and flush", 0, 4, shape);
  endtask

  task automatic run_reset();
    win_model m;
    bit       quiet;
    ready_pct = 20;
    start_job(0, 2);
    m = gen_window(0, 1800, 300, 100, 0, 0, 1'b0);
    offer(m, 0, PLACE_RANDOM);
    repeat (300) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    quiet = 1'b1;
    repeat (3) begin
      @(posedge clk);
      if (part_ready || (|op_valid) || key_valid || release_valid || (|list_rd_en)
          || key_rd_en || res_rd_hit) begin
        quiet = 1'b0;
      end
    end
    check(quiet, "reset", "no valid, ready, read enable or directory hit during reset");
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      free_due[c].delete();
      free_slot_q[c].delete();
    end
    rst_n <= 1'b1;
    ready_pct = 60;
    shape = '{
        windows: 4,
        nnz: 900,
        nrows: 200,
        nkeys: 100,
        carry_pct: 40,
        recur_pct: 20,
        move_pct: 10,
        place: PLACE_RANDOM
    };
    run_job("reset", 1, 2, shape);
  endtask

  // Schedule time of full windows at k = 128 FP32 (R = 64, 32 rows per
  // cluster), free queues and quick slot return
  task automatic tp_window_report(input int w, input int nnz, output int worst);
    int fastest;
    int slowest;
    fastest = 1 << 30;
    slowest = 0;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      int t;
      t = wend_cycle[w][c] - accept_cycle[w];
      if (t < fastest) fastest = t;
      if (t > slowest) slowest = t;
    end
    worst = sched_cycles[w];
    $display("throughput: window %0d, %0d nonzeros scheduled in %0d cycles (budget %0d, walk done after %0d), clusters done after %0d to %0d cycles (%0.2f to %0.2f nonzeros per cycle per cluster)",
             w, nnz, sched_cycles[w], SCHED_BUDGET, walk_cycles.exists(w) ? walk_cycles[w] : -1, fastest, slowest,
             real'(nnz) / N_CLUSTERS / slowest, real'(nnz) / N_CLUSTERS / fastest);
  endtask

  task automatic run_throughput();
    int worst;
    int t;
    ready_pct      = 100;
    key_ready_pct  = 100;
    free_delay_max = 4;
    shape = '{
        windows: 1,
        nnz: WINDOW_NNZ,
        nrows: 256,
        nkeys: 300,
        carry_pct: 0,
        recur_pct: 0,
        move_pct: 0,
        place: PLACE_RANDOM
    };
    run_job("throughput", 0, 8, shape);
    tp_window_report(0, WINDOW_NNZ, t);
    check(t <= int'(SCHED_BUDGET), "throughput", "one full window within the schedule budget");

    shape.windows   = 8;
    shape.carry_pct = 40;
    shape.recur_pct = 20;
    shape.move_pct  = 10;
    run_job("throughput", 0, 8, shape);
    worst = 0;
    for (int w = 0; w < 8; w++) begin
      tp_window_report(w, WINDOW_NNZ, t);
      if (t > worst) worst = t;
    end
    $display("throughput: worst of 8 windows with resident rows %0d cycles", worst);
    check(worst <= int'(SCHED_BUDGET), "throughput", "every full window within the schedule budget");

    // the tap path also carries the functional jobs
    ready_pct      = 60;
    key_ready_pct  = 70;
    free_delay_max = 20;
    shape = '{
        windows: 6,
        nnz: 1500,
        nrows: 300,
        nkeys: 200,
        carry_pct: 40,
        recur_pct: 30,
        move_pct: 10,
        place: PLACE_RANDOM
    };
    run_job("tap fp32", 0, 8, shape);
    run_job("tap bf16", 1, 2, shape);
  endtask

  // Schedule time of windows of many rows, balanced over the clusters (design
  // review DR-19): at most max(W, R) / N_CLUSTERS + ROWS_CONST cycles from
  // acceptance to release
  localparam int unsigned ROWS_CONST = 48;

  task automatic rows_case(input string name, input int log2, input int lines, input int nnz,
                           input int nrows, input int nkeys, input bit shuffle,
                           input int release_limit = 0);
    int       t;
    int       bound;
    int       busiest;
    int       walk;
    win_model m;
    ready_pct      = 100;
    key_ready_pct  = 100;
    free_delay_max = 4;
    shape = '{
        windows: 1,
        nnz: nnz,
        nrows: nrows,
        nkeys: nkeys,
        carry_pct: 0,
        recur_pct: 0,
        move_pct: 0,
        place: PLACE_BALANCED
    };
    place_shuffle = shuffle;
    run_job(name, log2, lines, shape);
    place_shuffle = 1'b0;
    m       = wins[0];
    t       = sched_cycles[0];
    bound   = ((m.nnz > m.nrows) ? m.nnz : m.nrows) / int'(N_CLUSTERS) + int'(ROWS_CONST);
    busiest = 0;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      int work;
      int ops;
      ops = 0;
      foreach (m.list[c][i]) begin
        ops += (m.row_degree[m.list[c][i]] + (1 << log2) - 1) >> log2;
      end
      work = (ops > m.list[c].size()) ? ops : m.list[c].size();
      if (work > busiest) busiest = work;
    end
    walk = walk_cycles.exists(0) ? walk_cycles[0] : -1;
    $display("rows: %s, %0d nonzeros on %0d rows scheduled in %0d cycles (max(W, R) / N_CLUSTERS + %0d = %0d, busiest cluster %0d operations or rows, walk done after %0d cycles, key list of %0d keys)",
             name, m.nnz, m.nrows, t, ROWS_CONST, bound, busiest, walk, m.nkeys);
    check(t <= bound, "rows", $sformatf("%s within max(W, R) / N_CLUSTERS + %0d", name, ROWS_CONST));
    check(m.nkeys == nkeys, "rows", $sformatf("%s keeps its %0d keys", name, nkeys));
    if (release_limit > 0) begin
      $display("rows: %s, released after %0d cycles (limit %0d)", name, t, release_limit);
      check(t <= release_limit, "rows", $sformatf("%s released within %0d cycles", name,
                                                  release_limit));
    end
  endtask

  task automatic run_rows();
    rows_case("k = 1, 2048 one-nonzero rows", 0, 1, WINDOW_NNZ, WINDOW_NNZ, 300, 1'b0);
    rows_case("k = 16 BF16, 2048 one-nonzero rows", 1, 1, WINDOW_NNZ, WINDOW_NNZ, 300, 1'b0);
    rows_case("k = 128, 256 rows of 2048 nonzeros", 0, 8, WINDOW_NNZ, 256, 300, 1'b0);
    rows_case("k = 128, 256 rows of 384 nonzeros", 0, 8, 384, 256, 100, 1'b0);
    // Rows of equal degree dealt to the clusters in random order, so the
    // row ids of one cluster fall on the row-table banks at random
    rows_case("k = 1, 2048 one-nonzero rows dealt at random", 0, 1, WINDOW_NNZ, WINDOW_NNZ, 300,
              1'b1);
    // A full window of four nonzeros per key, against the schedule budget
    rows_case("k = 128, 256 rows of 2048 nonzeros on 512 keys", 0, 8, WINDOW_NNZ, 256, 512, 1'b0,
              int'(SCHED_BUDGET));
  endtask

  // Windows of one-nonzero rows on one key, 32 rows per cluster, so that
  // every row takes a victim once the never-used slots are gone, as in the
  // C_LEVEL 1 top-level case at k = 256. Each window is held to the rate of
  // the rows cases. With four rows per cluster every row from window 8 on
  // takes a victim, and with sixteen every row from window 2 on.
  localparam int unsigned VICTIM_CAP = 32;

  task automatic run_victims(input int per_cluster, input int windows);
    int bound;
    int slowest;
    ready_pct      = 100;
    key_ready_pct  = 100;
    free_delay_max = 4;
    shape = '{
        windows: windows,
        nnz: per_cluster * int'(N_CLUSTERS),
        nrows: per_cluster * int'(N_CLUSTERS),
        nkeys: 1,
        carry_pct: 0,
        recur_pct: 0,
        move_pct: 0,
        place: PLACE_BALANCED
    };
    run_job("victim windows", 0, ACC_LINES / VICTIM_CAP, shape);
    check(evict_seen > 0, "victims", "victims drained when the never-used slots run out");
    bound = per_cluster + int'(ROWS_CONST);
    for (int w = 0; w < windows; w++) begin
      slowest = 0;
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        if (wend_cycle[w][c] - accept_cycle[w] > slowest) begin
          slowest = wend_cycle[w][c] - accept_cycle[w];
        end
      end
      $display("victims: %0d rows per cluster, window %0d scheduled in %0d cycles (max(W, R) / N_CLUSTERS + %0d = %0d), last WEND after %0d",
               per_cluster, w, sched_cycles[w], ROWS_CONST, bound, slowest);
      check(sched_cycles[w] <= bound, "victims", $sformatf(
            "window %0d within max(W, R) / N_CLUSTERS + %0d", w, ROWS_CONST));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    errors             = 0;
    checks             = 0;
    limit_waits        = 0;
    stall_queue_cycles = 0;
    stall_slot_cycles  = 0;
    cycle              = 0;
    nz_issued          = 0;
    next_okey          = 1;
    force_set          = 1'b0;
    place_shuffle      = 1'b0;
    rst_n              = 1'b0;
    cfg                = '0;
    job_start          = 1'b0;
    stop               = 1'b0;
    flush              = 1'b0;
    part_valid         = 1'b0;
    part               = '0;
    res_rd_en          = 1'b0;
    res_rd_okey        = '0;
    tap_valid          = 1'b0;
    tap                = '0;
    ready_pct          = 60;
    key_ready_pct      = 70;
    free_delay_max     = 20;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      free_due[c].delete();
      free_slot_q[c].delete();
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if ($test$plusargs("throughput")) begin
      run_throughput();
    end else if ($test$plusargs("rows")) begin
      run_rows();
    end else if ($test$plusargs("victims_wide")) begin
      run_victims(16, 8);
    end else if ($test$plusargs("victims")) begin
      run_victims(4, 12);
    end else begin
      run_functional();
    end

    report();
    $display("tb_dsk_sched: %0d checks, %0d errors, %0d nonzeros issued", checks, errors,
             nz_issued);
    if (errors != 0) $fatal(1, "tb_dsk_sched FAILED");
    $finish;
  end

  initial begin
    #200_000_000;
    $fatal(1, "tb_dsk_sched: time-out");
  end

  // Cycle watchdog: a hang fails the test rather than running into the
  // wall-clock limit of the caller.
  longint watchdog_cycles = 0;
  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > longint'(2000000)) $fatal(1, "tb_dsk_sched: cycle watchdog expired");
  end

endmodule
