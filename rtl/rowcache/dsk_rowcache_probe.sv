// =============================================================================
// dsk_rowcache_probe.sv : tag table copy for look-ahead probes
// =============================================================================

module dsk_rowcache_probe
  import dsk_pkg::*;
  import dsk_rowcache_pkg::*;
#(
    parameter  int unsigned RC_LINES = 4096,
    localparam int unsigned TAG_SETS = RC_LINES / RC_TAG_WAYS,
    localparam int unsigned SET_W    = $clog2(TAG_SETS)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_clear,
    input logic [GEN_W-1:0] i_gen,

    // every write of the tag table, sweeps included
    input rc_tag_write_t i_tag_write,

    // key to probe, and whether the key has no tag of this job
    input  logic       i_probe_valid,
    input  rc_assign_t i_probe,
    output logic       o_valid,
    output rc_probe_t  o_probe
);

  function automatic logic [SET_W-1:0] set_of(input logic [KEY_W-1:0] ckey);
    logic [SET_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < KEY_W; i += SET_W) begin
      folded = folded ^ SET_W'(ckey >> i);
    end
    return folded;
  endfunction

  // ---------------------------------------------------------------------------
  // Tag copy
  // ---------------------------------------------------------------------------
  // The copy takes the same writes as the tag table in the same cycle, so a
  // read sees what the slot manager's read would see. The slot base is not
  // kept.
  typedef struct packed {
    logic             valid;
    logic [GEN_W-1:0] gen;
    logic [KEY_W-1:0] ckey;
  } probe_tag_t;

  probe_tag_t [RC_TAG_WAYS-1:0] tag_rdata;

  for (genvar w = 0; w < RC_TAG_WAYS; w++) begin : g_way
    probe_tag_t tag_wdata;

    assign tag_wdata.valid = i_tag_write.data[w].valid;
    assign tag_wdata.gen   = i_tag_write.data[w].gen;
    assign tag_wdata.ckey  = i_tag_write.data[w].ckey;

    dsk_ram_1r1w #(
        .WIDTH($bits(probe_tag_t)),
        .DEPTH(TAG_SETS)
    ) u_tag_copy (
        .i_clk  (i_clk),
        .i_re   (i_probe_valid),
        .i_raddr(set_of(i_probe.ckey)),
        .o_rdata(tag_rdata[w]),
        .i_we   (i_tag_write.we[w]),
        .i_waddr(SET_W'(i_tag_write.set[w])),
        .i_wdata(tag_wdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------
  // A stale tag counts as a hit. The probe may only report a miss where the
  // allocation walk will miss too.
  logic       read_valid_r;
  rc_assign_t read_r;
  logic       valid_r;
  rc_probe_t  probe_r;
  logic       found;

  always_comb begin
    found = 1'b0;
    for (int w = 0; w < int'(RC_TAG_WAYS); w++) begin
      if (tag_rdata[w].valid && (tag_rdata[w].gen == i_gen) && (tag_rdata[w].ckey == read_r.ckey)) begin
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      read_valid_r <= 1'b0;
      valid_r      <= 1'b0;
    end else begin
      read_valid_r <= i_probe_valid;
      valid_r      <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_probe_valid) begin
      read_r <= i_probe;
    end
    if (read_valid_r) begin
      probe_r.wpar   <= read_r.wpar;
      probe_r.key_id <= read_r.key_id;
      probe_r.miss   <= !found;
    end
  end

  assign o_valid = valid_r;
  assign o_probe = probe_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    assert (SET_W <= RC_SET_W)
    else $error("dsk_rowcache_probe: tag sets exceed the write port's set field");
  end
  // Every result answers the probe of two cycles before.
  a_result_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_valid |-> $past(i_probe_valid, 2));
  a_probe_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_valid |-> !$isunknown(o_probe));
`endif

endmodule
