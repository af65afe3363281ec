// =============================================================================
// dsk_coord.sv : coordinate streaming, range check and key forming
// =============================================================================

module dsk_coord
  import dsk_pkg::*;
#(
    parameter int unsigned READ_AHEAD_BEATS = 256
) (
    input logic         i_clk,
    input logic         i_rst_n,
    // Only the coordinate fields of the job configuration are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input dsk_job_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_job_start,
    input logic         i_stop,
    input logic         i_flush,

    // memory reads
    output logic      o_rd_req_valid,
    input  logic      i_rd_req_ready,
    output dsk_mreq_t o_rd_req,
    input  logic      i_rd_rsp_valid,
    // Beats are placed by tag and beat index, so last is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dsk_rrsp_t i_rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // nonzero stream
    output logic    o_nz_valid,
    input  logic    i_nz_ready,
    output dsk_nz_t o_nz,

    // index out of range
    output logic             o_err_valid,
    output logic [      2:0] o_err_mode,
    output logic [NNZ_W-1:0] o_err_nnz
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned N_ARRAYS = MAX_ORDER + 1;
  localparam int unsigned VAL_ARRAY = MAX_ORDER;
  localparam int unsigned ARRAY_W = $clog2(N_ARRAYS);
  localparam int unsigned REQ_BEATS = 8;
  // The read-ahead is cut into eight equal shares so that each array buffer
  // is a power of two. Seven shares are used.
  localparam int unsigned ARRAY_SHARES = 8;
  localparam int unsigned ARRAY_BEATS = READ_AHEAD_BEATS / ARRAY_SHARES;
  localparam int unsigned SLOTS = ARRAY_BEATS / REQ_BEATS;
  localparam int unsigned SLOT_IW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned SUB_W = $clog2(REQ_BEATS);
  localparam int unsigned PIPE_DEPTH = 7;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Array streams
  // ---------------------------------------------------------------------------
  logic [N_ARRAYS-1:0]              req_valid;
  logic [N_ARRAYS-1:0]              req_take;
  logic [N_ARRAYS-1:0][ ADDR_W-1:0] req_addr;
  logic [N_ARRAYS-1:0][  LEN_W-1:0] req_len;
  logic [N_ARRAYS-1:0][SLOT_IW-1:0] req_slot;
  logic [N_ARRAYS-1:0]              array_used;
  logic [N_ARRAYS-1:0]              elem_valid;
  logic [N_ARRAYS-1:0][  VAL_W-1:0] elem;
  logic [N_ARRAYS-1:0]              elem_err;
  logic [N_ARRAYS-1:0]              elem_take;
  logic [ ARRAY_W-1:0]              rsp_array;
  logic                             halt_requests;
  logic                             err_r;
  logic [N_ARRAYS-1:0]              bad_valid;
  logic [N_ARRAYS-1:0][  NNZ_W-1:0] bad_nnz;

  assign rsp_array     = i_rd_rsp.tag[SLOT_IW+:ARRAY_W];
  assign halt_requests = i_stop || err_r;

  for (genvar a = 0; a < N_ARRAYS; a++) begin : g_array
    logic [ADDR_W-1:0] base;
    logic [       1:0] size_log2;

    if (a == VAL_ARRAY) begin : g_val
      assign base          = i_cfg.val_base;
      assign size_log2     = i_cfg.val_bytes_log2;
      assign array_used[a] = 1'b1;
    end else begin : g_idx
      assign base          = i_cfg.idx_base[a];
      assign size_log2     = 2'd2;
      assign array_used[a] = (3'(a) < i_cfg.order);
    end

    dsk_coord_stream #(
        .BEATS    (ARRAY_BEATS),
        .REQ_BEATS(REQ_BEATS)
    ) u_stream (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_start     (i_job_start),
        .i_base      (base),
        .i_count     (array_used[a] ? i_cfg.nnz : '0),
        .i_size_log2 (size_log2),
        .i_halt      (halt_requests),
        .o_req_valid (req_valid[a]),
        .i_req_take  (req_take[a]),
        .o_req_addr  (req_addr[a]),
        .o_req_len   (req_len[a]),
        .o_req_slot  (req_slot[a]),
        .i_rsp_valid (i_rd_rsp_valid && (rsp_array == ARRAY_W'(a))),
        .i_rsp_slot  (i_rd_rsp.tag[SLOT_IW-1:0]),
        .i_rsp_beat  (i_rd_rsp.beat[SUB_W-1:0]),
        .i_rsp_err   (i_rd_rsp.err),
        .i_rsp_data  (i_rd_rsp.data),
        .o_elem_valid(elem_valid[a]),
        .i_elem_ready(elem_take[a]),
        .o_elem      (elem[a]),
        .o_elem_err  (elem_err[a]),
        .i_check     ((a != VAL_ARRAY) && array_used[a]),
        .i_limit     ((a != VAL_ARRAY) ? i_cfg.extent[a % MAX_ORDER] : '0),
        .o_bad_valid (bad_valid[a]),
        .o_bad_nnz   (bad_nnz[a])
    );
  end

  // ---------------------------------------------------------------------------
  // Request arbitration, round robin over the arrays
  // ---------------------------------------------------------------------------
  logic      [N_ARRAYS-1:0] grant;
  logic      [ ARRAY_W-1:0] grant_index;
  logic                     grant_valid;
  logic                     req_load;
  logic                     req_out_valid_r;
  dsk_mreq_t                req_out_r;

  dsk_arb_rr #(
      .N(N_ARRAYS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (req_valid),
      .i_advance(req_load),
      .o_grant  (grant),
      .o_index  (grant_index),
      .o_valid  (grant_valid)
  );

  assign req_load = grant_valid && (!req_out_valid_r || i_rd_req_ready);
  assign req_take = req_load ? grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      req_out_valid_r <= 1'b0;
    end else if (req_load) begin
      req_out_valid_r <= 1'b1;
    end else if (i_rd_req_ready) begin
      req_out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_out_r.addr <= req_addr[grant_index];
      req_out_r.len  <= req_len[grant_index];
      req_out_r.tag  <= TAG_W'({grant_index, req_slot[grant_index]});
    end
  end

  assign o_rd_req_valid = req_out_valid_r;
  assign o_rd_req       = req_out_r;

  // ---------------------------------------------------------------------------
  // Join, one nonzero from every used array
  // ---------------------------------------------------------------------------
  logic [    NNZ_W-1:0] remaining_r;
  logic [    NNZ_W-1:0] seq_r;
  logic                 all_valid;
  logic                 any_err;
  logic                 join_fire;
  logic                 err_hit;
  logic [OUT_CNT_W-1:0] out_count;
  logic [          3:0] in_flight;
  logic                 credit_ok;
  logic                 out_ready;

  assign all_valid = &(elem_valid | ~array_used);
  assign any_err = |(elem_err & array_used & elem_valid);
  assign credit_ok = (OUT_CNT_W'(out_count) + OUT_CNT_W'(in_flight)) < OUT_CNT_W'(OUT_DEPTH);
  assign join_fire = all_valid && !any_err && (remaining_r != '0) && credit_ok
                     && !i_stop && !err_r && !err_hit;
  assign elem_take = join_fire ? array_used : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      remaining_r <= '0;
      seq_r       <= '0;
    end else if (i_job_start) begin
      remaining_r <= i_cfg.nnz;
      seq_r       <= '0;
    end else if (join_fire) begin
      remaining_r <= remaining_r - 1'b1;
      seq_r       <= seq_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline valids and side data
  // ---------------------------------------------------------------------------
  logic [PIPE_DEPTH-1:0]            valid_r;
  logic [PIPE_DEPTH-1:0][VAL_W-1:0] value_r;
  logic [PIPE_DEPTH-1:0][NNZ_W-1:0] seq_pipe_r;
  logic [PIPE_DEPTH-1:0]            last_r;
  logic [ MAX_ORDER-1:0][IDX_W-1:0] idx_r;
  logic [ MAX_ORDER-1:0]            out_of_range_r;
  logic [ MAX_ORDER-1:0]            out_of_range;

  always_comb begin
    in_flight = '0;
    for (int s = 0; s < PIPE_DEPTH; s++) begin
      in_flight = in_flight + 4'(valid_r[s]);
    end
  end

  // range check against the extents of the used modes
  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_range
    assign out_of_range[m] = (3'(m) < i_cfg.order) && (idx_r[m] >= i_cfg.extent[m]);
  end

  assign err_hit = valid_r[1] && (out_of_range_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_job_start) begin
      valid_r <= '0;
    end else begin
      valid_r[0] <= join_fire;
      valid_r[1] <= valid_r[0] && !err_hit;
      valid_r[2] <= valid_r[1] && !err_hit;
      for (int s = 3; s < PIPE_DEPTH; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (join_fire) begin
      for (int m = 0; m < MAX_ORDER; m++) begin
        idx_r[m] <= elem[m];
      end
      value_r[0]    <= elem[VAL_ARRAY];
      seq_pipe_r[0] <= seq_r;
      last_r[0]     <= (remaining_r == NNZ_W'(1));
    end
    out_of_range_r <= out_of_range;
    for (int s = 1; s < PIPE_DEPTH; s++) begin
      value_r[s]    <= value_r[s-1];
      seq_pipe_r[s] <= seq_pipe_r[s-1];
      last_r[s]     <= last_r[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Error report, first out-of-range index only
  // ---------------------------------------------------------------------------
  // Every index is reported on arrival. A nonzero joins no earlier than
  // three cycles after its beat arrives, the cycle of the arrival report,
  // and is checked again two cycles after the join, when err_r is already
  // set. The second check only drops the nonzero (a_range_on_arrival).
  logic             arrive_hit;
  logic [      2:0] arrive_mode;
  logic [NNZ_W-1:0] arrive_nnz;

  always_comb begin
    arrive_hit  = 1'b0;
    arrive_mode = '0;
    arrive_nnz  = '0;
    for (int m = MAX_ORDER - 1; m >= 0; m--) begin
      if (bad_valid[m]) begin
        arrive_hit  = 1'b1;
        arrive_mode = 3'(m);
        arrive_nnz  = bad_nnz[m];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_job_start) begin
      err_r       <= 1'b0;
      o_err_valid <= 1'b0;
      o_err_mode  <= '0;
      o_err_nnz   <= '0;
    end else begin
      o_err_valid <= arrive_hit && !err_r;
      if (arrive_hit && !err_r) begin
        err_r      <= 1'b1;
        o_err_mode <= arrive_mode;
        o_err_nnz  <= arrive_nnz;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Keys: products in stages 1 to 3, sums in stages 4 to 6
  // ---------------------------------------------------------------------------
  logic [MAX_ORDER-1:0][KEY_W-1:0] product;
  logic [MAX_ORDER-1:0][KEY_W-1:0] cterm;
  logic [MAX_ORDER-1:0][KEY_W-1:0] oterm;
  logic [    KEY_W-1:0]            ckey_r;
  logic [    KEY_W-1:0]            okey_r;

  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_mul
    dsk_coord_mul u_mul (
        .i_clk    (i_clk),
        .i_idx    (idx_r[m]),
        .i_place  (i_cfg.place[m]),
        .o_product(product[m])
    );

    assign cterm[m] = i_cfg.cmask[m] ? product[m] : '0;
    assign oterm[m] = (!i_cfg.cmask[m] && (3'(m) < i_cfg.order)) ? product[m] : '0;
  end

  dsk_coord_sum u_ckey (
      .i_clk (i_clk),
      .i_term(cterm),
      .o_sum (ckey_r)
  );

  dsk_coord_sum u_okey (
      .i_clk (i_clk),
      .i_term(oterm),
      .o_sum (okey_r)
  );

  // ---------------------------------------------------------------------------
  // Output queue, space reserved at the join
  // ---------------------------------------------------------------------------
  dsk_nz_t nz_push;

  assign nz_push.ckey  = ckey_r;
  assign nz_push.okey  = okey_r;
  assign nz_push.value = value_r[PIPE_DEPTH-1];
  assign nz_push.seq   = seq_pipe_r[PIPE_DEPTH-1];
  assign nz_push.last  = last_r[PIPE_DEPTH-1];

  dsk_fifo #(
      .WIDTH($bits(dsk_nz_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush || i_job_start),
      .i_push_valid(valid_r[PIPE_DEPTH-1]),
      .o_push_ready(out_ready),
      .i_push_data (nz_push),
      .o_pop_valid (o_nz_valid),
      .i_pop_ready (i_nz_ready),
      .o_pop_data  (o_nz),
      .o_count     (out_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    valid_r[PIPE_DEPTH-1] |-> out_ready);
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_rd_req_valid && !i_rd_req_ready) |=> (o_rd_req_valid && $stable(
      o_rd_req
  )));
  a_rsp_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_rsp_valid |-> (32'(rsp_array) < N_ARRAYS));
  a_rsp_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_rsp_valid |-> (32'(i_rd_rsp.beat) < REQ_BEATS));
  a_err_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid |=> !o_err_valid);
  a_range_on_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_job_start)
    err_hit |-> err_r);
  a_no_req_after_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (err_r && !o_rd_req_valid) |=> !o_rd_req_valid);
  a_nz_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_nz_valid && !i_nz_ready) |=> o_nz_valid);
  initial begin
    assert (ARRAY_W + SLOT_IW <= TAG_W)
    else $error("dsk_coord tag too narrow");
  end
`endif

endmodule
