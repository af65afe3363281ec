// =============================================================================
// dsk_rowcache_data.sv : data banks, crossbar and responses
// =============================================================================

module dsk_rowcache_data
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned BANKS      = 16,
    parameter  int unsigned BANK_LINES = 256,
    localparam int unsigned BANK_W     = $clog2(BANKS),
    localparam int unsigned ROW_W      = $clog2(BANK_LINES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // fill beat
    input logic                 i_fill_valid,
    input logic [RC_LINE_W-1:0] i_fill_line,
    input logic [   LINE_W-1:0] i_fill_data,

    // cluster reads and captures
    input  logic [N_CLUSTERS-1:0]                i_read_valid,
    input  logic [N_CLUSTERS-1:0][RC_LINE_W-1:0] i_read_line,
    output logic [N_CLUSTERS-1:0]                o_read_grant,
    input  logic [N_CLUSTERS-1:0]                i_capture,

    output logic [N_CLUSTERS-1:0]             o_rsp_valid,
    output logic [N_CLUSTERS-1:0][LINE_W-1:0] o_rsp_data
);

  localparam int unsigned CL_IDX_W = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1;

  // line a sits in bank a mod BANKS, row a / BANKS
  function automatic logic [ROW_W-1:0] row_of(input logic [RC_LINE_W-1:0] line);
    return ROW_W'(line >> BANK_W);
  endfunction

  logic [BANKS-1:0][N_CLUSTERS-1:0] grant;
  logic [BANKS-1:0][    LINE_W-1:0] bank_rdata;

  // ---------------------------------------------------------------------------
  // Banks : a fill write wins, then round robin among clusters
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [N_CLUSTERS-1:0] want;
    logic [N_CLUSTERS-1:0] pick;
    logic [  CL_IDX_W-1:0] index;
    logic                  any;
    logic                  fill_here;

    assign fill_here = i_fill_valid && (i_fill_line[BANK_W-1:0] == BANK_W'(b));

    for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_want
      assign want[c] = i_read_valid[c] && !fill_here && (i_read_line[c][BANK_W-1:0] == BANK_W'(b));
    end

    dsk_arb_rr #(
        .N(N_CLUSTERS)
    ) u_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (want),
        .i_advance(1'b1),
        .o_grant  (pick),
        .o_index  (index),
        .o_valid  (any)
    );

    assign grant[b] = pick;

    dsk_ram_1rw #(
        .WIDTH(LINE_W),
        .DEPTH(BANK_LINES)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (fill_here || any),
        .i_we   (fill_here),
        .i_addr (fill_here ? row_of(i_fill_line) : row_of(i_read_line[index])),
        .i_wdata(i_fill_data),
        .o_rdata(bank_rdata[b])
    );
  end : g_bank

  always_comb begin
    o_read_grant = '0;
    for (int b = 0; b < BANKS; b++) begin
      o_read_grant = o_read_grant | grant[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Response select and output register
  // ---------------------------------------------------------------------------
  logic [    LINE_W-1:0]             fill_data_r;
  logic [N_CLUSTERS-1:0]             s1_valid_r;
  logic [N_CLUSTERS-1:0]             s1_capture_r;
  logic [N_CLUSTERS-1:0][BANK_W-1:0] s1_bank_r;
  logic [N_CLUSTERS-1:0]             rsp_valid_r;
  logic [N_CLUSTERS-1:0][LINE_W-1:0] rsp_data_r;

  always_ff @(posedge i_clk) begin
    if (i_fill_valid) begin
      fill_data_r <= i_fill_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r  <= '0;
      rsp_valid_r <= '0;
    end else begin
      s1_valid_r  <= o_read_grant | i_capture;
      rsp_valid_r <= s1_valid_r;
    end
  end

  for (genvar c = 0; c < N_CLUSTERS; c++) begin : g_cluster
    always_ff @(posedge i_clk) begin
      s1_capture_r[c] <= i_capture[c];
      s1_bank_r[c]    <= i_read_line[c][BANK_W-1:0];
      if (s1_valid_r[c]) begin
        rsp_data_r[c] <= s1_capture_r[c] ? fill_data_r : bank_rdata[s1_bank_r[c]];
      end
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp_data  = rsp_data_r;

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_read_grant & i_capture) == '0);
  a_capture_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_capture != '0) |-> i_fill_valid);
`endif

endmodule
