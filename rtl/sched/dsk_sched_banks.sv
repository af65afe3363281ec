// =============================================================================
// dsk_sched_banks.sv : banked window store written from the record tap
// =============================================================================

module dsk_sched_banks #(
    parameter  int unsigned WIDTH      = 56,
    parameter  int unsigned WINDOW_NNZ = 2048,
    parameter  int unsigned BANKS      = 16,
    parameter  int unsigned READERS    = 16,
    localparam int unsigned NZ_W       = $clog2(WINDOW_NNZ),
    localparam int unsigned BANK_W     = $clog2(BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // one write per cycle, at {buffer, address}
    input logic             i_we,
    input logic             i_wbuf,
    input logic [ NZ_W-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata,

    // buffer of the window being scheduled
    input logic i_buf_sel,

    // reads, data WIN_RD_LAT cycles after the grant
    input  logic [READERS-1:0]            i_rd_req,
    input  logic [READERS-1:0][ NZ_W-1:0] i_rd_addr,
    output logic [READERS-1:0]            o_rd_grant,
    output logic [READERS-1:0][WIDTH-1:0] o_rd_data
);

  localparam int unsigned BANK_DEPTH = 2 * WINDOW_NNZ / BANKS;
  localparam int unsigned ROW_A_W = $clog2(BANK_DEPTH);
  localparam int unsigned READER_W = (READERS > 1) ? $clog2(READERS) : 1;

  // ---------------------------------------------------------------------------
  // Bank requests: word a of a buffer sits in bank a mod BANKS
  // ---------------------------------------------------------------------------
  logic [READERS-1:0][ BANK_W-1:0] req_bank;
  logic [  BANKS-1:0][READERS-1:0] bank_req;
  logic [  BANKS-1:0][READERS-1:0] bank_grant;
  logic [  BANKS-1:0]              bank_re;
  logic [  BANKS-1:0][ROW_A_W-1:0] bank_raddr;
  logic [  BANKS-1:0][  WIDTH-1:0] bank_rdata;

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

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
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
    assign bank_we       = i_we && (i_waddr[BANK_W-1:0] == BANK_W'(b));

    dsk_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(BANK_DEPTH)
    ) u_words (
        .i_clk  (i_clk),
        .i_re   (bank_re[b]),
        .i_raddr(bank_raddr[b]),
        .o_rdata(bank_rdata[b]),
        .i_we   (bank_we),
        .i_waddr({i_wbuf, i_waddr[NZ_W-1:BANK_W]}),
        .i_wdata(i_wdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Return path
  // ---------------------------------------------------------------------------
  logic [READERS-1:0][BANK_W-1:0] ret_bank_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < int'(READERS); r++) begin
      ret_bank_r[r] <= req_bank[r];
      o_rd_data[r]  <= bank_rdata[ret_bank_r[r]];
    end
  end

  // Bank bits of the read address select the bank only
  /* verilator lint_off UNUSEDSIGNAL */
  logic banks_unused;
  assign banks_unused = ^i_rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) (o_rd_grant & ~i_rd_req) == '0);
  a_write_other_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_we && (i_rd_req != '0)) |-> (i_wbuf != i_buf_sel));
  a_banks_pow2 :
  assert property (@(posedge i_clk) (BANKS == (1 << BANK_W)) && (BANKS <= 2 * WINDOW_NNZ));
`endif

endmodule
