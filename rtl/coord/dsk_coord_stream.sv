// =============================================================================
// dsk_coord_stream.sv : read-ahead buffer and element unpack, one array
// =============================================================================

module dsk_coord_stream
  import dsk_pkg::*;
#(
    parameter  int unsigned BEATS     = 32,
    parameter  int unsigned REQ_BEATS = 8,
    localparam int unsigned SLOTS     = BEATS / REQ_BEATS,
    localparam int unsigned SLOT_IW   = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned BEAT_IW   = $clog2(BEATS),
    localparam int unsigned SUB_W     = $clog2(REQ_BEATS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // job setup
    input logic              i_start,
    input logic [ADDR_W-1:0] i_base,
    input logic [ NNZ_W-1:0] i_count,
    input logic [       1:0] i_size_log2,
    input logic              i_halt,

    // request toward the arbiter
    output logic               o_req_valid,
    input  logic               i_req_take,
    output logic [ ADDR_W-1:0] o_req_addr,
    output logic [  LEN_W-1:0] o_req_len,
    output logic [SLOT_IW-1:0] o_req_slot,

    // response beats of this array
    input logic               i_rsp_valid,
    input logic [SLOT_IW-1:0] i_rsp_slot,
    input logic [  SUB_W-1:0] i_rsp_beat,
    input logic               i_rsp_err,
    input logic [ LINE_W-1:0] i_rsp_data,

    // elements, right-aligned
    output logic             o_elem_valid,
    input  logic             i_elem_ready,
    output logic [VAL_W-1:0] o_elem,
    output logic             o_elem_err,

    // range check of index arrays on arrival
    input  logic             i_check,
    input  logic [IDX_W-1:0] i_limit,
    output logic             o_bad_valid,
    output logic [NNZ_W-1:0] o_bad_nnz
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned BEAT_CNT_W = NNZ_W + 2 - 6 + 1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned POS_W = 6;
  localparam int unsigned ADDR_HALF = ADDR_W / 2;
  localparam int unsigned IDX_PER_BEAT = LINE_W / IDX_W;
  localparam int unsigned IDX_POS_W = $clog2(IDX_PER_BEAT);
  localparam int unsigned BEAT_NUM_W = NNZ_W - IDX_POS_W;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [           1:0] size_log2_r;
  logic                  sizing_r;
  logic [     NNZ_W-1:0] count_r;
  logic [BEAT_CNT_W-1:0] beats_left_r;
  logic [ ADDR_HALF-1:0] addr_lo_r;
  logic [ ADDR_HALF-1:0] addr_hi_r;
  logic [ ADDR_HALF-1:0] addr_hi_inc_r;
  logic [   ADDR_HALF:0] addr_lo_next;
  logic [   SLOT_IW-1:0] req_slot_r;
  logic [     SLOT_IW:0] free_slots_r;
  logic [     BEATS-1:0] beat_valid_r;
  logic [     BEATS-1:0] beat_err_r;
  logic [     NNZ_W-1:0] elem_left_r;
  logic [   BEAT_IW-1:0] rd_beat_r;
  logic [     POS_W-1:0] pos_r;
  logic                  rd_pending_r;
  logic [     POS_W-1:0] rd_pos_r;
  logic                  rd_err_r;

  logic [BEAT_CNT_W-1:0] start_beats;
  logic [     NNZ_W+1:0] start_bytes;
  logic [     POS_W-1:0] pos_last;
  logic                  rd_issue;
  logic                  beat_done;
  logic                  slot_done;
  logic [    LINE_W-1:0] ram_rdata;
  logic [     VAL_W-1:0] elem_unpacked;
  logic                  out_ready;
  logic [ OUT_CNT_W-1:0] out_count;
  logic [   BEAT_IW-1:0] wr_beat;
  logic                  take;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  assign start_bytes = (NNZ_W + 2)'(count_r) << size_log2_r;
  // one spare bit, because the count can reach 2^32 - 1 elements of 4 bytes
  assign start_beats = BEAT_CNT_W'(((NNZ_W + 3)'(start_bytes) + (NNZ_W + 3)'(63)) >> 6);

  assign o_req_valid = (beats_left_r != '0) && (free_slots_r != '0) && !i_halt;
  assign o_req_addr = {addr_hi_r, addr_lo_r};

  // The upper half moves once in 2^23 requests, so its increment is
  // computed a cycle ahead to keep a 64-bit carry chain out of the path.
  assign addr_lo_next = {1'b0, addr_lo_r} + (ADDR_HALF + 1)'(REQ_BEATS * LINE_BYTES);
  assign o_req_slot = req_slot_r;
  assign o_req_len   = (beats_left_r >= BEAT_CNT_W'(REQ_BEATS)) ? LEN_W'(REQ_BEATS - 1)
                                                                : LEN_W'(beats_left_r - 1'b1);
  assign take = i_req_take && o_req_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      size_log2_r  <= '0;
      beats_left_r <= '0;
      addr_lo_r    <= '0;
      addr_hi_r    <= '0;
      req_slot_r   <= '0;
      free_slots_r <= (SLOT_IW + 1)'(SLOTS);
    end else if (i_start) begin
      size_log2_r  <= i_size_log2;
      beats_left_r <= '0;
      addr_lo_r    <= i_base[ADDR_HALF-1:0];
      addr_hi_r    <= i_base[ADDR_W-1:ADDR_HALF];
      req_slot_r   <= '0;
      free_slots_r <= (SLOT_IW + 1)'(SLOTS);
    end else if (sizing_r) begin
      beats_left_r <= start_beats;
    end else begin
      if (take) begin
        beats_left_r <= (beats_left_r >= BEAT_CNT_W'(REQ_BEATS))
                        ? beats_left_r - BEAT_CNT_W'(REQ_BEATS) : '0;
        addr_lo_r <= addr_lo_next[ADDR_HALF-1:0];
        if (addr_lo_next[ADDR_HALF]) begin
          addr_hi_r <= addr_hi_inc_r;
        end
        req_slot_r <= req_slot_r + 1'b1;
      end
      free_slots_r <= free_slots_r - (SLOT_IW + 1)'(take) + (SLOT_IW + 1)'(slot_done);
    end
  end

  // The beat count is formed in the cycle after the start to keep the
  // configuration decode and a 34-bit add out of one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sizing_r <= 1'b0;
    end else begin
      sizing_r <= i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      count_r <= i_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      addr_hi_inc_r <= i_base[ADDR_W-1:ADDR_HALF] + 1'b1;
    end else begin
      addr_hi_inc_r <= addr_hi_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat storage
  // ---------------------------------------------------------------------------
  assign wr_beat = {i_rsp_slot, i_rsp_beat};

  dsk_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(BEATS)
  ) u_beats (
      .i_clk  (i_clk),
      .i_re   (rd_issue),
      .i_raddr(rd_beat_r),
      .o_rdata(ram_rdata),
      .i_we   (i_rsp_valid),
      .i_waddr(wr_beat),
      .i_wdata(i_rsp_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      beat_valid_r <= '0;
      beat_err_r   <= '0;
    end else begin
      if (beat_done) begin
        beat_valid_r[rd_beat_r] <= 1'b0;
      end
      if (i_rsp_valid) begin
        beat_valid_r[wr_beat] <= 1'b1;
        beat_err_r[wr_beat]   <= i_rsp_err;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Element read, one RAM read per element
  // ---------------------------------------------------------------------------
  assign pos_last = POS_W'(6'd63 >> size_log2_r);
  assign rd_issue  = (elem_left_r != '0) && beat_valid_r[rd_beat_r]
                     && ((OUT_CNT_W'(out_count) + OUT_CNT_W'(rd_pending_r)) < OUT_CNT_W'(OUT_DEPTH));
  assign beat_done = rd_issue && ((pos_r == pos_last) || (elem_left_r == NNZ_W'(1)));
  assign slot_done = beat_done && (rd_beat_r[SUB_W-1:0] == SUB_W'(REQ_BEATS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      elem_left_r  <= '0;
      rd_beat_r    <= '0;
      pos_r        <= '0;
      rd_pending_r <= 1'b0;
    end else if (i_start) begin
      elem_left_r  <= i_count;
      rd_beat_r    <= '0;
      pos_r        <= '0;
      rd_pending_r <= 1'b0;
    end else begin
      rd_pending_r <= rd_issue;
      if (rd_issue) begin
        elem_left_r <= elem_left_r - 1'b1;
        pos_r       <= beat_done ? '0 : pos_r + 1'b1;
      end
      if (beat_done) begin
        rd_beat_r <= rd_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      rd_pos_r <= pos_r;
      rd_err_r <= beat_err_r[rd_beat_r];
    end
  end

  // unpack
  always_comb begin
    unique case (size_log2_r)
      2'd0:    elem_unpacked = VAL_W'(ram_rdata[8*rd_pos_r+:8]);
      2'd1:    elem_unpacked = VAL_W'(ram_rdata[16*rd_pos_r[4:0]+:16]);
      default: elem_unpacked = ram_rdata[32*rd_pos_r[3:0]+:32];
    endcase
  end

  dsk_fifo #(
      .WIDTH(VAL_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush || i_start),
      .i_push_valid(rd_pending_r),
      .o_push_ready(out_ready),
      .i_push_data ({rd_err_r, elem_unpacked}),
      .o_pop_valid (o_elem_valid),
      .i_pop_ready (i_elem_ready),
      .o_pop_data  ({o_elem_err, o_elem}),
      .o_count     (out_count)
  );

  // ---------------------------------------------------------------------------
  // Range check on arrival
  // ---------------------------------------------------------------------------
  // Indices are checked as their beat arrives rather than when the nonzero is
  // formed, because the read-ahead can hold a beat for thousands of cycles
  // while the windows are busy, and the error must stop issue promptly.
  logic [     SLOTS-1:0][BEAT_NUM_W-1:0] slot_beat_r;
  logic [BEAT_NUM_W-1:0]                 req_beat_r;
  logic                                  chk_valid_r;
  logic [IDX_PER_BEAT-1:0]               chk_bad_r;
  logic [BEAT_NUM_W-1:0]                 chk_beat_r;
  logic                                  enc_valid_r;
  logic [IDX_PER_BEAT-1:0]               enc_bad_r;
  logic [BEAT_NUM_W-1:0]                 enc_beat_r;
  logic [     NNZ_W:0]                   enc_left;
  logic [IDX_PER_BEAT-1:0]               in_count;
  logic [ IDX_POS_W-1:0]                 bad_pos;

  // beat number of each request's first beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      req_beat_r <= '0;
    end else if (take) begin
      req_beat_r <= req_beat_r + BEAT_NUM_W'(REQ_BEATS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      slot_beat_r[req_slot_r] <= req_beat_r;
    end
  end

  // stage 1: compare every index of the beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      chk_valid_r <= 1'b0;
    end else begin
      chk_valid_r <= i_rsp_valid && i_check && !i_rsp_err;
    end
  end

  always_ff @(posedge i_clk) begin
    chk_beat_r <= slot_beat_r[i_rsp_slot] + BEAT_NUM_W'(i_rsp_beat);
    for (int i = 0; i < IDX_PER_BEAT; i++) begin
      chk_bad_r[i] <= (i_rsp_data[IDX_W*i+:IDX_W] >= i_limit);
    end
  end

  // stage 2: drop the padding past the last element
  assign enc_left = (NNZ_W + 1)'(count_r) - (NNZ_W + 1)'({chk_beat_r, IDX_POS_W'(0)});

  for (genvar i = 0; i < IDX_PER_BEAT; i++) begin : g_in_count
    assign in_count[i] = !enc_left[NNZ_W] && (enc_left[NNZ_W-1:0] > NNZ_W'(i));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      enc_valid_r <= 1'b0;
    end else begin
      enc_valid_r <= chk_valid_r && ((chk_bad_r & in_count) != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    enc_bad_r  <= chk_bad_r & in_count;
    enc_beat_r <= chk_beat_r;
  end

  // stage 3: lowest failing element of the beat
  always_comb begin
    bad_pos = '0;
    for (int i = IDX_PER_BEAT - 1; i >= 0; i--) begin
      if (enc_bad_r[i]) begin
        bad_pos = IDX_POS_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      o_bad_valid <= 1'b0;
      o_bad_nnz   <= '0;
    end else begin
      o_bad_valid <= enc_valid_r;
      o_bad_nnz   <= {enc_beat_r, bad_pos};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rsp_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rsp_valid |-> !beat_valid_r[wr_beat]);
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) rd_pending_r |-> out_ready);
  a_bad_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_start)
    enc_valid_r |-> (enc_bad_r != '0));
  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_slots_r <= (SLOT_IW + 1)'(SLOTS));
  // A request may be withdrawn only by a halt, which can arrive in any cycle.
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_start)
    (o_req_valid && !i_req_take) |=> (o_req_valid || i_halt));
  initial begin
    assert (BEATS == SLOTS * REQ_BEATS && REQ_BEATS == (1 << SUB_W))
    else $error("dsk_coord_stream sizes must be powers of two");
  end
`endif

endmodule
