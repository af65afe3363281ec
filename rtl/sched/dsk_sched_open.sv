// =============================================================================
// dsk_sched_open.sv : one cluster's row-open pipeline and index bank
// =============================================================================

module dsk_sched_open
  import dsk_pkg::*;
#(
    parameter  int unsigned CLUSTER    = 0,
    parameter  int unsigned ACC_LINES  = 512,
    parameter  int unsigned OPEN_LANES = 2,
    parameter  int unsigned LANE_DEPTH = 4,
    localparam int unsigned LOC_W      = 1 + $clog2(ACC_LINES / 4) + 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_clear,
    input logic i_stop,
    input logic i_buf_sel,

    // list entries to open
    input  logic              i_req_valid,
    input  logic              i_req_leave,
    input  logic              i_req_retry,
    input  logic              i_req_prefix,
    input  logic [SLOT_W-1:0] i_req_idx,
    output logic              o_req_ready,

    // this cluster's list port of dsk_part
    output logic                    o_list_rd_en,
    output dsk_list_rd_t            o_list_rd,
    input  logic         [ID_W-1:0] i_list_rd_data,

    // row table reads, one port per lane
    output logic [OPEN_LANES-1:0]            o_row_req,
    output logic [OPEN_LANES-1:0][ ID_W-1:0] o_row_addr,
    input  logic [OPEN_LANES-1:0]            i_row_grant,
    input  logic [OPEN_LANES-1:0][KEY_W-1:0] i_row_okey,
    input  logic [OPEN_LANES-1:0][ ID_W-1:0] i_row_tail,

    // index lookups go ahead only with room behind the install
    input  logic       i_issue_ok,
    input  logic [3:0] i_slot_avail,
    output logic       o_slot_wait,
    output logic [1:0] o_inflight,
    output logic       o_busy,

    // install stage, three cycles after the lookup
    output logic              o_inst_next,
    output logic              o_ev_valid,
    output logic              o_ev_leave,
    output logic              o_ev_retry,
    output logic              o_ev_prefix,
    output logic [SLOT_W-1:0] o_ev_idx,
    output logic [ KEY_W-1:0] o_ev_okey,
    output logic [  ID_W-1:0] o_ev_tail,
    output logic              o_ev_hit,
    output logic [SLOT_W-1:0] o_ev_hit_slot,
    output logic [ LOC_W-1:0] o_ev_hit_loc,
    output logic              o_ev_room,
    output logic [ LOC_W-1:0] o_ev_free_loc,

    // index updates from the install
    input logic              i_ins_en,
    input logic [ LOC_W-1:0] i_ins_loc,
    input logic [SLOT_W-1:0] i_ins_slot,
    input logic              i_del_en,
    input logic [ LOC_W-1:0] i_del_loc,

    // resident-row directory
    input  logic             i_dir_en,
    input  logic [KEY_W-1:0] i_dir_okey,
    output logic             o_dir_hit
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned LANE_W = (OPEN_LANES > 1) ? $clog2(OPEN_LANES) : 1;
  localparam int unsigned LANE_CNT_W = $clog2(LANE_DEPTH + 1);
  localparam int unsigned LOOKUP_LAT = 3;

  typedef struct packed {
    logic              leave;
    logic              retry;
    logic              prefix;
    logic [SLOT_W-1:0] idx;
  } tag_t;

  typedef struct packed {
    tag_t            tag;
    logic [ID_W-1:0] row;
  } listed_t;

  typedef struct packed {
    tag_t             tag;
    logic [KEY_W-1:0] okey;
    logic [ID_W-1:0]  tail;
  } ready_t;

  // ---------------------------------------------------------------------------
  // List reads, each assigned to a lane with room for it
  // ---------------------------------------------------------------------------
  // A lane's count runs from the list read to the index lookup, so its
  // queues never fill.
  logic [ OPEN_LANES-1:0][LANE_CNT_W-1:0] lane_cnt_r;
  logic [ OPEN_LANES-1:0]                 lane_room;
  logic [     LANE_W-1:0]                 lane_next_r;
  logic [     LANE_W-1:0]                 lane_pick;
  logic                                   list_issue;
  logic [LIST_RD_LAT-1:0]                 lp_valid_r;
  tag_t [LIST_RD_LAT-1:0]                 lp_tag_r;
  logic [LIST_RD_LAT-1:0][    LANE_W-1:0] lp_lane_r;
  tag_t                                   req_tag;

  always_comb begin
    for (int l = 0; l < int'(OPEN_LANES); l++) begin
      lane_room[l] = (lane_cnt_r[l] < LANE_CNT_W'(LANE_DEPTH));
    end
    lane_pick = lane_next_r;
    if (!lane_room[lane_next_r]) begin
      for (int l = int'(OPEN_LANES) - 1; l >= 0; l--) begin
        if (lane_room[l]) begin
          lane_pick = LANE_W'(l);
        end
      end
    end
  end

  assign req_tag = '{
          leave: i_req_leave,
          retry: i_req_retry,
          prefix: i_req_prefix,
          idx: i_req_idx
      };

  assign o_req_ready = (|lane_room) && !i_stop;
  assign list_issue = i_req_valid && o_req_ready;
  assign o_list_rd_en = list_issue;
  assign o_list_rd.buf_sel = i_buf_sel;
  assign o_list_rd.leave = i_req_leave;
  assign o_list_rd.cluster = CL_W'(CLUSTER);
  assign o_list_rd.index = i_req_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lp_valid_r  <= '0;
      lane_next_r <= '0;
    end else begin
      lp_valid_r <= {lp_valid_r[LIST_RD_LAT-2:0], list_issue};
      if (list_issue) begin
        lane_next_r <= (lane_pick == LANE_W'(OPEN_LANES - 1)) ? '0 : lane_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lp_tag_r  <= {lp_tag_r[LIST_RD_LAT-2:0], req_tag};
    lp_lane_r <= {lp_lane_r[LIST_RD_LAT-2:0], lane_pick};
  end

  // ---------------------------------------------------------------------------
  // Lanes: row table read, then the okey and tail wait for the lookup
  // ---------------------------------------------------------------------------
  // Each queue is bypassed when empty, so an entry that wins its bank at
  // once costs no queue cycle.
  listed_t [OPEN_LANES-1:0]                 list_in;
  logic    [OPEN_LANES-1:0]                 list_in_valid;
  logic    [OPEN_LANES-1:0]                 lq_valid;
  listed_t [OPEN_LANES-1:0]                 lq_data;
  logic    [OPEN_LANES-1:0]                 lq_push;
  logic    [OPEN_LANES-1:0]                 lq_pop;
  logic    [OPEN_LANES-1:0]                 lq_ready;
  logic    [OPEN_LANES-1:0][LANE_CNT_W-1:0] lq_count;
  logic    [OPEN_LANES-1:0]                 row_head_valid;
  listed_t [OPEN_LANES-1:0]                 row_head;
  logic    [OPEN_LANES-1:0][WIN_RD_LAT-1:0] rp_valid_r;
  tag_t    [OPEN_LANES-1:0][WIN_RD_LAT-1:0] rp_tag_r;
  ready_t  [OPEN_LANES-1:0]                 ready_in;
  logic    [OPEN_LANES-1:0]                 ready_in_valid;
  logic    [OPEN_LANES-1:0]                 rq_valid;
  ready_t  [OPEN_LANES-1:0]                 rq_data;
  logic    [OPEN_LANES-1:0]                 rq_push;
  logic    [OPEN_LANES-1:0]                 rq_pop;
  logic    [OPEN_LANES-1:0]                 rq_ready;
  logic    [OPEN_LANES-1:0][LANE_CNT_W-1:0] rq_count;
  logic    [OPEN_LANES-1:0]                 look_head_valid;
  ready_t  [OPEN_LANES-1:0]                 look_head;
  logic    [OPEN_LANES-1:0]                 look_take;

  for (genvar l = 0; l < int'(OPEN_LANES); l++) begin : g_lane
    assign list_in_valid[l] = lp_valid_r[LIST_RD_LAT-1] && (lp_lane_r[LIST_RD_LAT-1] == LANE_W'(l));
    assign list_in[l] = '{tag: lp_tag_r[LIST_RD_LAT-1], row: i_list_rd_data};

    assign row_head_valid[l] = lq_valid[l] || list_in_valid[l];
    assign row_head[l] = lq_valid[l] ? lq_data[l] : list_in[l];
    assign o_row_req[l] = row_head_valid[l] && !i_stop;
    assign o_row_addr[l] = row_head[l].row;
    assign lq_pop[l] = i_row_grant[l] && lq_valid[l];
    assign lq_push[l] = list_in_valid[l] && (lq_valid[l] || !i_row_grant[l]);

    dsk_fifo #(
        .WIDTH($bits(listed_t)),
        .DEPTH(LANE_DEPTH)
    ) u_list_q (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_push_valid(lq_push[l]),
        .o_push_ready(lq_ready[l]),
        .i_push_data (list_in[l]),
        .o_pop_valid (lq_valid[l]),
        .i_pop_ready (lq_pop[l]),
        .o_pop_data  (lq_data[l]),
        .o_count     (lq_count[l])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        rp_valid_r[l] <= '0;
      end else begin
        rp_valid_r[l] <= {rp_valid_r[l][WIN_RD_LAT-2:0], i_row_grant[l]};
      end
    end

    always_ff @(posedge i_clk) begin
      rp_tag_r[l] <= {rp_tag_r[l][WIN_RD_LAT-2:0], row_head[l].tag};
    end

    assign ready_in_valid[l] = rp_valid_r[l][WIN_RD_LAT-1];
    assign ready_in[l] = '{
            tag: rp_tag_r[l][WIN_RD_LAT-1],
            okey: i_row_okey[l],
            tail: i_row_tail[l]
        };

    assign look_head_valid[l] = rq_valid[l] || ready_in_valid[l];
    assign look_head[l] = rq_valid[l] ? rq_data[l] : ready_in[l];
    assign rq_pop[l] = look_take[l] && rq_valid[l];
    assign rq_push[l] = ready_in_valid[l] && (rq_valid[l] || !look_take[l]);

    dsk_fifo #(
        .WIDTH($bits(ready_t)),
        .DEPTH(LANE_DEPTH)
    ) u_ready_q (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_push_valid(rq_push[l]),
        .o_push_ready(rq_ready[l]),
        .i_push_data (ready_in[l]),
        .o_pop_valid (rq_valid[l]),
        .i_pop_ready (rq_pop[l]),
        .o_pop_data  (rq_data[l]),
        .o_count     (rq_count[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Index lookup, one per cycle, lanes in turn
  // ---------------------------------------------------------------------------
  // A row after the list prefix will almost always miss, so its lookup waits
  // until a slot is on hand for it and for every such lookup in flight.
  // Without the wait a row that finds no slot is rejected and goes back
  // through its list read, which costs it about ten cycles.
  logic   [    LANE_W-1:0] look_next_r;
  logic   [    LANE_W-1:0] look_lane;
  logic                    look_any;
  logic                    look_issue;
  ready_t                  look_sel;
  logic   [  LOOKUP_LAT:1] st_valid_r;
  ready_t [  LOOKUP_LAT:1] st_r;
  logic   [  LOOKUP_LAT:1] st_need;
  logic   [           3:0] need_inflight;
  logic                    slot_ok;
  logic   [OPEN_LANES-1:0] look_elig;

  function automatic logic needs_slot(input logic leave, input logic prefix);
    return !leave && !prefix;
  endfunction

  always_comb begin
    need_inflight = '0;
    for (int s = 1; s <= int'(LOOKUP_LAT); s++) begin
      st_need[s]    = st_valid_r[s] && needs_slot(st_r[s].tag.leave, st_r[s].tag.prefix);
      need_inflight = need_inflight + 4'(st_need[s]);
    end
  end

  assign slot_ok = (i_slot_avail > need_inflight);

  always_comb begin
    for (int l = 0; l < int'(OPEN_LANES); l++) begin
      look_elig[l] = look_head_valid[l] &&
          (slot_ok || !needs_slot(look_head[l].tag.leave, look_head[l].tag.prefix));
    end
    look_lane = look_next_r;
    if (!look_elig[look_next_r]) begin
      for (int l = int'(OPEN_LANES) - 1; l >= 0; l--) begin
        if (look_elig[l]) begin
          look_lane = LANE_W'(l);
        end
      end
    end
  end

  assign look_any    = |look_elig;
  assign o_slot_wait = |(look_head_valid & ~look_elig);
  assign look_issue = look_any && i_issue_ok && !i_stop;
  assign look_sel   = look_head[look_lane];

  always_comb begin
    look_take = '0;
    if (look_issue) begin
      look_take[look_lane] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      st_valid_r  <= '0;
      look_next_r <= '0;
      lane_cnt_r  <= '0;
    end else begin
      st_valid_r <= {st_valid_r[LOOKUP_LAT-1:1], look_issue};
      if (look_issue) begin
        look_next_r <= (look_lane == LANE_W'(OPEN_LANES - 1)) ? '0 : look_lane + 1'b1;
      end
      for (int l = 0; l < int'(OPEN_LANES); l++) begin
        lane_cnt_r[l] <= lane_cnt_r[l] + LANE_CNT_W'(list_issue && (lane_pick == LANE_W'(l)))
                         - LANE_CNT_W'(look_take[l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    st_r[1] <= look_sel;
    for (int s = 2; s <= int'(LOOKUP_LAT); s++) begin
      st_r[s] <= st_r[s-1];
    end
  end

  dsk_sched_index #(
      .ACC_LINES(ACC_LINES)
  ) u_index (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_lk_en      (look_issue),
      .i_lk_okey    (look_sel.okey),
      .o_lk_hit     (o_ev_hit),
      .o_lk_slot    (o_ev_hit_slot),
      .o_lk_loc     (o_ev_hit_loc),
      .o_lk_room    (o_ev_room),
      .o_lk_free_loc(o_ev_free_loc),
      .i_ins_en     (i_ins_en),
      .i_ins_loc    (i_ins_loc),
      .i_ins_okey   (st_r[LOOKUP_LAT].okey),
      .i_ins_slot   (i_ins_slot),
      .i_del_en     (i_del_en),
      .i_del_loc    (i_del_loc),
      .i_dir_en     (i_dir_en),
      .i_dir_okey   (i_dir_okey),
      .o_dir_hit    (o_dir_hit)
  );

  // ---------------------------------------------------------------------------
  // Install stage
  // ---------------------------------------------------------------------------
  assign o_inst_next = st_valid_r[LOOKUP_LAT-1];
  assign o_ev_valid  = st_valid_r[LOOKUP_LAT];
  assign o_ev_leave  = st_r[LOOKUP_LAT].tag.leave;
  assign o_ev_retry  = st_r[LOOKUP_LAT].tag.retry;
  assign o_ev_prefix = st_r[LOOKUP_LAT].tag.prefix;
  assign o_ev_idx    = st_r[LOOKUP_LAT].tag.idx;
  assign o_ev_okey   = st_r[LOOKUP_LAT].okey;
  assign o_ev_tail   = st_r[LOOKUP_LAT].tail;

  always_comb begin
    o_inflight = '0;
    for (int s = 1; s <= int'(LOOKUP_LAT); s++) begin
      o_inflight = o_inflight + 2'(st_valid_r[s]);
    end
  end

  assign o_busy = (lane_cnt_r != '0) || (st_valid_r != '0);

  // Queue levels kept for the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic open_unused;
  assign open_unused = ^{lq_count, rq_count};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  for (genvar l = 0; l < int'(OPEN_LANES); l++) begin : g_check
    a_list_q_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) lq_push[l] |-> lq_ready[l]);
    a_ready_q_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) rq_push[l] |-> rq_ready[l]);
    a_lane_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      lane_cnt_r[l] <= LANE_CNT_W'(LANE_DEPTH));
    a_grant_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_row_grant[l] |-> o_row_req[l]);
  end
  a_issue_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    look_issue |-> i_issue_ok && !i_stop);
  a_list_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_stop |-> !o_list_rd_en);
  a_inflight_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    32'(o_inflight) <= LOOKUP_LAT);
`endif

endmodule
