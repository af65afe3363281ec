// =============================================================================
// dsk_sched_index.sv : one cluster's bank of the resident-row key index
// =============================================================================

module dsk_sched_index
  import dsk_pkg::*;
#(
    parameter  int unsigned ACC_LINES = 512,
    localparam int unsigned WAYS      = 4,
    localparam int unsigned SETS      = ACC_LINES / WAYS,
    localparam int unsigned SET_W     = $clog2(SETS),
    localparam int unsigned LOC_W     = 1 + SET_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // lookup of the cluster's open pipeline, result three cycles later
    input  logic              i_lk_en,
    input  logic [ KEY_W-1:0] i_lk_okey,
    output logic              o_lk_hit,
    output logic [SLOT_W-1:0] o_lk_slot,
    output logic [ LOC_W-1:0] o_lk_loc,
    output logic              o_lk_room,
    output logic [ LOC_W-1:0] o_lk_free_loc,

    // insert at the location offered with the lookup result
    input logic              i_ins_en,
    input logic [ LOC_W-1:0] i_ins_loc,
    input logic [ KEY_W-1:0] i_ins_okey,
    input logic [SLOT_W-1:0] i_ins_slot,

    // delete by location, from the cluster at the install stage
    input logic             i_del_en,
    input logic [LOC_W-1:0] i_del_loc,

    // resident-row directory for the partitioner, hit one cycle later and
    // registered by the caller
    input  logic             i_dir_en,
    input  logic [KEY_W-1:0] i_dir_okey,
    output logic             o_dir_hit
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
  // Entries and write requests
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [KEY_W-1:0]  okey;
    logic [SLOT_W-1:0] slot;
  } entry_t;

  typedef struct packed {
    logic             ins;
    logic [LOC_W-1:0] ins_loc;
    entry_t           entry;
    logic             del;
    logic [LOC_W-1:0] del_loc;
  } write_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned HIST = 3;

  // Updates from the install stage are registered and applied a cycle later.
  // wr_r[0] is applied in the current cycle, wr_r[1] and wr_r[2] in the two
  // before it, and the lookup stages forward them.
  write_t [HIST-1:0] wr_r;
  write_t            wr_nxt;

  assign wr_nxt = '{
          ins: i_ins_en,
          ins_loc: i_ins_loc,
          entry: '{okey: i_ins_okey, slot: i_ins_slot},
          del: i_del_en,
          del_loc: i_del_loc
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int h = 0; h < int'(HIST); h++) begin
        wr_r[h].ins <= 1'b0;
        wr_r[h].del <= 1'b0;
      end
    end else begin
      wr_r[0].ins <= wr_nxt.ins;
      wr_r[0].del <= wr_nxt.del;
      for (int h = 1; h < int'(HIST); h++) begin
        wr_r[h].ins <= wr_r[h-1].ins;
        wr_r[h].del <= wr_r[h-1].del;
      end
    end
    wr_r[0].ins_loc <= wr_nxt.ins_loc;
    wr_r[0].entry   <= wr_nxt.entry;
    wr_r[0].del_loc <= wr_nxt.del_loc;
    for (int h = 1; h < int'(HIST); h++) begin
      wr_r[h].ins_loc <= wr_r[h-1].ins_loc;
      wr_r[h].entry   <= wr_r[h-1].entry;
      wr_r[h].del_loc <= wr_r[h-1].del_loc;
    end
  end

  typedef struct packed {
    logic             table_sel;
    logic [SET_W-1:0] set;
    logic [1:0]       way;
  } loc_t;

  loc_t ins_at;
  loc_t del_at;

  assign ins_at = loc_t'(wr_r[0].ins_loc);
  assign del_at = loc_t'(wr_r[0].del_loc);

  // ---------------------------------------------------------------------------
  // Valid bits
  // ---------------------------------------------------------------------------
  logic [1:0][SETS-1:0][WAYS-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      if (wr_r[0].del) begin
        valid_r[del_at.table_sel][del_at.set][del_at.way] <= 1'b0;
      end
      if (wr_r[0].ins) begin
        valid_r[ins_at.table_sel][ins_at.set][ins_at.way] <= 1'b1;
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

  assign lk_set[0]  = hash_0(i_lk_okey);
  assign lk_set[1]  = hash_1(i_lk_okey);
  assign dir_set[0] = hash_0(i_dir_okey);
  assign dir_set[1] = hash_1(i_dir_okey);

  for (genvar t = 0; t < 2; t++) begin : g_table
    for (genvar v = 0; v < int'(WAYS); v++) begin : g_way
      logic way_we;

      assign way_we = wr_r[0].ins && (ins_at.table_sel == 1'(t)) && (ins_at.way == 2'(v));

      dsk_ram_1r1w #(
          .WIDTH(ENTRY_W),
          .DEPTH(SETS)
      ) u_lookup (
          .i_clk  (i_clk),
          .i_re   (i_lk_en),
          .i_raddr(lk_set[t]),
          .o_rdata(lk_rdata[t][v]),
          .i_we   (way_we),
          .i_waddr(ins_at.set),
          .i_wdata(wr_r[0].entry)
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
          .i_waddr(ins_at.set),
          .i_wdata(wr_r[0].entry)
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup stage 1: compare the read ways, read the valid bits of both sets
  // ---------------------------------------------------------------------------
  logic                                    lk_v_r1;
  logic [      1:0][SET_W-1:0]             lk_set_r1;
  logic [KEY_W-1:0]                        lk_okey_r1;
  logic                                    lk_v_r2;
  logic [      1:0][SET_W-1:0]             lk_set_r2;
  logic [KEY_W-1:0]                        lk_okey_r2;
  logic [      1:0][ WAYS-1:0]             lk_match_r2;
  logic [      1:0][ WAYS-1:0][SLOT_W-1:0] lk_slot_r2;
  logic [      1:0][ WAYS-1:0]             lk_live_r2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lk_v_r1 <= 1'b0;
      lk_v_r2 <= 1'b0;
    end else begin
      lk_v_r1 <= i_lk_en;
      lk_v_r2 <= lk_v_r1;
    end
  end

  always_ff @(posedge i_clk) begin
    lk_set_r1  <= lk_set;
    lk_okey_r1 <= i_lk_okey;
    lk_set_r2  <= lk_set_r1;
    lk_okey_r2 <= lk_okey_r1;
    for (int t = 0; t < 2; t++) begin
      lk_live_r2[t] <= valid_r[t][lk_set_r1[t]];
      for (int v = 0; v < int'(WAYS); v++) begin
        lk_match_r2[t][v] <= (lk_rdata[t][v].okey == lk_okey_r1);
        lk_slot_r2[t][v]  <= lk_rdata[t][v].slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup stage 2: forward later writes, pick the hit and a free way
  // ---------------------------------------------------------------------------
  // The array read saw writes up to the cycle before it, and the valid bits
  // those up to the cycle before theirs, so the writes since are forwarded
  // here. The lookup one stage ahead decides its insert in this cycle, so its
  // candidate way is treated as taken. Its delete is not known yet, and the
  // next stage drops a hit on the way it deletes.
  logic                                    lk_v_r3;
  logic                                    lk_hit_r3;
  logic [SLOT_W-1:0]                       lk_slot_r3;
  logic [ LOC_W-1:0]                       lk_loc_r3;
  logic                                    lk_room_r3;
  logic [ LOC_W-1:0]                       lk_free_loc_r3;
  logic [ KEY_W-1:0]                       lk_okey_r3;

  logic [       1:0][WAYS-1:0]             lk_live;
  logic [       1:0][WAYS-1:0]             lk_taken;
  logic [       1:0][WAYS-1:0]             lk_match;
  logic [       1:0][WAYS-1:0][SLOT_W-1:0] lk_slot;
  logic [       1:0][WAYS-1:0]             lk_hits;
  logic [       1:0][     2:0]             set_fill;
  logic                                    lk_hit;
  logic [SLOT_W-1:0]                       lk_hit_slot;
  logic [ LOC_W-1:0]                       lk_hit_loc;
  logic                                    ins_pick;
  logic [       1:0]                       free_way;
  logic [  WAYS-1:0]                       pick_taken;


  always_comb begin
    for (int t = 0; t < 2; t++) begin
      for (int v = 0; v < int'(WAYS); v++) begin
        lk_live[t][v]  = lk_live_r2[t][v];
        lk_match[t][v] = lk_match_r2[t][v];
        lk_slot[t][v]  = lk_slot_r2[t][v];

        // entries written after the array read, oldest first
        for (int h = HIST - 1; h >= 0; h--) begin
          if (wr_r[h].ins && (wr_r[h].ins_loc == {1'(t), lk_set_r2[t], 2'(v)})) begin
            lk_match[t][v] = (wr_r[h].entry.okey == lk_okey_r2);
            lk_slot[t][v]  = wr_r[h].entry.slot;
          end
        end

        // valid bits written after their read
        for (int h = 1; h >= 0; h--) begin
          if (wr_r[h].del && (wr_r[h].del_loc == {1'(t), lk_set_r2[t], 2'(v)})) begin
            lk_live[t][v] = 1'b0;
          end
          if (wr_r[h].ins && (wr_r[h].ins_loc == {1'(t), lk_set_r2[t], 2'(v)})) begin
            lk_live[t][v] = 1'b1;
          end
        end

        lk_taken[t][v] = lk_live[t][v] ||
            (lk_v_r3 && lk_room_r3 && (lk_free_loc_r3 == {1'(t), lk_set_r2[t], 2'(v)}));
        lk_hits[t][v] = lk_live[t][v] && lk_match[t][v];
      end
    end
  end

  always_comb begin
    lk_hit      = |lk_hits;
    lk_hit_slot = '0;
    lk_hit_loc  = '0;
    for (int t = 1; t >= 0; t--) begin
      for (int v = int'(WAYS) - 1; v >= 0; v--) begin
        if (lk_hits[t][v]) begin
          lk_hit_slot = lk_slot[t][v];
          lk_hit_loc  = {1'(t), lk_set_r2[t], 2'(v)};
        end
      end
    end
  end

  // d-left placement: the emptier set, table 0 on a tie
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      set_fill[t] = '0;
      for (int v = 0; v < int'(WAYS); v++) begin
        set_fill[t] = set_fill[t] + 3'(lk_taken[t][v]);
      end
    end
  end

  assign ins_pick   = (set_fill[1] < set_fill[0]);
  assign pick_taken = lk_taken[ins_pick];

  always_comb begin
    free_way = '0;
    for (int v = int'(WAYS) - 1; v >= 0; v--) begin
      if (!pick_taken[v]) begin
        free_way = 2'(v);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lk_v_r3 <= 1'b0;
    end else begin
      lk_v_r3 <= lk_v_r2;
    end
  end

  always_ff @(posedge i_clk) begin
    lk_hit_r3      <= lk_hit;
    lk_slot_r3     <= lk_hit_slot;
    lk_loc_r3      <= lk_hit_loc;
    lk_room_r3     <= !(&pick_taken);
    lk_free_loc_r3 <= {ins_pick, lk_set_r2[ins_pick], free_way};
    lk_okey_r3     <= lk_okey_r2;
  end

  // ---------------------------------------------------------------------------
  // Lookup stage 3: result to the install stage
  // ---------------------------------------------------------------------------
  // The lookup ahead may have deleted the hit way as a victim, and the row
  // then opens as a miss.
  assign o_lk_hit      = lk_hit_r3 && !(wr_r[0].del && (wr_r[0].del_loc == lk_loc_r3));
  assign o_lk_slot     = lk_slot_r3;
  assign o_lk_loc      = lk_loc_r3;
  assign o_lk_room     = lk_room_r3;
  assign o_lk_free_loc = lk_free_loc_r3;

  // ---------------------------------------------------------------------------
  // Directory: a valid entry of the key in this cluster's bank
  // ---------------------------------------------------------------------------
  logic [      1:0][SET_W-1:0] dir_set_r1;
  logic [KEY_W-1:0]            dir_okey_r1;

  always_ff @(posedge i_clk) begin
    dir_set_r1  <= dir_set;
    dir_okey_r1 <= i_dir_okey;
  end

  always_comb begin
    o_dir_hit = 1'b0;
    for (int t = 0; t < 2; t++) begin
      for (int v = 0; v < int'(WAYS); v++) begin
        if (valid_r[t][dir_set_r1[t]][v] && (dir_rdata[t][v].okey == dir_okey_r1)) begin
          o_dir_hit = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_ins_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    wr_r[0].ins |-> !valid_r[ins_at.table_sel][ins_at.set][ins_at.way]);
  a_ins_del_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (wr_r[0].ins && wr_r[0].del) |-> (wr_r[0].ins_loc != wr_r[0].del_loc));
  // Between lookups the ways hold the data of the last read while the key
  // and the valid bits follow the port, so only a lookup's hits are checked.
  a_lk_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) lk_v_r2 |-> $onehot0(
      lk_hits
  ));
  a_ahead_other_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (lk_v_r3 && wr_r[0].ins) |-> (wr_r[0].entry.okey != lk_okey_r3));
`endif

endmodule
