// =============================================================================
// dsk_rowcache_port.sv : per-cluster request, wait and event queues
// =============================================================================

module dsk_rowcache_port
  import dsk_pkg::*;
  import dsk_rowcache_pkg::*;
#(
    parameter  int unsigned MSHRS      = 32,
    parameter  int unsigned EVT_DEPTH  = 4,
    localparam int unsigned MSHR_IDX_W = (MSHRS > 1) ? $clog2(MSHRS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // cluster request
    input  logic        i_req_valid,
    output logic        o_req_ready,
    input  dsk_rc_req_t i_req,

    // window tables open for requests
    input logic [1:0]            i_open,
    input logic [1:0][CNT_W-1:0] i_assigned,

    // key-table translation
    output logic        o_xreq_valid,
    output dsk_rc_req_t o_xreq,
    input  logic        i_xreq_grant,
    input  logic        i_xlat_valid,
    input  rc_xlat_t    i_xlat,

    // fetch state
    input logic [     MSHRS-1:0]                   i_mshr_active,
    input logic [     MSHRS-1:0][   RC_LINE_W-1:0] i_mshr_base,
    input logic [     MSHRS-1:0][RC_MAX_BEATS-1:0] i_mshr_beats,
    input logic                                    i_fill_valid,
    input logic [ RC_MSHR_W-1:0]                   i_fill_mshr,
    input logic [LINE_IDX_W-1:0]                   i_fill_beat,

    // data read or capture of the head request
    output logic                 o_read_valid,
    output logic [RC_LINE_W-1:0] o_read_line,
    input  logic                 i_read_grant,
    output logic                 o_capture,

    // use-count events
    output logic      o_evt_valid,
    output rc_event_t o_evt,
    input  logic      i_evt_grant
);

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------
  logic                    req_push_ready;
  logic                    head_valid;
  dsk_rc_req_t             head;
  logic                    head_open;
  logic                    req_pop;
  logic                    reuse;
  logic                    reuse_r;
  dsk_rc_req_t             reuse_req_r;
  logic                    last_valid_r;
  logic                    last_wpar_r;
  logic         [ID_W-1:0] last_key_r;
  rc_slot_ref_t            last_slot_r;

  // only the empty and full flags are used
  /* verilator lint_off PINCONNECTEMPTY */
  dsk_fifo #(
      .WIDTH($bits(dsk_rc_req_t)),
      .DEPTH(RC_CREDITS)
  ) u_req_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_req_valid && i_rst_n),
      .o_push_ready(req_push_ready),
      .i_push_data (i_req),
      .o_pop_valid (head_valid),
      .i_pop_ready (req_pop),
      .o_pop_data  (head),
      .o_count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_req_ready = req_push_ready && i_rst_n;

  // A request waits until its key has a slot in its window's table.
  assign head_open = i_open[head.wpar] && (CNT_W'(head.key_id) < i_assigned[head.wpar]);
  assign o_xreq_valid = head_valid && head_open && !reuse;
  assign o_xreq = head;

  // ---------------------------------------------------------------------------
  // Translation reuse
  // ---------------------------------------------------------------------------
  // The lines of one nonzero ask for the same key, and a hot key's bank
  // would otherwise take one translation per line from every cluster. A
  // request for the key of the last key-bank grant takes that grant's slot
  // instead. The slot stays valid while the key's row is live, and the row
  // cannot die while this request's own use is uncounted. The entry is
  // dropped whenever its window table is not open, because the next window
  // of the same parity reuses the key ids.
  assign reuse = head_valid && head_open && last_valid_r && (head.wpar == last_wpar_r)
                 && (head.key_id == last_key_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      last_valid_r <= 1'b0;
      last_wpar_r  <= 1'b0;
      last_key_r   <= '0;
    end else if (i_xreq_grant) begin
      last_valid_r <= 1'b1;
      last_wpar_r  <= head.wpar;
      last_key_r   <= head.key_id;
    end else if (!i_open[last_wpar_r]) begin
      last_valid_r <= 1'b0;
    end
  end

  // the slot of a grant returns one cycle after it
  always_ff @(posedge i_clk) begin
    if (i_xlat_valid) begin
      last_slot_r <= i_xlat.slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      reuse_r <= 1'b0;
    end else begin
      reuse_r <= reuse;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reuse) begin
      reuse_req_r <= head;
    end
  end

  assign req_pop = i_xreq_grant || reuse;

  // ---------------------------------------------------------------------------
  // Row readiness
  // ---------------------------------------------------------------------------
  // A row is ready once its fetch is complete or this beat has been written.
  // An MSHR that is free or holds another slot means the fetch is complete.
  // The function has one return, because Verilator's line coverage does not
  // count a block that ends in an early return.
  function automatic logic row_ready(input rc_slot_ref_t slot, input logic [LINE_IDX_W-1:0] beat);
    logic [  MSHR_IDX_W-1:0] index;
    logic [RC_MAX_BEATS-1:0] beats;
    logic                    ready;
    index = MSHR_IDX_W'(slot.mshr);
    beats = i_mshr_beats[index];
    if (!slot.pend) begin
      ready = 1'b1;
    end else if (!i_mshr_active[index] || (i_mshr_base[index] != slot.base)) begin
      ready = 1'b1;
    end else begin
      ready = beats[beat];
    end
    return ready;
  endfunction

  // A reused translation enters the queue in the cycle that a key-bank
  // result would have, so request order is kept, and the two never meet.
  rc_xlat_t xlat_new;
  rc_xlat_t xlat_in;
  logic     xlat_push;

  always_comb begin
    xlat_new = i_xlat;
    if (reuse_r) begin
      xlat_new.wpar     = reuse_req_r.wpar;
      xlat_new.key_id   = reuse_req_r.key_id;
      xlat_new.beat     = reuse_req_r.line;
      xlat_new.last_use = reuse_req_r.last_use;
      xlat_new.slot     = last_slot_r;
    end
    xlat_in       = xlat_new;
    xlat_in.ready = row_ready(xlat_new.slot, xlat_new.beat);
  end

  assign xlat_push = i_xlat_valid || reuse_r;

  // ---------------------------------------------------------------------------
  // Translated queue
  // ---------------------------------------------------------------------------
  logic                      xlat_push_ready;
  logic                      wait_valid;
  rc_xlat_t                  wait_head;
  logic                      wait_pop;
  logic                      ready_r;
  logic                      head_ready;
  logic                      capture;
  logic     [MSHR_IDX_W-1:0] head_mshr;
  logic                      evt_push_ready;
  logic                      evt_room;

  // only the empty and full flags are used
  /* verilator lint_off PINCONNECTEMPTY */
  dsk_fifo #(
      .WIDTH($bits(rc_xlat_t)),
      .DEPTH(RC_CREDITS)
  ) u_xlat_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(xlat_push),
      .o_push_ready(xlat_push_ready),
      .i_push_data (xlat_in),
      .o_pop_valid (wait_valid),
      .i_pop_ready (wait_pop),
      .o_pop_data  (wait_head),
      .o_count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Readiness of a waiting head is registered, so a row that completes
  // reaches the bank arbiter one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || wait_pop) begin
      ready_r <= 1'b0;
    end else if (wait_valid) begin
      ready_r <= row_ready(wait_head.slot, wait_head.beat);
    end
  end

  assign head_ready = wait_head.ready || ready_r;
  assign evt_room = !wait_head.last_use || evt_push_ready;

  // fill beat passed straight to a waiting head
  assign head_mshr = MSHR_IDX_W'(wait_head.slot.mshr);
  assign capture   = wait_valid && !head_ready && evt_room && i_fill_valid
                     && (i_fill_mshr == wait_head.slot.mshr)
                     && (i_fill_beat == wait_head.beat)
                     && i_mshr_active[head_mshr]
                     && (i_mshr_base[head_mshr] == wait_head.slot.base);

  assign o_read_valid = wait_valid && head_ready && evt_room;
  assign o_read_line = wait_head.slot.base + RC_LINE_W'(wait_head.beat);
  assign o_capture = capture;
  assign wait_pop = (o_read_valid && i_read_grant) || capture;

  // ---------------------------------------------------------------------------
  // Use-count events, counted after the data has been read
  // ---------------------------------------------------------------------------
  rc_event_t evt_in;

  assign evt_in.wpar   = wait_head.wpar;
  assign evt_in.key_id = wait_head.key_id;
  assign evt_in.base   = wait_head.slot.base;

  // only the empty and full flags are used
  /* verilator lint_off PINCONNECTEMPTY */
  dsk_fifo #(
      .WIDTH($bits(rc_event_t)),
      .DEPTH(EVT_DEPTH)
  ) u_evt_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(wait_pop && wait_head.last_use),
      .o_push_ready(evt_push_ready),
      .i_push_data (evt_in),
      .o_pop_valid (o_evt_valid),
      .i_pop_ready (i_evt_grant),
      .o_pop_data  (o_evt),
      .o_count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  a_xlat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xlat_push |-> xlat_push_ready);
  a_reuse_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(reuse_r && i_xlat_valid));
  a_reuse_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(reuse && i_xreq_grant));
  a_reuse_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reuse |-> (head.wpar == last_wpar_r) && (head.key_id == last_key_r));
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xreq_grant |-> o_xreq_valid);
  a_read_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_grant |-> o_read_valid);
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(capture && o_read_valid));
`endif

endmodule
