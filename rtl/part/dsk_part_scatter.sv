// =============================================================================
// dsk_part_scatter.sv : start table and run array of one vertex kind
// =============================================================================

module dsk_part_scatter
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    localparam int unsigned NB         = $clog2(N_CLUSTERS),
    localparam int unsigned WORDS      = WINDOW_NNZ / N_CLUSTERS,
    localparam int unsigned WADDR_W    = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // start table writes from the prefix pass
    input logic [N_CLUSTERS-1:0]           i_start_we,
    input logic [   WADDR_W-1:0]           i_start_waddr,
    input logic [N_CLUSTERS-1:0][ID_W-1:0] i_start_wdata,

    // one record word per lane
    input  logic                            i_valid,
    input  logic [N_CLUSTERS-1:0]           i_lane_valid,
    input  logic [N_CLUSTERS-1:0][ID_W-1:0] i_vertex,
    input  logic [N_CLUSTERS-1:0][ID_W-1:0] i_rank,
    input  logic [N_CLUSTERS-1:0][ID_W-1:0] i_other,
    output logic                            o_take_next,
    output logic                            o_idle,

    // run reads of the passes, one group per cycle
    input  logic                           i_run_rd_en,
    input  logic          [   WADDR_W-1:0] i_run_rd_addr,
    output dsk_part_run_t [N_CLUSTERS-1:0] o_run_rd_data
);

  localparam int unsigned N = N_CLUSTERS;

  // A record waits in its lane queue, so a conflict holds back only its own
  // lane and a new record word is taken while older records still wait.
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QCNT_W = QPTR_W + 1;

  // ---------------------------------------------------------------------------
  // Lane queues
  // ---------------------------------------------------------------------------
  logic [N-1:0][QUEUE_DEPTH-1:0][ID_W-1:0] queue_vertex_r;
  logic [N-1:0][QUEUE_DEPTH-1:0][ID_W-1:0] queue_rank_r;
  logic [N-1:0][QUEUE_DEPTH-1:0][ID_W-1:0] queue_other_r;
  logic [N-1:0][     QPTR_W-1:0]           queue_head_r;
  logic [N-1:0][     QPTR_W-1:0]           queue_tail_r;
  logic [N-1:0][     QCNT_W-1:0]           queue_count_r;
  logic [N-1:0]                            push;
  logic [N-1:0]                            lane_free;
  logic [N-1:0]                            req_valid;
  logic [N-1:0][       ID_W-1:0]           req_vertex;
  logic [N-1:0][       ID_W-1:0]           req_rank;
  logic [N-1:0][       ID_W-1:0]           req_other;
  logic [N-1:0]                            look_grant;

  always_comb begin
    o_take_next = 1'b1;
    for (int l = 0; l < int'(N); l++) begin
      push[l]       = i_valid && i_lane_valid[l];
      req_valid[l]  = (queue_count_r[l] != '0) && lane_free[l];
      req_vertex[l] = queue_vertex_r[l][queue_head_r[l]];
      req_rank[l]   = queue_rank_r[l][queue_head_r[l]];
      req_other[l]  = queue_other_r[l][queue_head_r[l]];
      if ((32'(queue_count_r[l]) + 32'(push[l])) >= QUEUE_DEPTH) begin
        o_take_next = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      for (int l = 0; l < int'(N); l++) begin
        if (push[l]) begin
          queue_tail_r[l] <= queue_tail_r[l] + 1'b1;
        end
        if (look_grant[l]) begin
          queue_head_r[l] <= queue_head_r[l] + 1'b1;
        end
        queue_count_r[l] <= queue_count_r[l] + QCNT_W'(push[l]) - QCNT_W'(look_grant[l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < int'(N); l++) begin
      if (push[l]) begin
        queue_vertex_r[l][queue_tail_r[l]] <= i_vertex[l];
        queue_rank_r[l][queue_tail_r[l]]   <= i_rank[l];
        queue_other_r[l][queue_tail_r[l]]  <= i_other[l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage: pending writes first, then the lookups that return now
  // ---------------------------------------------------------------------------
  // A lane looks up only while no write of its own waits, which keeps the
  // run-bank grants out of the lookup path. A lookup in flight and the
  // one before it can then both miss their banks, so a lane has two
  // pending slots.
  localparam int unsigned PEND = 2;

  logic          [N-1:0]                        flight_r;
  logic          [N-1:0][   ID_W-1:0]           flight_vertex_r;
  logic          [N-1:0][   ID_W-1:0]           flight_rank_r;
  logic          [N-1:0][   ID_W-1:0]           flight_other_r;
  logic          [N-1:0][   ID_W-1:0]           start_rdata;
  logic          [N-1:0][   ID_W-1:0]           flight_pos;
  logic          [N-1:0][   PEND-1:0]           wr_pend_r;
  logic          [N-1:0][   PEND-1:0][ID_W-1:0] wr_pos_r;
  dsk_part_run_t [N-1:0][   PEND-1:0]           wr_entry_r;
  logic          [N-1:0][   PEND-1:0]           wr_grant_old;
  logic          [N-1:0]                        wr_grant_new;
  logic          [N-1:0]                        run_we;
  logic          [N-1:0][WADDR_W-1:0]           run_waddr;
  dsk_part_run_t [N-1:0]                        run_wdata;

  always_comb begin
    for (int l = 0; l < int'(N); l++) begin
      flight_pos[l] = start_rdata[NB'(flight_vertex_r[l])] + flight_rank_r[l];
    end
  end

  // Lane priority rotates every cycle. With a fixed order the last lane
  // would lose most conflicts, and every record word waits for its queue.
  logic [NB-1:0] first_lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      first_lane_r <= '0;
    end else begin
      first_lane_r <= first_lane_r + 1'b1;
    end
  end

  always_comb begin
    wr_grant_old = '0;
    wr_grant_new = '0;
    run_we       = '0;
    run_waddr    = '0;
    run_wdata    = '0;
    for (int b = 0; b < int'(N); b++) begin
      for (int p = 0; p < int'(PEND); p++) begin
        for (int k = 0; k < int'(N); k++) begin
          logic [NB-1:0] l;
          l = NB'(k) + first_lane_r;
          if (!run_we[b] && wr_pend_r[l][p] && (NB'(wr_pos_r[l][p]) == NB'(b))) begin
            run_we[b]          = 1'b1;
            run_waddr[b]       = WADDR_W'(wr_pos_r[l][p] >> NB);
            run_wdata[b]       = wr_entry_r[l][p];
            wr_grant_old[l][p] = 1'b1;
          end
        end
      end
      for (int k = 0; k < int'(N); k++) begin
        logic [NB-1:0] l;
        l = NB'(k) + first_lane_r;
        if (!run_we[b] && flight_r[l] && (NB'(flight_pos[l]) == NB'(b))) begin
          run_we[b]           = 1'b1;
          run_waddr[b]        = WADDR_W'(flight_pos[l] >> NB);
          run_wdata[b].vertex = flight_vertex_r[l];
          run_wdata[b].other  = flight_other_r[l];
          wr_grant_new[l]     = 1'b1;
        end
      end
    end
  end

  // Pending slots after this cycle, in age order
  logic          [N-1:0][PEND-1:0]           pend_nxt;
  logic          [N-1:0][PEND-1:0][ID_W-1:0] pos_nxt;
  dsk_part_run_t [N-1:0][PEND-1:0]           entry_nxt;
  logic          [N-1:0]                     keep_old0;
  logic          [N-1:0]                     keep_old1;
  logic          [N-1:0]                     keep_new;

  always_comb begin
    for (int l = 0; l < int'(N); l++) begin
      dsk_part_run_t flight_entry;
      flight_entry.vertex = flight_vertex_r[l];
      flight_entry.other = flight_other_r[l];
      keep_old0[l] = wr_pend_r[l][0] && !wr_grant_old[l][0];
      keep_old1[l] = wr_pend_r[l][1] && !wr_grant_old[l][1];
      keep_new[l] = flight_r[l] && !wr_grant_new[l];
      lane_free[l] = (wr_pend_r[l] == '0);

      pend_nxt[l][0] = keep_old0[l] || keep_old1[l] || keep_new[l];
      pos_nxt[l][0]       = keep_old0[l] ? wr_pos_r[l][0] : (keep_old1[l] ? wr_pos_r[l][1]
                                                                        : flight_pos[l]);
      entry_nxt[l][0]     = keep_old0[l] ? wr_entry_r[l][0] : (keep_old1[l] ? wr_entry_r[l][1]
                                                                            : flight_entry);
      pend_nxt[l][1]      = (keep_old0[l] && keep_old1[l])
                            || ((keep_old0[l] || keep_old1[l]) && keep_new[l]);
      pos_nxt[l][1] = (keep_old0[l] && keep_old1[l]) ? wr_pos_r[l][1] : flight_pos[l];
      entry_nxt[l][1] = (keep_old0[l] && keep_old1[l]) ? wr_entry_r[l][1] : flight_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup grants, one start entry per bank, shared by equal vertices
  // ---------------------------------------------------------------------------
  logic [N-1:0]              start_re;
  logic [N-1:0][WADDR_W-1:0] start_raddr;

  always_comb begin
    look_grant  = '0;
    start_re    = '0;
    start_raddr = '0;
    for (int b = 0; b < int'(N); b++) begin
      for (int k = 0; k < int'(N); k++) begin
        logic [NB-1:0] l;
        l = NB'(k) + first_lane_r;
        if (!start_re[b] && req_valid[l] && (NB'(req_vertex[l]) == NB'(b))) begin
          start_re[b]    = 1'b1;
          start_raddr[b] = WADDR_W'(req_vertex[l] >> NB);
        end
      end
      for (int l = 0; l < int'(N); l++) begin
        if (start_re[b] && req_valid[l] && (NB'(req_vertex[l]) == NB'(b))
            && (WADDR_W'(req_vertex[l] >> NB) == start_raddr[b])) begin
          look_grant[l] = 1'b1;
        end
      end
    end
  end

  assign o_idle = (queue_count_r == '0) && (flight_r == '0) && (wr_pend_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      flight_r  <= '0;
      wr_pend_r <= '0;
    end else begin
      flight_r  <= look_grant;
      wr_pend_r <= pend_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    flight_vertex_r <= req_vertex;
    flight_rank_r   <= req_rank;
    flight_other_r  <= req_other;
    wr_pos_r        <= pos_nxt;
    wr_entry_r      <= entry_nxt;
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < int'(N); b++) begin : g_bank
    dsk_ram_1r1w #(
        .WIDTH(ID_W),
        .DEPTH(WORDS)
    ) u_start (
        .i_clk  (i_clk),
        .i_re   (start_re[b]),
        .i_raddr(start_raddr[b]),
        .o_rdata(start_rdata[b]),
        .i_we   (i_start_we[b]),
        .i_waddr(i_start_waddr),
        .i_wdata(i_start_wdata[b])
    );

    dsk_ram_1r1w #(
        .WIDTH($bits(dsk_part_run_t)),
        .DEPTH(WORDS)
    ) u_run (
        .i_clk  (i_clk),
        .i_re   (i_run_rd_en),
        .i_raddr(i_run_rd_addr),
        .o_rdata(o_run_rd_data[b]),
        .i_we   (run_we[b]),
        .i_waddr(run_waddr[b]),
        .i_wdata(run_wdata[b])
    );
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < int'(N); l++) begin : g_lane_assert
    a_pend_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(keep_old0[l] && keep_old1[l] && keep_new[l]));
    a_pend_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      wr_pend_r[l][1] |-> wr_pend_r[l][0]);
    a_lookup_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      look_grant[l] |-> (wr_pend_r[l] == '0));
    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      push[l] |-> (32'(queue_count_r[l]) < QUEUE_DEPTH));
    a_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      queue_count_r[l] <= QCNT_W'(QUEUE_DEPTH));
    a_pos_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      flight_r[l] |-> (32'(flight_pos[l]) < WINDOW_NNZ));
  end
`endif

endmodule
