// =============================================================================
// fv_coord.sv : coordinate stream idle-after-flush proof harness
// =============================================================================

module fv_coord
  import dsk_pkg::*;
#(
    parameter  int unsigned BEATS     = 32,
    parameter  int unsigned REQ_BEATS = 8,
    localparam int unsigned SLOTS     = BEATS / REQ_BEATS,
    localparam int unsigned SLOT_IW   = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned SUB_W     = $clog2(REQ_BEATS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // free job and memory stimulus
    input logic               i_start,
    input logic [ADDR_W-1:0]  i_base,
    input logic [ NNZ_W-1:0]  i_count,
    input logic [       1:0]  i_size_log2,
    input logic               i_halt,
    input logic               i_req_take,
    input logic               i_rsp_valid,
    input logic [SLOT_IW-1:0] i_rsp_slot,
    input logic [  SUB_W-1:0] i_rsp_beat,
    input logic               i_rsp_err,
    input logic [ LINE_W-1:0] i_rsp_data,
    input logic               i_elem_ready,
    input logic               i_check,
    input logic [ IDX_W-1:0]  i_limit
);

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic               req_valid;
  logic [ ADDR_W-1:0] req_addr;
  logic [  LEN_W-1:0] req_len;
  logic [SLOT_IW-1:0] req_slot;
  logic               elem_valid;
  logic [  VAL_W-1:0] elem;
  logic               elem_err;
  logic               bad_valid;
  logic [  NNZ_W-1:0] bad_nnz;

  dsk_coord_stream #(
      .BEATS    (BEATS),
      .REQ_BEATS(REQ_BEATS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_start     (i_start),
      .i_base      (i_base),
      .i_count     (i_count),
      .i_size_log2 (i_size_log2),
      .i_halt      (i_halt),
      .o_req_valid (req_valid),
      .i_req_take  (i_req_take),
      .o_req_addr  (req_addr),
      .o_req_len   (req_len),
      .o_req_slot  (req_slot),
      .i_rsp_valid (i_rsp_valid),
      .i_rsp_slot  (i_rsp_slot),
      .i_rsp_beat  (i_rsp_beat),
      .i_rsp_err   (i_rsp_err),
      .i_rsp_data  (i_rsp_data),
      .o_elem_valid(elem_valid),
      .i_elem_ready(i_elem_ready),
      .o_elem      (elem),
      .o_elem_err  (elem_err),
      .i_check     (i_check),
      .i_limit     (i_limit),
      .o_bad_valid (bad_valid),
      .o_bad_nnz   (bad_nnz)
  );

  // ---------------------------------------------------------------------------
  // Idle span: from a reset or flush up to the next job start
  // ---------------------------------------------------------------------------
  logic idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      idle_r <= 1'b1;
    end else if (i_start) begin
      idle_r <= 1'b0;
    end
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Reset in the first cycle only. Responses, starts, flushes and pops are
  // free, including responses that no request asked for.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // no element leaves between a reset or flush and the next job start
  a_idle_quiet :
  assert property (@(posedge i_clk) !(started_r && idle_r) || !elem_valid);

  // an element can follow a flush once a job has started
  c_elem_after_flush :
  cover property (@(posedge i_clk) started_r && !idle_r && elem_valid);
`else
  // ---------------------------------------------------------------------------
  // Concurrent form for simulation
  // ---------------------------------------------------------------------------
  sva_idle_quiet :
  assert property (@(posedge i_clk) idle_r |-> !elem_valid);
`endif

endmodule
