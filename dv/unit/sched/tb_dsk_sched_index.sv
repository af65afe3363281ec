// =============================================================================
// tb_dsk_sched_index.sv : key index bank against a model of its entries
// =============================================================================

module tb_dsk_sched_index;
  import dsk_pkg::*;

  localparam int unsigned ACC_LINES = 512;
  localparam int unsigned WAYS = 4;
  localparam int unsigned SETS = ACC_LINES / WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned LOC_W = 1 + SET_W + 2;
  localparam int unsigned LOOKUP_LAT = 3;
  localparam int unsigned RANDOM_OPS = 20000;
  localparam int unsigned POOL_KEYS = 96;
  localparam int unsigned FULL_KEYS = 12;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic              clk;
  logic              rst_n;
  logic              lk_en;
  logic [ KEY_W-1:0] lk_okey;
  logic              lk_hit;
  logic [SLOT_W-1:0] lk_slot;
  logic [ LOC_W-1:0] lk_loc;
  logic              lk_room;
  logic [ LOC_W-1:0] lk_free_loc;
  logic              ins_en;
  logic [ LOC_W-1:0] ins_loc;
  logic [ KEY_W-1:0] ins_okey;
  logic [SLOT_W-1:0] ins_slot;
  logic              del_en;
  logic [ LOC_W-1:0] del_loc;
  logic              dir_en;
  logic [ KEY_W-1:0] dir_okey;
  logic              dir_hit;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  dsk_sched_index #(
      .ACC_LINES(ACC_LINES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_clear      (1'b0),
      .i_lk_en      (lk_en),
      .i_lk_okey    (lk_okey),
      .o_lk_hit     (lk_hit),
      .o_lk_slot    (lk_slot),
      .o_lk_loc     (lk_loc),
      .o_lk_room    (lk_room),
      .o_lk_free_loc(lk_free_loc),
      .i_ins_en     (ins_en),
      .i_ins_loc    (ins_loc),
      .i_ins_okey   (ins_okey),
      .i_ins_slot   (ins_slot),
      .i_del_en     (del_en),
      .i_del_loc    (del_loc),
      .i_dir_en     (dir_en),
      .i_dir_okey   (dir_okey),
      .o_dir_hit    (dir_hit)
  );

  // ---------------------------------------------------------------------------
  // Hashes as specified, written out independently
  // ---------------------------------------------------------------------------
  function automatic int unsigned fold(input logic [KEY_W-1:0] x);
    logic [SET_W-1:0] acc = '0;
    for (int b = 0; b < int'(KEY_W); b++) acc[b%SET_W] ^= x[b];
    return int'(acc);
  endfunction

  function automatic int unsigned set_of(input int unsigned table_sel, input logic [KEY_W-1:0] k);
    logic [KEY_W-1:0] rot;
    if (table_sel == 0) return fold(k);
    rot = (k << 13) | (k >> (KEY_W - 13));
    return fold(rot ^ (k >> 7));
  endfunction

  function automatic logic [LOC_W-1:0] loc_of(input int unsigned table_sel, input int unsigned set,
                                              input int unsigned way);
    return {1'(table_sel), SET_W'(set), 2'(way)};
  endfunction

  // ---------------------------------------------------------------------------
  // Entry model, updated in install order
  // ---------------------------------------------------------------------------
  bit                      ref_valid   [logic [LOC_W-1:0]];
  logic        [KEY_W-1:0] ref_key     [logic [LOC_W-1:0]];
  int unsigned             ref_slot    [logic [LOC_W-1:0]];
  int                      errors = 0;
  int                      lookups = 0;
  int                      hits = 0;
  int                      inserts = 0;
  int                      deletes = 0;
  int                      full = 0;

  function automatic bit ref_find(input logic [KEY_W-1:0] k, output logic [LOC_W-1:0] loc);
    for (int t = 0; t < 2; t++) begin
      for (int v = 0; v < int'(WAYS); v++) begin
        loc = loc_of(t, set_of(t, k), v);
        if (ref_valid.exists(loc) && ref_valid[loc] && ref_key[loc] == k) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int ref_fill(input int unsigned t, input logic [KEY_W-1:0] k);
    int n = 0;
    for (int v = 0; v < int'(WAYS); v++) begin
      if (ref_valid.exists(loc_of(t, set_of(t, k), v)) && ref_valid[loc_of(t, set_of(t, k), v)])
        n++;
    end
    return n;
  endfunction

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup pipeline of the testbench
  // ---------------------------------------------------------------------------
  // Each lookup carries what its install does: reuse or delete on a hit,
  // insert on a miss, and an optional delete of another entry, as a victim
  // would. The install acts in the cycle its result arrives, as the open
  // pipeline's does.
  typedef struct {
    bit               valid;
    logic [KEY_W-1:0] okey;
    bit               del_on_hit;
    bit               victim;
    int unsigned      slot;
  } req_t;

  req_t             stage           [LOOKUP_LAT];
  req_t             next_req;
  bit               want_expect_loc;
  logic [LOC_W-1:0] expect_loc;

  task automatic idle_cycle(input logic [KEY_W-1:0] held_key);
    next_req = '{valid: 1'b0, okey: held_key, del_on_hit: 1'b0, victim: 1'b0, slot: 0};
    step();
  endtask

  task automatic lookup(input logic [KEY_W-1:0] k, input bit del_on_hit, input bit victim,
                        input int unsigned slot);
    next_req = '{valid: 1'b1, okey: k, del_on_hit: del_on_hit, victim: victim, slot: slot};
    step();
  endtask

  // Drive one cycle: the new lookup on the ports, the install of the one
  // that is LOOKUP_LAT cycles old decided from the result
  task automatic step();
    req_t                    done;
    logic        [LOC_W-1:0] found;
    bit                      present;
    logic        [LOC_W-1:0] victim_loc;
    bit                      have_victim;
    int unsigned             behind;

    lk_en = next_req.valid;
    lk_okey = next_req.okey;
    ins_en = 1'b0;
    del_en = 1'b0;
    ins_loc = '0;
    del_loc = '0;
    ins_okey = '0;
    ins_slot = '0;

    done = stage[LOOKUP_LAT-1];
    if (done.valid) begin
      lookups++;
      present = ref_find(done.okey, found);
      check(lk_hit == present, $sformatf("key %012h: hit %0b, model %0b", done.okey, lk_hit, present
            ));
      if (lk_hit && present) begin
        hits++;
        check(lk_loc == found, $sformatf(
              "key %012h: hit at %h, model at %h", done.okey, lk_loc, found));
        check(lk_slot == SLOT_W'(ref_slot[found]), $sformatf(
              "key %012h: slot %0d, model %0d", done.okey, lk_slot, ref_slot[found]));
        if (done.del_on_hit) begin
          del_en = 1'b1;
          del_loc = lk_loc;
          ref_valid[lk_loc] = 1'b0;
          deletes++;
        end
      end else if (!lk_hit && !present) begin
        if (want_expect_loc) begin
          check(lk_room && lk_free_loc == expect_loc, $sformatf(
                "key %012h: free way %h (room %0b), expected %h",
                done.okey,
                lk_free_loc,
                lk_room,
                expect_loc
                ));
          want_expect_loc = 1'b0;
        end
        if (lk_room) begin
          check(ref_valid.exists(lk_free_loc) ? !ref_valid[lk_free_loc] : 1'b1, $sformatf(
                "key %012h: offered way %h is live", done.okey, lk_free_loc));
          check(set_of(32'(lk_free_loc[LOC_W-1]), done.okey) == int'(lk_free_loc[LOC_W-2:2]),
                $sformatf("key %012h: offered way %h outside its sets", done.okey, lk_free_loc));
          // A victim of another key is deleted in the same cycle, often the
          // entry that a lookup behind this one is about to hit
          have_victim = 1'b0;
          if (done.victim && ($urandom_range(1) == 0)) begin
            behind = $urandom_range(2);
            have_victim = ref_find(
                (behind == 0) ? stage[1].okey : (behind == 1) ? stage[0].okey : next_req.okey,
                victim_loc
            );
          end
          if (done.victim && !have_victim) begin
            foreach (ref_valid[l]) begin
              if (ref_valid[l] && !have_victim && ($urandom_range(3) == 0)) begin
                have_victim = 1'b1;
                victim_loc  = l;
              end
            end
          end
          if (have_victim) begin
            del_en = 1'b1;
            del_loc = victim_loc;
            ref_valid[victim_loc] = 1'b0;
            deletes++;
          end
          ins_en = 1'b1;
          ins_loc = lk_free_loc;
          ins_okey = done.okey;
          ins_slot = SLOT_W'(done.slot);
          ref_valid[lk_free_loc] = 1'b1;
          ref_key[lk_free_loc] = done.okey;
          ref_slot[lk_free_loc] = done.slot;
          inserts++;
        end else begin
          full++;
          check(ref_fill(0, done.okey) >= int'(WAYS) - 2 && ref_fill(1, done.okey
                ) >= int'(WAYS) - 2, $sformatf(
                "key %012h: no room with %0d and %0d live ways",
                done.okey,
                ref_fill(
                    0, done.okey
                ),
                ref_fill(
                    1, done.okey
                )
                ));
        end
      end
    end

    @(negedge clk);
    for (int s = LOOKUP_LAT - 1; s > 0; s--) stage[s] = stage[s-1];
    stage[0] = next_req;
  endtask

  // ---------------------------------------------------------------------------
  // Keys: groups that share set h0, or both sets
  // ---------------------------------------------------------------------------
  function automatic logic [KEY_W-1:0] random_key();
    return KEY_W'({$urandom(), $urandom()});
  endfunction

  function automatic logic [KEY_W-1:0] key_with_set0(input int unsigned set,
                                                     input logic [KEY_W-1:0] avoid);
    logic [KEY_W-1:0] k;
    bit               found;
    do begin
      k = random_key();
      found = (set_of(0, k) == set) && (k != avoid);
      found = found && (set_of(1, k) != set_of(1, avoid));
    end while (!found);
    return k;
  endfunction

  function automatic logic [KEY_W-1:0] key_with_sets(input int unsigned set0,
                                                     input int unsigned set1);
    logic [KEY_W-1:0] k;
    bit               found;
    do begin
      k = random_key();
      found = (set_of(0, k) == set0) && (set_of(1, k) == set1);
    end while (!found);
    return k;
  endfunction

  logic [KEY_W-1:0] pool[POOL_KEYS];

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [KEY_W-1:0] key_a;
    logic [KEY_W-1:0] key_b;

    void'($urandom(7));
    foreach (stage[s])
    stage[s] = '{valid: 1'b0, okey: '0, del_on_hit: 1'b0, victim: 1'b0, slot: 0};
    want_expect_loc = 1'b0;
    lk_en = 1'b0;
    lk_okey = '0;
    ins_en = 1'b0;
    del_en = 1'b0;
    dir_en = 1'b0;
    dir_okey = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Directed: key A leaves a stale copy in way 0 of its first set, key B
    // takes that way, and A, looked up right behind B, goes to sub-table 1.
    // A then stays on the lookup key for idle cycles while the arrays'
    // read data still hold the stale copy of A under B's valid bit.
    key_a = random_key();
    key_b = key_with_set0(set_of(0, key_a), key_a);
    lookup(key_a, 1'b0, 1'b0, 5);
    repeat (LOOKUP_LAT + 2) idle_cycle(key_a);
    lookup(key_a, 1'b1, 1'b0, 0);
    repeat (LOOKUP_LAT + 2) idle_cycle(key_a);
    lookup(key_b, 1'b0, 1'b0, 7);
    lookup(key_a, 1'b0, 1'b0, 9);
    repeat (LOOKUP_LAT - 1) idle_cycle(key_a);
    want_expect_loc = 1'b1;
    expect_loc = loc_of(1, set_of(1, key_a), 0);
    repeat (12) idle_cycle(key_a);
    check(!want_expect_loc, "key A was not offered way 0 of sub-table 1");
    lookup(key_a, 1'b0, 1'b0, 0);
    lookup(key_b, 1'b0, 1'b0, 0);
    repeat (LOOKUP_LAT + 2) idle_cycle(key_b);

    // Random: keys of a few sets, back-to-back and spaced lookups, deletes
    // on hits and as victims, and idle cycles with any key on the port. The
    // first FULL_KEYS keys share both sets, so their sets fill.
    for (int i = 0; i < int'(FULL_KEYS); i++) begin
      pool[i] = (i == 0) ? random_key() : key_with_sets(set_of(0, pool[0]), set_of(1, pool[0]));
    end
    for (int i = int'(FULL_KEYS); i < int'(POOL_KEYS); i++) begin
      pool[i] = (i % 4 == 0) ? random_key() :
          key_with_set0(set_of(0, pool[i-(i%4)]), pool[i-(i%4)]);
    end
    // The open pipeline never looks up one key in two adjacent cycles
    for (int n = 0; n < int'(RANDOM_OPS); n++) begin
      logic [KEY_W-1:0] key;
      do key = pool[$urandom_range(POOL_KEYS-1)]; while (stage[0].valid && stage[0].okey == key);
      if ($urandom_range(2) == 0) begin
        idle_cycle(key);
      end else begin
        lookup(key, $urandom_range(2) == 0, $urandom_range(4) == 0, $urandom_range(ACC_LINES - 1));
      end
    end
    repeat (LOOKUP_LAT + 2) idle_cycle(pool[0]);

    $display("tb_dsk_sched_index: %0d lookups, %0d hits, %0d inserts, %0d deletes, %0d full",
             lookups, hits, inserts, deletes, full);
    check(hits > 1000 && inserts > 1000 && deletes > 1000 && full > 0,
          "random phase reached too few hits, inserts, deletes or full sets");
    if (errors != 0) $fatal(1, "tb_dsk_sched_index FAILED with %0d errors", errors);
    $display("tb_dsk_sched_index PASSED");
    $finish;
  end

endmodule
