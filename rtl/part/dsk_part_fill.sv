// =============================================================================
// dsk_part_fill.sv : window copy taken from the record tap
// =============================================================================

module dsk_part_fill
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
    input logic i_stop,

    // record tap
    input logic     i_tap_valid,
    input dsk_tap_t i_tap,

    // resident-row directory
    output logic             o_res_rd_en,
    output logic [KEY_W-1:0] o_res_rd_okey,
    input  logic             i_res_rd_hit,
    input  logic [ CL_W-1:0] i_res_rd_cluster,

    // reads of the buffer being built
    input  logic                                      i_build_buf,
    input  logic                                      i_row_rd_en,
    input  logic          [   WADDR_W-1:0]            i_row_rd_addr,
    output dsk_part_row_t [N_CLUSTERS-1:0]            o_row_rd_data,
    input  logic                                      i_key_rd_en,
    input  logic          [   WADDR_W-1:0]            i_key_rd_addr,
    output logic          [N_CLUSTERS-1:0][CNT_W-1:0] o_key_rd_data,
    input  logic                                      i_rec_rd_en,
    input  logic          [   WADDR_W-1:0]            i_rec_rd_addr,
    output dsk_part_rec_t [N_CLUSTERS-1:0]            o_rec_rd_data,

    // row word reads of the buffer on the lanes
    input  logic                           i_lane_buf,
    input  logic                           i_lane_row_rd_en,
    input  logic          [   WADDR_W-1:0] i_lane_row_rd_addr,
    output dsk_part_row_t [N_CLUSTERS-1:0] o_lane_row_rd_data,

    // records of each buffer on their way into the arrays, in this cycle
    // and in the next
    output logic [1:0] o_pending,
    output logic [1:0] o_pending_next
);

  localparam int unsigned ROW_WORD_W = N_CLUSTERS * $bits(dsk_part_row_t);
  localparam int unsigned KEY_WORD_W = N_CLUSTERS * CNT_W;
  localparam int unsigned REC_WORD_W = N_CLUSTERS * $bits(dsk_part_rec_t);

  typedef dsk_part_row_t [N_CLUSTERS-1:0] row_word_t;
  typedef logic [N_CLUSTERS-1:0][CNT_W-1:0] key_word_t;
  typedef dsk_part_rec_t [N_CLUSTERS-1:0] rec_word_t;

  // ---------------------------------------------------------------------------
  // Tap stages: directory request, word reads, answer and word writes
  // ---------------------------------------------------------------------------
  logic                s1_valid_r;
  logic                s2_valid_r;
  logic                s3_valid_r;
  logic                s1_ask_r;
  dsk_tap_t            s1_tap_r;
  dsk_tap_t            s2_tap_r;
  dsk_tap_t            s3_tap_r;
  logic                s3_hit;
  logic     [CL_W-1:0] s3_cluster;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s1_ask_r   <= 1'b0;
    end else begin
      s1_valid_r <= i_tap_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s1_ask_r   <= i_tap_valid && !i_tap.row_link && !i_tap.carry;
    end
  end

  // The lookup leaves from the first stage, so its answer arrives with the
  // record in the write stage and is written without a register of its own.
  assign o_res_rd_en   = i_rst_n && s1_ask_r && !i_stop;
  assign o_res_rd_okey = s1_tap_r.okey;

  // A lookup that i_stop suppressed, or a carried row, reads as a miss.
  logic s2_asked_r;
  logic s3_asked_r;

  always_ff @(posedge i_clk) begin
    s1_tap_r   <= i_tap;
    s2_tap_r   <= s1_tap_r;
    s3_tap_r   <= s2_tap_r;
    s2_asked_r <= o_res_rd_en;
    s3_asked_r <= s2_asked_r;
  end

  assign s3_hit     = s3_asked_r && i_res_rd_hit;
  assign s3_cluster = i_res_rd_cluster;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      o_pending_next[b] = (i_tap_valid && (i_tap.buf_sel == 1'(b)))
                          || (s1_valid_r && (s1_tap_r.buf_sel == 1'(b)))
                          || (s2_valid_r && (s2_tap_r.buf_sel == 1'(b)));
      o_pending[b] = o_pending_next[b] || (s3_valid_r && (s3_tap_r.buf_sel == 1'(b)));
    end
  end

  // ---------------------------------------------------------------------------
  // Row and key words, read-modify-write with one-deep forwarding
  // ---------------------------------------------------------------------------
  logic      [        1:0]              row_re;
  logic      [        1:0][WADDR_W-1:0] row_raddr;
  row_word_t [        1:0]              row_rdata;
  logic      [        1:0]              row_we;
  logic      [        1:0]              key_re;
  logic      [        1:0][WADDR_W-1:0] key_raddr;
  key_word_t [        1:0]              key_rdata;
  logic      [        1:0]              key_we;
  logic      [        1:0]              rec_we;

  logic      [WADDR_W-1:0]              s3_row_word;
  logic      [WADDR_W-1:0]              s3_key_word;
  logic      [     NB-1:0]              s3_row_slot;
  logic      [     NB-1:0]              s3_key_slot;
  row_word_t                            row_old;
  key_word_t                            key_old;
  row_word_t                            row_new;
  key_word_t                            key_new;
  rec_word_t                            rec_new;
  rec_word_t                            rec_asm_r;

  logic                                 last_row_valid_r;
  logic                                 last_row_buf_r;
  logic      [WADDR_W-1:0]              last_row_word_r;
  row_word_t                            last_row_data_r;
  logic                                 last_key_valid_r;
  logic                                 last_key_buf_r;
  logic      [WADDR_W-1:0]              last_key_word_r;
  key_word_t                            last_key_data_r;

  assign s3_row_word = WADDR_W'(s3_tap_r.row_id >> NB);
  assign s3_key_word = WADDR_W'(s3_tap_r.key_id >> NB);
  assign s3_row_slot = NB'(s3_tap_r.row_id);
  assign s3_key_slot = NB'(s3_tap_r.key_id);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      if (s2_valid_r && (s2_tap_r.buf_sel == 1'(b))) begin
        row_re[b]    = 1'b1;
        row_raddr[b] = WADDR_W'(s2_tap_r.row_id >> NB);
        key_re[b]    = 1'b1;
        key_raddr[b] = WADDR_W'(s2_tap_r.key_id >> NB);
      end else begin
        row_re[b]    = (i_row_rd_en && (i_build_buf == 1'(b)))
                       || (i_lane_row_rd_en && (i_lane_buf == 1'(b)));
        row_raddr[b] = (i_row_rd_en && (i_build_buf == 1'(b))) ? i_row_rd_addr : i_lane_row_rd_addr;
        key_re[b] = i_key_rd_en && (i_build_buf == 1'(b));
        key_raddr[b] = i_key_rd_addr;
      end
      row_we[b] = s3_valid_r && (s3_tap_r.buf_sel == 1'(b));
      key_we[b] = row_we[b];
      rec_we[b] = row_we[b];
    end
  end

  always_comb begin
    row_old = row_rdata[s3_tap_r.buf_sel];
    key_old = key_rdata[s3_tap_r.buf_sel];
    if (last_row_valid_r && (last_row_buf_r == s3_tap_r.buf_sel)
        && (last_row_word_r == s3_row_word)) begin
      row_old = last_row_data_r;
    end
    if (last_key_valid_r && (last_key_buf_r == s3_tap_r.buf_sel)
        && (last_key_word_r == s3_key_word)) begin
      key_old = last_key_data_r;
    end

    // a record that opens its row or key starts its count at zero
    row_new = row_old;
    key_new = key_old;
    if (!s3_tap_r.row_link) begin
      row_new[s3_row_slot].degree   = CNT_W'(1);
      row_new[s3_row_slot].carry    = s3_tap_r.carry;
      row_new[s3_row_slot].prev_row = s3_tap_r.prev_row;
      row_new[s3_row_slot].hit      = s3_hit;
      row_new[s3_row_slot].cluster  = s3_cluster;
    end else begin
      row_new[s3_row_slot].degree = row_old[s3_row_slot].degree + 1'b1;
    end
    if (!s3_tap_r.key_link) begin
      key_new[s3_key_slot] = CNT_W'(1);
    end else begin
      key_new[s3_key_slot] = key_old[s3_key_slot] + 1'b1;
    end

    // record word, written through on every record of the word
    rec_new = rec_asm_r;
    if (NB'(s3_tap_r.index) == '0) begin
      rec_new = '0;
    end
    rec_new[NB'(s3_tap_r.index)].row = s3_tap_r.row_id;
    rec_new[NB'(s3_tap_r.index)].key = s3_tap_r.key_id;
    rec_new[NB'(s3_tap_r.index)].row_rank = s3_tap_r.row_link
                                            ? ID_W'(row_old[s3_row_slot].degree) : '0;
    rec_new[NB'(s3_tap_r.index)].key_rank = s3_tap_r.key_link ? ID_W'(key_old[s3_key_slot]) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_row_valid_r <= 1'b0;
      last_key_valid_r <= 1'b0;
    end else if (s3_valid_r) begin
      last_row_valid_r <= 1'b1;
      last_key_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      last_row_buf_r  <= s3_tap_r.buf_sel;
      last_row_word_r <= s3_row_word;
      last_row_data_r <= row_new;
      last_key_buf_r  <= s3_tap_r.buf_sel;
      last_key_word_r <= s3_key_word;
      last_key_data_r <= key_new;
      rec_asm_r       <= rec_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Arrays, one set per window buffer
  // ---------------------------------------------------------------------------
  rec_word_t [1:0] rec_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_buf
    dsk_ram_1r1w #(
        .WIDTH(ROW_WORD_W),
        .DEPTH(WORDS)
    ) u_row (
        .i_clk  (i_clk),
        .i_re   (row_re[b]),
        .i_raddr(row_raddr[b]),
        .o_rdata(row_rdata[b]),
        .i_we   (row_we[b]),
        .i_waddr(s3_row_word),
        .i_wdata(row_new)
    );

    dsk_ram_1r1w #(
        .WIDTH(KEY_WORD_W),
        .DEPTH(WORDS)
    ) u_key (
        .i_clk  (i_clk),
        .i_re   (key_re[b]),
        .i_raddr(key_raddr[b]),
        .o_rdata(key_rdata[b]),
        .i_we   (key_we[b]),
        .i_waddr(s3_key_word),
        .i_wdata(key_new)
    );

    dsk_ram_1r1w #(
        .WIDTH(REC_WORD_W),
        .DEPTH(WORDS)
    ) u_rec (
        .i_clk  (i_clk),
        .i_re   (i_rec_rd_en && (i_build_buf == 1'(b))),
        .i_raddr(i_rec_rd_addr),
        .o_rdata(rec_rdata[b]),
        .i_we   (rec_we[b]),
        .i_waddr(WADDR_W'(s3_tap_r.index >> NB)),
        .i_wdata(rec_new)
    );
  end

  // Each read buffer is held while its reads run, so the data selects need
  // no pipeline of their own.
  assign o_row_rd_data      = row_rdata[i_build_buf];
  assign o_key_rd_data      = key_rdata[i_build_buf];
  assign o_rec_rd_data      = rec_rdata[i_build_buf];
  assign o_lane_row_rd_data = row_rdata[i_lane_buf];

  // The value and the key fields of the tap are not part of the partition.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_tap;
  assign unused_tap = ^{s3_tap_r.value, s3_tap_r.row_tail, s3_tap_r.key_tail, s3_tap_r.okey,
                        s2_tap_r.okey};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_tap_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tap_valid |-> (32'(i_tap.index) < WINDOW_NNZ) && (32'(i_tap.row_id) < WINDOW_NNZ)
                    && (32'(i_tap.key_id) < WINDOW_NNZ));
  a_fill_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s2_valid_r && (i_row_rd_en || i_key_rd_en)) |-> (s2_tap_r.buf_sel != i_build_buf));
  a_fill_lane_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s2_valid_r && i_lane_row_rd_en) |-> (s2_tap_r.buf_sel != i_lane_buf));
  a_row_port_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_row_rd_en && i_lane_row_rd_en) |-> (i_build_buf != i_lane_buf));
  a_tap_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s3_valid_r && (s3_tap_r.index != '0)) |-> last_row_valid_r);
`endif

endmodule
