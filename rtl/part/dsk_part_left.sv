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

    // phase
    input  logic i_enter,
    input  logic i_active,
    output logic o_done,

    // window constants and cluster state
    input logic [     CNT_W-1:0]             i_nrows,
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

  typedef enum logic [1:0] {
    LO_ISSUE,
    LO_DATA,
    LO_COMMIT
  } left_e;

  left_e                  left_r;
  logic  [     CNT_W-1:0] left_row_r;
  logic  [N_CLUSTERS-1:0] left_fit;
  logic  [N_CLUSTERS-1:0] left_capped;
  logic  [N_CLUSTERS-1:0] left_free;
  logic  [N_CLUSTERS-1:0] left_mask;
  logic                   left_pick_valid;
  logic  [  CL_IDX_W-1:0] left_pick;
  logic  [  CL_IDX_W-1:0] left_target_r;
  logic  [     CNT_W-1:0] left_degree_r;
  logic                   left_carried_r;
  logic                   left_aff_valid_r;
  logic  [  CL_IDX_W-1:0] left_aff_r;
  logic                   left_last;

  // ---------------------------------------------------------------------------
  // Target cluster
  // ---------------------------------------------------------------------------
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

  assign left_last = (left_row_r + 1'b1) == i_nrows;

  // ---------------------------------------------------------------------------
  // Reads and placement
  // ---------------------------------------------------------------------------
  assign o_rd_en = i_active
                   && ((left_r == LO_ISSUE) || ((left_r == LO_DATA) && i_plc_valid && !left_last)
                       || ((left_r == LO_COMMIT) && !left_last));
  assign o_rd_row = WIN_IDX_W'((left_r == LO_ISSUE) ? left_row_r : left_row_r + 1'b1);

  assign o_place_we = i_active && (left_r == LO_COMMIT);
  assign o_place_row = WIN_IDX_W'(left_row_r);
  assign o_place_to = left_target_r;
  assign o_place_degree = left_degree_r;
  assign o_place_carried = left_carried_r;
  assign o_place_aff_valid = left_aff_valid_r;
  assign o_place_aff = left_aff_r;

  assign o_done = i_active && (left_last && (((left_r == LO_DATA) && i_plc_valid)
                                             || (left_r == LO_COMMIT)));

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      left_r     <= LO_ISSUE;
      left_row_r <= '0;
    end else if (i_enter) begin
      left_r     <= LO_ISSUE;
      left_row_r <= '0;
    end else if (i_active) begin
      unique case (left_r)
        LO_ISSUE: left_r <= LO_DATA;
        LO_DATA: begin
          if (!i_plc_valid) begin
            left_r           <= LO_COMMIT;
            left_target_r    <= left_pick;
            left_degree_r    <= i_row_degree;
            left_carried_r   <= i_row_carried;
            left_aff_valid_r <= i_row_aff_valid;
            left_aff_r       <= i_row_aff;
          end else if (!left_last) begin
            left_row_r <= left_row_r + 1'b1;
          end
        end
        LO_COMMIT: begin
          if (!left_last) begin
            left_r     <= LO_DATA;
            left_row_r <= left_row_r + 1'b1;
          end
        end
        default:  left_r <= LO_ISSUE;
      endcase
    end
  end

`ifndef SYNTHESIS
  a_left_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_active && (left_r == LO_DATA) && !i_plc_valid) |-> left_pick_valid);
`endif

endmodule
