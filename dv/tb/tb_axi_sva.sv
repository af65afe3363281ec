// =============================================================================
// tb_axi_sva.sv : proved AXI rules of dsk_top as assertions
// =============================================================================

module tb_axi_sva
  import dsk_pkg::*;
  import tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_awvalid,
    input logic                i_awready,
    input logic [AXI_ID_W-1:0] i_awid,
    input logic [         2:0] i_awsize,
    input logic [         1:0] i_awburst,

    input logic i_wvalid,
    input logic i_wready,
    input logic i_wlast,
    input logic i_bready,

    input logic                i_arvalid,
    input logic                i_arready,
    input logic [AXI_ID_W-1:0] i_arid,
    input logic [         7:0] i_arlen,
    input logic [         2:0] i_arsize,
    input logic [         1:0] i_arburst,

    input logic                i_rvalid,
    input logic                i_rready,
    input logic [AXI_ID_W-1:0] i_rid
);

  localparam int unsigned N_IDS = 1 << AXI_ID_W;

  // ---------------------------------------------------------------------------
  // Outstanding reads per ID and write addresses ahead of their data
  // ---------------------------------------------------------------------------
  logic                  ar_fire;
  logic                  r_fire;
  logic                  aw_fire;
  logic                  w_end;
  logic [N_IDS-1:0][6:0] r_owed_r;
  logic [      7:0]      aw_ahead_r;
  logic                  rst_seen_r;

  assign ar_fire = i_arvalid && i_arready;
  assign r_fire  = i_rvalid && i_rready;
  assign aw_fire = i_awvalid && i_awready;
  assign w_end   = i_wvalid && i_wready && i_wlast;

  always_ff @(posedge i_clk) begin
    rst_seen_r <= !i_rst_n;
    if (!i_rst_n) begin
      r_owed_r   <= '0;
      aw_ahead_r <= '0;
    end else begin
      if (r_fire && (r_owed_r[i_rid] != '0)) begin
        r_owed_r[i_rid] <= r_owed_r[i_rid] - 7'd1;
      end
      if (ar_fire) begin
        r_owed_r[i_arid] <= 7'(i_arlen) + 7'd1;
      end
      aw_ahead_r <= aw_ahead_r + 8'(aw_fire) - 8'(w_end);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // every VALID and READY of the master is low from the first edge in reset
  sva_reset_quiet :
  assert property (@(posedge i_clk)
    (!i_rst_n && rst_seen_r) |-> !(i_arvalid || i_awvalid || i_wvalid || i_rready || i_bready))
  else tb_fail("AXI sva_reset_quiet: master VALID or READY high in reset");

  // a read ID is not offered while a burst of that ID is outstanding
  sva_ar_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid |-> (r_owed_r[i_arid] == '0))
  else tb_fail($sformatf("AXI sva_ar_id_free: read ID %0d reused while outstanding", i_arid));

  // full-line INCR bursts only
  sva_ar_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid |-> ((i_arsize == SIZE_LINE) && (i_arburst == BURST_INCR)))
  else tb_fail($sformatf("AXI sva_ar_size: ARSIZE %0d ARBURST %0d", i_arsize, i_arburst));
  sva_aw_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> ((i_awsize == SIZE_LINE) && (i_awburst == BURST_INCR)))
  else tb_fail($sformatf("AXI sva_aw_size: AWSIZE %0d AWBURST %0d", i_awsize, i_awburst));

  // write data only behind an accepted write address
  sva_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid |-> (aw_ahead_r != '0))
  else tb_fail("AXI sva_w_after_aw: WVALID with no write address ahead");

endmodule
