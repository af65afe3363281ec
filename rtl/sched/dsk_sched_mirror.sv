// =============================================================================
// dsk_sched_mirror.sv : banked record copy built from the tap
// =============================================================================

module dsk_sched_mirror
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    parameter  int unsigned READ_PORTS = 2,
    localparam int unsigned READERS    = N_CLUSTERS * READ_PORTS,
    localparam int unsigned BANKS      = 2 * N_CLUSTERS,
    localparam int unsigned BANK_W     = $clog2(BANKS),
    localparam int unsigned NZ_W       = $clog2(WINDOW_NNZ)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // record tap of the window fill
    input logic     i_tap_valid,
    input dsk_tap_t i_tap,

    // buffer of the window being scheduled
    input logic i_buf_sel,

    // last record of a row, WIN_RD_LAT cycles after the read
    input  logic            i_tail_rd_en,
    input  logic [ID_W-1:0] i_tail_rd_row,
    output logic [ID_W-1:0] o_tail,

    // walker reads, data WIN_RD_LAT cycles after the grant
    input  logic [READERS-1:0]            i_rd_req,
    input  logic [READERS-1:0][ ID_W-1:0] i_rd_addr,
    output logic [READERS-1:0]            o_rd_grant,
    output logic [READERS-1:0][ ID_W-1:0] o_rd_key_id,
    output logic [READERS-1:0][VAL_W-1:0] o_rd_value,
    output logic [READERS-1:0][ ID_W-1:0] o_rd_prev
);

  localparam int unsigned BANK_DEPTH = 2 * WINDOW_NNZ / BANKS;
  localparam int unsigned ROW_A_W = $clog2(BANK_DEPTH);
  localparam int unsigned READER_W = (READERS > 1) ? $clog2(READERS) : 1;

  typedef struct packed {
    logic [ID_W-1:0]  key_id;
    logic [VAL_W-1:0] value;
    logic [ID_W-1:0]  prev;
  } record_t;

  // ---------------------------------------------------------------------------
  // Row tails: the latest record of each row, one write per tap record
  // ---------------------------------------------------------------------------
  logic [ID_W-1:0] tail_rdata;

  dsk_ram_1r1w #(
      .WIDTH(ID_W),
      .DEPTH(2 * WINDOW_NNZ)
  ) u_tail (
      .i_clk  (i_clk),
      .i_re   (i_tail_rd_en),
      .i_raddr({i_buf_sel, i_tail_rd_row[NZ_W-1:0]}),
      .o_rdata(tail_rdata),
      .i_we   (i_tap_valid),
      .i_waddr({i_tap.buf_sel, i_tap.row_id[NZ_W-1:0]}),
      .i_wdata(i_tap.index)
  );

  always_ff @(posedge i_clk) begin
    o_tail <= tail_rdata;
  end

  // ---------------------------------------------------------------------------
  // Banks: record i sits in bank i mod BANKS with the previous record of its
  // row, so every record is written once, in its arrival cycle
  // ---------------------------------------------------------------------------
  record_t                            tap_record;
  logic    [READERS-1:0][ BANK_W-1:0] req_bank;
  logic    [  BANKS-1:0][READERS-1:0] bank_req;
  logic    [  BANKS-1:0][READERS-1:0] bank_grant;
  logic    [  BANKS-1:0]              bank_re;
  logic    [  BANKS-1:0][ROW_A_W-1:0] bank_raddr;
  record_t [  BANKS-1:0]              bank_rdata;

  assign tap_record = '{key_id: i_tap.key_id, value: i_tap.value, prev: i_tap.row_tail};

  always_comb begin
    for (int r = 0; r < int'(READERS); r++) begin
      req_bank[r] = i_rd_addr[r][BANK_W-1:0];
    end
    for (int b = 0; b < int'(BANKS); b++) begin
      for (int r = 0; r < int'(READERS); r++) begin
        bank_req[b][r] = i_rd_req[r] && (req_bank[r] == BANK_W'(b));
      end
    end
    o_rd_grant = '0;
    for (int b = 0; b < int'(BANKS); b++) begin
      o_rd_grant = o_rd_grant | bank_grant[b];
    end
  end

  for (genvar b = 0; b < int'(BANKS); b++) begin : g_bank
    logic [READER_W-1:0] grant_idx;
    logic                grant_any;
    logic                bank_we;

    dsk_arb_rr #(
        .N(READERS)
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
    assign bank_we       = i_tap_valid && (i_tap.index[BANK_W-1:0] == BANK_W'(b));

    dsk_ram_1r1w #(
        .WIDTH($bits(record_t)),
        .DEPTH(BANK_DEPTH)
    ) u_records (
        .i_clk  (i_clk),
        .i_re   (bank_re[b]),
        .i_raddr(bank_raddr[b]),
        .o_rdata(bank_rdata[b]),
        .i_we   (bank_we),
        .i_waddr({i_tap.buf_sel, i_tap.index[NZ_W-1:BANK_W]}),
        .i_wdata(tap_record)
    );
  end

  // ---------------------------------------------------------------------------
  // Return path
  // ---------------------------------------------------------------------------
  logic [READERS-1:0][BANK_W-1:0] ret_bank_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < int'(READERS); r++) begin
      ret_bank_r[r]  <= req_bank[r];
      o_rd_key_id[r] <= bank_rdata[ret_bank_r[r]].key_id;
      o_rd_value[r]  <= bank_rdata[ret_bank_r[r]].value;
      o_rd_prev[r]   <= bank_rdata[ret_bank_r[r]].prev;
    end
  end

  // Tap fields that other units follow
  /* verilator lint_off UNUSEDSIGNAL */
  logic tap_unused;
  assign tap_unused = ^{i_tap.row_id, i_tap.index, i_tap.row_link, i_tap.key_link, i_tap.key_tail,
                        i_tap.okey, i_tap.carry, i_tap.prev_row, i_tail_rd_row, i_rd_addr};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) (o_rd_grant & ~i_rd_req) == '0);
  a_tap_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_tap_valid |-> (32'(i_tap.index) < WINDOW_NNZ) && (32'(i_tap.row_id) < WINDOW_NNZ));
  a_tap_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_tap_valid && i_tap.row_link) |-> (i_tap.row_tail < i_tap.index));
  a_tap_other_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_tap_valid && (i_rd_req != '0)) |-> (i_tap.buf_sel != i_buf_sel));
`endif

endmodule
