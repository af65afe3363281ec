// =============================================================================
// dsk_window_store.sv : window records, chains and id tables
// =============================================================================

module dsk_window_store
  import dsk_pkg::*;
#(
    parameter  int unsigned WINDOW_NNZ = 2048,
    parameter  int unsigned N_PORTS    = 2,
    parameter  int unsigned EPOCH_W    = 12,
    localparam int unsigned AW         = $clog2(WINDOW_NNZ)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [1:0][EPOCH_W-1:0] i_epoch,

    // fill writes
    input logic                      i_wr_valid,
    input logic                      i_wr_buf,
    input logic          [ ID_W-1:0] i_wr_index,
    input logic          [ ID_W-1:0] i_wr_row_id,
    input logic          [ ID_W-1:0] i_wr_key_id,
    input logic          [VAL_W-1:0] i_wr_value,
    input dsk_row_info_t             i_wr_row,
    input dsk_key_info_t             i_wr_key,
    input logic                      i_wr_row_link,
    // Tails index the window's own depth, which can be below 2^ID_W.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [ ID_W-1:0] i_wr_row_tail,
    input logic                      i_wr_key_link,
    input logic          [ ID_W-1:0] i_wr_key_tail,
    /* verilator lint_on UNUSEDSIGNAL */

    // invalidation of idle buffers
    input logic [1:0]           i_scrub_en,
    input logic [1:0][ID_W-1:0] i_scrub_addr,

    // partition read ports
    input  logic          [N_PORTS-1:0] i_part_row_rd_en,
    input  dsk_win_rd_t   [N_PORTS-1:0] i_part_row_rd,
    output dsk_row_info_t [N_PORTS-1:0] o_part_row_rd_data,
    input  logic          [N_PORTS-1:0] i_part_key_rd_en,
    input  dsk_win_rd_t   [N_PORTS-1:0] i_part_key_rd,
    output dsk_key_info_t [N_PORTS-1:0] o_part_key_rd_data,
    input  logic          [N_PORTS-1:0] i_part_rec_rd_en,
    input  dsk_win_rd_t   [N_PORTS-1:0] i_part_rec_rd,
    output dsk_rec_t      [N_PORTS-1:0] o_part_rec_rd_data,

    // schedule read ports
    input  logic          i_sched_row_rd_en,
    input  dsk_win_rd_t   i_sched_row_rd,
    output dsk_row_info_t o_sched_row_rd_data,
    input  logic          i_sched_key_rd_en,
    input  dsk_win_rd_t   i_sched_key_rd,
    output dsk_key_info_t o_sched_key_rd_data,
    input  logic          i_sched_rec_rd_en,
    input  dsk_win_rd_t   i_sched_rec_rd,
    output dsk_rec_t      o_sched_rec_rd_data
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ID_W-1:0]  row_id;
    logic [ID_W-1:0]  key_id;
    logic [VAL_W-1:0] value;
  } body_t;

  typedef struct packed {
    logic               valid;
    logic [EPOCH_W-1:0] epoch;
    logic [ID_W-1:0]    next;
  } link_t;

  localparam int unsigned ROW_BITS = $bits(dsk_row_info_t);
  localparam int unsigned KEY_BITS = $bits(dsk_key_info_t);
  localparam int unsigned BODY_BITS = $bits(body_t);
  localparam int unsigned LINK_BITS = $bits(link_t);

  // ---------------------------------------------------------------------------
  // Read selection: part port c reads copy c, the sched port reads copy 0
  // ---------------------------------------------------------------------------
  logic [1:0][N_PORTS-1:0]         row_re;
  logic [1:0][N_PORTS-1:0][AW-1:0] row_ra;
  logic [1:0][N_PORTS-1:0]         key_re;
  logic [1:0][N_PORTS-1:0][AW-1:0] key_ra;
  logic [1:0][N_PORTS-1:0]         rec_re;
  logic [1:0][N_PORTS-1:0][AW-1:0] rec_ra;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < N_PORTS; c++) begin
        row_re[b][c] = i_part_row_rd_en[c] && (i_part_row_rd[c].buf_sel == 1'(b));
        row_ra[b][c] = AW'(i_part_row_rd[c].addr);
        key_re[b][c] = i_part_key_rd_en[c] && (i_part_key_rd[c].buf_sel == 1'(b));
        key_ra[b][c] = AW'(i_part_key_rd[c].addr);
        rec_re[b][c] = i_part_rec_rd_en[c] && (i_part_rec_rd[c].buf_sel == 1'(b));
        rec_ra[b][c] = AW'(i_part_rec_rd[c].addr);
      end
      if (i_sched_row_rd_en && (i_sched_row_rd.buf_sel == 1'(b))) begin
        row_re[b][0] = 1'b1;
        row_ra[b][0] = AW'(i_sched_row_rd.addr);
      end
      if (i_sched_key_rd_en && (i_sched_key_rd.buf_sel == 1'(b))) begin
        key_re[b][0] = 1'b1;
        key_ra[b][0] = AW'(i_sched_key_rd.addr);
      end
      if (i_sched_rec_rd_en && (i_sched_rec_rd.buf_sel == 1'(b))) begin
        rec_re[b][0] = 1'b1;
        rec_ra[b][0] = AW'(i_sched_rec_rd.addr);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arrays, one copy per part port in each buffer
  // ---------------------------------------------------------------------------
  logic  [1:0][N_PORTS-1:0][ROW_BITS-1:0] row_rdata;
  logic  [1:0][N_PORTS-1:0][KEY_BITS-1:0] key_rdata;
  body_t [1:0][N_PORTS-1:0]               body_rdata;
  link_t [1:0][N_PORTS-1:0]               row_link_rdata;
  link_t [1:0][N_PORTS-1:0]               key_link_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_buf
    logic    fill_we;
    logic    row_link_we;
    logic    key_link_we;
    link_t   row_link_wdata;
    link_t   key_link_wdata;
    logic [AW-1:0] row_link_waddr;
    logic [AW-1:0] key_link_waddr;
    body_t   body_wdata;

    assign fill_we        = i_wr_valid && (i_wr_buf == 1'(b));
    assign row_link_we    = (fill_we && i_wr_row_link) || i_scrub_en[b];
    assign key_link_we    = (fill_we && i_wr_key_link) || i_scrub_en[b];
    assign row_link_waddr = i_scrub_en[b] ? AW'(i_scrub_addr[b]) : AW'(i_wr_row_tail);
    assign key_link_waddr = i_scrub_en[b] ? AW'(i_scrub_addr[b]) : AW'(i_wr_key_tail);
    assign row_link_wdata = i_scrub_en[b] ? '0 : {1'b1, i_epoch[b], i_wr_index};
    assign key_link_wdata = i_scrub_en[b] ? '0 : {1'b1, i_epoch[b], i_wr_index};
    assign body_wdata     = {i_wr_row_id, i_wr_key_id, i_wr_value};

    for (genvar c = 0; c < N_PORTS; c++) begin : g_copy
      dsk_ram_1r1w #(
          .WIDTH(ROW_BITS),
          .DEPTH(WINDOW_NNZ)
      ) u_row (
          .i_clk  (i_clk),
          .i_re   (row_re[b][c]),
          .i_raddr(row_ra[b][c]),
          .o_rdata(row_rdata[b][c]),
          .i_we   (fill_we),
          .i_waddr(AW'(i_wr_row_id)),
          .i_wdata(i_wr_row)
      );

      dsk_ram_1r1w #(
          .WIDTH(KEY_BITS),
          .DEPTH(WINDOW_NNZ)
      ) u_key (
          .i_clk  (i_clk),
          .i_re   (key_re[b][c]),
          .i_raddr(key_ra[b][c]),
          .o_rdata(key_rdata[b][c]),
          .i_we   (fill_we),
          .i_waddr(AW'(i_wr_key_id)),
          .i_wdata(i_wr_key)
      );

      dsk_ram_1r1w #(
          .WIDTH(BODY_BITS),
          .DEPTH(WINDOW_NNZ)
      ) u_body (
          .i_clk  (i_clk),
          .i_re   (rec_re[b][c]),
          .i_raddr(rec_ra[b][c]),
          .o_rdata(body_rdata[b][c]),
          .i_we   (fill_we),
          .i_waddr(AW'(i_wr_index)),
          .i_wdata(body_wdata)
      );

      dsk_ram_1r1w #(
          .WIDTH(LINK_BITS),
          .DEPTH(WINDOW_NNZ)
      ) u_row_link (
          .i_clk  (i_clk),
          .i_re   (rec_re[b][c]),
          .i_raddr(rec_ra[b][c]),
          .o_rdata(row_link_rdata[b][c]),
          .i_we   (row_link_we),
          .i_waddr(row_link_waddr),
          .i_wdata(row_link_wdata)
      );

      dsk_ram_1r1w #(
          .WIDTH(LINK_BITS),
          .DEPTH(WINDOW_NNZ)
      ) u_key_link (
          .i_clk  (i_clk),
          .i_re   (rec_re[b][c]),
          .i_raddr(rec_ra[b][c]),
          .o_rdata(key_link_rdata[b][c]),
          .i_we   (key_link_we),
          .i_waddr(key_link_waddr),
          .i_wdata(key_link_wdata)
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers, second cycle of the read
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0] part_row_buf_r;
  logic [N_PORTS-1:0] part_key_buf_r;
  logic [N_PORTS-1:0] part_rec_buf_r;
  logic               sched_row_buf_r;
  logic               sched_key_buf_r;
  logic               sched_rec_buf_r;

  function automatic dsk_rec_t make_rec(input body_t body, input link_t row_link,
                                        input link_t key_link, input logic [EPOCH_W-1:0] epoch);
    dsk_rec_t rec;
    rec.row_id   = body.row_id;
    rec.key_id   = body.key_id;
    rec.value    = body.value;
    rec.row_end  = !(row_link.valid && (row_link.epoch == epoch));
    rec.row_next = rec.row_end ? '0 : row_link.next;
    rec.key_end  = !(key_link.valid && (key_link.epoch == epoch));
    rec.key_next = rec.key_end ? '0 : key_link.next;
    return rec;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < N_PORTS; p++) begin
      part_row_buf_r[p] <= i_part_row_rd[p].buf_sel;
      part_key_buf_r[p] <= i_part_key_rd[p].buf_sel;
      part_rec_buf_r[p] <= i_part_rec_rd[p].buf_sel;
    end
    sched_row_buf_r <= i_sched_row_rd.buf_sel;
    sched_key_buf_r <= i_sched_key_rd.buf_sel;
    sched_rec_buf_r <= i_sched_rec_rd.buf_sel;
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < N_PORTS; p++) begin
      o_part_row_rd_data[p] <= row_rdata[part_row_buf_r[p]][p];
      o_part_key_rd_data[p] <= key_rdata[part_key_buf_r[p]][p];
      o_part_rec_rd_data[p] <= make_rec(
          body_rdata[part_rec_buf_r[p]][p],
          row_link_rdata[part_rec_buf_r[p]][p],
          key_link_rdata[part_rec_buf_r[p]][p],
          i_epoch[part_rec_buf_r[p]]
      );
    end
    o_sched_row_rd_data <= row_rdata[sched_row_buf_r][0];
    o_sched_key_rd_data <= key_rdata[sched_key_buf_r][0];
    o_sched_rec_rd_data <= make_rec(
        body_rdata[sched_rec_buf_r][0],
        row_link_rdata[sched_rec_buf_r][0],
        key_link_rdata[sched_rec_buf_r][0],
        i_epoch[sched_rec_buf_r]
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar p = 0; p < N_PORTS; p++) begin : g_chk
    a_row_sched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_part_row_rd_en[p] && i_sched_row_rd_en)
      |-> (i_part_row_rd[p].buf_sel != i_sched_row_rd.buf_sel));
    a_key_sched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_part_key_rd_en[p] && i_sched_key_rd_en)
      |-> (i_part_key_rd[p].buf_sel != i_sched_key_rd.buf_sel));
    a_rec_sched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_part_rec_rd_en[p] && i_sched_rec_rd_en)
      |-> (i_part_rec_rd[p].buf_sel != i_sched_rec_rd.buf_sel));
    a_part_not_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_valid && (i_part_rec_rd_en[p] || i_part_row_rd_en[p] || i_part_key_rd_en[p]))
      |-> ((!i_part_rec_rd_en[p] || (i_part_rec_rd[p].buf_sel != i_wr_buf))
           && (!i_part_row_rd_en[p] || (i_part_row_rd[p].buf_sel != i_wr_buf))
           && (!i_part_key_rd_en[p] || (i_part_key_rd[p].buf_sel != i_wr_buf))));
  end
  a_scrub_not_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !i_scrub_en[i_wr_buf]);
`endif

endmodule
