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
    input  logic          [1:0] i_fill_next,

    // window held for the lanes
    output logic          o_load,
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
  engine_state_e engine_nxt;
  logic          engine_enter_r;
  logic          engine_enter_nxt;
  dsk_win_info_t next_win_r;
  logic          next_valid_r;
  logic          next_valid_nxt;
  logic          ready_r;
  logic          ready_nxt;
  logic          intake;
  logic          load;

  // A closed window is taken as soon as the build engine is free, also
  // while the lanes still refine the window before it, and waits there,
  // built and scattered, until the lanes are handed over. It is taken once
  // its last tap record has reached the arrays.
  assign o_win_ready = i_rst_n && ready_r && !i_stop && !i_flush;
  assign intake      = i_win_valid && o_win_ready;

  // The window fields are loaded whenever a window meets a free engine,
  // also under reset, stop or flush, so that the wide load enable stays
  // off the path from those inputs to o_win_ready. Nothing reads them
  // before the window is taken.
  assign load        = i_win_valid && ready_r;

  // engine and waiting window
  always_comb begin
    engine_nxt       = engine_r;
    engine_enter_nxt = 1'b0;
    next_valid_nxt   = next_valid_r;
    if (intake) begin
      next_valid_nxt = 1'b1;
    end else if (i_win_take) begin
      next_valid_nxt = 1'b0;
    end
    unique case (engine_r)
      ENGINE_IDLE: begin
        if (intake) begin
          engine_nxt       = ENGINE_BUILD;
          engine_enter_nxt = 1'b1;
        end
      end
      ENGINE_BUILD: begin
        if (!engine_enter_r && i_build_done) begin
          engine_nxt       = ENGINE_SCATTER;
          engine_enter_nxt = 1'b1;
        end
      end
      ENGINE_SCATTER: begin
        if (!engine_enter_r && i_scatter_done) begin
          engine_nxt = ENGINE_IDLE;
        end
      end
      default: engine_nxt = ENGINE_IDLE;
    endcase
  end

  // The ready of the next cycle is decided here, so that it leaves a flop.
  // An offered window stays offered and unchanged until it is taken, and no
  // record of its buffer reaches the tap while it is offered, so the
  // records still on their way next cycle are those of this cycle's tap and
  // first two stages. Before a window is offered its buffer is not known,
  // and the records of both buffers count.
  always_comb begin
    ready_nxt = !next_valid_nxt && (engine_nxt == ENGINE_IDLE);
    if (i_win_valid) begin
      ready_nxt = ready_nxt && !i_fill_next[i_win.buf_sel];
    end else begin
      ready_nxt = ready_nxt && !(|i_fill_next);
    end
  end

  // Ready resets high, because reset leaves the engine idle and the fill
  // stages empty.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_r       <= ENGINE_IDLE;
      engine_enter_r <= 1'b0;
      next_valid_r   <= 1'b0;
      ready_r        <= 1'b1;
    end else if (i_flush) begin
      engine_r       <= ENGINE_IDLE;
      engine_enter_r <= 1'b0;
      next_valid_r   <= 1'b0;
      ready_r        <= !(|i_fill_next);
    end else begin
      engine_r       <= engine_nxt;
      engine_enter_r <= engine_enter_nxt;
      next_valid_r   <= next_valid_nxt;
      ready_r        <= ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      next_win_r <= i_win;
    end
  end

  assign o_load           = load;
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
  // The registered ready gives exactly the intake rule: the engine idle,
  // no window waiting for the lanes, no record of the window's buffer on
  // its way into the arrays.
  a_ready_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_win_ready |-> (!next_valid_r && (engine_r == ENGINE_IDLE)
                     && !(i_win_valid && i_fill_pending[i_win.buf_sel])));
  a_ready_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_r |-> (!next_valid_r && (engine_r == ENGINE_IDLE)));
  a_win_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_win_valid && !o_win_ready) |=> (!i_win_valid || $stable(
      i_win.buf_sel
  )));
  a_tap_offered_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_tap_valid && i_win_valid) |-> (i_tap_buf != i_win.buf_sel));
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
