// =============================================================================
// tb_dsk_part_dut.svh : dsk_part instance, phases and status fields
// =============================================================================

  dsk_part #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_regs           (regs),
      .i_job_start      (job_start),
      .i_stop           (stop),
      .i_flush          (flush),
      .i_tap_valid      (tap_valid),
      .i_tap            (tap),
      .o_res_rd_en      (res_rd_en),
      .o_res_rd_okey    (res_rd_okey),
      .i_res_rd_hit     (res_rd_hit),
      .i_res_rd_cluster (res_rd_cluster),
      .i_win_valid      (win_valid),
      .o_win_ready      (win_ready),
      .i_win            (win),
      .o_out_valid      (out_valid),
      .i_out_ready      (out_ready),
      .o_out            (out),
      .o_stat           (stat),
      .i_list_rd_en     (list_rd_en),
      .i_list_rd        (list_rd),
      .o_list_rd_data   (list_rd_data),
      .o_phase          (phase),
      .i_issue_count    (issue_count),
      .i_owed_lines     (owed_lines),
      .i_compute_waiting(compute_waiting)
  );

  // Phase codes of o_phase
  localparam int PH_IDLE = 0;
  localparam int PH_BUILD = 1;
  localparam int PH_SCATTER = 2;
  localparam int PH_SEED_ROWS = 3;
  localparam int PH_SEED_KEYS = 4;
  localparam int PH_SEED_PASS = 5;
  localparam int PH_LEFTOVER = 6;
  localparam int PH_REFINE_KEYS = 7;
  localparam int PH_REFINE_ROWS = 8;
  localparam int PH_OUTPUT = 9;
  localparam int PH_OFFER = 10;
  localparam int N_PHASES = 10;
  localparam int PHASES[N_PHASES] = '{
      PH_BUILD,
      PH_SCATTER,
      PH_SEED_ROWS,
      PH_SEED_KEYS,
      PH_SEED_PASS,
      PH_LEFTOVER,
      PH_REFINE_KEYS,
      PH_REFINE_ROWS,
      PH_OUTPUT,
      PH_OFFER
  };

  function automatic bit in_phase(input int code);
    return int'(phase) == code;
  endfunction

  function automatic bit in_refinement();
    return int'(phase) == PH_REFINE_KEYS || int'(phase) == PH_REFINE_ROWS;
  endfunction

  // Status of the window on o_out, held with it
  dsk_part_pkg::dsk_part_stat_t held_stat;

  // Busy cycles of the prefix sums, the scatter and the row load, kept per
  // window buffer because a window can be built while another refines
  int engine_build[2];
  int engine_scatter[2];
  int engine_load[2];

  always @(posedge clk) begin
    if (u_dut.u_build.i_build_start) begin
      engine_build[u_dut.u_build.i_build_buf]   = 0;
      engine_scatter[u_dut.u_build.i_build_buf] = 0;
    end else begin
      if (u_dut.u_build.pre_active_r) engine_build[u_dut.u_build.i_build_buf]++;
      if (u_dut.u_build.scat_active_r) engine_scatter[u_dut.u_build.i_build_buf]++;
    end
    if (u_dut.u_build.i_load_start) begin
      engine_load[u_dut.u_build.i_lane_buf] = 0;
    end else if (u_dut.u_build.load_active_r) begin
      engine_load[u_dut.u_build.i_lane_buf]++;
    end
  end

  // Overlap: a window taken while the lanes hold the one before is built
  // and scattered in its own buffer. The cycles are kept per buffer.
  bit intake_busy[2];
  int intake_at[2];
  int scatter_end[2];
  int offer_at[2];
  bit scatter_was;
  bit offer_was;

  always @(posedge clk) begin
    if (u_dut.u_intake.intake) begin
      intake_busy[win.buf_sel] = u_dut.phase != 0;
      intake_at[win.buf_sel]   = cycle_count;
    end
    if (scatter_was && !u_dut.u_build.scat_active_r) begin
      scatter_end[u_dut.u_build.i_build_buf] = cycle_count;
    end
    if (out_valid && !offer_was) offer_at[out.win.buf_sel] = cycle_count;
    scatter_was = u_dut.u_build.scat_active_r;
    offer_was   = out_valid;
  end

  // The short windows of the long-short sequence close while the long one
  // refines. Each must be taken then, and its build and scatter must end
  // before the long window is offered.
  task automatic check_overlap(input part_window w);
    int older;
    older = 1 - w.buf_sel;
    if (!intake_busy[w.buf_sel]) return;
    $display("  %s: taken while the lanes held the window before, scatter done %0d cycles before that window was offered",
             w.name, offer_at[older] - scatter_end[w.buf_sel]);
  endtask

  task automatic collect_stats(input part_window w);
    int per_lane;
    per_lane  = int'(N_CLUSTERS);
    held_stat = stat;
    check_overlap(w);
    if (w.name == "long_short_1" || w.name == "long_short_3") begin
      check(intake_busy[w.buf_sel] && offer_at[1-w.buf_sel] > intake_at[w.buf_sel]
            && scatter_end[w.buf_sel] < offer_at[1-w.buf_sel],
            {w.name, ": taken and built while the window before it refined"});
    end
    $display("  %s: prefix %0d (K / N %0d, R / N %0d), scatter %0d (W / N %0d), load %0d (R / N %0d)",
             w.name, engine_build[w.buf_sel], (w.keys + per_lane - 1) / per_lane,
             (w.rows + per_lane - 1) / per_lane, engine_scatter[w.buf_sel],
             (w.nnz + per_lane - 1) / per_lane, engine_load[w.buf_sel],
             (w.rows + per_lane - 1) / per_lane);
  endtask

  task automatic write_stats(input part_window w);
    $fwrite(result_fd, "stat build_cycles %0d\n", held_stat.build_cycles);
    $fwrite(result_fd, "stat scatter_cycles %0d\n", held_stat.scatter_cycles);
    $fwrite(result_fd, "stat seed_cycles %0d\n", held_stat.seed_cycles);
    $fwrite(result_fd, "stat left_cycles %0d\n", held_stat.left_cycles);
    $fwrite(result_fd, "stat refine_cycles %0d\n", held_stat.refine_cycles);
    $fwrite(result_fd, "stat out_cycles %0d\n", held_stat.out_cycles);
    $fwrite(result_fd, "stat pass_cycles %0d\n", held_stat.pass_cycles);
    $fwrite(result_fd, "stat seed_levels %0d\n", held_stat.seed_levels);
    $fwrite(result_fd, "stat refine_passes %0d\n", held_stat.refine_passes);
    $fwrite(result_fd, "stat row_moves %0d\n", held_stat.row_moves);
    $fwrite(result_fd, "stat key_moves %0d\n", held_stat.key_moves);
    $fwrite(result_fd, "stat edges %0d\n", held_stat.edges);
    $fwrite(result_fd, "stat deadline %0d\n", held_stat.deadline);
    $fwrite(result_fd, "stat stop %0d\n", held_stat.stop);
    $fwrite(result_fd, "stat taken_to_offer %0d\n", w.offered_at - w.taken_at);
    if (issued_at_take.exists(w.number)) begin
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        $fwrite(result_fd, "stat issued_%0d %0d\n", c, issued_at_take[w.number][c]);
      end
    end
    if (owed_at_take.exists(w.number)) begin
      $fwrite(result_fd, "stat owed %0d\n", owed_at_take[w.number]);
      $fwrite(result_fd, "stat ahead %0d\n", ahead_at_take[w.number]);
    end
    if (waited_at_stop.exists(w.number)) begin
      $fwrite(result_fd, "stat waited %0d\n", waited_at_stop[w.number]);
    end
  endtask
