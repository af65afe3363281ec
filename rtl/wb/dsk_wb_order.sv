// =============================================================================
// dsk_wb_order.sv : same-key merge order by hashed tickets
// =============================================================================

module dsk_wb_order
  import dsk_pkg::*;
#(
    parameter  int unsigned ENTRIES  = 64,
    parameter  int unsigned BUCKETS  = 256,
    parameter  int unsigned MAX_ROWS = 128,
    localparam int unsigned ENT_W    = $clog2(ENTRIES),
    localparam int unsigned BKT_W    = $clog2(BUCKETS),
    localparam int unsigned TICKET_W = $clog2(MAX_ROWS) + 1,
    localparam int unsigned ROWS_W   = $clog2(MAX_ROWS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // first line of a row taken into an entry
    output logic             o_alloc_room,
    input  logic             i_alloc_valid,
    input  logic [ENT_W-1:0] i_alloc_entry,
    input  logic [KEY_W-1:0] i_alloc_okey,

    // last line of a row written
    input logic             i_filled_valid,
    input logic [ENT_W-1:0] i_filled_entry,

    // rows whose merge may start, oldest wake first
    output logic             o_start_valid,
    output logic [ENT_W-1:0] o_start_entry,
    input  logic             i_start_pop,

    // bucket of an entry, for the write tag and for a dropped row
    input  logic [ENT_W-1:0] i_tag_entry,
    output logic [BKT_W-1:0] o_tag_bucket,

    // merge ends: write response by bucket tag, or a dropped row
    input  logic             i_rsp_valid,
    input  logic [BKT_W-1:0] i_rsp_bucket,
    input  logic             i_drop_valid,
    output logic             o_drop_ready,
    input  logic [BKT_W-1:0] i_drop_bucket,

    output logic o_idle
);

  localparam int unsigned Q_CNT_W = $clog2(ENTRIES + 1);

  function automatic logic [BKT_W-1:0] bucket_of(input logic [KEY_W-1:0] okey);
    logic [BKT_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < KEY_W; i += BKT_W) begin
      folded = folded ^ BKT_W'(okey >> i);
    end
    return folded;
  endfunction

  // ---------------------------------------------------------------------------
  // Bucket tickets
  // ---------------------------------------------------------------------------
  // Rows of one bucket start in the order they were taken: a row draws the
  // bucket's next ticket and starts once the bucket's head reaches it. The
  // head advances when the merge at the head ends, so a bucket hit by a
  // different key only delays the row.
  logic [BUCKETS-1:0][TICKET_W-1:0] tail_r;
  logic [BUCKETS-1:0][TICKET_W-1:0] head_r;
  logic [ ROWS_W-1:0]               rows_r;

  logic                             retire_r;
  logic [  BKT_W-1:0]               retire_bucket_r;
  logic [TICKET_W-1:0]              wake_ticket;

  logic [  BKT_W-1:0]               alloc_bucket;
  logic [TICKET_W-1:0]              alloc_ticket;
  logic [TICKET_W-1:0]              alloc_head;
  logic                             alloc_go;

  assign alloc_bucket = bucket_of(i_alloc_okey);
  assign alloc_ticket = tail_r[alloc_bucket];
  assign wake_ticket  = head_r[retire_bucket_r] + TICKET_W'(1);
  assign alloc_head   = (retire_r && (retire_bucket_r == alloc_bucket))
                        ? wake_ticket : head_r[alloc_bucket];
  assign alloc_go     = (alloc_ticket == alloc_head);

  assign o_alloc_room = (rows_r < ROWS_W'(MAX_ROWS));
  assign o_drop_ready = !i_rsp_valid;
  assign o_idle       = (rows_r == '0) && !retire_r;

  // one merge end per cycle, a write response before a drop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      retire_r <= 1'b0;
    end else begin
      retire_r <= i_rsp_valid || i_drop_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rsp_valid) begin
      retire_bucket_r <= i_rsp_bucket;
    end else if (i_drop_valid) begin
      retire_bucket_r <= i_drop_bucket;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tail_r <= '0;
      head_r <= '0;
      rows_r <= '0;
    end else begin
      if (i_alloc_valid) begin
        tail_r[alloc_bucket] <= alloc_ticket + TICKET_W'(1);
      end
      if (retire_r) begin
        head_r[retire_bucket_r] <= wake_ticket;
      end
      rows_r <= rows_r + ROWS_W'(i_alloc_valid) - ROWS_W'(retire_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0][   BKT_W-1:0] bucket_r;
  logic [ENTRIES-1:0][TICKET_W-1:0] ticket_r;
  logic [ENTRIES-1:0]               live_r;
  logic [ENTRIES-1:0]               go_r;
  logic [ENTRIES-1:0]               waiting_r;
  logic [ENTRIES-1:0]               wake;
  logic                             wake_any;
  logic [  ENT_W-1:0]               wake_entry;
  logic                             filled_go;

  // the next ticket of the retiring bucket, at most one live entry
  always_comb begin
    wake_any   = 1'b0;
    wake_entry = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      wake[e] = retire_r && live_r[e] && !go_r[e] && (bucket_r[e] == retire_bucket_r)
                && (ticket_r[e] == wake_ticket);
      if (wake[e]) begin
        wake_any   = 1'b1;
        wake_entry = ENT_W'(e);
      end
    end
  end

  // a row of one line is taken and filled in the same cycle, and its entry
  // still holds the flags of the row before
  assign filled_go = (i_alloc_valid && (i_alloc_entry == i_filled_entry))
                     ? alloc_go : (go_r[i_filled_entry] || wake[i_filled_entry]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      live_r    <= '0;
      go_r      <= '0;
      waiting_r <= '0;
    end else begin
      go_r <= go_r | wake;
      if (wake_any) begin
        waiting_r[wake_entry] <= 1'b0;
      end
      if (i_start_pop) begin
        live_r[o_start_entry] <= 1'b0;
      end
      if (i_alloc_valid) begin
        live_r[i_alloc_entry]    <= 1'b1;
        go_r[i_alloc_entry]      <= alloc_go;
        waiting_r[i_alloc_entry] <= 1'b0;
      end
      if (i_filled_valid && !filled_go) begin
        waiting_r[i_filled_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      bucket_r[i_alloc_entry] <= alloc_bucket;
      ticket_r[i_alloc_entry] <= alloc_ticket;
    end
  end

  assign o_tag_bucket = bucket_r[i_tag_entry];

  // ---------------------------------------------------------------------------
  // Start queues
  // ---------------------------------------------------------------------------
  // A row filled with its ticket already at the head goes to the ready queue.
  // A filled row woken later goes to the wake queue, which is served first.
  logic               ready_valid;
  logic [  ENT_W-1:0] ready_head;
  logic               ready_push_ready;
  logic [Q_CNT_W-1:0] ready_count;
  logic               woken_valid;
  logic [  ENT_W-1:0] woken_head;
  logic               woken_push_ready;
  logic [Q_CNT_W-1:0] woken_count;
  logic               woken_push;

  assign woken_push = wake_any && waiting_r[wake_entry];

  dsk_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(ENTRIES)
  ) u_ready (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_clear),
      .i_push_valid(i_filled_valid && filled_go),
      .o_push_ready(ready_push_ready),
      .i_push_data (i_filled_entry),
      .o_pop_valid (ready_valid),
      .i_pop_ready (i_start_pop && !woken_valid),
      .o_pop_data  (ready_head),
      .o_count     (ready_count)
  );

  dsk_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(ENTRIES)
  ) u_woken (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_clear),
      .i_push_valid(woken_push),
      .o_push_ready(woken_push_ready),
      .i_push_data (wake_entry),
      .o_pop_valid (woken_valid),
      .i_pop_ready (i_start_pop),
      .o_pop_data  (woken_head),
      .o_count     (woken_count)
  );

  assign o_start_valid = woken_valid || ready_valid;
  assign o_start_entry = woken_valid ? woken_head : ready_head;

