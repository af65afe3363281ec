// =============================================================================
// dsk_acc_wbb.sv : write-back buffer of one accumulator cluster
// =============================================================================

module dsk_acc_wbb
  import dsk_pkg::*;
#(
    parameter  int unsigned BANKS     = 4,
    parameter  int unsigned WBB_DEPTH = 12,
    localparam int unsigned WBB_CNT_W = $clog2(WBB_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // lane write
    input  logic        i_wr_valid,
    input  dsk_acc_wr_t i_wr,
    output logic        o_wr_direct,

    // banks taken by the lane read and the drain read
    input logic [BANKS-1:0] i_rd_bank_busy,
    input logic [BANKS-1:0] i_dr_bank_busy,

    // retiring entry
    output logic [ BANKS-1:0] o_retire_bank,
    output logic [SLOT_W-1:0] o_retire_line,
    output logic [LINE_W-1:0] o_retire_data,

    // lane read, forwarded in the next cycle
    input  logic              i_rd_valid,
    input  logic [SLOT_W-1:0] i_rd_line,
    output logic              o_rd_hit,
    output logic [LINE_W-1:0] o_rd_data,

    // drain read, forwarded in the next cycle
    input  logic              i_dr_valid,
    input  logic [SLOT_W-1:0] i_dr_line,
    input  logic              i_dr_drop,
    output logic              o_dr_hit,
    output logic [LINE_W-1:0] o_dr_data,

    // entries held after this cycle
    output logic [WBB_CNT_W-1:0] o_count
);

  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned WBB_W = (WBB_DEPTH > 1) ? $clog2(WBB_DEPTH) : 1;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic [WBB_DEPTH-1:0]             wbb_valid_r;
  logic [WBB_DEPTH-1:0]             wbb_valid_nxt;
  logic [WBB_DEPTH-1:0][SLOT_W-1:0] wbb_line_r;
  logic [WBB_DEPTH-1:0][LINE_W-1:0] wbb_data_r;
  logic [WBB_DEPTH-1:0]             wbb_wr_hit;
  logic [WBB_DEPTH-1:0]             wbb_rd_hit;
  logic [WBB_DEPTH-1:0]             wbb_dr_hit;
  logic [WBB_DEPTH-1:0]             wbb_retire;
  logic                             wbb_retire_any;
  logic [    WBB_W-1:0]             wbb_retire_idx;
  logic [WBB_DEPTH-1:0]             wbb_alloc;
  logic                             wbb_free_any;
  logic [    WBB_W-1:0]             wbb_free_idx;
  logic [WBB_CNT_W-1:0]             wbb_count_nxt;

  logic [   BANK_W-1:0]             wr_bank;
  logic [WBB_DEPTH-1:0][BANK_W-1:0] wbb_bank;
  logic [    BANKS-1:0]             ret_bank_busy;
  logic                             wr_direct;
  logic                             wr_buffer;

  logic [   SLOT_W-1:0]             rd_line_r;
  logic [   SLOT_W-1:0]             dr_line_r;

  // ---------------------------------------------------------------------------
  // Retirement and allocation
  // ---------------------------------------------------------------------------
  assign wr_bank = BANK_W'(i_wr.line);

  always_comb begin
    for (int i = 0; i < WBB_DEPTH; i++) begin
      wbb_bank[i] = BANK_W'(wbb_line_r[i]);
    end
  end

  // oldest-index entry whose bank is idle
  always_comb begin
    wbb_retire_any = 1'b0;
    wbb_retire_idx = '0;
    for (int i = WBB_DEPTH - 1; i >= 0; i--) begin
      if (wbb_valid_r[i] && !i_rd_bank_busy[wbb_bank[i]] && !i_dr_bank_busy[wbb_bank[i]]) begin
        wbb_retire_any = 1'b1;
        wbb_retire_idx = WBB_W'(i);
      end
    end
    wbb_retire = '0;
    ret_bank_busy = '0;
    if (wbb_retire_any) begin
      wbb_retire[wbb_retire_idx] = 1'b1;
      ret_bank_busy[wbb_bank[wbb_retire_idx]] = 1'b1;
    end
  end

  // write hits merge into their entry, else go straight to an idle bank
  always_comb begin
    for (int i = 0; i < WBB_DEPTH; i++) begin
      wbb_wr_hit[i] = wbb_valid_r[i] && (wbb_line_r[i] == i_wr.line);
    end
  end

  assign wr_direct = i_wr_valid && !(|wbb_wr_hit) && !i_rd_bank_busy[wr_bank]
                     && !i_dr_bank_busy[wr_bank] && !ret_bank_busy[wr_bank];
  assign wr_buffer = i_wr_valid && !(|wbb_wr_hit) && !wr_direct;

  always_comb begin
    wbb_free_any = 1'b0;
    wbb_free_idx = '0;
    for (int i = WBB_DEPTH - 1; i >= 0; i--) begin
      if (!wbb_valid_r[i]) begin
        wbb_free_any = 1'b1;
        wbb_free_idx = WBB_W'(i);
      end
    end
    wbb_alloc = '0;
    if (wr_buffer) begin
      wbb_alloc[wbb_free_idx] = 1'b1;
    end
  end

  // One retiring entry is selected for all banks, and a bank that does not
  // retire writes the direct data, so the write data needs no per-bank
  // selection among the buffer entries.
  assign o_wr_direct   = wr_direct;
  assign o_retire_bank = ret_bank_busy;
  assign o_retire_line = wbb_line_r[wbb_retire_idx];
  assign o_retire_data = wbb_data_r[wbb_retire_idx];

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_line_r <= i_rd_line;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dr_valid) begin
      dr_line_r <= i_dr_line;
    end
  end

  always_comb begin
    for (int i = 0; i < WBB_DEPTH; i++) begin
      wbb_rd_hit[i] = wbb_valid_r[i] && (wbb_line_r[i] == rd_line_r);
      wbb_dr_hit[i] = wbb_valid_r[i] && (wbb_line_r[i] == dr_line_r);
    end
  end

  // A drained line is set to zero, so its entry is dropped once the drain
  // read has taken the data. Otherwise the entry would shadow the flag.
  always_comb begin
    wbb_valid_nxt = (wbb_valid_r & ~wbb_retire) | wbb_alloc | (wbb_wr_hit & {WBB_DEPTH{i_wr_valid}});
    if (i_dr_drop) begin
      wbb_valid_nxt = wbb_valid_nxt & ~wbb_dr_hit;
    end
    wbb_count_nxt = '0;
    for (int i = 0; i < WBB_DEPTH; i++) begin
      wbb_count_nxt = wbb_count_nxt + WBB_CNT_W'(wbb_valid_nxt[i]);
    end
  end

  assign o_count = wbb_count_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wbb_valid_r <= '0;
    end else begin
      wbb_valid_r <= wbb_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < WBB_DEPTH; i++) begin
      if (wbb_alloc[i] || (i_wr_valid && wbb_wr_hit[i])) begin
        wbb_line_r[i] <= i_wr.line;
        wbb_data_r[i] <= i_wr.data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forwarding
  // ---------------------------------------------------------------------------
  always_comb begin
    o_rd_data = '0;
    for (int i = 0; i < WBB_DEPTH; i++) begin
      if (wbb_rd_hit[i]) begin
        o_rd_data = wbb_data_r[i];
      end
    end
  end

  always_comb begin
    o_dr_data = '0;
    for (int i = 0; i < WBB_DEPTH; i++) begin
      if (wbb_dr_hit[i]) begin
        o_dr_data = wbb_data_r[i];
      end
    end
  end

  assign o_rd_hit = |wbb_rd_hit;
  assign o_dr_hit = |wbb_dr_hit;

`ifndef SYNTHESIS
  a_wbb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) wr_buffer |-> wbb_free_any);
  a_wr_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(wbb_wr_hit));
  a_rd_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(wbb_rd_hit));
  a_dr_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(wbb_dr_hit));
`endif

endmodule
