// =============================================================================
// dsk_rowcache.sv : banked dense-row cache with MSHRs
// =============================================================================

module dsk_rowcache
  import dsk_pkg::*;
  import dsk_rowcache_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8,
    parameter int unsigned WINDOW_NNZ = 2048,
    parameter int unsigned BANKS      = 16,
    parameter int unsigned BANK_LINES = 256,
    parameter int unsigned MSHRS      = 32
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // only the B-row fields of the job configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dsk_job_cfg_t             i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_job_start,
    input  logic         [GEN_W-1:0] i_job_gen,
    input  logic                     i_stop,
    input  logic                     i_flush,
    output logic                     o_init_done,

    // keys of a window entering the compute side, KEY_LANES per beat
    input  logic         i_key_valid,
    output logic         o_key_ready,
    input  dsk_win_key_t i_key,

    // cluster read ports
    input  logic        [N_CLUSTERS-1:0]             i_req_valid,
    output logic        [N_CLUSTERS-1:0]             o_req_ready,
    input  dsk_rc_req_t [N_CLUSTERS-1:0]             i_req,
    output logic        [N_CLUSTERS-1:0]             o_rsp_valid,
    output logic        [N_CLUSTERS-1:0][LINE_W-1:0] o_rsp_data,

    // row fetches
    output logic      o_rd_req_valid,
    input  logic      i_rd_req_ready,
    output dsk_mreq_t o_rd_req,
    input  logic      i_rd_rsp_valid,
    // err and last of a fill beat are not needed, see the fill registers
    /* verilator lint_off UNUSEDSIGNAL */
    input  dsk_rrsp_t i_rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // B lines of each window parity fetched and not written, or still to fetch
    output dsk_owed_t [1:0] o_owed_lines,

    output logic             o_perf_row_fetch,
    output logic [LPR_W-1:0] o_perf_line_fetch
);

  localparam int unsigned RC_LINES = BANKS * BANK_LINES;
  localparam int unsigned TAG_SETS = RC_LINES / RC_TAG_WAYS;
  localparam int unsigned SET_W = $clog2(TAG_SETS);
  localparam int unsigned KEY_DEPTH = 2 * WINDOW_NNZ / rc_key_banks(N_CLUSTERS);
  localparam int unsigned KENTRY_W = $clog2(KEY_DEPTH);
  localparam int unsigned SWEEP_LEN = (TAG_SETS > KEY_DEPTH) ? TAG_SETS : KEY_DEPTH;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_LEN + 1);
  localparam int unsigned MSHR_IDX_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;
  localparam int unsigned MCNT_W = $clog2(MSHRS + 1);
  localparam int unsigned GENS = 1 << GEN_W;

  // ---------------------------------------------------------------------------
  // Job start, generation and sweeps
  // ---------------------------------------------------------------------------
  logic               job_start_d_r;
  logic [  GEN_W-1:0] gen_r;
  logic [   GENS-1:0] gen_used_r;
  logic               gen_reused;
  logic               sweep_r;
  logic [SWEEP_W-1:0] sweep_index_r;
  logic               sweep_last;
  logic               init_done_r;
  logic               clear;
  logic               start_pending_r;
  logic               job_clear;

  // The generation is sampled one cycle after the start pulse, when the
  // advanced value is stable.
  assign gen_reused = job_start_d_r && gen_used_r[i_job_gen];
  assign sweep_last = (sweep_index_r == SWEEP_W'(SWEEP_LEN - 1));
  assign clear      = i_flush || job_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_start_d_r <= 1'b0;
      gen_r         <= '0;
      gen_used_r    <= '0;
      sweep_r       <= 1'b1;
      sweep_index_r <= '0;
      init_done_r   <= 1'b0;
    end else begin
      job_start_d_r <= i_job_start;
      if (job_start_d_r) begin
        gen_r <= i_job_gen;
        if (gen_reused) begin
          gen_used_r <= GENS'(1) << i_job_gen;
        end else begin
          gen_used_r[i_job_gen] <= 1'b1;
        end
      end else if (i_flush) begin
        gen_used_r <= '0;
      end

      if (i_flush || gen_reused) begin
        sweep_r       <= 1'b1;
        sweep_index_r <= '0;
      end else if (sweep_r) begin
        sweep_index_r <= sweep_index_r + 1'b1;
        if (sweep_last) begin
          sweep_r     <= 1'b0;
          init_done_r <= 1'b1;
        end
      end
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------
  // Window tables
  // ---------------------------------------------------------------------------
  logic [          1:0]            live_r;
  logic [          1:0]            complete_r;
  logic [          1:0][CNT_W-1:0] loaded_r;
  logic [          1:0][CNT_W-1:0] assigned_r;
  logic [          1:0][CNT_W-1:0] released_r;
  logic [          1:0]            done;
  logic [          1:0]            table_free;
  logic [          1:0]            all_assigned;
  logic [          1:0]            open;
  logic                            key_continue;
  logic                            key_start;
  logic                            key_accept;
  logic [    CNT_W-1:0]            key_count;
  logic [KEY_LANES-1:0]            lane_valid;
  logic [KEY_LANES-1:0][KEY_W-1:0] lane_ckey;
  logic [KEY_LANES-1:0][CNT_W-1:0] lane_degree;
  logic                            set_valid;
  logic                            set_wpar;
  logic                            release_valid;
  logic                            release_wpar;

  for (genvar p = 0; p < 2; p++) begin : g_table
    assign done[p]         = complete_r[p] && (released_r[p] == loaded_r[p]);
    assign table_free[p]   = !live_r[p] || done[p];
    assign all_assigned[p] = !live_r[p] || (complete_r[p] && (assigned_r[p] == loaded_r[p]));
    assign open[p]         = live_r[p] && !done[p];
  end

  // ---------------------------------------------------------------------------
  // Key intake
  // ---------------------------------------------------------------------------
  // Beats pass a two-entry skid, so o_key_ready comes from flops, and the
  // acceptance rule is applied at the skid head. dsk_sched starts the
  // clusters when the first beat of a window is taken, so the port takes a
  // first beat only while its table is free and no first beat of that
  // parity waits in the skid. Windows alternate in parity, so that table is
  // the one the previous beat did not name.
  logic               key_ready_r;
  logic               key_ready_nxt;
  logic               skid_ready;
  logic               port_take;
  logic               port_open_r;
  logic               port_open_nxt;
  logic               port_wpar_r;
  logic               port_wpar_nxt;
  logic               next_wpar;
  logic               next_fits;
  logic         [1:0] first_held_r;
  logic               head_valid;
  dsk_win_key_t       head;

  assign o_key_ready = i_rst_n && key_ready_r && skid_ready;
  assign port_take   = i_key_valid && o_key_ready;

  dsk_skid #(
      .WIDTH($bits(dsk_win_key_t))
  ) u_key_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_key_valid && key_ready_r),
      .o_ready(skid_ready),
      .i_data (i_key),
      .o_valid(head_valid),
      .i_ready(key_accept),
      .o_data (head)
  );

  // next beat of the port
  assign port_open_nxt = port_take ? !i_key.last : port_open_r;
  assign port_wpar_nxt = port_take ? i_key.wpar : port_wpar_r;
  assign next_wpar = !port_wpar_nxt;
  assign next_fits = port_open_nxt || (table_free[next_wpar] && !first_held_r[next_wpar]);
  assign key_ready_nxt = init_done_r && !sweep_r && !i_job_start && !job_start_d_r
                         && !start_pending_r && next_fits;

  // The parity register starts at 1 so that window 0 is the one expected.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      key_ready_r  <= 1'b0;
      port_open_r  <= 1'b0;
      port_wpar_r  <= 1'b1;
      first_held_r <= '0;
    end else begin
      key_ready_r <= key_ready_nxt;
      port_open_r <= port_open_nxt;
      port_wpar_r <= port_wpar_nxt;
      for (int p = 0; p < 2; p++) begin
        if (port_take && !port_open_r && (i_key.wpar == 1'(p))) begin
          first_held_r[p] <= 1'b1;
        end else if (key_accept && (head.wpar == 1'(p))) begin
          first_held_r[p] <= 1'b0;
        end
      end
    end
  end

  // acceptance at the skid head
  assign key_continue = live_r[head.wpar] && !complete_r[head.wpar];
  assign key_start = table_free[head.wpar];
  // No key is accepted around a job start, so a reused generation is swept
  // and the previous job drained before the first tag lookup of the job.
  assign key_accept = head_valid && init_done_r && !sweep_r && !i_job_start && !job_start_d_r
                      && !start_pending_r && (key_continue || key_start);

  always_comb begin
    key_count = '0;
    for (int l = 0; l < int'(KEY_LANES); l++) begin
      lane_valid[l]  = head.lane[l].valid;
      lane_ckey[l]   = head.lane[l].ckey;
      lane_degree[l] = head.lane[l].degree;
      key_count      = key_count + CNT_W'(head.lane[l].valid);
    end
  end

  // Job-scoped state is cleared once the last window of the previous job
  // has released every row, so no late death reaches the new job.
  assign job_clear = start_pending_r && table_free[0] && table_free[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      start_pending_r <= 1'b0;
    end else if (i_job_start) begin
      start_pending_r <= 1'b1;
    end else if (job_clear) begin
      start_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      live_r     <= '0;
      complete_r <= '0;
      loaded_r   <= '0;
      assigned_r <= '0;
      released_r <= '0;
    end else begin
      if (key_accept) begin
        live_r[head.wpar]     <= 1'b1;
        complete_r[head.wpar] <= head.last;
        if (key_continue) begin
          loaded_r[head.wpar] <= loaded_r[head.wpar] + key_count;
        end else begin
          loaded_r[head.wpar]   <= key_count;
          assigned_r[head.wpar] <= '0;
          released_r[head.wpar] <= '0;
        end
      end
      if (set_valid) begin
        assigned_r[set_wpar] <= assigned_r[set_wpar] + 1'b1;
      end
      if (release_valid) begin
        released_r[release_wpar] <= released_r[release_wpar] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Key copies and allocation walk
  // ---------------------------------------------------------------------------
  logic                        aq_valid;
  rc_assign_t                  aq_head;
  logic                        aq_pop;
  logic                        probe_valid;
  rc_assign_t                  probe;
  logic       [1:0][CNT_W-1:0] probe_next;

  dsk_rowcache_walk #(
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_walk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (clear),
      .i_load_valid     (key_accept),
      .i_load_start     (!key_continue),
      .i_load_wpar      (head.wpar),
      .i_load_key_id    (head.key_id),
      .i_load_lane_valid(lane_valid),
      .i_load_ckey      (lane_ckey),
      .i_live           (live_r),
      .i_loaded         (loaded_r),
      .i_all_assigned   (all_assigned),
      .o_asg_valid      (aq_valid),
      .i_asg_ready      (aq_pop),
      .o_asg            (aq_head),
      .o_probe_valid    (probe_valid),
      .o_probe          (probe),
      .o_probe_next     (probe_next)
  );

  // ---------------------------------------------------------------------------
  // MSHRs
  // ---------------------------------------------------------------------------
  logic      [     MSHRS-1:0]                   mshr_active_r;
  logic      [     MSHRS-1:0][   RC_LINE_W-1:0] mshr_base_r;
  logic      [     MSHRS-1:0][RC_MAX_BEATS-1:0] mshr_beats_r;
  logic      [     MSHRS-1:0][       LPR_W-1:0] mshr_count_r;
  logic      [     MSHRS-1:0]                   mshr_busy;
  logic      [MSHR_IDX_W-1:0]                   mshr_id;
  logic      [    MCNT_W-1:0]                   mshr_used_r;
  logic      [    MCNT_W-1:0]                   mshr_used;
  logic      [    MCNT_W-1:0]                   mshr_free;
  logic                                         mshr_take;
  logic      [MSHR_IDX_W-1:0]                   take_id;
  logic                                         fetch_valid;
  rc_fetch_t                                    fetch;
  logic      [ RC_LINE_W-1:0]                   fetch_base;
  logic                                         fill_valid_r;
  logic      [MSHR_IDX_W-1:0]                   fill_tag_r;
  logic      [LINE_IDX_W-1:0]                   fill_beat_r;
  logic      [    LINE_W-1:0]                   fill_data_r;
  logic      [MSHR_IDX_W-1:0]                   fill_mshr;
  logic      [ RC_LINE_W-1:0]                   fill_line;
  logic                                         fill_done;

  assign fill_mshr = fill_tag_r;
  assign fill_line = mshr_base_r[fill_mshr] + RC_LINE_W'(fill_beat_r);
  assign fill_done = fill_valid_r && ((mshr_count_r[fill_mshr] + 1'b1) == i_cfg.b_lines);
  assign take_id   = MSHR_IDX_W'(fetch.mshr);

  // The slot manager decides on a miss a cycle before its take arrives
  // here, so the MSHR on the take port is offered to no other miss and is
  // already left out of the free count.
  always_comb begin
    mshr_busy = mshr_active_r;
    if (mshr_take) begin
      mshr_busy[take_id] = 1'b1;
    end
  end

  // lowest free MSHR
  always_comb begin
    mshr_id = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (!mshr_busy[i]) begin
        mshr_id = MSHR_IDX_W'(i);
      end
    end
  end

  assign mshr_used = mshr_used_r + MCNT_W'(mshr_take);
  assign mshr_free = MCNT_W'(MSHRS) - mshr_used;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mshr_used_r <= '0;
    end else begin
      mshr_used_r <= mshr_used_r + MCNT_W'(mshr_take) - MCNT_W'(fill_done);
    end
  end

  // Fill beats are registered on arrival. Err is reported by dsk_axi and the
  // beat count marks the last beat, so neither is kept.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fill_valid_r <= 1'b0;
    end else begin
      fill_valid_r <= i_rd_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_rsp_valid) begin
      fill_tag_r  <= MSHR_IDX_W'(i_rd_rsp.tag);
      fill_beat_r <= LINE_IDX_W'(i_rd_rsp.beat);
      fill_data_r <= i_rd_rsp.data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mshr_active_r <= '0;
    end else begin
      if (mshr_take) begin
        mshr_active_r[take_id] <= 1'b1;
      end
      if (fill_done) begin
        mshr_active_r[fill_mshr] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mshr_take) begin
      mshr_base_r[take_id]  <= fetch_base;
      mshr_beats_r[take_id] <= '0;
      mshr_count_r[take_id] <= '0;
    end
    if (fill_valid_r) begin
      mshr_beats_r[fill_mshr][fill_beat_r] <= 1'b1;
      mshr_count_r[fill_mshr] <= mshr_count_r[fill_mshr] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lines owed per window parity
  // ---------------------------------------------------------------------------
  // A miss owes b_lines beats to the window whose key took it, and each fill
  // beat pays one. A row shared with the other window is fetched once, by
  // the older window, and the younger one hits its tag, so a line is owed
  // to one window only.
  logic [MSHRS-1:0]             mshr_wpar_r;
  logic [      1:0][OWED_W-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (mshr_take) begin
      mshr_wpar_r[take_id] <= set_wpar;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      owed_r <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        logic owe;
        logic paid;
        owe  = mshr_take && (set_wpar == 1'(p));
        paid = fill_valid_r && (mshr_wpar_r[fill_mshr] == 1'(p));
        owed_r[p] <= owed_r[p] + (owe ? OWED_W'(i_cfg.b_lines) : '0) - OWED_W'(paid);
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Slot manager
  // ---------------------------------------------------------------------------
  rc_slot_ref_t             set_slot;
  logic          [ID_W-1:0] set_key_id;
  logic                     death_valid;
  logic                     death_ready;
  rc_death_t                death;
  rc_tag_write_t            tag_write;

  dsk_rowcache_slots #(
      .RC_LINES(RC_LINES),
      .MSHRS   (MSHRS)
  ) u_slots (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear),
      .i_gen          (gen_r),
      .i_b_lines      (i_cfg.b_lines),
      .i_asg_valid    (aq_valid),
      .o_asg_ready    (aq_pop),
      .i_asg          (aq_head),
      .i_death_valid  (death_valid),
      .o_death_ready  (death_ready),
      .i_death        (death),
      .i_mshr_free    (mshr_free),
      .i_mshr_id      (RC_MSHR_W'(mshr_id)),
      .o_mshr_take    (mshr_take),
      .o_set_valid    (set_valid),
      .o_set_wpar     (set_wpar),
      .o_set_key_id   (set_key_id),
      .o_set_slot     (set_slot),
      .o_fetch_valid  (fetch_valid),
      .o_fetch        (fetch),
      .o_fetch_base   (fetch_base),
      .o_release_valid(release_valid),
      .o_release_wpar (release_wpar),
      .o_tag_write    (tag_write),
      .i_sweep_valid  (sweep_r && (sweep_index_r < SWEEP_W'(TAG_SETS))),
      .i_sweep_set    (SET_W'(sweep_index_r))
  );

  // ---------------------------------------------------------------------------
  // Lines still to fetch per window parity
  // ---------------------------------------------------------------------------
  // A probe miss is a key that its walk will miss, because no window walks
  // ahead of the probed one and no other key of that window writes its tag.
  // Each probe miss adds b_lines. Each miss decision of a key id that the
  // probe has passed takes b_lines off, since that key may be one of the
  // probe misses. The count can go below zero and shows as zero there, so
  // it never exceeds the lines of probe misses not yet decided. A probe
  // result always comes before the decision of its key, which the walk
  // reads later and which passes at least six pipeline stages.
  rc_probe_t                  probe_res;
  logic                       probe_res_valid;
  logic      [1:0][AHEAD_W:0] ahead_r;
  dsk_owed_t [1:0]            owed_out;

  dsk_rowcache_probe #(
      .RC_LINES(RC_LINES)
  ) u_probe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_gen        (gen_r),
      .i_tag_write  (tag_write),
      .i_probe_valid(probe_valid),
      .i_probe      (probe),
      .o_valid      (probe_res_valid),
      .o_probe      (probe_res)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      ahead_r <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        logic add;
        logic take;
        add  = probe_res_valid && probe_res.miss && (probe_res.wpar == 1'(p));
        take = mshr_take && (set_wpar == 1'(p)) && (CNT_W'(set_key_id) < probe_next[p]);
        if (key_accept && !key_continue && (head.wpar == 1'(p))) begin
          ahead_r[p] <= '0;
        end else begin
          ahead_r[p] <= ahead_r[p] + (add ? (AHEAD_W + 1)'(i_cfg.b_lines) : '0)
                        - (take ? (AHEAD_W + 1)'(i_cfg.b_lines) : '0);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      owed_out[p].fetched = owed_r[p];
      owed_out[p].ahead   = ahead_r[p][AHEAD_W] ? '0 : AHEAD_W'(ahead_r[p]);
    end
  end

  assign o_owed_lines = owed_out;

  // ---------------------------------------------------------------------------
  // Row fetches
  // ---------------------------------------------------------------------------
  dsk_rowcache_fetch #(
      .MSHRS(MSHRS)
  ) u_fetch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_stop           (i_stop),
      .i_b_base         (i_cfg.b_base),
      .i_b_stride       (i_cfg.b_stride),
      .i_b_lines        (i_cfg.b_lines),
      .i_fetch_valid    (fetch_valid),
      .i_fetch          (fetch),
      .o_rd_req_valid   (o_rd_req_valid),
      .i_rd_req_ready   (i_rd_req_ready),
      .o_rd_req         (o_rd_req),
      .o_perf_row_fetch (o_perf_row_fetch),
      .o_perf_line_fetch(o_perf_line_fetch)
  );

  // ---------------------------------------------------------------------------
  // Cluster ports
  // ---------------------------------------------------------------------------
  logic        [N_CLUSTERS-1:0]                   xreq_valid;
  dsk_rc_req_t [N_CLUSTERS-1:0]                   xreq;
  logic        [N_CLUSTERS-1:0]                   xreq_grant;
  logic        [N_CLUSTERS-1:0]                   xlat_valid;
  rc_xlat_t    [N_CLUSTERS-1:0]                   xlat;
  logic        [N_CLUSTERS-1:0]                   read_valid;
  logic        [N_CLUSTERS-1:0][   RC_LINE_W-1:0] read_line;
  logic        [N_CLUSTERS-1:0]                   read_grant;
  logic        [N_CLUSTERS-1:0]                   capture;
  logic        [N_CLUSTERS-1:0]                   evt_valid;
  rc_event_t   [N_CLUSTERS-1:0]                   evt;
  logic        [N_CLUSTERS-1:0]                   evt_grant;
  logic        [     MSHRS-1:0][RC_MAX_BEATS-1:0] mshr_beats;

  assign mshr_beats = mshr_beats_r;

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_port
    dsk_rowcache_port #(
        .MSHRS(MSHRS)
    ) u_port (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_flush),
        .i_req_valid  (i_req_valid[c]),
        .o_req_ready  (o_req_ready[c]),
        .i_req        (i_req[c]),
        .i_open       (open),
        .i_assigned   (assigned_r),
        .o_xreq_valid (xreq_valid[c]),
        .o_xreq       (xreq[c]),
        .i_xreq_grant (xreq_grant[c]),
        .i_xlat_valid (xlat_valid[c]),
        .i_xlat       (xlat[c]),
        .i_mshr_active(mshr_active_r),
        .i_mshr_base  (mshr_base_r),
        .i_mshr_beats (mshr_beats),
        .i_fill_valid (fill_valid_r),
        .i_fill_mshr  (RC_MSHR_W'(fill_mshr)),
        .i_fill_beat  (fill_beat_r),
        .o_read_valid (read_valid[c]),
        .o_read_line  (read_line[c]),
        .i_read_grant (read_grant[c]),
        .o_capture    (capture[c]),
        .o_evt_valid  (evt_valid[c]),
        .o_evt        (evt[c]),
        .i_evt_grant  (evt_grant[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Key tables
  // ---------------------------------------------------------------------------
  dsk_rowcache_keys #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_keys (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_load_valid (key_accept ? lane_valid : '0),
      .i_load_wpar  (head.wpar),
      .i_load_key_id(head.key_id),
      .i_load_degree(lane_degree),
      .i_set_valid  (set_valid),
      .i_set_wpar   (set_wpar),
      .i_set_key_id (set_key_id),
      .i_set_slot   (set_slot),
      .i_xreq_valid (xreq_valid),
      .i_xreq       (xreq),
      .o_xreq_grant (xreq_grant),
      .o_xlat_valid (xlat_valid),
      .o_xlat       (xlat),
      .i_evt_valid  (evt_valid),
      .i_evt        (evt),
      .o_evt_grant  (evt_grant),
      .o_death_valid(death_valid),
      .i_death_ready(death_ready),
      .o_death      (death),
      .i_sweep_valid(sweep_r && (sweep_index_r < SWEEP_W'(KEY_DEPTH))),
      .i_sweep_index(KENTRY_W'(sweep_index_r))
  );

  // ---------------------------------------------------------------------------
  // Data banks
  // ---------------------------------------------------------------------------
  dsk_rowcache_data #(
      .N_CLUSTERS(N_CLUSTERS),
      .BANKS     (BANKS),
      .BANK_LINES(BANK_LINES)
  ) u_data (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_fill_valid(fill_valid_r),
      .i_fill_line (fill_line),
      .i_fill_data (fill_data_r),
      .i_read_valid(read_valid),
      .i_read_line (read_line),
      .o_read_grant(read_grant),
      .i_capture   (capture),
      .o_rsp_valid (o_rsp_valid),
      .o_rsp_data  (o_rsp_data)
  );

`ifndef SYNTHESIS
  a_key_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (key_accept && key_continue) |-> (CNT_W'(head.key_id) == loaded_r[head.wpar]));
  a_key_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (key_accept && !key_continue) |-> (head.key_id == '0));
  a_key_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) key_accept |-> head.lane[0].valid);
  a_key_short_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (key_accept && !head.lane[KEY_LANES-1].valid) |-> head.last);
  a_key_window_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (key_accept && key_continue)
    |-> (32'(loaded_r[head.wpar]) + 32'(key_count) <= WINDOW_NNZ));
  for (genvar l = 0; l < KEY_LANES; l++) begin : g_lane_chk
    a_key_degree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (key_accept && head.lane[l].valid) |-> (head.lane[l].degree != '0));
  end
  a_assigned_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (assigned_r[0] <= loaded_r[0]) && (assigned_r[1] <= loaded_r[1]));
  a_key_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_key_valid && !o_key_ready) |=> i_key_valid);
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mshr_take |-> !mshr_active_r[take_id]);
  logic [MCNT_W-1:0] mshr_active_count;
  assign mshr_active_count = MCNT_W'($countones(mshr_active_r));
  a_mshr_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mshr_used_r == mshr_active_count);
  a_fill_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_valid_r |-> mshr_active_r[fill_mshr]);
  a_fill_beat_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_valid_r |-> !mshr_beats_r[fill_mshr][fill_beat_r]);
  a_fill_beat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_rsp_valid |-> (i_rd_rsp.beat < LEN_W'(i_cfg.b_lines)));
  a_rsp_tag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_rsp_valid |-> (32'(i_rd_rsp.tag) < MSHRS));
  a_idle_at_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_clear |-> (mshr_active_r == '0) && !mshr_take);
  // Every owed line is a beat still to come on an active MSHR.
  logic [OWED_W-1:0] beats_to_come;
  always_comb begin
    beats_to_come = '0;
    for (int m = 0; m < int'(MSHRS); m++) begin
      if (mshr_active_r[m]) begin
        beats_to_come = beats_to_come + OWED_W'(i_cfg.b_lines) - OWED_W'(mshr_count_r[m]);
      end
    end
  end
  a_owed_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (32'(owed_r[0]) + 32'(owed_r[1])) == 32'(beats_to_come));
  // A probe result comes before the miss decision of its key.
  a_probe_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
    mshr_take |-> !(probe_valid && (probe.wpar == set_wpar) && (probe.key_id == set_key_id))
                  && !(probe_res_valid && (probe_res.wpar == set_wpar)
                       && (probe_res.key_id == set_key_id)));
  a_owed_paid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    fill_valid_r |-> (owed_r[mshr_wpar_r[fill_mshr]] != '0));
  a_no_key_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !key_accept && !o_key_ready);
  // A first beat never waits in the skid for its table.
  a_first_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (port_take && !port_open_r)
    |-> (table_free[i_key.wpar] && !first_held_r[i_key.wpar]));
  a_first_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (head_valid && !key_continue && !sweep_r && !start_pending_r && !job_start_d_r
     && !i_job_start)
    |-> key_accept);
  a_port_continue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (port_take && port_open_r) |-> (i_key.wpar == port_wpar_r));
  a_skid_empty_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_job_start |-> !head_valid);
`endif

endmodule
