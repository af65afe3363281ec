// =============================================================================
// dsk_acc_cluster.sv : one cluster's banked accumulator buffer
// =============================================================================

module dsk_acc_cluster
  import dsk_pkg::*;
#(
    parameter int unsigned CLUSTER    = 0,
    parameter int unsigned BANKS      = 4,
    parameter int unsigned BANK_LINES = 128,
    parameter int unsigned WBB_DEPTH  = 12,
    parameter int unsigned OUT_DEPTH  = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_flush,
    input logic [LPR_W-1:0] i_c_lines,

    // lane access
    input  logic                     i_rd_valid,
    input  logic        [SLOT_W-1:0] i_rd_line,
    output logic        [LINE_W-1:0] o_rd_data,
    input  logic                     i_wr_valid,
    input  dsk_acc_wr_t              i_wr,
    output logic                     o_hold,

    // drain requests
    input  logic                        i_drain_valid,
    output logic                        o_drain_ready,
    input  dsk_drain_req_t              i_drain,
    output logic                        o_slot_free_valid,
    output logic           [SLOT_W-1:0] o_slot_free,

    // progress of the DRAIN being read out
    output logic              o_drain_busy,
    output logic [SLOT_W-1:0] o_drain_slot,
    output logic [ LPR_W-1:0] o_drain_done,

    // drained lines and marks
    output logic       o_out_valid,
    input  logic       i_out_ready,
    output dsk_drain_t o_out
);

  localparam int unsigned LINES = BANKS * BANK_LINES;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned INDEX_W = (BANK_LINES > 1) ? $clog2(BANK_LINES) : 1;
  localparam int unsigned WBB_CNT_W = $clog2(WBB_DEPTH + 1);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned DRAIN_W = $bits(dsk_drain_t);
  localparam int unsigned REQ_W = $bits(dsk_drain_req_t);

  // Hold leaves room for every write still in the adder pipeline plus the
  // write of a read issued in the cycle the hold is decided.
  localparam int unsigned HOLD_LEVEL = WBB_DEPTH - L_ADD_MAX - 2;

  function automatic logic [INDEX_W-1:0] index_of(input logic [SLOT_W-1:0] line);
    return INDEX_W'(line >> BANK_W);
  endfunction

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic           [     BANKS-1:0]              bank_en;
  logic           [     BANKS-1:0]              bank_we;
  logic           [     BANKS-1:0][INDEX_W-1:0] bank_addr;
  logic           [     BANKS-1:0][ LINE_W-1:0] bank_wdata;
  logic           [     BANKS-1:0][ LINE_W-1:0] bank_rdata;

  logic           [     LINES-1:0]              zero_r;
  logic           [     LINES-1:0]              zero_nxt;

  logic                                         wbb_rd_hit;
  logic           [    LINE_W-1:0]              wbb_rd_data;
  logic                                         wbb_dr_hit;
  logic           [    LINE_W-1:0]              wbb_dr_data;
  logic           [ WBB_CNT_W-1:0]              wbb_count;

  logic           [    BANK_W-1:0]              rd_bank;
  logic           [    BANK_W-1:0]              dr_bank;
  logic           [    BANK_W-1:0]              wr_bank;
  logic           [     BANKS-1:0]              rd_bank_busy;
  logic           [     BANKS-1:0]              dr_bank_busy;
  logic           [     BANKS-1:0]              ret_bank_busy;
  logic                                         wr_direct;
  logic           [    SLOT_W-1:0]              retire_line;
  logic           [   INDEX_W-1:0]              retire_index;
  logic           [    LINE_W-1:0]              retire_data;

  logic                                         req_valid;
  logic                                         req_ready;
  logic                                         req_pop;
  dsk_drain_req_t                               req;
  logic           [     LPR_W-1:0]              idx_r;
  logic           [    SLOT_W-1:0]              dr_line;
  logic                                         dr_room;
  logic                                         dr_want;
  logic                                         dr_blocked;
  logic                                         dr_issue;
  logic                                         mk_issue;
  logic                                         dr_final;

  logic                                         r1_valid_r;
  logic           [    BANK_W-1:0]              r1_bank_r;
  logic                                         r1_zero_r;
  logic           [    LINE_W-1:0]              rd_data_r;

  logic                                         d1_valid_r;
  logic                                         d1_load;
  logic                                         d1_drain;
  logic                                         d1_mark_r;
  logic           [    BANK_W-1:0]              d1_bank_r;
  logic                                         d1_zero_r;
  logic                                         d1_final_r;
  logic           [LINE_IDX_W-1:0]              d1_idx_r;
  logic           [    SLOT_W-1:0]              d1_slot_r;
  logic           [     KEY_W-1:0]              d1_okey_r;
  logic           [     WIN_W-1:0]              d1_window_r;
  logic           [     WIN_W-1:0]              d1_first_r;
  logic                                         d1_last_r;

  dsk_drain_t                                   out_push;
  logic                                         out_push_ready;
  logic           [ OUT_CNT_W-1:0]              out_count;
  logic           [   DRAIN_W-1:0]              out_pop_data;

  logic                                         hold_r;
  logic                                         rd_take;
  logic                                         slot_free_valid_r;
  logic           [    SLOT_W-1:0]              slot_free_r;

  // ---------------------------------------------------------------------------
  // Drain request input
  // ---------------------------------------------------------------------------
  dsk_skid #(
      .WIDTH(REQ_W)
  ) u_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_drain_valid),
      .o_ready(req_ready),
      .i_data (i_drain),
      .o_valid(req_valid),
      .i_ready(req_pop),
      .o_data (req)
  );

  // ---------------------------------------------------------------------------
  // Lane read intake
  // ---------------------------------------------------------------------------
  // A read offered while hold is high is not performed. The lane keeps it
  // and offers it again, which keeps the lane's read valid free of hold.
  assign rd_take = i_rd_valid && !hold_r;

  // ---------------------------------------------------------------------------
  // Drain engine
  // ---------------------------------------------------------------------------
  assign dr_line    = req.slot + SLOT_W'(idx_r);
  assign dr_room    = (OUT_CNT_W'(out_count) + OUT_CNT_W'(d1_valid_r)) < OUT_CNT_W'(OUT_DEPTH);
  assign dr_want    = req_valid && !req.mark && dr_room;
  assign dr_blocked = dr_want && rd_take && (rd_bank == dr_bank);
  assign dr_issue   = dr_want && !dr_blocked;
  assign mk_issue   = req_valid && req.mark && dr_room;
  assign dr_final   = (idx_r == i_c_lines - LPR_W'(1));
  assign req_pop    = mk_issue || (dr_issue && dr_final);
  assign d1_load    = dr_issue || mk_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      idx_r <= '0;
    end else if (dr_issue) begin
      idx_r <= dr_final ? '0 : idx_r + LPR_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------
  assign rd_bank = BANK_W'(i_rd_line);
  assign dr_bank = BANK_W'(dr_line);
  assign wr_bank = BANK_W'(i_wr.line);

  always_comb begin
    rd_bank_busy = '0;
    dr_bank_busy = '0;
    if (rd_take) begin
      rd_bank_busy[rd_bank] = 1'b1;
    end
    if (dr_issue) begin
      dr_bank_busy[dr_bank] = 1'b1;
    end
  end

  always_comb begin
    bank_en   = '0;
    bank_we   = '0;
    bank_addr = '0;
    for (int b = 0; b < BANKS; b++) begin
      bank_wdata[b] = ret_bank_busy[b] ? retire_data : i_wr.data;
      if (rd_bank_busy[b]) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = index_of(i_rd_line);
      end else if (dr_bank_busy[b]) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = index_of(dr_line);
      end else if (ret_bank_busy[b]) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = retire_index;
      end else if (wr_direct && (wr_bank == BANK_W'(b))) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = index_of(i_wr.line);
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    dsk_ram_1rw #(
        .WIDTH(LINE_W),
        .DEPTH(BANK_LINES)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(bank_wdata[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Write-back buffer
  // ---------------------------------------------------------------------------
  dsk_acc_wbb #(
      .BANKS    (BANKS),
      .WBB_DEPTH(WBB_DEPTH)
  ) u_wbb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_wr_valid    (i_wr_valid),
      .i_wr          (i_wr),
      .o_wr_direct   (wr_direct),
      .i_rd_bank_busy(rd_bank_busy),
      .i_dr_bank_busy(dr_bank_busy),
      .o_retire_bank (ret_bank_busy),
      .o_retire_line (retire_line),
      .o_retire_data (retire_data),
      .i_rd_valid    (rd_take),
      .i_rd_line     (i_rd_line),
      .o_rd_hit      (wbb_rd_hit),
      .o_rd_data     (wbb_rd_data),
      .i_dr_valid    (d1_load),
      .i_dr_line     (dr_line),
      .i_dr_drop     (d1_drain),
      .o_dr_hit      (wbb_dr_hit),
      .o_dr_data     (wbb_dr_data),
      .o_count       (wbb_count)
  );

  assign retire_index = index_of(retire_line);

  // ---------------------------------------------------------------------------
  // Zero flags
  // ---------------------------------------------------------------------------
  always_comb begin
    zero_nxt = zero_r;
    if (dr_issue) begin
      zero_nxt[dr_line] = 1'b1;
    end
    if (i_wr_valid) begin
      zero_nxt[i_wr.line] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      zero_r <= '1;
    end else begin
      zero_r <= zero_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane read pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= rd_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      r1_bank_r <= rd_bank;
      r1_zero_r <= zero_r[i_rd_line];
    end
  end

  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      if (wbb_rd_hit) begin
        rd_data_r <= wbb_rd_data;
      end else if (r1_zero_r) begin
        rd_data_r <= '0;
      end else begin
        rd_data_r <= bank_rdata[r1_bank_r];
      end
    end
  end

  assign o_rd_data = rd_data_r;

  // ---------------------------------------------------------------------------
  // Drain read pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= dr_issue || mk_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dr_issue || mk_issue) begin
      d1_mark_r   <= req.mark;
      d1_bank_r   <= dr_bank;
      d1_zero_r   <= zero_r[dr_line];
      d1_final_r  <= dr_final;
      d1_idx_r    <= LINE_IDX_W'(idx_r);
      d1_slot_r   <= req.slot;
      d1_okey_r   <= req.okey;
      d1_window_r <= req.window;
      d1_first_r  <= req.first_window;
      d1_last_r   <= req.mark ? req.last : dr_final;
    end
  end

  assign d1_drain = d1_valid_r && !d1_mark_r;

  always_comb begin
    out_push              = '0;
    out_push.mark         = d1_mark_r;
    out_push.cluster      = CL_W'(CLUSTER);
    out_push.okey         = d1_mark_r ? '0 : d1_okey_r;
    out_push.window       = d1_window_r;
    out_push.first_window = d1_mark_r ? '0 : d1_first_r;
    out_push.line         = d1_mark_r ? '0 : d1_idx_r;
    out_push.last         = d1_last_r;
    if (d1_mark_r) begin
      out_push.data = '0;
    end else if (wbb_dr_hit) begin
      out_push.data = wbb_dr_data;
    end else if (d1_zero_r) begin
      out_push.data = '0;
    end else begin
      out_push.data = bank_rdata[d1_bank_r];
    end
  end

  dsk_fifo #(
      .WIDTH(DRAIN_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(d1_valid_r),
      .o_push_ready(out_push_ready),
      .i_push_data (out_push),
      .o_pop_valid (o_out_valid),
      .i_pop_ready (i_out_ready),
      .o_pop_data  (out_pop_data),
      .o_count     (out_count)
  );

  assign o_out = dsk_drain_t'(out_pop_data);

  // ---------------------------------------------------------------------------
  // Slot return and hold
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      slot_free_valid_r <= 1'b0;
      hold_r            <= 1'b0;
    end else begin
      slot_free_valid_r <= d1_valid_r && !d1_mark_r && d1_final_r;
      hold_r            <= (wbb_count > WBB_CNT_W'(HOLD_LEVEL)) || dr_blocked;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d1_valid_r && !d1_mark_r && d1_final_r) begin
      slot_free_r <= d1_slot_r;
    end
  end

  // Lines of the current DRAIN below o_drain_done have been read out, so the
  // lane may read them for the slot's next row.
  assign o_drain_busy      = i_rst_n && req_valid && !req.mark;
  assign o_drain_slot      = req.slot;
  assign o_drain_done      = idx_r;
  assign o_drain_ready     = i_rst_n && req_ready;
  assign o_slot_free_valid = i_rst_n && slot_free_valid_r;
  assign o_slot_free       = slot_free_r;
  assign o_hold            = i_rst_n && hold_r;

`ifndef SYNTHESIS
  initial begin
    assert (BANKS == (1 << BANK_W))
    else $error("dsk_acc_cluster banks must be a power of two");
    assert (LINES <= (1 << SLOT_W))
    else $error("dsk_acc_cluster lines exceed the slot width");
    assert (WBB_DEPTH > L_ADD_MAX + 2)
    else $error("dsk_acc_cluster buffer too small for hold");
  end
  // A read offered under hold takes no bank and loads no read register.
  a_held_read_no_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_hold |-> (rd_bank_busy == '0) && !dr_blocked);
  a_held_read_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_hold |=> !r1_valid_r);
  // The flags are kept here and the entries in the buffer, so the check
  // reads the entries through the instance.
  for (genvar i = 0; i < WBB_DEPTH; i++) begin : g_wbb_assert
    a_wbb_not_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (u_wbb.wbb_valid_r[i] && !(d1_drain && u_wbb.wbb_dr_hit[i]))
      |-> !zero_r[u_wbb.wbb_line_r[i]]);
  end
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    d1_valid_r |-> out_push_ready);
  a_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rd_valid |-> (32'(i_rd_line) < LINES));
  a_wr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_wr_valid |-> (32'(i_wr.line) < LINES));
  a_drain_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    dr_issue |-> (32'(dr_line) < LINES));
  a_no_write_to_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (dr_issue && i_wr_valid) |-> (i_wr.line != dr_line));
  a_no_lane_ahead_of_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_drain_busy && (i_rd_valid || i_wr_valid)) |->
      !(i_rd_valid && (i_rd_line >= dr_line) && (32'(i_rd_line) < 32'(req.slot) + 32'(i_c_lines)))
      && !(i_wr_valid && (i_wr.line >= dr_line)
           && (32'(i_wr.line) < 32'(req.slot) + 32'(i_c_lines))));
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_drain_valid && !o_drain_ready) |=> i_drain_valid);
  // A row drains behind its own cluster's MARK(first window - 1), or the
  // first-window rule at the output could never release it.
  logic [WIN_W-1:0] in_marks_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_marks_r <= '0;
    end else if (i_drain_valid && o_drain_ready && i_drain.mark) begin
      in_marks_r <= i_drain.last ? '0 : in_marks_r + WIN_W'(1);
    end
  end
  a_first_after_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_drain_valid && o_drain_ready && !i_drain.mark) |->
      ($signed(
      i_drain.first_window - in_marks_r
  ) <= $signed(
      WIN_W'(0)
  )));
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_out_valid && !i_out_ready) |=> (o_out_valid && (o_out == $past(
      o_out
  ))));
`endif

endmodule
