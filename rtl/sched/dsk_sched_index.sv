// =============================================================================
// dsk_sched_index.sv : resident-row key index, d-left hashed
// =============================================================================

module dsk_sched_index
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned ACC_LINES  = 512,
    localparam int unsigned WAYS       = 4,
    localparam int unsigned SETS       = (N_CLUSTERS * ACC_LINES) / WAYS,
    localparam int unsigned SET_W      = $clog2(SETS),
    localparam int unsigned LOC_W      = 1 + SET_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // lookup for the row-open pipeline, result two cycles later
    input  logic              i_lk_en,
    input  logic [ KEY_W-1:0] i_lk_okey,
    input  logic [  CL_W-1:0] i_lk_cluster,
    output logic              o_lk_hit,
    output logic [SLOT_W-1:0] o_lk_slot,
    output logic [ LOC_W-1:0] o_lk_loc,
    output logic              o_lk_room,
    output logic [ LOC_W-1:0] o_lk_free_loc,

    // insert at the location offered with the lookup result
    input logic              i_ins_en,
    input logic [ LOC_W-1:0] i_ins_loc,
    input logic [ KEY_W-1:0] i_ins_okey,
    input logic [  CL_W-1:0] i_ins_cluster,
    input logic [SLOT_W-1:0] i_ins_slot,

    // delete by location, from the cluster at the install stage
    input logic             i_del_en,
    input logic [LOC_W-1:0] i_del_loc,

    // resident-row directory for the partitioner
    input  logic             i_dir_en,
    input  logic [KEY_W-1:0] i_dir_okey,
    output logic             o_dir_hit,
    output logic [ CL_W-1:0] o_dir_cluster
);

  // ---------------------------------------------------------------------------
  // Hashes
  // ---------------------------------------------------------------------------
  localparam int unsigned HASH_ROT = 13;
  localparam int unsigned HASH_SHR = 7;

  function automatic logic [SET_W-1:0] fold_key(input logic [KEY_W-1:0] okey);
    logic [SET_W-1:0] acc;
    acc = '0;
    for (int b = 0; b < int'(KEY_W); b++) begin
      acc[b%SET_W] = acc[b%SET_W] ^ okey[b];
    end
    return acc;
  endfunction

  function automatic logic [SET_W-1:0] hash_0(input logic [KEY_W-1:0] okey);
    return fold_key(okey);
  endfunction

  function automatic logic [SET_W-1:0] hash_1(input logic [KEY_W-1:0] okey);
    logic [KEY_W-1:0] mixed;
    mixed = {okey[KEY_W-HASH_ROT-1:0], okey[KEY_W-1:KEY_W-HASH_ROT]} ^ (okey >> HASH_SHR);
    return fold_key(mixed);
  endfunction

  // ---------------------------------------------------------------------------
  // Entries and valid bits
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [KEY_W-1:0]  okey;
    logic [CL_W-1:0]   cluster;
    logic [SLOT_W-1:0] slot;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  logic [1:0][ SETS-1:0][WAYS-1:0] valid_r;
  logic [1:0][SET_W-1:0]           ins_set;
  logic                            ins_table;
  logic [1:0]                      ins_way;

  assign ins_table = i_ins_loc[LOC_W-1];
  assign ins_set   = {2{i_ins_loc[2+:SET_W]}};
  assign ins_way   = i_ins_loc[1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      if (i_del_en) begin
        valid_r[i_del_loc[LOC_W-1]][i_del_loc[2+:SET_W]][i_del_loc[1:0]] <= 1'b0;
      end
      if (i_ins_en) begin
        valid_r[ins_table][ins_set[0]][ins_way] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arrays: one copy for the open pipeline, one for the directory
  // ---------------------------------------------------------------------------
  logic   [1:0][SET_W-1:0] lk_set;
  logic   [1:0][SET_W-1:0] dir_set;
  entry_t [1:0][ WAYS-1:0] lk_rdata;
  entry_t [1:0][ WAYS-1:0] dir_rdata;
  entry_t                  ins_entry;

  assign lk_set[0]  = hash_0(i_lk_okey);
  assign lk_set[1]  = hash_1(i_lk_okey);
  assign dir_set[0] = hash_0(i_dir_okey);
  assign dir_set[1] = hash_1(i_dir_okey);
  assign ins_entry  = '{okey: i_ins_okey, cluster: i_ins_cluster, slot: i_ins_slot};

  for (genvar t = 0; t < 2; t++) begin : g_table
    for (genvar v = 0; v < int'(WAYS); v++) begin : g_way
      logic way_we;

      assign way_we = i_ins_en && (ins_table == 1'(t)) && (ins_way == 2'(v));

      dsk_ram_1r1w #(
          .WIDTH(ENTRY_W),
          .DEPTH(SETS)
      ) u_lookup (
          .i_clk  (i_clk),
          .i_re   (i_lk_en),
          .i_raddr(lk_set[t]),
          .o_rdata(lk_rdata[t][v]),
          .i_we   (way_we),
          .i_waddr(ins_set[t]),
          .i_wdata(ins_entry)
      );

      dsk_ram_1r1w #(
          .WIDTH(ENTRY_W),
          .DEPTH(SETS)
      ) u_directory (
          .i_clk  (i_clk),
          .i_re   (i_dir_en),
          .i_raddr(dir_set[t]),
          .o_rdata(dir_rdata[t][v]),
          .i_we   (way_we),
          .i_waddr(ins_set[t]),
          .i_wdata(ins_entry)
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup: compare in the cycle after the read, qualify with valid bits
  // ---------------------------------------------------------------------------
  logic [      1:0][SET_W-1:0]             lk_set_r1;
  logic [      1:0][SET_W-1:0]             lk_set_r2;
  logic [KEY_W-1:0]                        lk_okey_r1;
  logic [ CL_W-1:0]                        lk_cluster_r1;
  logic [      1:0][ WAYS-1:0]             lk_match_r2;
  logic [      1:0][ WAYS-1:0][SLOT_W-1:0] lk_slot_r2;
  logic [      1:0][LOC_W-1:0]             ins_hist_r;
  logic [      1:0]                        ins_hist_v_r;

  always_ff @(posedge i_clk) begin
    lk_set_r1     <= lk_set;
    lk_okey_r1    <= i_lk_okey;
    lk_cluster_r1 <= i_lk_cluster;
    lk_set_r2     <= lk_set_r1;
    for (int t = 0; t < 2; t++) begin
      for (int v = 0; v < int'(WAYS); v++) begin
        lk_match_r2[t][v] <= (lk_rdata[t][v].okey == lk_okey_r1)
                             && (lk_rdata[t][v].cluster == lk_cluster_r1);
        lk_slot_r2[t][v] <= lk_rdata[t][v].slot;
      end
    end
  end

  // A way written in the read cycle or the one after holds data newer than
  // the read, so its stale compare is masked.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ins_hist_v_r <= '0;
    end else begin
      ins_hist_v_r <= {ins_hist_v_r[0], i_ins_en};
    end
    ins_hist_r <= {ins_hist_r[0], i_ins_loc};
  end

  logic [     1:0][WAYS-1:0] lk_live;
  logic [     1:0][WAYS-1:0] lk_hits;
  logic [     1:0][     2:0] set_fill;
  logic                      ins_pick;
  logic [     1:0]           free_way;
  logic [WAYS-1:0]           pick_valid;

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      lk_live[t]  = valid_r[t][lk_set_r2[t]];
      set_fill[t] = '0;
      for (int v = 0; v < int'(WAYS); v++) begin
        set_fill[t]   = set_fill[t] + 3'(lk_live[t][v]);
        lk_hits[t][v] = lk_live[t][v] && lk_match_r2[t][v];
        for (int h = 0; h < 2; h++) begin
          if (ins_hist_v_r[h] && (ins_hist_r[h] == {1'(t), lk_set_r2[t], 2'(v)})) begin
            lk_hits[t][v] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    o_lk_hit  = |lk_hits;
    o_lk_slot = '0;
    o_lk_loc  = '0;
    for (int t = 1; t >= 0; t--) begin
      for (int v = int'(WAYS) - 1; v >= 0; v--) begin
        if (lk_hits[t][v]) begin
          o_lk_slot = lk_slot_r2[t][v];
          o_lk_loc  = {1'(t), lk_set_r2[t], 2'(v)};
        end
      end
    end
  end

  // d-left placement: the emptier set, table 0 on a tie
  assign ins_pick   = (set_fill[1] < set_fill[0]);
  assign pick_valid = lk_live[ins_pick];
  assign o_lk_room  = !(&pick_valid);

  always_comb begin
    free_way = '0;
    for (int v = int'(WAYS) - 1; v >= 0; v--) begin
      if (!pick_valid[v]) begin
        free_way = 2'(v);
      end
    end
  end

  assign o_lk_free_loc = {ins_pick, lk_set_r2[ins_pick], free_way};

  // ---------------------------------------------------------------------------
  // Directory: any cluster's entry for the key
  // ---------------------------------------------------------------------------
  logic [      1:0][SET_W-1:0] dir_set_r1;
  logic [KEY_W-1:0]            dir_okey_r1;
  logic                        dir_hit_nxt;
  logic [ CL_W-1:0]            dir_cluster_nxt;

  always_ff @(posedge i_clk) begin
    dir_set_r1  <= dir_set;
    dir_okey_r1 <= i_dir_okey;
  end

  always_comb begin
    dir_hit_nxt     = 1'b0;
    dir_cluster_nxt = '0;
    for (int t = 1; t >= 0; t--) begin
      for (int v = int'(WAYS) - 1; v >= 0; v--) begin
        if (valid_r[t][dir_set_r1[t]][v] && (dir_rdata[t][v].okey == dir_okey_r1)) begin
          dir_hit_nxt     = 1'b1;
          dir_cluster_nxt = dir_rdata[t][v].cluster;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dir_hit     <= 1'b0;
      o_dir_cluster <= '0;
    end else begin
      o_dir_hit     <= dir_hit_nxt;
      o_dir_cluster <= dir_cluster_nxt;
    end
  end

`ifndef SYNTHESIS
  a_ins_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_ins_en |-> !valid_r[ins_table][ins_set[0]][ins_way]);
  a_lk_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $onehot0(lk_hits));
`endif

endmodule
