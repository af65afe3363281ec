// =============================================================================
// dsk_part_left.sv : leftover pass over unplaced rows
// =============================================================================

module dsk_part_left
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    localparam int unsigned CL_IDX_W   = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1,
    localparam int unsigned WIN_IDX_W  = $clog2(WINDOW_NNZ),
    localparam int unsigned ROOM_W     = SLOT_W + 1,
    localparam int unsigned CAP_W      = 20
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // rows left unplaced by the load, in row order
    input  logic                 i_start,
    input  logic                 i_list_we,
    input  logic [WIN_IDX_W-1:0] i_list_row,
    output logic [    CNT_W-1:0] o_list_count,

    // phase
    input  logic i_enter,
    input  logic i_active,
    output logic o_done,

    // window constants and cluster state
    input logic [     CAP_W-1:0]             i_capload,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_room,
    input logic [    ROOM_W-1:0]             i_rows_cap,
    input logic [N_CLUSTERS-1:0][ CNT_W-1:0] i_load,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_count,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_used,

    // row info and placement reads
    output logic                 o_rd_en,
    output logic [WIN_IDX_W-1:0] o_rd_row,
    input  logic [    CNT_W-1:0] i_row_degree,
    input  logic                 i_row_carried,
    input  logic                 i_row_aff_valid,
    input  logic [ CL_IDX_W-1:0] i_row_aff,
    input  logic                 i_plc_valid,

    // placement
    output logic                 o_place_we,
    output logic [WIN_IDX_W-1:0] o_place_row,
    output logic [ CL_IDX_W-1:0] o_place_to,
    output logic [    CNT_W-1:0] o_place_degree,
    output logic                 o_place_carried,
    output logic                 o_place_aff_valid,
    output logic [ CL_IDX_W-1:0] o_place_aff
);

  // ---------------------------------------------------------------------------
  // Unplaced-row list
  // ---------------------------------------------------------------------------
  logic [    CNT_W-1:0] list_count_r;
  logic [    CNT_W-1:0] list_index_r;
  logic                 list_re;
  logic [WIN_IDX_W-1:0] list_rdata;

  dsk_ram_1r1w #(
      .WIDTH(WIN_IDX_W),
      .DEPTH(WINDOW_NNZ)
  ) u_list (
      .i_clk  (i_clk),
      .i_re   (list_re),
      .i_raddr(WIN_IDX_W'(list_index_r)),
      .o_rdata(list_rdata),
      .i_we   (i_list_we),
      .i_waddr(WIN_IDX_W'(list_count_r)),
      .i_wdata(i_list_row)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      list_count_r <= '0;
    end else if (i_list_we) begin
      list_count_r <= list_count_r + 1'b1;
    end
  end

  assign o_list_count = list_count_r;

  // ---------------------------------------------------------------------------
  // Target cluster
  // ---------------------------------------------------------------------------
  logic [N_CLUSTERS-1:0] left_fit;
  logic [N_CLUSTERS-1:0] left_capped;
  logic [N_CLUSTERS-1:0] left_free;
  logic [N_CLUSTERS-1:0] left_mask;
  logic                  left_pick_valid;
  logic [  CL_IDX_W-1:0] left_pick;

  always_comb begin
    for (int j = 0; j < int'(N_CLUSTERS); j++) begin
      logic use_room;
      use_room = !(i_row_carried && i_row_aff_valid && (i_row_aff == CL_IDX_W'(j)));
      left_fit[j] = (32'(i_used[j]) + 32'(use_room)) <= 32'(i_room[j]);
      left_capped[j] = left_fit[j] && ((32'(i_load[j]) + 32'(i_row_degree)) <= 32'(i_capload));
      left_free[j] = i_count[j] < i_rows_cap;
    end
    left_mask = (|left_capped) ? left_capped : ((|left_fit) ? left_fit : left_free);
  end

  dsk_part_argmin #(
      .N     (N_CLUSTERS),
      .LOAD_W(CNT_W)
  ) u_left_argmin (
      .i_load (i_load),
      .i_mask (left_mask),
      .o_valid(left_pick_valid),
      .o_index(left_pick)
  );

  // ---------------------------------------------------------------------------
  // Pipeline: list read, row read, decision, placement
  // ---------------------------------------------------------------------------
  // A row placed by the seed since the load passes in one cycle. An unplaced
  // row holds the entry behind it for one cycle, so the next decision sees
  // the counters after the placement.
  logic                 list_valid_r;
  logic                 hold_valid_r;
  logic [WIN_IDX_W-1:0] hold_row_r;
  logic                 row_valid;
  logic [WIN_IDX_W-1:0] row_id;
  logic                 data_valid_r;
  logic [WIN_IDX_W-1:0] data_row_r;
  logic                 decide;
  logic                 advance;
  logic                 commit_r;
  logic [WIN_IDX_W-1:0] commit_row_r;
  logic [ CL_IDX_W-1:0] target_r;
  logic [    CNT_W-1:0] degree_r;
  logic                 carried_r;
  logic                 aff_valid_r;
  logic [ CL_IDX_W-1:0] aff_r;

  assign row_valid = list_valid_r || hold_valid_r;
  assign row_id    = hold_valid_r ? hold_row_r : list_rdata;
  assign decide    = i_active && data_valid_r && !i_plc_valid;
  assign advance   = !decide;
  assign list_re   = i_active && advance && (list_index_r < list_count_r);
  assign o_rd_en   = i_active && advance && row_valid;
  assign o_rd_row  = row_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_enter) begin
      list_index_r <= '0;
      list_valid_r <= 1'b0;
      hold_valid_r <= 1'b0;
      data_valid_r <= 1'b0;
      commit_r     <= 1'b0;
    end else begin
      if (list_re) begin
        list_index_r <= list_index_r + 1'b1;
      end
      list_valid_r <= list_re;
      hold_valid_r <= i_active && row_valid && !advance;
      data_valid_r <= o_rd_en;
      commit_r     <= decide;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_valid && !advance) begin
      hold_row_r <= row_id;
    end
    data_row_r <= row_id;
    if (decide) begin
      commit_row_r <= data_row_r;
      target_r     <= left_pick;
      degree_r     <= i_row_degree;
      carried_r    <= i_row_carried;
      aff_valid_r  <= i_row_aff_valid;
      aff_r        <= i_row_aff;
    end
  end

  assign o_place_we = i_active && commit_r;
  assign o_place_row = commit_row_r;
  assign o_place_to = target_r;
  assign o_place_degree = degree_r;
  assign o_place_carried = carried_r;
  assign o_place_aff_valid = aff_valid_r;
  assign o_place_aff = aff_r;

  assign o_done = i_active && (list_index_r == list_count_r) && !row_valid && !data_valid_r
                  && !commit_r;

`ifndef SYNTHESIS
  a_left_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) decide |-> left_pick_valid);
  a_left_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) commit_r |-> !data_valid_r);
  a_list_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_list_we |-> (32'(list_count_r) < WINDOW_NNZ) && !i_active);
`endif

endmodule
