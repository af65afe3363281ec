// =============================================================================
// dsk_rowcache_walk.sv : window key copies and allocation walk
// =============================================================================

module dsk_rowcache_walk
  import dsk_pkg::*;
  import dsk_rowcache_pkg::*;
#(
    parameter int unsigned WINDOW_NNZ = 2048,
    parameter int unsigned AQ_DEPTH   = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // key intake, KEY_LANES keys from an even id
    input logic                            i_load_valid,
    input logic                            i_load_start,
    input logic                            i_load_wpar,
    input logic [     ID_W-1:0]            i_load_key_id,
    input logic [KEY_LANES-1:0]            i_load_lane_valid,
    input logic [KEY_LANES-1:0][KEY_W-1:0] i_load_ckey,

    // window table state
    input logic [1:0]            i_live,
    input logic [1:0][CNT_W-1:0] i_loaded,
    input logic [1:0]            i_all_assigned,

    // keys towards slot assignment, in key-id order
    output logic       o_asg_valid,
    input  logic       i_asg_ready,
    output rc_assign_t o_asg,

    // tag probe ahead of the walk, and the next key id to probe per parity
    output logic                        o_probe_valid,
    output rc_assign_t                  o_probe,
    output logic       [1:0][CNT_W-1:0] o_probe_next
);

  localparam int unsigned LANE_W = $clog2(KEY_LANES);
  localparam int unsigned BANK_DEPTH = 2 * WINDOW_NNZ / KEY_LANES;
  localparam int unsigned BA_W = $clog2(BANK_DEPTH);
  localparam int unsigned AQ_CNT_W = $clog2(AQ_DEPTH + 1);

  function automatic logic [BA_W-1:0] entry(input logic wpar, input logic [ID_W-1:0] key_id);
    return {wpar, (BA_W - 1)'(key_id >> LANE_W)};
  endfunction

  // ---------------------------------------------------------------------------
  // Walk order
  // ---------------------------------------------------------------------------
  // The older window walks first. The younger walks only once the older has
  // a slot for every key, so the oldest window never waits on a younger one.
  logic [         1:0][CNT_W-1:0] walk_r;
  logic                           old_r;
  logic [         1:0]            can_walk;
  logic                           walk_par;
  logic [   CNT_W-1:0]            walk_id;
  logic                           rd_go;
  logic                           rd_valid_r;
  logic                           rd_wpar_r;
  logic [    ID_W-1:0]            rd_key_id_r;
  logic [AQ_CNT_W-1:0]            aq_count;
  logic                           aq_push_ready;

  for (genvar p = 0; p < 2; p++) begin : g_can
    assign can_walk[p] = i_live[p] && (walk_r[p] < i_loaded[p])
                         && ((old_r == 1'(p)) || i_all_assigned[1-p]);
  end

  assign walk_par = can_walk[1];
  assign walk_id  = walk_r[walk_par];
  assign rd_go    = (|can_walk) && ((32'(aq_count) + 32'(rd_valid_r)) < AQ_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      walk_r     <= '0;
      old_r      <= 1'b0;
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= rd_go;
      if (rd_go) begin
        walk_r[walk_par] <= walk_id + 1'b1;
      end
      if (i_load_valid && i_load_start) begin
        walk_r[i_load_wpar] <= '0;
        old_r <= (i_live[!i_load_wpar] && !i_all_assigned[!i_load_wpar]) ? !i_load_wpar
                                                                           : i_load_wpar;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_go) begin
      rd_wpar_r   <= walk_par;
      rd_key_id_r <= ID_W'(walk_id);
    end
  end

  // ---------------------------------------------------------------------------
  // Probe order
  // ---------------------------------------------------------------------------
  // The probe reads keys that the walk has not read yet, in the one window
  // that no older window can still allocate ahead of: the older window, or
  // the younger once the older has a slot for every key. It uses the key
  // bank that the walk leaves free in the cycle, so it gets ahead only while
  // the walk waits. The older window's last tag write lands before the
  // probe's tag read, which follows the key read by two cycles.
  logic       [      1:0][CNT_W-1:0] probe_r;
  logic       [      1:0][CNT_W-1:0] probe_from;
  logic       [      1:0]            can_probe;
  logic                              probe_par;
  logic       [CNT_W-1:0]            probe_id;
  logic                              probe_go;
  logic                              probe_rd_r;
  logic                              probe_wpar_r;
  logic       [ ID_W-1:0]            probe_key_id_r;
  logic                              probe_valid_r;
  rc_assign_t                        probe_out_r;

  for (genvar p = 0; p < 2; p++) begin : g_probe
    assign probe_from[p] = (probe_r[p] > walk_r[p]) ? probe_r[p] : walk_r[p];
    assign can_probe[p]  = i_live[p] && (probe_from[p] < i_loaded[p])
                           && ((old_r == 1'(p)) || i_all_assigned[1-p]);
  end

  assign probe_par = can_probe[old_r] ? old_r : !old_r;
  assign probe_id = probe_from[probe_par];
  assign probe_go  = can_probe[probe_par]
                     && !(rd_go && (walk_id[LANE_W-1:0] == probe_id[LANE_W-1:0]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      probe_r       <= '0;
      probe_rd_r    <= 1'b0;
      probe_valid_r <= 1'b0;
    end else begin
      probe_rd_r    <= probe_go;
      probe_valid_r <= probe_rd_r;
      if (probe_go) begin
        probe_r[probe_par] <= probe_id + 1'b1;
      end
      if (i_load_valid && i_load_start) begin
        probe_r[i_load_wpar] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (probe_go) begin
      probe_wpar_r   <= probe_par;
      probe_key_id_r <= ID_W'(probe_id);
    end
  end

  // ---------------------------------------------------------------------------
  // Key copies, one bank per lane
  // ---------------------------------------------------------------------------
  // Bank l holds the ids equal to l modulo KEY_LANES of both window parities.
  // The walk reads only ids below the registered load count, so a key is
  // read at the earliest one cycle after its write.
  logic [KEY_LANES-1:0][KEY_W-1:0] bank_rdata;

  for (genvar l = 0; l < KEY_LANES; l++) begin : g_bank
    logic walk_rd;
    logic probe_rd;

    assign walk_rd  = rd_go && (walk_id[LANE_W-1:0] == LANE_W'(l));
    assign probe_rd = probe_go && (probe_id[LANE_W-1:0] == LANE_W'(l));

    dsk_ram_1r1w #(
        .WIDTH(KEY_W),
        .DEPTH(BANK_DEPTH)
    ) u_ckey (
        .i_clk  (i_clk),
        .i_re   (walk_rd || probe_rd),
        .i_raddr(walk_rd ? entry(walk_par, ID_W'(walk_id)) : entry(probe_par, ID_W'(probe_id))),
        .o_rdata(bank_rdata[l]),
        .i_we   (i_load_valid && i_load_lane_valid[l]),
        .i_waddr(entry(i_load_wpar, i_load_key_id)),
        .i_wdata(i_load_ckey[l])
    );
  end

  // Probed key, registered ahead of the tag set fold
  always_ff @(posedge i_clk) begin
    if (probe_rd_r) begin
      probe_out_r.wpar   <= probe_wpar_r;
      probe_out_r.key_id <= probe_key_id_r;
      probe_out_r.ckey   <= bank_rdata[probe_key_id_r[LANE_W-1:0]];
    end
  end

  assign o_probe_valid = probe_valid_r;
  assign o_probe       = probe_out_r;
  assign o_probe_next  = probe_r;

  // ---------------------------------------------------------------------------
  // Keys waiting for a slot
  // ---------------------------------------------------------------------------
  rc_assign_t aq_in;

  assign aq_in.wpar   = rd_wpar_r;
  assign aq_in.key_id = rd_key_id_r;
  assign aq_in.ckey   = bank_rdata[rd_key_id_r[LANE_W-1:0]];

  dsk_fifo #(
      .WIDTH($bits(rc_assign_t)),
      .DEPTH(AQ_DEPTH)
  ) u_assign_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_clear),
      .i_push_valid(rd_valid_r),
      .o_push_ready(aq_push_ready),
      .i_push_data (aq_in),
      .o_pop_valid (o_asg_valid),
      .i_pop_ready (i_asg_ready),
      .o_pop_data  (o_asg),
      .o_count     (aq_count)
  );

`ifndef SYNTHESIS
  initial begin
    assert (KEY_LANES == (1 << LANE_W))
    else $error("dsk_rowcache_walk: KEY_LANES must be a power of two");
  end
  a_walk_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(can_walk));
  a_aq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) rd_valid_r |-> aq_push_ready);
  a_load_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid |-> (i_load_key_id[LANE_W-1:0] == '0));
  a_start_walked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (i_load_valid && i_load_start) |-> !can_walk[i_load_wpar]);
  a_probe_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    probe_go |-> ((probe_id >= walk_r[probe_par]) && !(rd_go && (walk_par == probe_par)
                                                       && (walk_id == probe_id))));
  a_walk_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (walk_r[0] <= i_loaded[0]) && (walk_r[1] <= i_loaded[1]));
`endif

endmodule
