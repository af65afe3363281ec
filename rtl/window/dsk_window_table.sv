// =============================================================================
// dsk_window_table.sv : d-left key table pair with forwarding pipeline
// =============================================================================

module dsk_window_table
  import dsk_pkg::*;
  import dsk_window_pkg::*;
#(
    parameter  int unsigned SETS        = 512,
    parameter  int unsigned EPOCH_W     = 12,
    parameter  bit          PREV_LOOKUP = 1'b0,
    localparam int unsigned SET_W       = (SETS > 1) ? $clog2(SETS) : 1
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_buf,
    input logic [1:0][EPOCH_W-1:0] i_epoch,
    input logic                    i_prev_en,

    // lookup request, stage A
    input logic             i_a_valid,
    input logic [KEY_W-1:0] i_a_key,
    input logic             i_kill,

    // decision, stage E
    output logic                    o_e_valid,
    output logic                    o_e_hit,
    output logic                    o_e_full,
    output dsk_win_ent_t            o_e_entry,
    output logic         [ID_W-1:0] o_e_old_tail,
    input  logic                    i_e_commit,
    input  logic         [ID_W-1:0] i_e_index,
    input  logic         [ID_W-1:0] i_e_new_id,

    // invalidation of idle buffers
    input logic [1:0]            i_scrub_en,
    input logic [1:0][SET_W-1:0] i_scrub_addr
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               valid;
    logic [EPOCH_W-1:0] epoch;
    dsk_win_ent_t       ent;
  } slot_t;

  typedef slot_t [WAYS-1:0] set_t;

  // The RAM keeps only the fields that are read: the degree in the
  // contraction-key table, for the key port, and the carry fields in the
  // output-key table, for the tap.
  typedef struct packed {
    logic               valid;
    logic [EPOCH_W-1:0] epoch;
    logic [KEY_W-1:0]   key;
    logic [ID_W-1:0]    id;
    logic [ID_W-1:0]    tail;
    logic [CNT_W-1:0]   degree;
  } key_slot_t;

  typedef struct packed {
    logic               valid;
    logic [EPOCH_W-1:0] epoch;
    logic [KEY_W-1:0]   key;
    logic [ID_W-1:0]    id;
    logic [ID_W-1:0]    tail;
    logic               carry;
    logic [ID_W-1:0]    prev_row;
  } row_slot_t;

  localparam int unsigned KEY_SLOT_W = $bits(key_slot_t);
  localparam int unsigned ROW_SLOT_W = $bits(row_slot_t);
  localparam int unsigned STORE_W = PREV_LOOKUP ? ROW_SLOT_W : KEY_SLOT_W;
  localparam int unsigned SET_BITS = WAYS * STORE_W;

  typedef logic [WAYS-1:0][STORE_W-1:0] stored_set_t;

  // set to its stored form
  function automatic stored_set_t store_set(input set_t set);
    stored_set_t stored;
    key_slot_t   key_slot;
    row_slot_t   row_slot;
    for (int w = 0; w < WAYS; w++) begin
      key_slot = '{
          valid: set[w].valid,
          epoch: set[w].epoch,
          key: set[w].ent.key,
          id: set[w].ent.id,
          tail: set[w].ent.tail,
          degree: set[w].ent.degree
      };
      row_slot = '{
          valid: set[w].valid,
          epoch: set[w].epoch,
          key: set[w].ent.key,
          id: set[w].ent.id,
          tail: set[w].ent.tail,
          carry: set[w].ent.carry,
          prev_row: set[w].ent.prev_row
      };
      stored[w] = PREV_LOOKUP ? STORE_W'(row_slot) : STORE_W'(key_slot);
    end
    return stored;
  endfunction

  // stored form back to a set, the fields not kept read as zero
  function automatic set_t load_set(input stored_set_t stored);
    set_t      set;
    key_slot_t key_slot;
    row_slot_t row_slot;
    set = '0;
    for (int w = 0; w < WAYS; w++) begin
      key_slot = key_slot_t'(KEY_SLOT_W'(stored[w]));
      row_slot = row_slot_t'(ROW_SLOT_W'(stored[w]));
      if (PREV_LOOKUP) begin
        set[w].valid        = row_slot.valid;
        set[w].epoch        = row_slot.epoch;
        set[w].ent.key      = row_slot.key;
        set[w].ent.id       = row_slot.id;
        set[w].ent.tail     = row_slot.tail;
        set[w].ent.carry    = row_slot.carry;
        set[w].ent.prev_row = row_slot.prev_row;
      end else begin
        set[w].valid      = key_slot.valid;
        set[w].epoch      = key_slot.epoch;
        set[w].ent.key    = key_slot.key;
        set[w].ent.id     = key_slot.id;
        set[w].ent.tail   = key_slot.tail;
        set[w].ent.degree = key_slot.degree;
      end
    end
    return set;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  logic                        b_valid_r;
  logic [KEY_W-1:0]            b_key_r;
  logic                        b_buf_r;
  logic [ SUBS-1:0][SET_W-1:0] b_idx_r;

  logic                        c_valid_r;
  logic [KEY_W-1:0]            c_key_r;
  logic                        c_buf_r;
  logic [ SUBS-1:0][SET_W-1:0] c_idx_r;

  logic                        d_valid_r;
  logic [KEY_W-1:0]            d_key_r;
  logic                        d_buf_r;
  logic [ SUBS-1:0][SET_W-1:0] d_idx_r;
  set_t [ SUBS-1:0]            d_set_r;
  set_t [ SUBS-1:0]            d_prev_set_r;

  logic                        e_valid_r;
  logic [KEY_W-1:0]            e_key_r;
  logic                        e_buf_r;
  logic [ SUBS-1:0][SET_W-1:0] e_idx_r;
  set_t [ SUBS-1:0]            e_set_r;
  logic [ SUBS-1:0][ WAYS-1:0] e_match_r;
  logic                        e_same_r;
  logic                        e_prev_hit_r;
  logic [ ID_W-1:0]            e_prev_id_r;

  // ---------------------------------------------------------------------------
  // Write bus of the fill, current and previous cycle
  // ---------------------------------------------------------------------------
  logic                        wr_valid;
  logic                        wr_sub;
  logic [SET_W-1:0]            wr_idx;
  set_t                        wr_set;
  logic                        wr_last_valid_r;
  logic                        wr_last_buf_r;
  logic                        wr_last_sub_r;
  logic [SET_W-1:0]            wr_last_idx_r;
  set_t                        wr_last_set_r;
  logic                        last_sub_r;
  logic [      1:0]            last_way_r;

  // ---------------------------------------------------------------------------
  // Stage A: hash indices
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_a_valid && !i_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    b_key_r    <= i_a_key;
    b_buf_r    <= i_buf;
    b_idx_r[0] <= SET_W'(hash_0(i_a_key, SET_W));
    b_idx_r[1] <= SET_W'(hash_1(i_a_key, SET_W));
  end

  // ---------------------------------------------------------------------------
  // Stage B: set reads, both buffers
  // ---------------------------------------------------------------------------
  set_t [1:0][SUBS-1:0] rd_set;

  for (genvar b = 0; b < 2; b++) begin : g_buf
    for (genvar s = 0; s < SUBS; s++) begin : g_sub
      logic                    we;
      logic        [SET_W-1:0] waddr;
      stored_set_t             wdata;
      stored_set_t             rdata;
      logic                    fill_we;

      assign fill_we = wr_valid && (e_buf_r == 1'(b)) && (wr_sub == 1'(s));
      assign we      = fill_we || i_scrub_en[b];
      assign waddr   = fill_we ? wr_idx : i_scrub_addr[b];
      assign wdata   = fill_we ? store_set(wr_set) : '0;

      dsk_ram_1r1w #(
          .WIDTH(SET_BITS),
          .DEPTH(SETS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_re   (b_valid_r),
          .i_raddr(b_idx_r[s]),
          .o_rdata(rdata),
          .i_we   (we),
          .i_waddr(waddr),
          .i_wdata(wdata)
      );

      assign rd_set[b][s] = load_set(rdata);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r && !i_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    c_key_r <= b_key_r;
    c_buf_r <= b_buf_r;
    c_idx_r <= b_idx_r;
  end

  // ---------------------------------------------------------------------------
  // Stage C: forwarding of the writes the RAM read missed
  // ---------------------------------------------------------------------------
  set_t [SUBS-1:0] c_set;
  set_t [SUBS-1:0] c_prev_set;

  always_comb begin
    for (int s = 0; s < SUBS; s++) begin
      c_set[s]      = rd_set[c_buf_r][s];
      c_prev_set[s] = PREV_LOOKUP ? rd_set[!c_buf_r][s] : '0;
      if (wr_last_valid_r && (wr_last_buf_r == c_buf_r) && (wr_last_sub_r == 1'(s))
          && (wr_last_idx_r == c_idx_r[s])) begin
        c_set[s] = wr_last_set_r;
      end
      if (wr_valid && (e_buf_r == c_buf_r) && (wr_sub == 1'(s)) && (wr_idx == c_idx_r[s])) begin
        c_set[s] = wr_set;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r && !i_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    d_key_r      <= c_key_r;
    d_buf_r      <= c_buf_r;
    d_idx_r      <= c_idx_r;
    d_set_r      <= c_set;
    d_prev_set_r <= c_prev_set;
  end

  // ---------------------------------------------------------------------------
  // Stage D: eight-way compare, own table and previous window
  // ---------------------------------------------------------------------------
  logic [SUBS-1:0][WAYS-1:0] d_match;
  logic [SUBS-1:0][WAYS-1:0] d_prev_match;
  logic [ID_W-1:0]           d_prev_id;
  logic                      d_same;

  always_comb begin
    d_prev_id = '0;
    for (int s = 0; s < SUBS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        d_match[s][w] = d_set_r[s][w].valid && (d_set_r[s][w].epoch == i_epoch[d_buf_r])
                        && (d_set_r[s][w].ent.key == d_key_r);
        d_prev_match[s][w] = PREV_LOOKUP && i_prev_en && d_prev_set_r[s][w].valid
                             && (d_prev_set_r[s][w].epoch == i_epoch[!d_buf_r])
                             && (d_prev_set_r[s][w].ent.key == d_key_r);
        d_prev_id = d_prev_id | (d_prev_match[s][w] ? d_prev_set_r[s][w].ent.id : '0);
      end
    end
  end

  assign d_same = e_valid_r && (e_key_r == d_key_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_valid_r <= 1'b0;
    end else begin
      e_valid_r <= d_valid_r && !i_kill;
    end
  end

  // The set copy also takes the write made this cycle by the nonzero ahead.
  always_ff @(posedge i_clk) begin
    e_key_r      <= d_key_r;
    e_buf_r      <= d_buf_r;
    e_idx_r      <= d_idx_r;
    e_match_r    <= d_match;
    e_same_r     <= d_same;
    e_prev_hit_r <= (d_prev_match != '0);
    e_prev_id_r  <= d_prev_id;
    for (int s = 0; s < SUBS; s++) begin
      e_set_r[s] <= (wr_valid && (e_buf_r == d_buf_r) && (wr_sub == 1'(s))
                     && (wr_idx == d_idx_r[s])) ? wr_set : d_set_r[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage E: hit or insertion, set write
  // ---------------------------------------------------------------------------
  logic         [SUBS-1:0][WAYS-1:0] live;
  logic         [SUBS-1:0][     2:0] live_count;
  logic         [SUBS-1:0]           set_full;
  logic         [SUBS-1:0][     1:0] free_way;
  logic                              hit;
  logic                              hit_sub;
  logic         [     1:0]           hit_way;
  logic                              ins_sub;
  logic                              sel_sub;
  logic         [     1:0]           sel_way;
  // Valid and epoch of the selected slot are rewritten, never read.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                             cur_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  dsk_win_ent_t                      new_ent;

  always_comb begin
    for (int s = 0; s < SUBS; s++) begin
      live_count[s] = '0;
      free_way[s]   = '0;
      for (int w = 0; w < WAYS; w++) begin
        live[s][w]    = e_set_r[s][w].valid && (e_set_r[s][w].epoch == i_epoch[e_buf_r]);
        live_count[s] = live_count[s] + 3'(live[s][w]);
      end
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (!live[s][w]) begin
          free_way[s] = 2'(w);
        end
      end
      set_full[s] = (live_count[s] == 3'(WAYS));
    end
  end

  // hit location, the nonzero ahead first
  always_comb begin
    hit_sub = 1'b0;
    hit_way = '0;
    for (int s = SUBS - 1; s >= 0; s--) begin
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (e_match_r[s][w]) begin
          hit_sub = 1'(s);
          hit_way = 2'(w);
        end
      end
    end
    if (e_same_r) begin
      hit_sub = last_sub_r;
      hit_way = last_way_r;
    end
  end

  assign hit      = e_same_r || (e_match_r != '0);
  assign ins_sub  = (live_count[1] < live_count[0]) ? 1'b1 : 1'b0;
  assign sel_sub  = hit ? hit_sub : ins_sub;
  assign sel_way  = hit ? hit_way : free_way[ins_sub];
  assign cur_slot = e_set_r[sel_sub][sel_way];

  always_comb begin
    if (hit) begin
      new_ent        = cur_slot.ent;
      new_ent.tail   = i_e_index;
      new_ent.degree = cur_slot.ent.degree + 1'b1;
    end else begin
      new_ent.key      = e_key_r;
      new_ent.id       = i_e_new_id;
      new_ent.tail     = i_e_index;
      new_ent.degree   = CNT_W'(1);
      new_ent.carry    = e_prev_hit_r;
      new_ent.prev_row = e_prev_hit_r ? e_prev_id_r : '0;
    end
  end

  always_comb begin
    wr_set                = e_set_r[sel_sub];
    wr_set[sel_way].valid = 1'b1;
    wr_set[sel_way].epoch = i_epoch[e_buf_r];
    wr_set[sel_way].ent   = new_ent;
  end

  assign wr_valid     = i_e_commit;
  assign wr_sub       = sel_sub;
  assign wr_idx       = e_idx_r[sel_sub];

  assign o_e_valid    = e_valid_r;
  assign o_e_hit      = hit;
  assign o_e_full     = !hit && set_full[0] && set_full[1];
  assign o_e_entry    = new_ent;
  assign o_e_old_tail = cur_slot.ent.tail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_last_valid_r <= 1'b0;
    end else begin
      wr_last_valid_r <= wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_last_buf_r <= e_buf_r;
    wr_last_sub_r <= wr_sub;
    wr_last_idx_r <= wr_idx;
    wr_last_set_r <= wr_set;
    if (wr_valid) begin
      last_sub_r <= sel_sub;
      last_way_r <= sel_way;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_commit_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_e_commit |-> (e_valid_r && !o_e_full));
  a_scrub_not_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid |-> !i_scrub_en[e_buf_r]);
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e_valid_r |-> $onehot0(e_match_r));
  if (!PREV_LOOKUP) begin : g_degree_chk
    a_degree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_e_commit && hit) |-> (cur_slot.ent.degree != '1));
  end
`endif

endmodule
