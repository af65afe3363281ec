// =============================================================================
// tb_need_record.sv : window ends and product operations at dsk_pe
// =============================================================================

// The queues and the cycle count start at their declared value and are
// updated with blocking assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_need_record
  import dsk_pkg::*;
  import tb_pkg::*;
  import tb_need_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_flush,
    input logic    [N_CLUSTERS-1:0] i_op_valid,
    input logic    [N_CLUSTERS-1:0] i_op_ready,
    input dsk_op_t [N_CLUSTERS-1:0] i_op,
    input logic    [N_CLUSTERS-1:0] i_wend_valid
);

  // ---------------------------------------------------------------------------
  // WENDs queued per cluster
  // ---------------------------------------------------------------------------
  // WENDs keep their order within a cluster, parked or not, so the pulse of
  // o_wend_valid belongs to the oldest WEND taken and not yet pulsed.
  int              wend_queue[N_CLUSTERS][$];
  longint unsigned cycle = 0;

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n || i_flush) begin
      foreach (wend_queue[c]) wend_queue[c].delete();
    end else begin
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        if (i_op_valid[c] && i_op_ready[c]) begin
          if (i_op[c].kind == OP_WEND) wend_queue[c].push_back(int'(i_op[c].window));
          if (i_op[c].kind == OP_MAC && i_op[c].valid != '0)
            push(cycle, NEED_PRODUCTS, c, int'(i_op[c].window));
        end
        if (i_wend_valid[c]) begin
          if (wend_queue[c].size() == 0)
            tb_fail($sformatf("rule deadline, cluster %0d pulsed o_wend_valid at cycle %0d without a WEND taken", c, cycle));
          else
            push(cycle, NEED_WEND, c, wend_queue[c].pop_front());
        end
      end
    end
  end

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
