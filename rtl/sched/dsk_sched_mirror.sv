// =============================================================================
// dsk_sched_mirror.sv : banked copy of the window records
// =============================================================================

module dsk_sched_mirror
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    parameter  bit          FILL_TAP   = 1'b0,
    localparam int unsigned BANKS      = 2 * N_CLUSTERS,
    localparam int unsigned BANK_W     = $clog2(BANKS),
    localparam int unsigned NZ_W       = $clog2(WINDOW_NNZ)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_stop,

    // window being scheduled
    input  logic             i_start,
    input  logic             i_buf_sel,
    input  logic [CNT_W-1:0] i_nnz,
    output logic [   NZ_W:0] o_copied,
    output logic             o_copy_busy,

    // copy through the window record port
    output logic        o_rec_rd_en,
    output dsk_win_rd_t o_rec_rd,
    input  dsk_rec_t    i_rec_rd_data,

    // record writes taken from the window fill
    input logic             i_tap_valid,
    input logic             i_tap_buf,
    input logic [ ID_W-1:0] i_tap_index,
    input logic [ ID_W-1:0] i_tap_key_id,
    input logic [VAL_W-1:0] i_tap_value,
    input logic             i_tap_link,
    input logic [ ID_W-1:0] i_tap_tail,

    // walker reads, data WIN_RD_LAT cycles after the grant
    input  logic [N_CLUSTERS-1:0]            i_rd_req,
    input  logic [N_CLUSTERS-1:0][ ID_W-1:0] i_rd_addr,
    output logic [N_CLUSTERS-1:0]            o_rd_grant,
    output logic [N_CLUSTERS-1:0][ ID_W-1:0] o_rd_key_id,
    output logic [N_CLUSTERS-1:0][VAL_W-1:0] o_rd_value,
    output logic [N_CLUSTERS-1:0][ ID_W-1:0] o_rd_next
);

  localparam int unsigned BANK_DEPTH = 2 * WINDOW_NNZ / BANKS;
  localparam int unsigned ROW_A_W = $clog2(BANK_DEPTH);
  localparam int unsigned BODY_W = ID_W + VAL_W;

  // ---------------------------------------------------------------------------
  // Copy engine, one record per cycle in index order
  // ---------------------------------------------------------------------------
  logic [        NZ_W:0]           copy_ptr_r;
  logic [        NZ_W:0]           copied_r;
  logic [        NZ_W:0]           nnz_r;
  logic [WIN_RD_LAT-1:0]           copy_v_r;
  logic [WIN_RD_LAT-1:0][NZ_W-1:0] copy_idx_r;
  logic                            copy_issue;
  logic                            wr_copy;
  logic [      NZ_W-1:0]           wr_copy_idx;

  assign copy_issue       = !FILL_TAP && (copy_ptr_r != nnz_r) && !i_stop;
  assign wr_copy          = copy_v_r[WIN_RD_LAT-1];
  assign wr_copy_idx      = copy_idx_r[WIN_RD_LAT-1];

  assign o_rec_rd_en      = copy_issue;
  assign o_rec_rd.buf_sel = i_buf_sel;
  assign o_rec_rd.addr    = ID_W'(copy_ptr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      copy_ptr_r <= '0;
      copied_r   <= '0;
      nnz_r      <= '0;
      copy_v_r   <= '0;
    end else begin
      copy_v_r <= {copy_v_r[WIN_RD_LAT-2:0], copy_issue};
      if (i_start) begin
        copy_ptr_r <= '0;
        copied_r   <= '0;
        nnz_r      <= (NZ_W + 1)'(i_nnz);
      end else begin
        if (copy_issue) begin
          copy_ptr_r <= copy_ptr_r + 1'b1;
        end
        if (wr_copy) begin
          copied_r <= copied_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    copy_idx_r <= {copy_idx_r[WIN_RD_LAT-2:0], NZ_W'(copy_ptr_r)};
  end

  // Records filled through the tap are complete before the window arrives.
  assign o_copied    = FILL_TAP ? nnz_r : copied_r;
  assign o_copy_busy = !FILL_TAP && (copied_r != nnz_r);

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  logic              body_we;
  logic [  NZ_W-1:0] body_idx;
  logic              body_buf;
  logic [BODY_W-1:0] body_wdata;
  logic              link_we;
  logic [  NZ_W-1:0] link_idx;
  logic              link_buf;
  logic [  ID_W-1:0] link_wdata;

  always_comb begin
    if (FILL_TAP) begin
      body_we    = i_tap_valid;
      body_idx   = NZ_W'(i_tap_index);
      body_buf   = i_tap_buf;
      body_wdata = {i_tap_key_id, i_tap_value};
      link_we    = i_tap_valid && i_tap_link;
      link_idx   = NZ_W'(i_tap_tail);
      link_buf   = i_tap_buf;
      link_wdata = i_tap_index;
    end else begin
      body_we    = wr_copy;
      body_idx   = wr_copy_idx;
      body_buf   = i_buf_sel;
      body_wdata = {i_rec_rd_data.key_id, i_rec_rd_data.value};
      link_we    = wr_copy;
      link_idx   = wr_copy_idx;
      link_buf   = i_buf_sel;
      link_wdata = i_rec_rd_data.row_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks: nonzero i sits in bank i mod BANKS
  // ---------------------------------------------------------------------------
  logic [N_CLUSTERS-1:0][    BANK_W-1:0] req_bank;
  logic [     BANKS-1:0][N_CLUSTERS-1:0] bank_req;
  logic [     BANKS-1:0][N_CLUSTERS-1:0] bank_grant;
  logic [     BANKS-1:0]                 bank_re;
  logic [     BANKS-1:0][   ROW_A_W-1:0] bank_raddr;
  logic [     BANKS-1:0][    BODY_W-1:0] bank_body;
  logic [     BANKS-1:0][      ID_W-1:0] bank_link;

  always_comb begin
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      req_bank[c] = i_rd_addr[c][BANK_W-1:0];
    end
    for (int b = 0; b < int'(BANKS); b++) begin
      for (int c = 0; c < int'(N_CLUSTERS); c++) begin
        bank_req[b][c] = i_rd_req[c] && (req_bank[c] == BANK_W'(b));
      end
    end
    o_rd_grant = '0;
    for (int b = 0; b < int'(BANKS); b++) begin
      o_rd_grant = o_rd_grant | bank_grant[b];
    end
  end

  for (genvar b = 0; b < int'(BANKS); b++) begin : g_bank
    logic [$clog2(N_CLUSTERS > 1 ? N_CLUSTERS : 2)-1:0] grant_idx;
    logic                                               grant_any;
    logic                                               bw;
    logic                                               lw;

    dsk_arb_rr #(
        .N(N_CLUSTERS)
    ) u_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (bank_req[b]),
        .i_advance(1'b1),
        .o_grant  (bank_grant[b]),
        .o_index  (grant_idx),
        .o_valid  (grant_any)
    );

    assign bank_re[b]    = grant_any;
    assign bank_raddr[b] = {i_buf_sel, i_rd_addr[grant_idx][NZ_W-1:BANK_W]};
    assign bw            = body_we && (body_idx[BANK_W-1:0] == BANK_W'(b));
    assign lw            = link_we && (link_idx[BANK_W-1:0] == BANK_W'(b));

    dsk_ram_1r1w #(
        .WIDTH(BODY_W),
        .DEPTH(BANK_DEPTH)
    ) u_body (
        .i_clk  (i_clk),
        .i_re   (bank_re[b]),
        .i_raddr(bank_raddr[b]),
        .o_rdata(bank_body[b]),
        .i_we   (bw),
        .i_waddr({body_buf, body_idx[NZ_W-1:BANK_W]}),
        .i_wdata(body_wdata)
    );

    dsk_ram_1r1w #(
        .WIDTH(ID_W),
        .DEPTH(BANK_DEPTH)
    ) u_link (
        .i_clk  (i_clk),
        .i_re   (bank_re[b]),
        .i_raddr(bank_raddr[b]),
        .o_rdata(bank_link[b]),
        .i_we   (lw),
        .i_waddr({link_buf, link_idx[NZ_W-1:BANK_W]}),
        .i_wdata(link_wdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Return path
  // ---------------------------------------------------------------------------
  logic [N_CLUSTERS-1:0][BANK_W-1:0] ret_bank_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < int'(N_CLUSTERS); c++) begin
      ret_bank_r[c] <= req_bank[c];
      {o_rd_key_id[c], o_rd_value[c]} <= bank_body[ret_bank_r[c]];
      o_rd_next[c] <= bank_link[ret_bank_r[c]];
    end
  end

  // Port fields used only by the copy path
  /* verilator lint_off UNUSEDSIGNAL */
  logic mirror_unused;
  assign mirror_unused = ^{i_rec_rd_data, i_tap_tail, i_tap_index};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) (o_rd_grant & ~i_rd_req) == '0);
  a_read_copied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_rd_grant != '0) |-> !o_copy_busy || (copied_r != '0));
  a_window_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_start |-> (32'(i_nnz) <= WINDOW_NNZ));
`endif

endmodule