`ifndef SYNTHESIS
  // Merges of one bucket are never in memory at once, so neither are two
  // merges of one output key.
  logic [BUCKETS-1:0] started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      started_r <= '0;
    end else begin
      if (retire_r) begin
        started_r[retire_bucket_r] <= 1'b0;
      end
      if (i_start_pop) begin
        started_r[bucket_r[o_start_entry]] <= 1'b1;
      end
    end
  end

  a_start_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_start_pop |-> !started_r[bucket_r[o_start_entry]]);
  a_start_ticket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_start_pop |-> (live_r[o_start_entry] && go_r[o_start_entry]
                     && (ticket_r[o_start_entry] == head_r[bucket_r[o_start_entry]])));
  a_retire_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    retire_r |-> started_r[retire_bucket_r]);
  a_wake_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $onehot0(wake));
  a_rows_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (32'(rows_r) <= MAX_ROWS) && (!i_alloc_valid || o_alloc_room));
  a_rows_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    retire_r |-> (rows_r != '0));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_alloc_valid |-> !live_r[i_alloc_entry]);
  a_filled_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_filled_valid |-> (live_r[i_filled_entry] || (i_alloc_valid
                                                    && (i_alloc_entry == i_filled_entry))));
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (!(i_filled_valid && filled_go) || ready_push_ready) && (!woken_push || woken_push_ready));
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (32'(ready_count) + 32'(woken_count)) <= ENTRIES);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_start_pop |-> o_start_valid);
`endif

endmodule
