// =============================================================================
// dsk_part_scatter.sv : start table and run array of one vertex kind
// =============================================================================

module dsk_part_scatter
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

    // start table writes from the prefix pass, one word of N starts
    input logic                            i_start_we,
    input logic [   WADDR_W-1:0]           i_start_waddr,
    input logic [N_CLUSTERS-1:0][ID_W-1:0] i_start_wdata,

    // one record word per lane
    input  logic                            i_valid,
    input  logic [N_CLUSTERS-1:0]           i_lane_valid,
    input  logic [N_CLUSTERS-1:0][ID_W-1:0] i_vertex,
    input  logic [N_CLUSTERS-1:0][ID_W-1:0] i_rank,
    input  logic [N_CLUSTERS-1:0][ID_W-1:0] i_other,
    output logic                            o_take_next,
    output logic                            o_idle,

    // run buffer written by this scatter, held while it runs
    input logic i_wr_buf,

    // run reads of the passes, one group per cycle
    input  logic                           i_run_rd_en,
    input  logic                           i_run_rd_buf,
    input  logic          [   WADDR_W-1:0] i_run_rd_addr,
    output dsk_part_run_t [N_CLUSTERS-1:0] o_run_rd_data
);

  localparam int unsigned N = N_CLUSTERS;

  // Record words between the start lookup and the bank queues. Four words
  // cover the two in flight and one waiting, so the scatter takes a record
  // word in every cycle while the bank queues accept.
  localparam int unsigned WORD_DEPTH = 4;
  localparam int unsigned WPTR_W = $clog2(WORD_DEPTH);
  localparam int unsigned WCNT_W = WPTR_W + 1;

  // A bank queue holds a whole word aimed at one bank, and twice that keeps
  // the queues from blocking the word stream on random positions.
  localparam int unsigned BANK_DEPTH = 2 * N;
  localparam int unsigned BPTR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BCNT_W = BPTR_W + 1;

  typedef logic [N-1:0][ID_W-1:0] start_word_t;

  // ---------------------------------------------------------------------------
  // Start lookups, lane l on replica l
  // ---------------------------------------------------------------------------
  logic                               look_valid_r;
  logic          [N-1:0]              look_lane_r;
  logic          [N-1:0][     NB-1:0] look_slot_r;
  logic          [N-1:0][   ID_W-1:0] look_rank_r;
  dsk_part_run_t [N-1:0]              look_entry_r;
  start_word_t   [N-1:0]              start_rdata;
  logic          [N-1:0]              start_re;
  logic          [N-1:0][WADDR_W-1:0] start_raddr;
  logic          [N-1:0][   ID_W-1:0] look_pos;

  always_comb begin
    for (int l = 0; l < int'(N); l++) begin
      start_re[l]    = i_valid && i_lane_valid[l];
      start_raddr[l] = WADDR_W'(i_vertex[l] >> NB);
      look_pos[l]    = start_rdata[l][look_slot_r[l]] + look_rank_r[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      look_valid_r <= 1'b0;
    end else begin
      look_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < int'(N); l++) begin
      look_lane_r[l]         <= i_lane_valid[l];
      look_slot_r[l]         <= NB'(i_vertex[l]);
      look_rank_r[l]         <= i_rank[l];
      look_entry_r[l].vertex <= i_vertex[l];
      look_entry_r[l].other  <= i_other[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Word queue of placed records
  // ---------------------------------------------------------------------------
  logic          [WORD_DEPTH-1:0][   N-1:0]           word_lane_r;
  logic          [WORD_DEPTH-1:0][   N-1:0][ID_W-1:0] word_pos_r;
  dsk_part_run_t [WORD_DEPTH-1:0][   N-1:0]           word_entry_r;
  logic          [    WPTR_W-1:0]                     word_head_r;
  logic          [    WPTR_W-1:0]                     word_tail_r;
  logic          [    WCNT_W-1:0]                     word_count_r;
  logic                                               word_pop;
  logic          [         N-1:0]                     head_lane;
  logic          [         N-1:0][ID_W-1:0]           head_pos;
  dsk_part_run_t [         N-1:0]                     head_entry;

  // Every word taken is either in flight or queued, so the credit test
  // needs no pop.
  assign o_take_next = (32'(word_count_r) + 32'(i_valid) + 32'(look_valid_r)) < WORD_DEPTH;

  assign head_lane   = word_lane_r[word_head_r];
  assign head_pos    = word_pos_r[word_head_r];
  assign head_entry  = word_entry_r[word_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      word_head_r  <= '0;
      word_tail_r  <= '0;
      word_count_r <= '0;
    end else begin
      if (look_valid_r) begin
        word_tail_r <= word_tail_r + 1'b1;
      end
      if (word_pop) begin
        word_head_r <= word_head_r + 1'b1;
      end
      word_count_r <= word_count_r + WCNT_W'(look_valid_r) - WCNT_W'(word_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_valid_r) begin
      word_lane_r[word_tail_r]  <= look_lane_r;
      word_pos_r[word_tail_r]   <= look_pos;
      word_entry_r[word_tail_r] <= look_entry_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank queues: the head word goes whole or waits
  // ---------------------------------------------------------------------------
  logic          [N-1:0][BANK_DEPTH-1:0][WADDR_W-1:0] bank_addr_r;
  dsk_part_run_t [N-1:0][BANK_DEPTH-1:0]              bank_entry_r;
  logic          [N-1:0][    BPTR_W-1:0]              bank_head_r;
  logic          [N-1:0][    BPTR_W-1:0]              bank_tail_r;
  logic          [N-1:0][    BCNT_W-1:0]              bank_count_r;
  logic          [N-1:0]                              bank_pop;
  logic          [N-1:0][    BCNT_W-1:0]              bank_arrive;
  logic          [N-1:0]                              bank_fits;
  logic          [N-1:0][        NB-1:0]              head_bank;
  logic          [N-1:0][    BPTR_W-1:0]              head_offset;

  always_comb begin
    for (int l = 0; l < int'(N); l++) begin
      head_bank[l]   = NB'(head_pos[l]);
      head_offset[l] = '0;
      for (int k = 0; k < l; k++) begin
        if (head_lane[k] && (head_bank[k] == head_bank[l])) begin
          head_offset[l] = head_offset[l] + 1'b1;
        end
      end
    end
    for (int b = 0; b < int'(N); b++) begin
      logic [TREE_N-1:0] aimed;
      aimed = '0;
      for (int l = 0; l < int'(N); l++) begin
        aimed[l] = head_lane[l] && (head_bank[l] == NB'(b));
      end
      bank_pop[b] = (bank_count_r[b] != '0);
      bank_arrive[b] = BCNT_W'(count_ones(aimed));
      bank_fits[b] = (32'(bank_count_r[b]) - 32'(bank_pop[b]) + 32'(bank_arrive[b])) <= BANK_DEPTH;
    end
    word_pop = (word_count_r != '0) && (bank_fits == '1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bank_head_r  <= '0;
      bank_tail_r  <= '0;
      bank_count_r <= '0;
    end else begin
      for (int b = 0; b < int'(N); b++) begin
        if (bank_pop[b]) begin
          bank_head_r[b] <= bank_head_r[b] + 1'b1;
        end
        if (word_pop) begin
          bank_tail_r[b] <= bank_tail_r[b] + BPTR_W'(bank_arrive[b]);
        end
        bank_count_r[b] <= bank_count_r[b] - BCNT_W'(bank_pop[b])
                           + (word_pop ? bank_arrive[b] : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < int'(N); l++) begin
      if (word_pop && head_lane[l]) begin
        bank_addr_r[head_bank[l]][bank_tail_r[head_bank[l]]+head_offset[l]] <=
            WADDR_W'(head_pos[l] >> NB);
        bank_entry_r[head_bank[l]][bank_tail_r[head_bank[l]]+head_offset[l]] <= head_entry[l];
      end
    end
  end

  assign o_idle = (word_count_r == '0) && !look_valid_r && (bank_count_r == '0);

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------
  // Every replica takes the same word of starts, so each lane has a random
  // read of its own in every cycle.
  for (genvar l = 0; l < int'(N); l++) begin : g_replica
    dsk_ram_1r1w #(
        .WIDTH(N * ID_W),
        .DEPTH(WORDS)
    ) u_start (
        .i_clk  (i_clk),
        .i_re   (start_re[l]),
        .i_raddr(start_raddr[l]),
        .o_rdata(start_rdata[l]),
        .i_we   (i_start_we),
        .i_waddr(i_start_waddr),
        .i_wdata(i_start_wdata)
    );
  end

  // The runs of both window buffers share a bank, the buffer bit above the
  // word address.
  for (genvar b = 0; b < int'(N); b++) begin : g_bank
    dsk_ram_1r1w #(
        .WIDTH($bits(dsk_part_run_t)),
        .DEPTH(2 * WORDS)
    ) u_run (
        .i_clk  (i_clk),
        .i_re   (i_run_rd_en),
        .i_raddr({i_run_rd_buf, i_run_rd_addr}),
        .o_rdata(o_run_rd_data[b]),
        .i_we   (bank_pop[b]),
        .i_waddr({i_wr_buf, bank_addr_r[b][bank_head_r[b]]}),
        .i_wdata(bank_entry_r[b][bank_head_r[b]])
    );
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_word_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    look_valid_r |-> (32'(word_count_r) < WORD_DEPTH));
  a_no_start_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_start_we |-> o_idle && !i_valid);
  a_buf_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !o_idle |=> $stable(
      i_wr_buf
  ));
  a_no_read_of_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_run_rd_en && !o_idle) |-> (i_run_rd_buf != i_wr_buf));
  for (genvar b = 0; b < int'(N); b++) begin : g_bank_assert
    a_bank_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      32'(bank_count_r[b]) <= BANK_DEPTH);
  end
  for (genvar l = 0; l < int'(N); l++) begin : g_lane_assert
    a_pos_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (look_valid_r && look_lane_r[l]) |-> (32'(look_pos[l]) < WINDOW_NNZ));
  end
`endif

endmodule
