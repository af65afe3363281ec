// =============================================================================
// dsk_part_intake.sv : window intake and build engine sequence
// =============================================================================

module dsk_part_intake
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter int unsigned WINDOW_NNZ = 2048
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,
    input logic i_flush,

    // closed window in
    input  logic                i_win_valid,
    output logic                o_win_ready,
    input  dsk_win_info_t       i_win,
    input  logic          [1:0] i_fill_pending,

    // window held for the lanes
    output logic          o_intake,
    output logic          o_next_valid,
    output dsk_win_info_t o_next_win,
    output logic          o_next_built,
    output logic          o_next_scattered,
    input  logic          i_win_take,

    // build engine
    output logic o_build_start,
    output logic o_scatter_start,
    input  logic i_build_done,
    input  logic i_scatter_done,
    output logic o_lane_built,
    output logic o_lane_scattered,

    // lanes and tap, for the buffer checks
    input logic i_lanes_active,
    input logic i_lane_buf,
    input logic i_tap_valid,
    input logic i_tap_buf
);

  typedef enum logic [1:0] {
    ENGINE_IDLE    = 2'd0,
    ENGINE_BUILD   = 2'd1,
    ENGINE_SCATTER = 2'd2
  } engine_state_e;

  engine_state_e engine_r;
  logic          engine_enter_r;
  dsk_win_info_t next_win_r;
  logic          next_valid_r;
  logic          intake;

  // A closed window is taken as soon as the build engine is free, also
  // while the lanes still refine the window before it, and waits there,
  // built and scattered, until the lanes are handed over. It is taken once
  // its last tap record has reached the arrays.
  assign o_win_ready = i_rst_n && !next_valid_r && (engine_r == ENGINE_IDLE) && !i_stop
                       && !i_flush && !i_fill_pending[i_win.buf_sel];
  assign intake = i_win_valid && o_win_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      engine_r       <= ENGINE_IDLE;
      engine_enter_r <= 1'b0;
      next_valid_r   <= 1'b0;
    end else begin
      engine_enter_r <= 1'b0;
      if (intake) begin
        next_valid_r <= 1'b1;
      end else if (i_win_take) begin
        next_valid_r <= 1'b0;
      end
      unique case (engine_r)
        ENGINE_IDLE: begin
          if (intake) begin
            engine_r       <= ENGINE_BUILD;
            engine_enter_r <= 1'b1;
          end
        end
        ENGINE_BUILD: begin
          if (!engine_enter_r && i_build_done) begin
            engine_r       <= ENGINE_SCATTER;
            engine_enter_r <= 1'b1;
          end
        end
        ENGINE_SCATTER: begin
          if (!engine_enter_r && i_scatter_done) begin
            engine_r <= ENGINE_IDLE;
          end
        end
        default: engine_r <= ENGINE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (intake) begin
      next_win_r <= i_win;
    end
  end

  assign o_intake         = intake;
  assign o_next_valid     = next_valid_r;
  assign o_next_win       = next_win_r;
  assign o_next_built     = next_valid_r && (engine_r != ENGINE_BUILD);
  assign o_next_scattered = next_valid_r && (engine_r == ENGINE_IDLE);
  assign o_build_start    = engine_enter_r && (engine_r == ENGINE_BUILD);
  assign o_scatter_start  = engine_enter_r && (engine_r == ENGINE_SCATTER);

  // While no newer window waits, the engine works on the lanes' own window.
  assign o_lane_built     = next_valid_r || (engine_r != ENGINE_BUILD);
  assign o_lane_scattered = next_valid_r || (engine_r == ENGINE_IDLE);

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_win_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    intake |-> ((32'(i_win.nrows) <= WINDOW_NNZ) && (i_win.nrows != '0)
                  && (i_win.nnz != '0) && (32'(i_win.nnz) <= WINDOW_NNZ)));
  a_tap_next_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_tap_valid && next_valid_r) |-> (i_tap_buf != next_win_r.buf_sel));
  // The engine builds the lanes' own window or a newer one in the other
  // buffer, never the buffer that the lanes refine.
  a_engine_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ((engine_r != ENGINE_IDLE) && next_valid_r && i_lanes_active)
    |-> (next_win_r.buf_sel != i_lane_buf));
`endif

endmodule
