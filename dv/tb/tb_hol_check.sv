// =============================================================================
// tb_hol_check.sv : head-of-line slot waits of one cluster
// =============================================================================

// The report counters start at their declared value and are updated with
// blocking assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_hol_check
  import dsk_pkg::*;
#(
    parameter int unsigned ENTRY_W    = 64,
    parameter int unsigned OPQ_DEPTH  = 16,
    parameter int unsigned PEND_DEPTH = 4,
    localparam int unsigned OPQ_PTR_W = $clog2(OPQ_DEPTH),
    localparam int unsigned OPQ_CNT_W = $clog2(OPQ_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_stop,

    // beat in the read stage waiting for its slot's drain
    input logic              i_slot_stall,
    input logic [SLOT_W-1:0] i_stall_slot,

    // operation queue storage
    input logic [OPQ_DEPTH-1:0][ENTRY_W-1:0] i_opq_mem,
    input logic [OPQ_PTR_W-1:0]              i_opq_rd_ptr,
    input logic [OPQ_CNT_W-1:0]              i_opq_count,

    // drains taken and not yet read out
    input logic [PEND_DEPTH-1:0]             i_pend_valid,
    input logic [PEND_DEPTH-1:0][SLOT_W-1:0] i_pend_slot
);

  // ---------------------------------------------------------------------------
  // Entry fields
  // ---------------------------------------------------------------------------
  // The queue entry of dsk_pe_cluster starts with the operation kind and
  // then the slot, so both are taken from its top bits.
  localparam int unsigned KIND_LSB = ENTRY_W - 2;
  localparam int unsigned SLOT_LSB = KIND_LSB - SLOT_W;

  function automatic logic slot_pending(input logic [SLOT_W-1:0] slot);
    logic pending;
    pending = 1'b0;
    for (int i = 0; i < PEND_DEPTH; i++) begin
      if (i_pend_valid[i] && (i_pend_slot[i] == slot)) begin
        pending = 1'b1;
      end
    end
    return pending;
  endfunction

  // ---------------------------------------------------------------------------
  // Another operation free to issue
  // ---------------------------------------------------------------------------
  // An entry qualifies when it is a MAC on another slot than the waiting
  // beat, its slot has no drain awaiting read-out, and no DRAIN of its slot
  // lies ahead of it in the queue. B-line availability is not considered.
  logic bypass;

  always_comb begin
    logic [OPQ_DEPTH-1:0][SLOT_W-1:0] drain_slot;
    logic [OPQ_DEPTH-1:0]             drain_seen;
    bypass     = 1'b0;
    drain_slot = '0;
    drain_seen = '0;
    for (int n = 0; n < OPQ_DEPTH; n++) begin
      logic [ENTRY_W-1:0] entry;
      logic [        1:0] kind;
      logic [ SLOT_W-1:0] slot;
      logic               behind_drain;
      entry = i_opq_mem[(int'(i_opq_rd_ptr)+n)%OPQ_DEPTH];
      kind = entry[KIND_LSB+:2];
      slot = entry[SLOT_LSB+:SLOT_W];
      behind_drain = 1'b0;
      if (n < int'(i_opq_count)) begin
        for (int m = 0; m < n; m++) begin
          if (drain_seen[m] && (drain_slot[m] == slot)) begin
            behind_drain = 1'b1;
          end
        end
        if ((kind == 2'(OP_MAC)) && (slot != i_stall_slot) && !slot_pending(
                slot
            ) && !behind_drain) begin
          bypass = 1'b1;
        end
        drain_seen[n] = (kind == 2'(OP_DRAIN));
        drain_slot[n] = slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  longint unsigned slot_cycles = 0;
  longint unsigned hol_cycles = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && !i_flush && i_slot_stall && !i_stop) begin
      slot_cycles++;
      if (bypass) begin
        hol_cycles++;
      end
    end
  end

  final begin
    $display("HOL CHECK %m slot wait %0d head-of-line %0d", slot_cycles, hol_cycles);
  end

endmodule
