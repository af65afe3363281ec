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

  task automatic collect_stats(input part_window w);
    held_stat = stat;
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
    if (waited_at_stop.exists(w.number)) begin
      $fwrite(result_fd, "stat waited %0d\n", waited_at_stop[w.number]);
    end
  endtask
