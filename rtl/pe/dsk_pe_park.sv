// =============================================================================
// dsk_pe_park.sv : parking queue for operations on draining slots
// =============================================================================

module dsk_pe_park
  import dsk_pkg::*;
  import dsk_pe_pkg::*;
#(
    parameter int unsigned PARK_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_stop,

    // accepted operations
    input  logic       i_in_valid,
    output logic       o_in_ready,
    input  issue_op_t  i_in_op,
    input  fetch_job_t i_in_job,

    // operation buffer and request queue
    output logic       o_out_valid,
    input  logic       i_out_ready,
    input  logic       i_out_ready_nxt,
    output issue_op_t  o_out_op,
    output fetch_job_t o_out_job,

    // slot returns of dsk_acc
    input logic              i_slot_free_valid,
    input logic [SLOT_W-1:0] i_slot_free,

    output logic o_parked
);

  localparam int unsigned N_SLOTS = 1 << SLOT_W;
  localparam int unsigned PARK_PTR_W = $clog2(PARK_DEPTH);
  localparam int unsigned PARK_CNT_W = $clog2(PARK_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // A slot is owed from the cycle its DRAIN enters the operation buffer
  // until dsk_acc returns it, so later work on the slot is parked here
  // instead of waiting in the lanes ahead of other slots.
  logic         [   N_SLOTS-1:0] owed_r;
  logic         [PARK_DEPTH-1:0] park_valid_r;
  issue_op_t    [PARK_DEPTH-1:0] park_op_r;
  fetch_job_t   [PARK_DEPTH-1:0] park_job_r;
  logic         [PARK_PTR_W-1:0] wr_ptr_r;
  logic         [PARK_PTR_W-1:0] rd_ptr_r;
  logic         [PARK_CNT_W-1:0] count_r;
  logic                          in_ready_r;

  logic                          in_owed;
  logic                          slot_parked;
  logic                          order_parked;
  logic                          must_park;
  logic                          park_push;
  logic                          bypass;
  logic                          release_head;
  issue_op_t                     head;
  logic                          head_blocked;
  logic                          drain_out;

  logic         [PARK_CNT_W-1:0] count_nxt;
  logic         [PARK_PTR_W-1:0] rd_ptr_nxt;
  dsk_op_kind_e                  parked_kind_nxt;
  logic         [    SLOT_W-1:0] parked_slot_nxt;
  dsk_op_kind_e                  head_kind_nxt;
  logic         [    SLOT_W-1:0] head_slot_nxt;
  logic                          head_owed_nxt;
  logic                          head_blocked_nxt;
  logic                          in_ready_nxt;

  // ---------------------------------------------------------------------------
  // Parked entries seen by the incoming operation
  // ---------------------------------------------------------------------------
  always_comb begin
    slot_parked  = 1'b0;
    order_parked = 1'b0;
    for (int i = 0; i < PARK_DEPTH; i++) begin
      if (park_valid_r[i] && ((park_op_r[i].kind == OP_MAC) || (park_op_r[i].kind == OP_DRAIN))
          && (park_op_r[i].slot == i_in_op.slot)) begin
        slot_parked = 1'b1;
      end
      if (park_valid_r[i] && ((park_op_r[i].kind == OP_DRAIN) || (park_op_r[i].kind == OP_MARK)))
      begin
        order_parked = 1'b1;
      end
    end
  end

  // MACs keep slot order, DRAINs and MARKs keep their own order as well,
  // and a WEND passes no parked operation of its window.
  assign in_owed = owed_r[i_in_op.slot];

  always_comb begin
    unique case (i_in_op.kind)
      OP_MAC:   must_park = in_owed || slot_parked;
      OP_DRAIN: must_park = in_owed || slot_parked || order_parked;
      OP_MARK:  must_park = order_parked;
      default:  must_park = (count_r != '0);
    endcase
  end

  // ---------------------------------------------------------------------------
  // Head release and intake
  // ---------------------------------------------------------------------------
  assign head         = park_op_r[rd_ptr_r];
  assign head_blocked = ((head.kind == OP_MAC) || (head.kind == OP_DRAIN)) && owed_r[head.slot];
  assign release_head = (count_r != '0) && !head_blocked && !i_stop && i_out_ready;

  assign park_push    = i_in_valid && must_park;
  assign bypass       = i_in_valid && !must_park;

  assign o_out_valid  = release_head || bypass;
  assign o_out_op     = release_head ? head : i_in_op;
  assign o_out_job    = release_head ? park_job_r[rd_ptr_r] : i_in_job;
  assign o_parked     = (count_r != '0);
  assign drain_out    = o_out_valid && (o_out_op.kind == OP_DRAIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      park_valid_r <= '0;
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      count_r      <= '0;
    end else begin
      if (release_head) begin
        park_valid_r[rd_ptr_r] <= 1'b0;
        rd_ptr_r               <= rd_ptr_r + 1'b1;
      end
      if (park_push) begin
        park_valid_r[wr_ptr_r] <= 1'b1;
        wr_ptr_r               <= wr_ptr_r + 1'b1;
      end
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (park_push) begin
      park_op_r[wr_ptr_r]  <= i_in_op;
      park_job_r[wr_ptr_r] <= i_in_job;
    end
  end

  // ---------------------------------------------------------------------------
  // Ready for the next cycle
  // ---------------------------------------------------------------------------
  // Ready is a flop, so it is formed from the state after this cycle's push
  // and release. Intake is refused in a cycle where the head will be
  // released, or when there will be no room here or behind the queue. A
  // stop in that cycle blocks both intake and release, so it is left out.
  assign count_nxt = count_r + PARK_CNT_W'(park_push) - PARK_CNT_W'(release_head);
  assign rd_ptr_nxt = rd_ptr_r + PARK_PTR_W'(release_head);
  assign parked_kind_nxt = park_op_r[rd_ptr_nxt].kind;
  assign parked_slot_nxt = park_op_r[rd_ptr_nxt].slot;
  assign head_kind_nxt = (count_r == '0) ? i_in_op.kind : parked_kind_nxt;
  assign head_slot_nxt = (count_r == '0) ? i_in_op.slot : parked_slot_nxt;

  always_comb begin
    head_owed_nxt = (count_r == '0) ? in_owed : owed_r[parked_slot_nxt];
    if (i_slot_free_valid && (i_slot_free == head_slot_nxt)) begin
      head_owed_nxt = 1'b0;
    end
    if (drain_out && (o_out_op.slot == head_slot_nxt)) begin
      head_owed_nxt = 1'b1;
    end
  end

  assign head_blocked_nxt = ((head_kind_nxt == OP_MAC) || (head_kind_nxt == OP_DRAIN)) &&
                            head_owed_nxt;
  assign in_ready_nxt     = i_out_ready_nxt && (count_nxt != PARK_CNT_W'(PARK_DEPTH)) &&
                            ((count_nxt == '0) || head_blocked_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_ready_r <= 1'b1;
    end else begin
      in_ready_r <= in_ready_nxt;
    end
  end

  assign o_in_ready = in_ready_r;

  // ---------------------------------------------------------------------------
  // Owed slots
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      owed_r <= '0;
    end else begin
      if (i_slot_free_valid) begin
        owed_r[i_slot_free] <= 1'b0;
      end
      if (drain_out) begin
        owed_r[o_out_op.slot] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_park_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= PARK_CNT_W'(PARK_DEPTH));
  a_park_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      park_valid_r
  ) == int'(count_r));
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    park_push |-> (count_r != PARK_CNT_W'(PARK_DEPTH)));
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(i_in_valid && release_head));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_out_valid |-> i_out_ready);
  a_mac_not_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_out_valid && (o_out_op.kind == OP_MAC) |-> !owed_r[o_out_op.slot]);
  a_one_drain_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    drain_out |-> !owed_r[o_out_op.slot]);
  a_free_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_slot_free_valid |-> owed_r[i_slot_free]);
  a_bypass_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    bypass && (i_in_op.kind != OP_MARK) && (i_in_op.kind != OP_WEND) |-> !slot_parked);
  a_bypass_drain_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    bypass && ((i_in_op.kind == OP_DRAIN) || (i_in_op.kind == OP_MARK)) |-> !order_parked);
  a_bypass_wend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    bypass && (i_in_op.kind == OP_WEND) |-> (count_r == '0));
  a_ready_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !i_stop |-> (o_in_ready == (i_out_ready && (count_r != PARK_CNT_W'(PARK_DEPTH)) &&
                                !release_head)));
  a_release_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    release_head |-> park_valid_r[rd_ptr_r]);

  // The pointers wrap by overflow.
  initial begin
    a_depth_power_of_two : assert (PARK_DEPTH == (1 << PARK_PTR_W));
  end
`endif

endmodule
