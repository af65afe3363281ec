// =============================================================================
// tb_sched_check.sv : dsk_sched issue rules at its ports
// =============================================================================

// The report counters start at their declared value and are updated with
// blocking assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_sched_check
  import dsk_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8,
    parameter int unsigned BOUND_BASE = 25,
    parameter int unsigned BOUND_NNZ  = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_job_start,
    input logic i_stop,
    input logic i_flush,

    // window hand-over
    input logic          i_part_valid,
    input logic          i_part_ready,
    input dsk_part_out_t i_part,

    // operation queues and the key stream
    input logic    [N_CLUSTERS-1:0] i_op_valid,
    input logic    [N_CLUSTERS-1:0] i_op_ready,
    input dsk_op_t [N_CLUSTERS-1:0] i_op,
    input logic                     i_key_valid,
    input logic                     i_key_ready,

    // cluster progress and stall reports
    input logic [N_CLUSTERS-1:0] i_wend_valid,
    input logic                  i_stall_queue,
    input logic                  i_stall_slot
);

  localparam int unsigned PROD_W = $clog2(MAX_PROD + 1);
  localparam int unsigned LAG_W = 8;

  // ---------------------------------------------------------------------------
  // Operations leaving the queues
  // ---------------------------------------------------------------------------
  logic                                  part_take;
  logic                                  take_par;
  logic [N_CLUSTERS-1:0]                 mac_pop;
  logic [N_CLUSTERS-1:0]                 wend_pop;
  logic [N_CLUSTERS-1:0]                 par_of;
  logic [           1:0][     CNT_W+1:0] issued_now;
  logic [           1:0][N_CLUSTERS-1:0] wend_now;

  assign part_take = i_part_valid && i_part_ready;
  assign take_par  = i_part.win.window[0];

  always_comb begin
    issued_now = '0;
    wend_now   = '0;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      mac_pop[c]  = i_op_valid[c] && i_op_ready[c] && (i_op[c].kind == OP_MAC);
      wend_pop[c] = i_op_valid[c] && i_op_ready[c] && (i_op[c].kind == OP_WEND);
      par_of[c]   = i_op[c].wpar;
      if (mac_pop[c]) begin
        issued_now[par_of[c]] = issued_now[par_of[c]] + (CNT_W + 2)'($countones(i_op[c].valid));
      end
      if (wend_pop[c]) begin
        wend_now[par_of[c]][c] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Windows taken, by parity
  // ---------------------------------------------------------------------------
  logic [1:0]                 open_r;
  logic [1:0][     WIN_W-1:0] window_r;
  logic [1:0][     CNT_W-1:0] nnz_r;
  logic [1:0][     CNT_W+1:0] issued_r;
  logic [1:0][N_CLUSTERS-1:0] wend_seen_r;
  logic [1:0]                 closing;
  logic [1:0][     CNT_W+1:0] issued_sum;
  logic                       clear;

  assign clear = !i_rst_n || i_flush || i_job_start;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      closing[p]    = open_r[p] && ((wend_seen_r[p] | wend_now[p]) == '1) && (wend_now[p] != '0);
      issued_sum[p] = issued_r[p] + issued_now[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      open_r      <= '0;
      issued_r    <= '0;
      wend_seen_r <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        issued_r[p]    <= issued_sum[p];
        wend_seen_r[p] <= wend_seen_r[p] | wend_now[p];
        if (closing[p]) begin
          open_r[p] <= 1'b0;
        end
      end
      if (part_take) begin
        open_r[take_par]      <= 1'b1;
        window_r[take_par]    <= i_part.win.window;
        nnz_r[take_par]       <= i_part.win.nnz;
        issued_r[take_par]    <= '0;
        wend_seen_r[take_par] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue limit
  // ---------------------------------------------------------------------------
  // A window's limit runs from its first offer to its last WEND, as in the
  // sched:bound proof. Cycles in which a consumer holds the scheduler are
  // not counted, because the proof keeps every consumer ready. Those are a
  // queue or the key stream not taken, a stall report, and a WEND that has
  // left its queue but not yet come back from its cluster. Cycles in which
  // a row waits for a slot, from its rejected open to the install of its
  // retry or while its lookup is held for want of a slot (a stall report),
  // are not counted either, because the proof gives every row a free slot.
  // The count of rejected rows is read inside each cluster, because no port
  // shows a retry.
  logic                                  stopped_r;
  logic                                  hold;
  logic [N_CLUSTERS-1:0][     LAG_W-1:0] wend_lag_r;
  logic [N_CLUSTERS-1:0]                 slot_reject;
  logic [N_CLUSTERS-1:0]                 retry_install;
  logic [N_CLUSTERS-1:0][     LAG_W-1:0] slot_wait_r;
  logic [           1:0]                 offered_r;
  logic [           1:0][          31:0] age_r;
  logic [           1:0][          31:0] limit_r;
  logic [           1:0][N_CLUSTERS-1:0] bound_seen_r;
  logic [           1:0]                 late;
  logic                                  offer_par;
  logic [          31:0]                 carry_over;

  assign offer_par = i_part.win.window[0];

  always_comb begin
    hold = |(i_op_valid & ~i_op_ready) || (i_key_valid && !i_key_ready) || i_stall_queue
           || i_stall_slot;
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      if ((wend_lag_r[c] != '0) || (slot_wait_r[c] != '0)) begin
        hold = 1'b1;
      end
    end
    carry_over = '0;
    if (offered_r[!offer_par] && (limit_r[!offer_par] > age_r[!offer_par])) begin
      carry_over = limit_r[!offer_par] - age_r[!offer_par];
    end
    for (int p = 0; p < 2; p++) begin
      late[p] = offered_r[p] && (age_r[p] > limit_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      stopped_r    <= 1'b0;
      wend_lag_r   <= '0;
      slot_wait_r  <= '0;
      offered_r    <= '0;
      bound_seen_r <= '0;
    end else begin
      if (i_stop) begin
        stopped_r <= 1'b1;
      end
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        wend_lag_r[c]  <= wend_lag_r[c] + LAG_W'(wend_pop[c]) - LAG_W'(i_wend_valid[c]);
        slot_wait_r[c] <= slot_wait_r[c] + LAG_W'(slot_reject[c]) - LAG_W'(retry_install[c]);
      end
      for (int p = 0; p < 2; p++) begin
        if (offered_r[p] && !hold) begin
          age_r[p] <= age_r[p] + 1;
        end
        bound_seen_r[p] <= bound_seen_r[p] | wend_now[p];
        if (offered_r[p] && ((bound_seen_r[p] | wend_now[p]) == '1)) begin
          offered_r[p] <= 1'b0;
        end
      end
      if (i_part_valid && !offered_r[offer_par]) begin
        offered_r[offer_par]    <= 1'b1;
        limit_r[offer_par]      <= BOUND_BASE + BOUND_NNZ * 32'(i_part.win.nnz) + carry_over;
        age_r[offer_par]        <= 1;
        bound_seen_r[offer_par] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Windows checked and the least slack against the limit
  // ---------------------------------------------------------------------------
  // The slot wait of a window counts the cycles from its offer to its last
  // WEND in which a row waits for a slot, so two open windows share a cycle.
  int unsigned ended = 0;
  int unsigned products = 0;
  int unsigned slot_wait_cycles = 0;
  int unsigned window_wait                 [2] = '{0, 0};
  int unsigned window_num                  [2] = '{0, 0};
  longint      least_slack = 64'h7fff_ffff;

  always @(posedge i_clk) begin
    if (!clear) begin
      if ((offered_r != '0) && ((slot_wait_r != '0) || i_stall_slot)) begin
        slot_wait_cycles++;
      end
      if (i_part_valid && !offered_r[offer_par]) begin
        window_wait[offer_par] = 0;
        window_num[offer_par]  = int'(i_part.win.window);
      end
      for (int p = 0; p < 2; p++) begin
        products += int'(issued_now[p]);
        if (offered_r[p] && ((slot_wait_r != '0) || i_stall_slot)) begin
          window_wait[p]++;
        end
        if (offered_r[p] && ((bound_seen_r[p] | wend_now[p]) == '1)) begin
          ended++;
          $display("SCHED CHECK window %0d slack %0d slot wait %0d", window_num[p],
                   longint'(limit_r[p]) - longint'(age_r[p]), window_wait[p]);
          if (!stopped_r && (longint'(limit_r[p]) - longint'(age_r[p]) < least_slack)) begin
            least_slack = longint'(limit_r[p]) - longint'(age_r[p]);
          end
        end
      end
    end
  end

  final begin
    $display("SCHED CHECK windows %0d products %0d least issue slack %0d slot wait %0d", ended,
             products, (ended == 0) ? 0 : least_slack, slot_wait_cycles);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < int'(N_CLUSTERS); c++) begin : g_slot_wait
    assign slot_reject[c]   = g_cluster[c].u_cluster.inst_row && !g_cluster[c].u_cluster.inst_ok;
    assign retry_install[c] = g_cluster[c].u_cluster.inst_row && g_cluster[c].u_cluster.ev_retry;
  end

  for (genvar c = 0; c < int'(N_CLUSTERS); c++) begin : g_queue
    // a MAC belongs to an open window, ahead of its cluster's WEND
    sva_mac_window :
    assert property (@(posedge i_clk) disable iff (clear)
      mac_pop[c] |-> (open_r[par_of[c]] && (i_op[c].window == window_r[par_of[c]])))
    else
      tb_fail($sformatf(
              "sched sva_mac_window: cluster %0d MAC of window %0d not open", c, i_op[c].window));
    sva_mac_after_wend :
    assert property (@(posedge i_clk) disable iff (clear) mac_pop[c] |-> !wend_seen_r[par_of[c]][c])
    else
      tb_fail(
          $sformatf(
          "sched sva_mac_after_wend: cluster %0d MAC of window %0d after WEND", c, i_op[c].window));
  end

  for (genvar p = 0; p < 2; p++) begin : g_parity
    // no more products leave than the window holds
    sva_issue_once :
    assert property (@(posedge i_clk) disable iff (clear)
      (issued_now[p] != '0) |-> (issued_sum[p] <= (CNT_W + 2)'(nnz_r[p])))
    else
      tb_fail($sformatf(
              "sched sva_issue_once: window %0d issued %0d of %0d products",
              window_r[p],
              issued_sum[p],
              nnz_r[p]
              ));

    // every product has left when the window's last WEND leaves
    sva_wend_all :
    assert property (@(posedge i_clk) disable iff (clear)
      closing[p] |-> (issued_sum[p] == (CNT_W + 2)'(nnz_r[p])))
    else
      tb_fail($sformatf(
              "sched sva_wend_all: window %0d ended with %0d of %0d products",
              window_r[p],
              issued_sum[p],
              nnz_r[p]
              ));

    // the last WEND leaves within the window's limit
    sva_issue_bound :
    assert property (@(posedge i_clk) disable iff (clear || stopped_r) !late[p])
    else
      tb_fail($sformatf(
              "sched sva_issue_bound: window parity %0d open %0d cycles, limit %0d",
              p,
              age_r[p],
              limit_r[p]
              ));
  end

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
