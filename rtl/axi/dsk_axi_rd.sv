// =============================================================================
// dsk_axi_rd.sv : read streams, ID pool and response routing
// =============================================================================

module dsk_axi_rd
  import dsk_pkg::*;
  import dsk_axi_pkg::*;
#(
    parameter  int unsigned N_IDS       = 64,
    parameter  int unsigned ROW_MIN_IDS = 32,
    localparam int unsigned POOL_W      = $clog2(N_IDS),
    localparam int unsigned USE_W       = $clog2(N_IDS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,
    input logic i_flush,

    // clients
    input  logic      [N_RD_STREAMS-1:0] i_req_valid,
    output logic      [N_RD_STREAMS-1:0] o_req_ready,
    input  dsk_mreq_t [N_RD_STREAMS-1:0] i_req,
    output logic      [N_RD_STREAMS-1:0] o_rsp_valid,
    output dsk_rrsp_t                    o_rsp,

    // error event and state
    output logic              o_err_valid,
    output logic [       1:0] o_err_stream,
    output logic [       1:0] o_err_resp,
    output logic [ADDR_W-1:0] o_err_addr,
    output logic              o_outstanding,
    output logic              o_pending,

    // AXI read channels
    output logic                o_arvalid,
    input  logic                i_arready,
    output logic [AXI_ID_W-1:0] o_arid,
    output logic [  ADDR_W-1:0] o_araddr,
    output logic [   LEN_W-1:0] o_arlen,
    input  logic                i_rvalid,
    output logic                o_rready,
    input  logic [AXI_ID_W-1:0] i_rid,
    input  logic [  LINE_W-1:0] i_rdata,
    input  logic [         1:0] i_rresp,
    input  logic                i_rlast
);

  // ---------------------------------------------------------------------------
  // ID budget
  // ---------------------------------------------------------------------------
  // Every stream has a reserve that the others can never take, and a quota.
  // The row stream's reserve is ROW_MIN_IDS. Builds with too few IDs for that
  // (the formal size) keep one ID for each of the other streams instead.
  localparam int unsigned RES_ROW = (N_IDS >= ROW_MIN_IDS + 4) ? ROW_MIN_IDS : N_IDS - 3;
  localparam int unsigned SHARED_IDS = N_IDS - RES_ROW;
  localparam int unsigned RES_DESC = 1;
  localparam int unsigned RES_COORD = (SHARED_IDS >= 8) ? SHARED_IDS / 4 : 1;
  localparam int unsigned RES_MERGE = RES_COORD;
  localparam int unsigned Q_COORD = SHARED_IDS - RES_DESC - RES_MERGE;
  localparam int unsigned Q_ROW = N_IDS - RES_DESC - RES_COORD - RES_MERGE;
  localparam int unsigned Q_MERGE = SHARED_IDS - RES_DESC - RES_COORD;
  localparam int unsigned DESC_ROOM = N_IDS - RES_COORD - RES_ROW - RES_MERGE;
  localparam int unsigned Q_DESC = (DESC_ROOM >= 2) ? 2 : 1;

  localparam logic [N_RD_STREAMS-1:0][USE_W-1:0] RESERVE = {
    USE_W'(RES_MERGE), USE_W'(RES_ROW), USE_W'(RES_COORD), USE_W'(RES_DESC)
  };
  localparam logic [N_RD_STREAMS-1:0][USE_W-1:0] QUOTA = {
    USE_W'(Q_MERGE), USE_W'(Q_ROW), USE_W'(Q_COORD), USE_W'(Q_DESC)
  };

  localparam int unsigned REQ_W = $bits(dsk_mreq_t);
  localparam int unsigned AR_W = POOL_W + ADDR_W + LEN_W;

  typedef struct packed {
    logic [POOL_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
  } ar_t;

  // ---------------------------------------------------------------------------
  // Request intake
  // ---------------------------------------------------------------------------
  logic           [N_RD_STREAMS-1:0]             in_ready;
  logic           [N_RD_STREAMS-1:0]             in_valid;
  dsk_mreq_t      [N_RD_STREAMS-1:0]             in_req;
  logic           [N_RD_STREAMS-1:0]             in_pop;
  logic           [N_RD_STREAMS-1:0]             in_load;
  logic                                          hold;

  logic           [N_RD_STREAMS-1:0]             cur_valid_r;
  dsk_axi_parts_t [N_RD_STREAMS-1:0]             cur_r;
  logic           [N_RD_STREAMS-1:0]             cur_second_r;
  logic           [N_RD_STREAMS-1:0][POOL_W-1:0] cur_id0_r;
  logic           [N_RD_STREAMS-1:0]             cur_open0_r;
  logic           [N_RD_STREAMS-1:0]             cur_done;
  logic           [N_RD_STREAMS-1:0]             cur_split;

  logic                                          r_valid_r;
  logic           [      POOL_W-1:0]             r_id;
  logic                                          r_last_r;
  logic                                          r_free;

  for (genvar s = 0; s < N_RD_STREAMS; s++) begin : g_in
    dsk_skid #(
        .WIDTH(REQ_W)
    ) u_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(i_req_valid[s]),
        .o_ready(in_ready[s]),
        .i_data (i_req[s]),
        .o_valid(in_valid[s]),
        .i_ready(in_pop[s]),
        .o_data (in_req[s])
    );
  end

  // Stop falls in the flush cycle, so the flush also holds issue: a request
  // still in a register must not leave while it is being cleared.
  assign hold        = i_stop || i_flush;

  // Under stop the intake keeps draining and drops what it takes, because
  // only the flush that follows can clear a request that may not issue.
  assign o_req_ready = in_ready & {N_RD_STREAMS{i_rst_n}};
  assign in_pop      = in_valid & ((~cur_valid_r | cur_done) | {N_RD_STREAMS{hold}});
  assign in_load     = in_pop & {N_RD_STREAMS{!hold}};

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  logic           [        N_RD_STREAMS-1:0][USE_W-1:0] used_r;
  logic           [        N_RD_STREAMS-1:0][USE_W-1:0] deficit;
  logic           [        N_RD_STREAMS-1:0][  USE_W:0] others;
  logic           [                 USE_W:0]            deficit_sum;
  logic           [               USE_W-1:0]            pool_used;
  logic           [                 USE_W:0]            pool_free;
  logic           [        N_RD_STREAMS-1:0]            quota_ok;
  logic           [        N_RD_STREAMS-1:0]            quota_ok_2;
  logic           [        N_RD_STREAMS-1:0]            room_1_r;
  logic           [        N_RD_STREAMS-1:0]            room_2_r;
  logic                                                 granted_r;
  logic           [        N_RD_STREAMS-1:0]            budget_ok;
  logic           [        N_RD_STREAMS-1:0]            eligible;
  logic           [        N_RD_STREAMS-1:0]            grant_raw;
  logic           [        N_RD_STREAMS-1:0]            grant;
  logic           [$clog2(N_RD_STREAMS)-1:0]            grant_index;
  logic                                                 grant_any;
  logic                                                 pool_avail;
  logic           [              POOL_W-1:0]            new_id;
  logic                                                 ar_ready;
  dsk_axi_parts_t                                       sel;
  logic                                                 sel_second;
  ar_t                                                  ar_push;
  logic           [               LEN_W-1:0]            sel_offset;
  logic                                                 sel_open0;

  always_comb begin
    deficit_sum = '0;
    for (int s = 0; s < N_RD_STREAMS; s++) begin
      deficit[s]  = (used_r[s] < RESERVE[s]) ? (RESERVE[s] - used_r[s]) : '0;
      deficit_sum = deficit_sum + (USE_W + 1)'(deficit[s]);
    end
    for (int s = 0; s < N_RD_STREAMS; s++) begin
      others[s] = deficit_sum - (USE_W + 1)'(deficit[s]);
    end
  end

  assign pool_free = (USE_W + 1)'(N_IDS) - (USE_W + 1)'(pool_used);

  for (genvar s = 0; s < N_RD_STREAMS; s++) begin : g_quota
    assign quota_ok[s] = (used_r[s] < QUOTA[s]) && (pool_free > others[s]);
    assign quota_ok_2[s] = ((32'(used_r[s]) + 1) < QUOTA[s])
                           && (32'(pool_free) > (32'(others[s]) + 1));
  end

  // The budget is registered to keep its adders off the grant path. Room for
  // two IDs a cycle ago leaves room for one after any single grant, and room
  // for one is still there when nothing was granted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_1_r  <= '0;
      room_2_r  <= '0;
      granted_r <= 1'b0;
    end else begin
      room_1_r  <= quota_ok;
      room_2_r  <= quota_ok_2;
      granted_r <= |grant;
    end
  end

  assign budget_ok = room_2_r | (room_1_r & {N_RD_STREAMS{!granted_r}});
  assign eligible  = cur_valid_r & budget_ok & {N_RD_STREAMS{!hold}};

  dsk_arb_fixed #(
      .N(N_RD_STREAMS)
  ) u_arb (
      .i_req  (eligible),
      .o_grant(grant_raw),
      .o_index(grant_index),
      .o_valid(grant_any)
  );

  always_comb begin
    for (int s = 0; s < N_RD_STREAMS; s++) begin
      cur_split[s] = cur_r[s].split;
    end
  end

  assign grant = grant_raw & {N_RD_STREAMS{grant_any && pool_avail && ar_ready}};
  assign cur_done = grant & (cur_second_r | ~cur_split);

  assign sel = cur_r[grant_index];
  assign sel_second = cur_second_r[grant_index];
  assign sel_offset = sel_second ? (sel.len0 + 1'b1) : '0;

  // Part 0 may finish in the cycle that part 1 issues.
  assign sel_open0 = cur_open0_r[grant_index]
                     && !(r_valid_r && r_last_r && (r_id == cur_id0_r[grant_index]));

  always_comb begin
    ar_push.id   = new_id;
    ar_push.addr = sel_second ? sel.addr1 : sel.addr0;
    ar_push.len  = sel_second ? sel.len1 : sel.len0;
  end

  // ---------------------------------------------------------------------------
  // ID pool
  // ---------------------------------------------------------------------------
  dsk_freelist #(
      .N(N_IDS)
  ) u_pool (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_avail  (pool_avail),
      .o_id     (new_id),
      .i_take   (|grant),
      .i_free   (r_free),
      .i_free_id(r_id),
      .o_used   (pool_used)
  );

  // ---------------------------------------------------------------------------
  // AR output
  // ---------------------------------------------------------------------------
  ar_t ar_out;

  dsk_skid #(
      .WIDTH(AR_W)
  ) u_ar (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(|grant),
      .o_ready(ar_ready),
      .i_data (ar_push),
      .o_valid(o_arvalid),
      .i_ready(i_arready),
      .o_data (ar_out)
  );

  assign o_arid   = AXI_ID_W'(ar_out.id);
  assign o_araddr = ar_out.addr;
  assign o_arlen  = ar_out.len;

  // ---------------------------------------------------------------------------
  // Per-ID table
  // ---------------------------------------------------------------------------
  logic [   N_IDS-1:0][       1:0] tab_stream_r;
  logic [   N_IDS-1:0][ TAG_W-1:0] tab_tag_r;
  logic [   N_IDS-1:0][ LEN_W-1:0] tab_offset_r;
  logic [   N_IDS-1:0][ LEN_W-1:0] tab_count_r;
  logic [   N_IDS-1:0][POOL_W-1:0] tab_partner_r;
  logic [   N_IDS-1:0]             tab_open_r;
  logic [   N_IDS-1:0]             tab_linked_r;

  logic [  LINE_W-1:0]             r_data_r;
  logic [         1:0]             r_resp_r;
  logic [AXI_ID_W-1:0]             r_id_r;
  logic [         1:0]             r_stream;
  logic                            r_open;
  logic                            r_linked;
  logic [  POOL_W-1:0]             r_partner;

  assign r_id      = POOL_W'(r_id_r);
  assign r_stream  = tab_stream_r[r_id];
  assign r_open    = tab_open_r[r_id];
  assign r_linked  = tab_linked_r[r_id];
  assign r_partner = tab_partner_r[r_id];
  assign r_free    = r_valid_r && r_last_r;

  // allocation and completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tab_count_r  <= '0;
      tab_open_r   <= '0;
      tab_linked_r <= '0;
    end else begin
      if (r_valid_r) begin
        tab_count_r[r_id] <= r_last_r ? '0 : (tab_count_r[r_id] + 1'b1);
        if (r_last_r && r_open && r_linked) begin
          tab_open_r[r_partner] <= 1'b0;
        end
      end
      if (|grant) begin
        tab_count_r[new_id] <= '0;
        if (!sel.split) begin
          tab_open_r[new_id]   <= 1'b0;
          tab_linked_r[new_id] <= 1'b0;
        end else if (!sel_second) begin
          tab_open_r[new_id]   <= 1'b1;
          tab_linked_r[new_id] <= 1'b0;
        end else begin
          tab_open_r[new_id]   <= sel_open0;
          tab_linked_r[new_id] <= sel_open0;
          if (sel_open0) begin
            tab_linked_r[cur_id0_r[grant_index]] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (|grant) begin
      tab_stream_r[new_id]  <= grant_index;
      tab_tag_r[new_id]     <= sel.tag;
      tab_offset_r[new_id]  <= sel_offset;
      tab_partner_r[new_id] <= cur_id0_r[grant_index];
      if (sel_second && sel_open0) begin
        tab_partner_r[cur_id0_r[grant_index]] <= new_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Current request per stream
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < N_RD_STREAMS; s++) begin : g_cur
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        cur_valid_r[s]  <= 1'b0;
        cur_second_r[s] <= 1'b0;
        cur_open0_r[s]  <= 1'b0;
      end else begin
        if (in_load[s]) begin
          cur_valid_r[s]  <= 1'b1;
          cur_second_r[s] <= 1'b0;
        end else if (cur_done[s]) begin
          cur_valid_r[s] <= 1'b0;
        end else if (grant[s]) begin
          cur_second_r[s] <= 1'b1;
        end
        if (grant[s] && !cur_second_r[s]) begin
          cur_open0_r[s] <= 1'b1;
        end else if (r_free && (r_id == cur_id0_r[s])) begin
          cur_open0_r[s] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (in_load[s]) begin
        cur_r[s] <= split_request(in_req[s]);
      end
      if (grant[s] && !cur_second_r[s]) begin
        cur_id0_r[s] <= new_id;
      end
    end
  end

  // stream usage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      for (int s = 0; s < N_RD_STREAMS; s++) begin
        used_r[s] <= used_r[s] + USE_W'(grant[s]) - USE_W'(r_free && (r_stream == 2'(s)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  logic      [N_RD_STREAMS-1:0] rsp_valid_r;
  dsk_rrsp_t                    rsp_r;

  // Responses are never refused, so ready follows reset directly and is
  // already high in the first cycle after it.
  assign o_rready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r   <= 1'b0;
      rsp_valid_r <= '0;
    end else begin
      r_valid_r   <= i_rvalid && o_rready;
      rsp_valid_r <= '0;
      if (r_valid_r) begin
        rsp_valid_r[r_stream] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    r_id_r     <= i_rid;
    r_data_r   <= i_rdata;
    r_resp_r   <= i_rresp;
    r_last_r   <= i_rlast;
    rsp_r.tag  <= tab_tag_r[r_id];
    rsp_r.beat <= tab_offset_r[r_id] + tab_count_r[r_id];
    rsp_r.last <= r_last_r && !r_open;
    rsp_r.err  <= r_resp_r[1];
    rsp_r.data <= r_data_r;
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp       = rsp_r;

  // ---------------------------------------------------------------------------
  // Error address
  // ---------------------------------------------------------------------------
  logic       err_valid_r;
  logic [1:0] err_stream_r;
  logic [1:0] err_resp_r;

  dsk_ram_1r1w #(
      .WIDTH(ADDR_W),
      .DEPTH(N_IDS)
  ) u_addr (
      .i_clk  (i_clk),
      .i_re   (r_valid_r && r_resp_r[1]),
      .i_raddr(r_id),
      .o_rdata(o_err_addr),
      .i_we   (|grant),
      .i_waddr(new_id),
      .i_wdata(ar_push.addr)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= r_valid_r && r_resp_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    err_stream_r <= r_stream;
    err_resp_r   <= r_resp_r;
  end

  assign o_err_valid   = err_valid_r;
  assign o_err_stream  = err_stream_r;
  assign o_err_resp    = err_resp_r;
  assign o_outstanding = (pool_used != '0);
  assign o_pending     = |{cur_valid_r, in_valid};

`ifndef SYNTHESIS
  initial begin
    assert (N_IDS <= (1 << AXI_ID_W) && N_IDS == (1 << POOL_W))
    else $error("dsk_axi_rd: N_IDS must be a power of two within the AXI ID width");
    assert (N_IDS >= 4)
    else $error("dsk_axi_rd: at least four IDs are needed");
    assert (RES_ROW == ROW_MIN_IDS)
    else $warning("dsk_axi_rd: row reserve cut to %0d IDs", RES_ROW);
  end
  for (genvar s = 0; s < N_RD_STREAMS; s++) begin : g_check
    a_req_align :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid[s] |-> (in_req[s].addr[5:0] == '0));
  end
  a_rid_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid_r |-> (u_pool.busy_r[r_id] && (32'(r_id_r) < N_IDS)));
  a_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (used_r[0] <= QUOTA[0]) && (used_r[1] <= QUOTA[1])
    && (used_r[2] <= QUOTA[2]) && (used_r[3] <= QUOTA[3]));
  a_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_free >= deficit_sum);
  a_grant_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~quota_ok) == '0);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_no_issue_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold |-> (grant == '0));
  a_rsp_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rsp_valid_r));
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_arvalid && !i_arready) |=> (o_arvalid && $stable(
      ar_out
  )));
`endif

endmodule
