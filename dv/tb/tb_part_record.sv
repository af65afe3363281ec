// =============================================================================
// tb_part_record.sv : per-window partition record at dsk_part's ports
// =============================================================================

// The pipelines start at their declared value and are shifted with blocking
// assignments in one clocked block, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_part_record
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8,
    parameter int unsigned WINDOW_NNZ = 2048
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input dsk_job_cfg_t    i_cfg,
    input logic            i_job_start,
    input dsk_part_regs_t  i_regs,
    input logic            i_flush,
    input logic            i_stop,
    input dsk_part_phase_e i_phase,

    // window taken
    input logic          i_win_valid,
    input logic          i_win_ready,
    input dsk_win_info_t i_win,

    // record tap
    input logic     i_tap_valid,
    input dsk_tap_t i_tap,

    // resident-row directory
    input logic             i_res_rd_en,
    input logic [KEY_W-1:0] i_res_rd_okey,
    input logic             i_res_rd_hit,
    input logic [ CL_W-1:0] i_res_rd_cluster,

    // partitioned window handed over
    input logic           i_out_valid,
    input logic           i_out_ready,
    input dsk_part_out_t  i_out,
    input dsk_part_stat_t i_stat,

    // list reads of dsk_sched
    input logic         [N_CLUSTERS-1:0]           i_list_rd_en,
    input dsk_list_rd_t [N_CLUSTERS-1:0]           i_list_rd,
    input logic         [N_CLUSTERS-1:0][ID_W-1:0] i_list_rd_data
);

  // ---------------------------------------------------------------------------
  // Record file
  // ---------------------------------------------------------------------------
  // Nothing is written without +part_record=FILE, so the record costs a
  // simulation nothing unless it is asked for.
  int    fd = 0;
  string path;

  initial begin
    if ($value$plusargs("part_record=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) tb_pkg::tb_fail($sformatf("cannot open %s", path));
      else $fwrite(fd, "H %0d %0d\n", N_CLUSTERS, WINDOW_NNZ);
    end
  end

  final begin
    if (fd != 0) begin
      $fwrite(fd, "E\n");
      $fclose(fd);
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipelines
  // ---------------------------------------------------------------------------
  logic         [ RES_RD_LAT-1:0]                  dir_valid = '0;
  logic         [ RES_RD_LAT-1:0][      KEY_W-1:0] dir_okey = '0;
  logic         [LIST_RD_LAT-1:0][ N_CLUSTERS-1:0] list_valid = '0;
  dsk_list_rd_t [LIST_RD_LAT-1:0][ N_CLUSTERS-1:0] list_addr;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (fd != 0) begin
      if (!i_rst_n) begin
        dir_valid  = '0;
        list_valid = '0;
        $fwrite(fd, "R\n");
      end else begin
        if (i_job_start) $fwrite(fd, "J\n");
        if (i_flush) $fwrite(fd, "F\n");

        // tap: row fields only on the record that opens its row
        if (i_tap_valid) begin
          if (!i_tap.row_link)
            $fwrite(fd, "T %0d %0d %0d %0d %0h %0d %0d\n", i_tap.buf_sel, i_tap.index,
                    i_tap.row_id, i_tap.key_id, i_tap.okey, i_tap.carry, i_tap.prev_row);
          else
            $fwrite(fd, "T %0d %0d %0d %0d\n", i_tap.buf_sel, i_tap.index, i_tap.row_id,
                    i_tap.key_id);
        end

        // directory answers
        if (dir_valid[RES_RD_LAT-1])
          $fwrite(fd, "D %0h %0d %0d\n", dir_okey[RES_RD_LAT-1], i_res_rd_hit, i_res_rd_cluster);
        for (int stage = RES_RD_LAT - 1; stage > 0; stage--) begin
          dir_valid[stage] = dir_valid[stage-1];
          dir_okey[stage]  = dir_okey[stage-1];
        end
        dir_valid[0] = i_res_rd_en;
        dir_okey[0]  = i_res_rd_okey;

        // window taken, with the configuration and registers it is placed with
        if (i_win_valid && i_win_ready)
          $fwrite(fd, "W %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
                  i_win.buf_sel, i_win.window, i_win.nnz, i_win.nrows, i_win.nkeys, i_win.cause,
                  i_win.last, i_win.has_prev, i_cfg.c_rows_cap, i_regs.alpha, i_regs.lambda_cut,
                  i_regs.lambda_bal, i_regs.cap, i_regs.move_cost, i_regs.budget);

        // hand-over: list lengths per cluster, then the status
        if (i_out_valid && i_out_ready) begin
          $fwrite(fd, "O %0d %0d", i_out.win.buf_sel, i_out.win.window);
          for (int c = 0; c < int'(N_CLUSTERS); c++)
            $fwrite(fd, " %0d %0d %0d", i_out.rows[c], i_out.carried[c], i_out.leaving[c]);
          $fwrite(fd, " %0d %0d %0d %0d\n", i_stat.stop, i_stat.seed_levels,
                  i_stat.refine_passes, i_stat.deadline);
        end

        // list reads, with the row id that comes back
        for (int c = 0; c < int'(N_CLUSTERS); c++) begin
          if (list_valid[LIST_RD_LAT-1][c])
            $fwrite(fd, "L %0d %0d %0d %0d %0d\n", c, list_addr[LIST_RD_LAT-1][c].buf_sel,
                    list_addr[LIST_RD_LAT-1][c].leave, list_addr[LIST_RD_LAT-1][c].index,
                    i_list_rd_data[c]);
        end
        for (int stage = LIST_RD_LAT - 1; stage > 0; stage--) begin
          list_valid[stage] = list_valid[stage-1];
          list_addr[stage]  = list_addr[stage-1];
        end
        list_valid[0] = i_list_rd_en;
        list_addr[0]  = i_list_rd;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stop, flush and reset with a window held behind the lanes
  // ---------------------------------------------------------------------------
  // A window is held when it has been taken while the lanes still hold the
  // one before, that is two windows are taken and not yet handed over.
  int windows_in           = 0;
  int held_refining        = 0;
  int held_any             = 0;
  int cycles_held          = 0;
  int cycles_held_refining = 0;
  bit stop_before          = 1'b0;
  bit rst_before           = 1'b0;
  bit held;
  bit refining;
  bit event_now;

  assign held      = windows_in >= 2;
  assign refining  = (i_phase == PH_REF_KEY) || (i_phase == PH_REF_ROW);
  assign event_now = (i_rst_n && i_flush) || (i_rst_n && i_stop && !stop_before)
                     || (!i_rst_n && rst_before);

  always @(posedge i_clk) begin
    if (i_rst_n && held) begin
      cycles_held++;
      if (refining) cycles_held_refining++;
    end
    if (event_now && held) begin
      held_any++;
      if (refining) held_refining++;
    end
    if (!i_rst_n || i_flush) begin
      windows_in = 0;
    end else begin
      windows_in += ((i_win_valid && i_win_ready) ? 1 : 0) - ((i_out_valid && i_out_ready) ? 1 : 0);
    end
    stop_before = i_rst_n && i_stop;
    rst_before  = i_rst_n;
  end

  cp_part_event_held_refining : cover property (@(posedge i_clk) event_now && held && refining);

  final begin
    $display("tb_part_record: cycles with a window held: %0d, while the lanes refine: %0d",
             cycles_held, cycles_held_refining);
    $display("tb_part_record: stop, flush or reset with a window held: %0d, while refining: %0d",
             held_any, held_refining);
  end

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
