// =============================================================================
// dsk_part_build.sv : prefix sums, row load, top rows and scatter
// =============================================================================

module dsk_part_build
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    localparam int unsigned NB         = $clog2(N_CLUSTERS),
    localparam int unsigned WORDS      = WINDOW_NNZ / N_CLUSTERS,
    localparam int unsigned WADDR_W    = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // window being built and scattered
    input  logic             i_build_start,
    input  logic             i_scatter_start,
    input  logic [CNT_W-1:0] i_nnz,
    input  logic [CNT_W-1:0] i_nrows,
    input  logic [CNT_W-1:0] i_nkeys,
    input  logic             i_build_buf,
    output logic             o_build_done,
    output logic             o_scatter_done,

    // window on the lanes, row load
    input  logic             i_load_start,
    input  logic [CNT_W-1:0] i_load_nrows,
    input  logic             i_has_prev,
    input  logic             i_lane_buf,
    input  logic             i_lanes_busy,
    output logic             o_load_done,

    // copy reads of the window being built
    output logic                                      o_row_rd_en,
    output logic          [   WADDR_W-1:0]            o_row_rd_addr,
    input  dsk_part_row_t [N_CLUSTERS-1:0]            i_row_rd_data,
    output logic                                      o_key_rd_en,
    output logic          [   WADDR_W-1:0]            o_key_rd_addr,
    input  logic          [N_CLUSTERS-1:0][CNT_W-1:0] i_key_rd_data,
    output logic                                      o_rec_rd_en,
    output logic          [   WADDR_W-1:0]            o_rec_rd_addr,
    input  dsk_part_rec_t [N_CLUSTERS-1:0]            i_rec_rd_data,

    // row word reads of the window on the lanes
    output logic                           o_load_rd_en,
    output logic          [   WADDR_W-1:0] o_load_rd_addr,
    input  dsk_part_row_t [N_CLUSTERS-1:0] i_load_rd_data,

    // assignment table of the previous window
    output logic [N_CLUSTERS-1:0]              o_asg_rd_en,
    output logic [N_CLUSTERS-1:0][WADDR_W-1:0] o_asg_rd_addr,
    input  logic [N_CLUSTERS-1:0][   CL_W-1:0] i_asg_rd_data,

    // row load
    output logic                                         o_place_we,
    output logic            [   WADDR_W-1:0]             o_place_waddr,
    output dsk_part_place_t [N_CLUSTERS-1:0]             o_place_wdata,
    output logic            [N_CLUSTERS-1:0][LOAD_W-1:0] o_load_add,
    output logic            [N_CLUSTERS-1:0][ROOM_W-1:0] o_rows_add,
    output logic            [N_CLUSTERS-1:0][ROOM_W-1:0] o_used_add,
    input  logic            [N_CLUSTERS-1:0][ROOM_W-1:0] i_room,
    input  logic            [N_CLUSTERS-1:0][ROOM_W-1:0] i_used,
    output dsk_part_top_t   [N_CLUSTERS-1:0]             o_top,

    // runs for the passes, read from the window on the lanes
    input  logic                           i_row_run_rd_en,
    input  logic          [   WADDR_W-1:0] i_row_run_rd_addr,
    output dsk_part_run_t [N_CLUSTERS-1:0] o_row_run_rd_data,
    input  logic                           i_key_run_rd_en,
    input  logic          [   WADDR_W-1:0] i_key_run_rd_addr,
    output dsk_part_run_t [N_CLUSTERS-1:0] o_key_run_rd_data
);

  localparam int unsigned N = N_CLUSTERS;

  function automatic logic [CNT_W-1:0] words_of(input logic [CNT_W-1:0] count);
    return CNT_W'((32'(count) + N - 1) >> NB);
  endfunction

  // ---------------------------------------------------------------------------
  // Prefix sums: key and row degrees into starts, one word per cycle each
  // ---------------------------------------------------------------------------
  logic                          pre_active_r;
  logic [  CNT_W-1:0]            key_issue_r;
  logic                          key_data_r;
  logic [WADDR_W-1:0]            key_data_word_r;
  logic [  CNT_W-1:0]            key_base_r;
  logic [      N-1:0][ ID_W-1:0] key_start_wdata;
  logic [  CNT_W-1:0]            key_sum;
  logic [  CNT_W-1:0]            row_issue_r;
  logic                          row_data_r;
  logic [WADDR_W-1:0]            row_data_word_r;
  logic [  CNT_W-1:0]            row_base_r;
  logic [      N-1:0][ ID_W-1:0] row_start_wdata;
  logic [  CNT_W-1:0]            row_sum;
  logic [      N-1:0]            key_live_r;
  logic [      N-1:0]            row_live_r;
  logic [      N-1:0][CNT_W-1:0] key_term;
  logic [      N-1:0][CNT_W-1:0] row_term;
  logic [      N-1:0][CNT_W-1:0] key_incl;
  logic [      N-1:0][CNT_W-1:0] row_incl;

  // Inclusive prefix sums in log2(N) adder levels. A serial chain of N
  // adds, each stage also fanning out to the start-table copies, missed
  // 3.0 ns at N = 8.
  function automatic logic [N-1:0][CNT_W-1:0] prefix_incl(input logic [N-1:0][CNT_W-1:0] term);
    logic [N-1:0][CNT_W-1:0] level;
    level = term;
    for (int d = 1; d < int'(N); d = d * 2) begin
      for (int s = int'(N) - 1; s >= d; s--) begin
        level[s] = level[s] + level[s-d];
      end
    end
    return level;
  endfunction

  assign o_key_rd_en   = pre_active_r && (key_issue_r < words_of(i_nkeys));
  assign o_key_rd_addr = WADDR_W'(key_issue_r);
  assign o_row_rd_en   = pre_active_r && (row_issue_r < words_of(i_nrows));
  assign o_row_rd_addr = WADDR_W'(row_issue_r);

  always_comb begin
    for (int s = 0; s < int'(N); s++) begin
      key_term[s] = key_live_r[s] ? CNT_W'(i_key_rd_data[s]) : '0;
      row_term[s] = row_live_r[s] ? CNT_W'(i_row_rd_data[s].degree) : '0;
    end
    key_incl = prefix_incl(key_term);
    row_incl = prefix_incl(row_term);
    for (int s = 0; s < int'(N); s++) begin
      key_start_wdata[s] = ID_W'(key_base_r + ((s == 0) ? '0 : key_incl[s-1]));
      row_start_wdata[s] = ID_W'(row_base_r + ((s == 0) ? '0 : row_incl[s-1]));
    end
    key_sum = key_base_r + key_incl[N-1];
    row_sum = row_base_r + row_incl[N-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pre_active_r <= 1'b0;
      key_data_r   <= 1'b0;
      row_data_r   <= 1'b0;
    end else begin
      if (i_build_start) begin
        pre_active_r <= 1'b1;
      end else if (!o_key_rd_en && !key_data_r && !o_row_rd_en && !row_data_r) begin
        pre_active_r <= 1'b0;
      end
      key_data_r <= o_key_rd_en;
      row_data_r <= o_row_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_build_start) begin
      key_issue_r <= '0;
      key_base_r  <= '0;
      row_issue_r <= '0;
      row_base_r  <= '0;
    end else begin
      if (o_key_rd_en) begin
        key_issue_r <= key_issue_r + 1'b1;
      end
      if (key_data_r) begin
        key_base_r <= key_sum;
      end
      if (o_row_rd_en) begin
        row_issue_r <= row_issue_r + 1'b1;
      end
      if (row_data_r) begin
        row_base_r <= row_sum;
      end
    end
    key_data_word_r <= WADDR_W'(key_issue_r);
    row_data_word_r <= WADDR_W'(row_issue_r);
    for (int s = 0; s < int'(N); s++) begin
      key_live_r[s] <= (32'(key_issue_r) * N + s) < 32'(i_nkeys);
      row_live_r[s] <= (32'(row_issue_r) * N + s) < 32'(i_nrows);
    end
  end

  assign o_build_done = !pre_active_r && !i_build_start;

  // ---------------------------------------------------------------------------
  // Row load: word read, carried-row lookups, then the load
  // ---------------------------------------------------------------------------
  // Words wait for their lookups in a small reorder queue, and every bank
  // serves the oldest waiting lookup of any queued word. A word whose
  // carried rows share a bank therefore delays no later word's lookups,
  // and words leave in row order.
  localparam int unsigned LOOK_DEPTH = 4;
  localparam int unsigned LPTR_W = $clog2(LOOK_DEPTH);
  localparam int unsigned LCNT_W = LPTR_W + 1;

  logic                                                  load_active_r;
  logic          [     CNT_W-1:0]                        load_issue_r;
  logic                                                  load_data_r;
  logic          [   WADDR_W-1:0]                        load_data_word_r;
  logic          [         N-1:0]                        arrive_in;
  logic          [         N-1:0]                        arrive_todo;

  logic          [LOOK_DEPTH-1:0][WADDR_W-1:0]           look_word_r;
  dsk_part_row_t [LOOK_DEPTH-1:0][      N-1:0]           look_row_r;
  logic          [LOOK_DEPTH-1:0][      N-1:0]           look_in_r;
  logic          [LOOK_DEPTH-1:0][      N-1:0]           look_wait_r;
  logic          [LOOK_DEPTH-1:0][      N-1:0][CL_W-1:0] look_aff_r;
  logic          [    LPTR_W-1:0]                        look_head_r;
  logic          [    LPTR_W-1:0]                        look_tail_r;
  logic          [    LCNT_W-1:0]                        look_count_r;
  logic                                                  look_pop;

  logic          [         N-1:0]                        grant_valid;
  logic          [         N-1:0][ LPTR_W-1:0]           grant_slot;
  logic          [         N-1:0][     NB-1:0]           grant_lane;
  logic          [         N-1:0]                        answer_valid_r;
  logic          [         N-1:0][ LPTR_W-1:0]           answer_slot_r;
  logic          [         N-1:0][     NB-1:0]           answer_lane_r;
  logic          [         N-1:0][   CL_W-1:0]           head_aff;

  logic                                                  fin_valid_r;
  logic          [   WADDR_W-1:0]                        fin_word_r;
  dsk_part_row_t [         N-1:0]                        fin_row_r;
  logic          [         N-1:0]                        fin_in_r;
  logic          [         N-1:0][   CL_W-1:0]           fin_aff_r;

  always_comb begin
    for (int s = 0; s < int'(N); s++) begin
      arrive_in[s]   = (32'(load_data_word_r) * N + s) < 32'(i_load_nrows);
      arrive_todo[s] = arrive_in[s] && i_has_prev && i_load_rd_data[s].carry;
    end
  end

  // Every word read is queued or in flight, so the credit needs no pop.
  assign o_load_rd_en = load_active_r && (load_issue_r < words_of(
      i_load_nrows
  )) && ((32'(look_count_r) + 32'(load_data_r)) < LOOK_DEPTH);
  assign o_load_rd_addr = WADDR_W'(load_issue_r);

  // Carried-row lookups: the assignment table is banked by row mod N, and
  // each bank serves the oldest word's lowest-numbered waiting row.
  always_comb begin
    o_asg_rd_en   = '0;
    o_asg_rd_addr = '0;
    grant_valid   = '0;
    grant_slot    = '0;
    grant_lane    = '0;
    for (int b = 0; b < int'(N); b++) begin
      for (int k = 0; k < int'(LOOK_DEPTH); k++) begin
        for (int s = 0; s < int'(N); s++) begin
          logic [LPTR_W-1:0] slot;
          slot = look_head_r + LPTR_W'(k);
          if (!grant_valid[b] && (32'(k) < 32'(look_count_r)) && look_wait_r[slot][s]
              && (NB'(look_row_r[slot][s].prev_row) == NB'(b))) begin
            grant_valid[b]   = 1'b1;
            grant_slot[b]    = slot;
            grant_lane[b]    = NB'(s);
            o_asg_rd_en[b]   = 1'b1;
            o_asg_rd_addr[b] = WADDR_W'(look_row_r[slot][s].prev_row >> NB);
          end
        end
      end
    end
  end

  // The head word leaves once all its lookups have been granted. The
  // answers of its last grants arrive in that cycle and are taken on the
  // way out.
  always_comb begin
    for (int s = 0; s < int'(N); s++) begin
      logic [NB-1:0] bank;
      bank        = NB'(look_row_r[look_head_r][s].prev_row);
      head_aff[s] = look_aff_r[look_head_r][s];
      if (answer_valid_r[bank] && (answer_slot_r[bank] == look_head_r)
          && (answer_lane_r[bank] == NB'(s))) begin
        head_aff[s] = i_asg_rd_data[bank];
      end
    end
    look_pop = (look_count_r != '0) && (look_wait_r[look_head_r] == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      load_active_r  <= 1'b0;
      load_data_r    <= 1'b0;
      look_head_r    <= '0;
      look_tail_r    <= '0;
      look_count_r   <= '0;
      answer_valid_r <= '0;
      fin_valid_r    <= 1'b0;
    end else begin
      if (i_load_start) begin
        load_active_r <= 1'b1;
      end else if ((load_issue_r >= words_of(
              i_load_nrows
          )) && !load_data_r && (look_count_r == '0) && !fin_valid_r) begin
        load_active_r <= 1'b0;
      end
      load_data_r <= o_load_rd_en;
      if (load_data_r) begin
        look_tail_r <= look_tail_r + 1'b1;
      end
      if (look_pop) begin
        look_head_r <= look_head_r + 1'b1;
      end
      look_count_r   <= look_count_r + LCNT_W'(load_data_r) - LCNT_W'(look_pop);
      answer_valid_r <= grant_valid;
      fin_valid_r    <= look_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_start) begin
      load_issue_r <= '0;
    end else if (o_load_rd_en) begin
      load_issue_r <= load_issue_r + 1'b1;
    end
    if (o_load_rd_en) begin
      load_data_word_r <= WADDR_W'(load_issue_r);
    end
    answer_slot_r <= grant_slot;
    answer_lane_r <= grant_lane;
    for (int b = 0; b < int'(N); b++) begin
      if (grant_valid[b]) begin
        look_wait_r[grant_slot[b]][grant_lane[b]] <= 1'b0;
      end
      if (answer_valid_r[b]) begin
        look_aff_r[answer_slot_r[b]][answer_lane_r[b]] <= i_asg_rd_data[b];
      end
    end
    if (load_data_r) begin
      look_word_r[look_tail_r] <= load_data_word_r;
      look_row_r[look_tail_r]  <= i_load_rd_data;
      look_in_r[look_tail_r]   <= arrive_in;
      look_wait_r[look_tail_r] <= arrive_todo;
    end
    if (look_pop) begin
      fin_word_r <= look_word_r[look_head_r];
      fin_row_r  <= look_row_r[look_head_r];
      fin_in_r   <= look_in_r[look_head_r];
      fin_aff_r  <= head_aff;
    end
  end

  // ---------------------------------------------------------------------------
  // Load of a finished word: placement, loads, top rows
  // ---------------------------------------------------------------------------
  dsk_part_place_t [N-1:0]             place_word;
  logic            [N-1:0][LOAD_W-1:0] load_add;
  logic            [N-1:0][ROOM_W-1:0] rows_add;
  logic                                carried;

  // A directory hit is placed on its cluster when it fits, counted with
  // the earlier hits of the word on that cluster. The counts are one-hot
  // vectors per cluster, checked against the free room of every cluster.
  localparam int unsigned CLI_W = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0][ROOM_W-1:0] used_add;
  logic [N-1:0]             carried_lane;
  logic [N-1:0]             want_lane;
  logic [N-1:0]             hit_lane;
  logic [N-1:0][     N-1:0] want_on;
  logic [N-1:0][     N-1:0] fits_on;
  logic [N-1:0][  ROOM_W:0] free_room;

  // Words finish in consecutive cycles, so the load keeps its own count of
  // the room used. It is the first phase to place rows of the window.
  logic [N-1:0][ROOM_W-1:0] load_used_r;

  always_comb begin
    for (int s = 0; s < int'(N); s++) begin
      carried_lane[s] = fin_in_r[s] && i_has_prev && fin_row_r[s].carry;
      want_lane[s]    = fin_in_r[s] && !carried_lane[s] && fin_row_r[s].hit;
      for (int c = 0; c < int'(N); c++) begin
        want_on[c][s] = want_lane[s] && (CLI_W'(fin_row_r[s].cluster) == CLI_W'(c));
      end
    end
    for (int c = 0; c < int'(N); c++) begin
      free_room[c] = (ROOM_W + 1)'(i_room[c]) - (ROOM_W + 1)'(load_used_r[c]);
      for (int s = 0; s < int'(N); s++) begin
        logic [N-1:0] earlier;
        for (int q = 0; q < int'(N); q++) begin
          earlier[q] = (q <= s) && want_on[c][q];
        end
        fits_on[c][s] = !free_room[c][ROOM_W] &&
            (32'(count_ones(TREE_N'(earlier))) <= 32'(free_room[c]));
      end
    end
    for (int s = 0; s < int'(N); s++) begin
      hit_lane[s] = want_lane[s] && fits_on[CLI_W'(fin_row_r[s].cluster)][s];
    end
  end

  // placement
  always_comb begin
    place_word = '0;
    for (int s = 0; s < int'(N); s++) begin
      carried = carried_lane[s];
      place_word[s].carried = carried;
      place_word[s].placed = carried || hit_lane[s];
      place_word[s].cluster = carried ? fin_aff_r[s] : (hit_lane[s] ? fin_row_r[s].cluster : '0);
      place_word[s].aff_valid = fin_in_r[s] && (carried || fin_row_r[s].hit);
      place_word[s].aff = carried ? fin_aff_r[s] : fin_row_r[s].cluster;
    end
  end

  // cluster sums by tree
  always_comb begin
    for (int c = 0; c < int'(N); c++) begin
      logic [TREE_N-1:0][CAP_W-1:0] degree_on;
      logic [     N-1:0]            row_on;
      degree_on = '0;
      for (int s = 0; s < int'(N); s++) begin
        row_on[s] = (carried_lane[s] && (32'(fin_aff_r[s]) == c)) || (hit_lane[s] && want_on[c][s]);
        degree_on[s] = row_on[s] ? CAP_W'(fin_row_r[s].degree) : '0;
      end
      load_add[c] = LOAD_W'(sum_tree(degree_on));
      rows_add[c] = ROOM_W'(count_ones(TREE_N'(row_on)));
      used_add[c] = ROOM_W'(count_ones(TREE_N'(hit_lane & want_on[c])));
    end
  end

  // Top rows: rank every kept and new row against the others, keep the
  // first N. Empty entries rank last, by position, so the ranks are distinct.
  dsk_part_top_t [2*N-1:0] cand;
  logic [2*N-1:0][$clog2(2*N):0] cand_rank;
  dsk_part_top_t [N-1:0] top_r;
  dsk_part_top_t [N-1:0] top_nxt;

  // Only the degree and the row order the entries.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic beats(input dsk_part_top_t x, input int xi, input dsk_part_top_t y,
                                 input int yi);
    if (x.valid != y.valid) return x.valid;
    if (!x.valid) return xi < yi;
    if (x.degree != y.degree) return x.degree > y.degree;
    return x.row < y.row;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int e = 0; e < int'(N); e++) begin
      cand[e]           = top_r[e];
      cand[N+e].valid   = fin_in_r[e];
      cand[N+e].row     = ID_W'(32'(fin_word_r) * N + e);
      cand[N+e].degree  = fin_row_r[e].degree;
      cand[N+e].carried = place_word[e].placed;
      cand[N+e].aff     = place_word[e].cluster;
    end
    for (int e = 0; e < 2 * int'(N); e++) begin
      cand_rank[e] = '0;
      for (int f = 0; f < 2 * int'(N); f++) begin
        if (f != e && beats(cand[f], f, cand[e], e)) begin
          cand_rank[e] = cand_rank[e] + 1'b1;
        end
      end
    end
    top_nxt = '0;
    for (int k = 0; k < int'(N); k++) begin
      for (int e = 0; e < 2 * int'(N); e++) begin
        if (32'(cand_rank[e]) == k) begin
          top_nxt[k] = dsk_part_top_t'(top_nxt[k] | cand[e]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_place_we <= 1'b0;
    end else begin
      o_place_we <= fin_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_start) begin
      top_r       <= '0;
      load_used_r <= '0;
    end else if (fin_valid_r) begin
      top_r <= top_nxt;
      for (int c = 0; c < int'(N); c++) begin
        load_used_r[c] <= load_used_r[c] + used_add[c];
      end
    end
    o_place_waddr <= fin_word_r;
    o_place_wdata <= place_word;
    o_load_add    <= fin_valid_r ? load_add : '0;
    o_rows_add    <= fin_valid_r ? rows_add : '0;
    o_used_add    <= fin_valid_r ? used_add : '0;
  end

  assign o_top = top_r;
  assign o_load_done = !load_active_r && !o_place_we && !i_load_start;

  // ---------------------------------------------------------------------------
  // Scatter: record words into both runs
  // ---------------------------------------------------------------------------
  logic                         scat_active_r;
  logic [  CNT_W-1:0]           rec_issue_r;
  logic                         rec_data_r;
  logic [WADDR_W-1:0]           rec_data_word_r;
  logic [      N-1:0]           rec_lane_valid;
  logic [      N-1:0][ID_W-1:0] rec_row;
  logic [      N-1:0][ID_W-1:0] rec_key;
  logic [      N-1:0][ID_W-1:0] rec_row_rank;
  logic [      N-1:0][ID_W-1:0] rec_key_rank;
  logic                         row_take_next;
  logic                         key_take_next;
  logic                         row_scat_idle;
  logic                         key_scat_idle;

  assign o_rec_rd_en = scat_active_r && (rec_issue_r < words_of(
      i_nnz
  )) && row_take_next && key_take_next;
  assign o_rec_rd_addr = WADDR_W'(rec_issue_r);

  always_comb begin
    for (int l = 0; l < int'(N); l++) begin
      rec_lane_valid[l] = (32'(rec_data_word_r) * N + l) < 32'(i_nnz);
      rec_row[l]        = i_rec_rd_data[l].row;
      rec_key[l]        = i_rec_rd_data[l].key;
      rec_row_rank[l]   = i_rec_rd_data[l].row_rank;
      rec_key_rank[l]   = i_rec_rd_data[l].key_rank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      scat_active_r <= 1'b0;
      rec_data_r    <= 1'b0;
    end else begin
      if (i_scatter_start) begin
        scat_active_r <= 1'b1;
      end else if ((rec_issue_r >= words_of(
              i_nnz
          )) && !rec_data_r && row_scat_idle && key_scat_idle) begin
        scat_active_r <= 1'b0;
      end
      rec_data_r <= o_rec_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_scatter_start) begin
      rec_issue_r <= '0;
    end else if (o_rec_rd_en) begin
      rec_issue_r <= rec_issue_r + 1'b1;
    end
    if (o_rec_rd_en) begin
      rec_data_word_r <= WADDR_W'(rec_issue_r);
    end
  end

  assign o_scatter_done = !scat_active_r && !i_scatter_start;

  dsk_part_scatter #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_row_scatter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_start_we   (row_data_r),
      .i_start_waddr(row_data_word_r),
      .i_start_wdata(row_start_wdata),
      .i_valid      (rec_data_r),
      .i_lane_valid (rec_lane_valid),
      .i_vertex     (rec_row),
      .i_rank       (rec_row_rank),
      .i_other      (rec_key),
      .o_take_next  (row_take_next),
      .o_idle       (row_scat_idle),
      .i_wr_buf     (i_build_buf),
      .i_run_rd_en  (i_row_run_rd_en),
      .i_run_rd_buf (i_lane_buf),
      .i_run_rd_addr(i_row_run_rd_addr),
      .o_run_rd_data(o_row_run_rd_data)
  );

  dsk_part_scatter #(
      .N_CLUSTERS(N_CLUSTERS),
      .WINDOW_NNZ(WINDOW_NNZ)
  ) u_key_scatter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_start_we   (key_data_r),
      .i_start_waddr(key_data_word_r),
      .i_start_wdata(key_start_wdata),
      .i_valid      (rec_data_r),
      .i_lane_valid (rec_lane_valid),
      .i_vertex     (rec_key),
      .i_rank       (rec_key_rank),
      .i_other      (rec_row),
      .o_take_next  (key_take_next),
      .o_idle       (key_scat_idle),
      .i_wr_buf     (i_build_buf),
      .i_run_rd_en  (i_key_run_rd_en),
      .i_run_rd_buf (i_lane_buf),
      .i_run_rd_addr(i_key_run_rd_addr),
      .o_run_rd_data(o_key_run_rd_data)
  );

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_row_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (pre_active_r && !i_build_start && !o_row_rd_en && !row_data_r) |-> (row_base_r == i_nnz));
  a_key_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (pre_active_r && !i_build_start && !o_key_rd_en && !key_data_r) |-> (key_base_r == i_nnz));
  a_build_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_build_start |-> !pre_active_r && !scat_active_r);
  a_load_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_load_start |-> !load_active_r && (i_used == '0));
  a_look_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    load_data_r |-> (32'(look_count_r) < LOOK_DEPTH));
  // An answer is for a word still queued, and a word leaves only with all
  // its answers in or arriving.
  for (genvar b = 0; b < int'(N); b++) begin : g_answer_assert
    a_answer_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      answer_valid_r[b] |-> (32'(LPTR_W'(answer_slot_r[b] - look_head_r)) < 32'(look_count_r)));
  end
  // The lanes' runs are never written, and the copy being built is never
  // the lanes' own.
  a_lane_runs_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_lanes_busy && (scat_active_r || pre_active_r)) |-> (i_build_buf != i_lane_buf));
`endif

endmodule
