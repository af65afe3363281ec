// =============================================================================
// dsk_rowcache_keys.sv : banked per-window key tables and use counts
// =============================================================================

module dsk_rowcache_keys
  import dsk_pkg::*;
  import dsk_rowcache_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS  = 8,
    parameter  int unsigned WINDOW_NNZ  = 2048,
    parameter  int unsigned DEATH_DEPTH = 4,
    localparam int unsigned KEY_BANKS   = rc_key_banks(N_CLUSTERS),
    localparam int unsigned KB_W        = $clog2(KEY_BANKS),
    localparam int unsigned PER_WINDOW  = WINDOW_NNZ / KEY_BANKS,
    localparam int unsigned DEPTH       = 2 * PER_WINDOW,
    localparam int unsigned ENTRY_W     = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // key list, KEY_LANES consecutive ids from an even i_load_key_id
    input logic [KEY_LANES-1:0]            i_load_valid,
    input logic                            i_load_wpar,
    input logic [     ID_W-1:0]            i_load_key_id,
    input logic [KEY_LANES-1:0][CNT_W-1:0] i_load_degree,

    // slot assignment
    input logic                    i_set_valid,
    input logic                    i_set_wpar,
    input logic         [ID_W-1:0] i_set_key_id,
    input rc_slot_ref_t            i_set_slot,

    // translation
    input  logic        [N_CLUSTERS-1:0] i_xreq_valid,
    input  dsk_rc_req_t [N_CLUSTERS-1:0] i_xreq,
    output logic        [N_CLUSTERS-1:0] o_xreq_grant,
    output logic        [N_CLUSTERS-1:0] o_xlat_valid,
    output rc_xlat_t    [N_CLUSTERS-1:0] o_xlat,

    // use-count events
    input  logic      [N_CLUSTERS-1:0] i_evt_valid,
    input  rc_event_t [N_CLUSTERS-1:0] i_evt,
    output logic      [N_CLUSTERS-1:0] o_evt_grant,

    // rows with no use left in their window
    output logic      o_death_valid,
    input  logic      i_death_ready,
    output rc_death_t o_death,

    // count sweep
    input logic               i_sweep_valid,
    input logic [ENTRY_W-1:0] i_sweep_index
);

  localparam int unsigned CL_IDX_W = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1;
  localparam int unsigned DCNT_W = $clog2(DEATH_DEPTH + 1);

  function automatic logic [ENTRY_W-1:0] entry(input logic wpar, input logic [ID_W-1:0] key_id);
    return ENTRY_W'(wpar) * ENTRY_W'(PER_WINDOW) + ENTRY_W'(key_id >> KB_W);
  endfunction

  logic         [KEY_BANKS-1:0][N_CLUSTERS-1:0] xgrant;
  logic         [KEY_BANKS-1:0][N_CLUSTERS-1:0] egrant;
  logic         [KEY_BANKS-1:0]                 k1_valid_r;
  logic         [KEY_BANKS-1:0][  CL_IDX_W-1:0] k1_cluster_r;
  dsk_rc_req_t  [KEY_BANKS-1:0]                 k1_req_r;
  rc_slot_ref_t [KEY_BANKS-1:0]                 k1_slot;
  logic         [KEY_BANKS-1:0]                 death_valid;
  rc_death_t    [KEY_BANKS-1:0]                 death_head;
  logic         [KEY_BANKS-1:0]                 death_pop;

  // ---------------------------------------------------------------------------
  // Key list load, two cycles late, one pipe per lane
  // ---------------------------------------------------------------------------
  // Degree and count of a key share one RAM word, so the load and the count
  // write-back contend for one write port. The load is delayed two cycles
  // and a bank takes no event in the cycle before a load writes it. The
  // lanes of a beat hold consecutive ids, so they load different banks.
  logic         [KEY_LANES-1:0]                 ld1_valid_r;
  logic         [KEY_LANES-1:0][      KB_W-1:0] ld1_bank_r;
  logic         [KEY_LANES-1:0][   ENTRY_W-1:0] ld1_entry_r;
  logic         [KEY_LANES-1:0][     CNT_W-1:0] ld1_degree_r;
  logic         [KEY_LANES-1:0]                 ld2_valid_r;
  logic         [KEY_LANES-1:0][      KB_W-1:0] ld2_bank_r;
  logic         [KEY_LANES-1:0][   ENTRY_W-1:0] ld2_entry_r;
  logic         [KEY_LANES-1:0][     CNT_W-1:0] ld2_degree_r;
  logic         [KEY_LANES-1:0][      ID_W-1:0] load_id;

  always_comb begin
    for (int l = 0; l < int'(KEY_LANES); l++) begin
      load_id[l] = i_load_key_id | ID_W'(l);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ld1_valid_r <= '0;
      ld2_valid_r <= '0;
    end else begin
      ld1_valid_r <= i_load_valid;
      ld2_valid_r <= ld1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < int'(KEY_LANES); l++) begin
      if (i_load_valid[l]) begin
        ld1_bank_r[l]   <= load_id[l][KB_W-1:0];
        ld1_entry_r[l]  <= entry(i_load_wpar, load_id[l]);
        ld1_degree_r[l] <= i_load_degree[l];
      end
      if (ld1_valid_r[l]) begin
        ld2_bank_r[l]   <= ld1_bank_r[l];
        ld2_entry_r[l]  <= ld1_entry_r[l];
        ld2_degree_r[l] <= ld1_degree_r[l];
      end
    end
  end

  for (genvar b = 0; b < KEY_BANKS; b++) begin : g_bank

    // -------------------------------------------------------------------------
    // Slot references
    // -------------------------------------------------------------------------
    logic        [N_CLUSTERS-1:0] xreq_bank;
    logic        [N_CLUSTERS-1:0] xpick;
    logic        [  CL_IDX_W-1:0] xindex;
    logic                         xany;
    dsk_rc_req_t                  xsel;

    for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_xreq
      assign xreq_bank[c] = i_xreq_valid[c] && (i_xreq[c].key_id[KB_W-1:0] == KB_W'(b));
    end

    dsk_arb_rr #(
        .N(N_CLUSTERS)
    ) u_xarb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (xreq_bank),
        .i_advance(1'b1),
        .o_grant  (xpick),
        .o_index  (xindex),
        .o_valid  (xany)
    );

    assign xgrant[b] = xpick;
    assign xsel      = i_xreq[xindex];

    dsk_ram_1r1w #(
        .WIDTH($bits(rc_slot_ref_t)),
        .DEPTH(DEPTH)
    ) u_slot_ram (
        .i_clk  (i_clk),
        .i_re   (xany),
        .i_raddr(entry(xsel.wpar, xsel.key_id)),
        .o_rdata(k1_slot[b]),
        .i_we   (i_set_valid && (i_set_key_id[KB_W-1:0] == KB_W'(b))),
        .i_waddr(entry(i_set_wpar, i_set_key_id)),
        .i_wdata(i_set_slot)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        k1_valid_r[b] <= 1'b0;
      end else begin
        k1_valid_r[b] <= xany;
      end
    end

    always_ff @(posedge i_clk) begin
      if (xany) begin
        k1_cluster_r[b] <= xindex;
        k1_req_r[b]     <= xsel;
      end
    end

    // -------------------------------------------------------------------------
    // Use counts
    // -------------------------------------------------------------------------
    logic      [N_CLUSTERS-1:0] ereq_bank;
    logic      [N_CLUSTERS-1:0] epick;
    logic      [  CL_IDX_W-1:0] eindex;
    logic                       eany;
    logic                       eroom;
    rc_event_t                  esel;
    logic                       e1_valid_r;
    rc_death_t                  e1_death_r;
    logic      [   ENTRY_W-1:0] e1_entry_r;
    logic                       load_next;
    logic                       load_here;
    logic      [   2*CNT_W-1:0] use_rdata;
    logic      [     CNT_W-1:0] degree;
    logic      [     CNT_W-1:0] count_ram;
    logic      [     CNT_W-1:0] count;
    logic      [     CNT_W-1:0] count_new;
    logic                       dead;
    logic                       fwd_valid_r;
    logic      [   ENTRY_W-1:0] fwd_entry_r;
    logic      [     CNT_W-1:0] fwd_count_r;
    logic                       cnt_we;
    logic      [   ENTRY_W-1:0] cnt_waddr;
    logic      [     CNT_W-1:0] cnt_wdata;
    logic      [   2*CNT_W-1:0] use_wdata;
    logic                       dfifo_ready;
    logic      [    DCNT_W-1:0] dfifo_count;
    rc_death_t                  death_in;

    logic      [ KEY_LANES-1:0] load_next_lane;
    logic      [ KEY_LANES-1:0] load_here_lane;
    logic      [   ENTRY_W-1:0] load_entry;
    logic      [     CNT_W-1:0] load_degree;

    always_comb begin
      load_entry  = '0;
      load_degree = '0;
      for (int l = 0; l < int'(KEY_LANES); l++) begin
        load_next_lane[l] = ld1_valid_r[l] && (ld1_bank_r[l] == KB_W'(b));
        load_here_lane[l] = ld2_valid_r[l] && (ld2_bank_r[l] == KB_W'(b));
        if (load_here_lane[l]) begin
          load_entry  = ld2_entry_r[l];
          load_degree = ld2_degree_r[l];
        end
      end
    end

    assign load_next = |load_next_lane;
    assign load_here = |load_here_lane;

    for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_ereq
      assign ereq_bank[c] = i_evt_valid[c] && eroom && !load_next
                            && (i_evt[c].key_id[KB_W-1:0] == KB_W'(b));
    end

    // leave room for the event in the second stage
    assign eroom = (DCNT_W'(dfifo_count) + DCNT_W'(e1_valid_r)) < DCNT_W'(DEATH_DEPTH);

    dsk_arb_rr #(
        .N(N_CLUSTERS)
    ) u_earb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (ereq_bank),
        .i_advance(1'b1),
        .o_grant  (epick),
        .o_index  (eindex),
        .o_valid  (eany)
    );

    assign egrant[b] = epick;
    assign esel      = i_evt[eindex];

    // degree in the upper half, count in the lower
    dsk_ram_1r1w #(
        .WIDTH(2 * CNT_W),
        .DEPTH(DEPTH)
    ) u_use_ram (
        .i_clk  (i_clk),
        .i_re   (eany),
        .i_raddr(entry(esel.wpar, esel.key_id)),
        .o_rdata(use_rdata),
        .i_we   (cnt_we),
        .i_waddr(cnt_waddr),
        .i_wdata(use_wdata)
    );

    assign degree    = use_rdata[CNT_W+:CNT_W];
    assign count_ram = use_rdata[0+:CNT_W];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        e1_valid_r <= 1'b0;
      end else begin
        e1_valid_r <= eany;
      end
    end

    always_ff @(posedge i_clk) begin
      if (eany) begin
        e1_death_r <= '{wpar: esel.wpar, base: esel.base};
        e1_entry_r <= entry(esel.wpar, esel.key_id);
      end
    end

    // The count read in the cycle of the previous write is stale, so the
    // previous write is forwarded.
    assign count     = (fwd_valid_r && (fwd_entry_r == e1_entry_r)) ? fwd_count_r : count_ram;
    assign count_new = count + 1'b1;
    assign dead      = (count_new == degree);

    // a load starts the count at zero, a death returns it to zero
    assign cnt_we    = i_sweep_valid || load_here || e1_valid_r;
    assign cnt_wdata = (i_sweep_valid || load_here || dead) ? '0 : count_new;

    always_comb begin
      if (i_sweep_valid) begin
        cnt_waddr = i_sweep_index;
        use_wdata = '0;
      end else if (load_here) begin
        cnt_waddr = load_entry;
        use_wdata = {load_degree, cnt_wdata};
      end else begin
        cnt_waddr = e1_entry_r;
        use_wdata = {degree, cnt_wdata};
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        fwd_valid_r <= 1'b0;
      end else begin
        fwd_valid_r <= e1_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (e1_valid_r) begin
        fwd_entry_r <= e1_entry_r;
        fwd_count_r <= cnt_wdata;
      end
    end

    assign death_in = e1_death_r;

    dsk_fifo #(
        .WIDTH($bits(rc_death_t)),
        .DEPTH(DEATH_DEPTH)
    ) u_death_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_push_valid(e1_valid_r && dead),
        .o_push_ready(dfifo_ready),
        .i_push_data (death_in),
        .o_pop_valid (death_valid[b]),
        .i_pop_ready (death_pop[b]),
        .o_pop_data  (death_head[b]),
        .o_count     (dfifo_count)
    );

`ifndef SYNTHESIS
    a_death_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (e1_valid_r && dead) |-> dfifo_ready);
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) e1_valid_r |-> (count < degree));
    a_no_sweep_events :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_valid |-> !e1_valid_r);
    a_load_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) load_here |-> !e1_valid_r);
    a_load_one_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(load_here_lane));
`endif

  end : g_bank

  // ---------------------------------------------------------------------------
  // Grants and translated results per cluster
  // ---------------------------------------------------------------------------
  always_comb begin
    o_xreq_grant = '0;
    o_evt_grant  = '0;
    o_xlat_valid = '0;
    for (int c = 0; c < N_CLUSTERS; c++) begin
      o_xlat[c] = '0;
    end
    for (int b = 0; b < KEY_BANKS; b++) begin
      o_xreq_grant = o_xreq_grant | xgrant[b];
      o_evt_grant  = o_evt_grant | egrant[b];
      if (k1_valid_r[b]) begin
        o_xlat_valid[k1_cluster_r[b]]    = 1'b1;
        o_xlat[k1_cluster_r[b]].wpar     = k1_req_r[b].wpar;
        o_xlat[k1_cluster_r[b]].key_id   = k1_req_r[b].key_id;
        o_xlat[k1_cluster_r[b]].beat     = k1_req_r[b].line;
        o_xlat[k1_cluster_r[b]].last_use = k1_req_r[b].last_use;
        o_xlat[k1_cluster_r[b]].slot     = k1_slot[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Deaths towards the slot manager
  // ---------------------------------------------------------------------------
  logic [KEY_BANKS-1:0] dpick;
  logic [     KB_W-1:0] dindex;
  logic                 dany;

  dsk_arb_rr #(
      .N(KEY_BANKS)
  ) u_darb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (death_valid),
      .i_advance(i_death_ready),
      .o_grant  (dpick),
      .o_index  (dindex),
      .o_valid  (dany)
  );

  assign o_death_valid = dany;
  assign o_death       = death_head[dindex];
  assign death_pop     = i_death_ready ? dpick : '0;

`ifndef SYNTHESIS
  initial begin
    assert (KEY_BANKS == (1 << KB_W))
    else $error("dsk_rowcache_keys: the key banks must be a power of two");
    assert (PER_WINDOW * KEY_BANKS == WINDOW_NNZ)
    else $error("dsk_rowcache_keys: WINDOW_NNZ must be a multiple of the key banks");
  end
  a_load_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|i_load_valid) |-> (i_load_key_id[$clog2(
      KEY_LANES
  )-1:0] == '0));
  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_check
    logic [KEY_BANKS-1:0] xgrant_cluster;
    for (genvar b = 0; b < KEY_BANKS; b++) begin : g_bank_bit
      assign xgrant_cluster[b] = xgrant[b][c];
    end
    a_xgrant_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(xgrant_cluster));
  end
`endif

endmodule
