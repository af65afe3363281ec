// =============================================================================
// dsk_part_out.sv : leftover pass, output sweeps and row lists
// =============================================================================

module dsk_part_out
  import dsk_pkg::*;
  import dsk_part_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS = 8,
    parameter  int unsigned WINDOW_NNZ = 2048,
    localparam int unsigned NB         = $clog2(N_CLUSTERS),
    localparam int unsigned CLI_W      = NB,
    localparam int unsigned WORDS      = WINDOW_NNZ / N_CLUSTERS,
    localparam int unsigned WADDR_W    = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // window
    input  logic              i_left_start,
    output logic              o_left_done,
    input  logic              i_out_start,
    output logic              o_out_done,
    input  logic [ CNT_W-1:0] i_nrows,
    input  logic              i_buf,
    input  logic [ROOM_W-1:0] i_rows_cap,
    input  logic [ CNT_W-1:0] i_share,

    // cluster state and the leftover placements
    input  logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_room,
    input  logic [N_CLUSTERS-1:0][LOAD_W-1:0] i_load,
    input  logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_used,
    input  logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_rows,
    output logic [N_CLUSTERS-1:0][LOAD_W-1:0] o_load_add,
    output logic [N_CLUSTERS-1:0][ROOM_W-1:0] o_rows_add,

    // placement words and row degrees
    output logic                             o_place_re,
    output logic            [   WADDR_W-1:0] o_place_raddr,
    input  dsk_part_place_t [N_CLUSTERS-1:0] i_place_rdata,
    output logic                             o_place_we,
    output logic            [   WADDR_W-1:0] o_place_waddr,
    output dsk_part_place_t [N_CLUSTERS-1:0] o_place_wdata,
    output logic                             o_row_rd_en,
    output logic            [   WADDR_W-1:0] o_row_rd_addr,
    input  dsk_part_row_t   [N_CLUSTERS-1:0] i_row_rd_data,

    // assignment table
    input  logic [N_CLUSTERS-1:0]              i_asg_rd_en,
    input  logic [N_CLUSTERS-1:0][WADDR_W-1:0] i_asg_rd_addr,
    output logic [N_CLUSTERS-1:0][   CL_W-1:0] o_asg_rd_data,

    // list lengths and the per-cluster list ports
    output logic         [N_CLUSTERS-1:0][ROOM_W-1:0] o_listed,
    output logic         [N_CLUSTERS-1:0][ROOM_W-1:0] o_kept,
    output logic         [N_CLUSTERS-1:0][ROOM_W-1:0] o_leaving,
    input  logic         [N_CLUSTERS-1:0]             i_list_rd_en,
    input  dsk_list_rd_t [N_CLUSTERS-1:0]             i_list_rd,
    output logic         [N_CLUSTERS-1:0][  ID_W-1:0] o_list_rd_data
);

  localparam int unsigned N = N_CLUSTERS;
  localparam int unsigned LIST_DEPTH = ((1 << SLOT_W) < WINDOW_NNZ) ? (1 << SLOT_W) : WINDOW_NNZ;
  localparam int unsigned LIST_IDX_W = $clog2(LIST_DEPTH);

  typedef enum logic [1:0] {
    W_IDLE,
    W_READ,
    W_DATA,
    W_WORK
  } word_state_e;

  typedef enum logic [1:0] {
    M_LEFT,
    M_KEPT,
    M_OTHER
  } mode_e;

  word_state_e             state_r;
  mode_e                   mode_r;
  logic        [CNT_W-1:0] word_r;
  logic        [CNT_W-1:0] words;

  assign words = CNT_W'((32'(i_nrows) + N - 1) >> NB);

  // ---------------------------------------------------------------------------
  // Word held by the sweep
  // ---------------------------------------------------------------------------
  dsk_part_place_t [      N-1:0]            hold_r;
  logic            [      N-1:0][CNT_W-1:0] degree_r;
  logic            [      N-1:0]            in_r;
  logic            [      N-1:0]            todo_r;
  logic            [      N-1:0]            leave_todo_r;
  logic                                     changed_r;

  // The next word is read in the cycle the current one finishes.
  logic                                     word_done;
  logic                                     more_words;
  logic                                     read_now;
  logic            [WADDR_W-1:0]            read_word;

  assign more_words    = (word_r + 1'b1) < words;
  assign read_now      = (state_r == W_READ) || (word_done && (more_words || (mode_r == M_KEPT)));
  assign read_word     = WADDR_W'((state_r == W_READ) ? word_r : (more_words ? word_r + 1'b1 : '0));
  assign o_place_re    = read_now;
  assign o_place_raddr = read_word;
  assign o_row_rd_en   = read_now && (mode_r == M_LEFT);
  assign o_row_rd_addr = read_word;

  // ---------------------------------------------------------------------------
  // Leftover: the k-th unplaced row to the k-th least-loaded eligible cluster
  // ---------------------------------------------------------------------------
  // The pass keeps its own copy of the loads, rows and room used, and takes
  // two cycles per step: the choice is registered, then the sums are added
  // to the copy and sent to dsk_part through registers. The copy is taken
  // from dsk_part when the pass starts, and only the pass changes the
  // state while it runs.
  logic [  N-1:0]             eligible;
  logic [  N-1:0][   CLI_W:0] rank;
  logic [CLI_W:0]             eligible_count;
  logic [  N-1:0]             left_take;
  logic [  N-1:0][ CLI_W-1:0] left_target;
  logic                       left_apply_r;
  logic [  N-1:0]             take_r;
  logic [  N-1:0][ CLI_W-1:0] target_r;
  logic [  N-1:0][LOAD_W-1:0] load_r;
  logic [  N-1:0][ROOM_W-1:0] used_r;
  logic [  N-1:0][ROOM_W-1:0] rows_r;
  logic [  N-1:0][LOAD_W-1:0] load_add;
  logic [  N-1:0][ROOM_W-1:0] rows_add;

  // Clusters below the work share come first, so that light rows fill the
  // clusters that lack load rather than one row to every cluster.
  always_comb begin
    logic [  N-1:0] room_ok;
    logic [  N-1:0] under;
    logic [CLI_W:0] order;
    for (int j = 0; j < int'(N); j++) begin
      room_ok[j] = used_r[j] < i_room[j];
      under[j]   = room_ok[j] && (load_r[j] < LOAD_W'(i_share));
    end
    eligible_count = '0;
    for (int j = 0; j < int'(N); j++) begin
      if (under != '0) begin
        eligible[j] = under[j];
      end else if (room_ok != '0) begin
        eligible[j] = room_ok[j];
      end else begin
        eligible[j] = rows_r[j] < i_rows_cap;
      end
      eligible_count = eligible_count + (CLI_W + 1)'(eligible[j]);
    end
    for (int j = 0; j < int'(N); j++) begin
      rank[j] = '0;
      for (int i = 0; i < int'(N); i++) begin
        if (eligible[i] && ((load_r[i] < load_r[j]) || ((load_r[i] == load_r[j]) && (i < j)))) begin
          rank[j] = rank[j] + 1'b1;
        end
      end
    end
    left_take   = '0;
    left_target = '0;
    order       = '0;
    for (int s = 0; s < int'(N); s++) begin
      if (todo_r[s] && (order < eligible_count)) begin
        left_take[s] = 1'b1;
        for (int j = 0; j < int'(N); j++) begin
          if (eligible[j] && (rank[j] == order)) begin
            left_target[s] = CLI_W'(j);
          end
        end
      end
      if (todo_r[s]) begin
        order = order + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      left_apply_r <= 1'b0;
    end else if ((state_r == W_WORK) && (mode_r == M_LEFT)) begin
      left_apply_r <= !left_apply_r;
    end else begin
      left_apply_r <= 1'b0;
    end
    if (!left_apply_r) begin
      take_r   <= left_take;
      target_r <= left_target;
    end
  end

  // Sums of the registered choice, one tree per cluster
  always_comb begin
    for (int j = 0; j < int'(N); j++) begin
      logic [TREE_N-1:0][CNT_W-1:0] degree_on;
      logic [TREE_N-1:0]            row_on;
      degree_on = '0;
      row_on    = '0;
      for (int s = 0; s < int'(N); s++) begin
        if (take_r[s] && (target_r[s] == CLI_W'(j))) begin
          degree_on[s] = degree_r[s];
          row_on[s]    = 1'b1;
        end
      end
      load_add[j] = LOAD_W'(sum_count(degree_on));
      rows_add[j] = ROOM_W'(count_ones(row_on));
    end
  end

  logic left_step;

  assign left_step = (state_r == W_WORK) && (mode_r == M_LEFT) && left_apply_r;

  always_ff @(posedge i_clk) begin
    o_load_add <= '0;
    o_rows_add <= '0;
    if (i_left_start) begin
      load_r <= i_load;
      used_r <= i_used;
      rows_r <= i_rows;
    end else if (left_step) begin
      o_load_add <= load_add;
      o_rows_add <= rows_add;
      for (int j = 0; j < int'(N); j++) begin
        load_r[j] <= load_r[j] + load_add[j];
        used_r[j] <= used_r[j] + rows_add[j];
        rows_r[j] <= rows_r[j] + rows_add[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output sweeps: one row-list and one leaving-list write per cluster
  // ---------------------------------------------------------------------------
  logic [N-1:0]             list_we;
  logic [N-1:0][  ID_W-1:0] list_row;
  logic [N-1:0]             leave_we;
  logic [N-1:0][  ID_W-1:0] leave_row;
  logic [N-1:0]             list_done;
  logic [N-1:0]             leave_done;
  logic [N-1:0][ROOM_W-1:0] listed_r;
  logic [N-1:0][ROOM_W-1:0] leaving_r;

  always_comb begin
    list_we    = '0;
    list_row   = '0;
    leave_we   = '0;
    leave_row  = '0;
    list_done  = '0;
    leave_done = '0;
    if ((state_r == W_WORK) && (mode_r != M_LEFT)) begin
      for (int c = 0; c < int'(N); c++) begin
        for (int s = 0; s < int'(N); s++) begin
          if (!list_we[c] && todo_r[s] && (CLI_W'(hold_r[s].cluster) == CLI_W'(c))) begin
            list_we[c]   = 1'b1;
            list_row[c]  = ID_W'(32'(word_r) * N + s);
            list_done[s] = 1'b1;
          end
          if (!leave_we[c] && leave_todo_r[s] && (CLI_W'(hold_r[s].aff) == CLI_W'(c))) begin
            leave_we[c]   = 1'b1;
            leave_row[c]  = ID_W'(32'(word_r) * N + s);
            leave_done[s] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic [N-1:0] todo_nxt;
  logic [N-1:0] leave_nxt;

  always_comb begin
    todo_nxt  = todo_r;
    leave_nxt = leave_todo_r;
    if (mode_r == M_LEFT) begin
      todo_nxt = left_apply_r ? (todo_r & ~take_r) : todo_r;
    end else begin
      todo_nxt  = todo_r & ~list_done;
      leave_nxt = leave_todo_r & ~leave_done;
    end
  end

  assign word_done = (state_r == W_WORK) && (todo_nxt == '0) && (leave_nxt == '0)
                     && ((mode_r != M_LEFT) || left_apply_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= W_IDLE;
      mode_r  <= M_LEFT;
    end else begin
      unique case (state_r)
        W_IDLE: begin
          if (i_left_start) begin
            state_r <= W_READ;
            mode_r  <= M_LEFT;
          end else if (i_out_start) begin
            state_r <= W_READ;
            mode_r  <= M_KEPT;
          end
        end
        W_READ:  state_r <= W_DATA;
        W_DATA:  state_r <= W_WORK;
        W_WORK: begin
          if (word_done) begin
            if (more_words) begin
              state_r <= W_DATA;
            end else if (mode_r == M_KEPT) begin
              state_r <= W_DATA;
              mode_r  <= M_OTHER;
            end else begin
              state_r <= W_IDLE;
            end
          end
        end
        default: state_r <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_left_start || i_out_start) begin
      word_r <= '0;
    end else if (word_done) begin
      word_r <= more_words ? word_r + 1'b1 : '0;
    end
    if (state_r == W_DATA) begin
      hold_r    <= i_place_rdata;
      changed_r <= 1'b0;
      for (int s = 0; s < int'(N); s++) begin
        logic in_window;
        logic kept;
        in_window = (32'(word_r) * N + s) < 32'(i_nrows);
        kept = i_place_rdata[s].aff_valid && (i_place_rdata[s].cluster == i_place_rdata[s].aff);
        in_r[s]         <= in_window;
        degree_r[s]     <= i_row_rd_data[s].degree;
        leave_todo_r[s] <= 1'b0;
        unique case (mode_r)
          M_LEFT: todo_r[s] <= in_window && !i_place_rdata[s].placed;
          M_KEPT: todo_r[s] <= in_window && kept;
          default: begin
            todo_r[s]       <= in_window && !kept;
            leave_todo_r[s] <= in_window && i_place_rdata[s].aff_valid && !kept;
          end
        endcase
      end
    end else if (state_r == W_WORK) begin
      todo_r       <= todo_nxt;
      leave_todo_r <= leave_nxt;
      if (left_step) begin
        for (int s = 0; s < int'(N); s++) begin
          if (take_r[s]) begin
            hold_r[s].placed  <= 1'b1;
            hold_r[s].cluster <= CL_W'(target_r[s]);
            changed_r         <= 1'b1;
          end
        end
      end
    end
  end

  // Leftover writes the word back with the placements of its last cycle,
  // the kept sweep writes the assignment table.
  dsk_part_place_t [N-1:0] hold_final;

  always_comb begin
    hold_final = hold_r;
    for (int s = 0; s < int'(N); s++) begin
      if (left_step && take_r[s]) begin
        hold_final[s].placed  = 1'b1;
        hold_final[s].cluster = CL_W'(target_r[s]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_place_we <= 1'b0;
    end else begin
      o_place_we <= word_done && (mode_r == M_LEFT) && (changed_r || (take_r != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    o_place_waddr <= WADDR_W'(word_r);
    o_place_wdata <= hold_final;
  end

  assign o_left_done = (state_r == W_IDLE) && !o_place_we && !i_left_start;
  assign o_out_done  = (state_r == W_IDLE) && !i_out_start;

  // ---------------------------------------------------------------------------
  // List counters
  // ---------------------------------------------------------------------------
  logic [N-1:0][ROOM_W-1:0] kept_r;

  always_ff @(posedge i_clk) begin
    if (i_out_start) begin
      listed_r  <= '0;
      leaving_r <= '0;
      kept_r    <= '0;
    end else begin
      for (int c = 0; c < int'(N); c++) begin
        if (list_we[c]) begin
          listed_r[c] <= listed_r[c] + 1'b1;
          if (mode_r == M_KEPT) begin
            kept_r[c] <= kept_r[c] + 1'b1;
          end
        end
        if (leave_we[c]) begin
          leaving_r[c] <= leaving_r[c] + 1'b1;
        end
      end
    end
  end

  assign o_listed  = listed_r;
  assign o_kept    = kept_r;
  assign o_leaving = leaving_r;

  // ---------------------------------------------------------------------------
  // Assignment table, both buffers
  // ---------------------------------------------------------------------------
  logic [N-1:0][CL_W-1:0] asg_wdata;

  always_comb begin
    for (int s = 0; s < int'(N); s++) begin
      asg_wdata[s] = hold_r[s].cluster;
    end
  end

  // One bank per row position, so that the build looks up N carried rows
  // of a word in one cycle when their previous rows lie in distinct banks.
  for (genvar b = 0; b < int'(N); b++) begin : g_assign
    dsk_ram_1r1w #(
        .WIDTH(CL_W),
        .DEPTH(2 * WORDS)
    ) u_assign (
        .i_clk  (i_clk),
        .i_re   (i_asg_rd_en[b]),
        .i_raddr({!i_buf, i_asg_rd_addr[b]}),
        .o_rdata(o_asg_rd_data[b]),
        .i_we   (word_done && (mode_r == M_KEPT)),
        .i_waddr({i_buf, WADDR_W'(word_r)}),
        .i_wdata(asg_wdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Lists, one row list and one leaving list per cluster
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < int'(N); c++) begin : g_list
    logic [ID_W-1:0] row_rdata;
    logic [ID_W-1:0] leave_rdata;
    logic            rd_valid_r;
    logic            rd_leave_r;

    dsk_ram_1r1w #(
        .WIDTH(ID_W),
        .DEPTH(2 * LIST_DEPTH)
    ) u_row_list (
        .i_clk  (i_clk),
        .i_re   (i_list_rd_en[c] && !i_list_rd[c].leave),
        .i_raddr({i_list_rd[c].buf_sel, LIST_IDX_W'(i_list_rd[c].index)}),
        .o_rdata(row_rdata),
        .i_we   (list_we[c]),
        .i_waddr({i_buf, LIST_IDX_W'(listed_r[c])}),
        .i_wdata(list_row[c])
    );

    dsk_ram_1r1w #(
        .WIDTH(ID_W),
        .DEPTH(2 * LIST_DEPTH)
    ) u_leave_list (
        .i_clk  (i_clk),
        .i_re   (i_list_rd_en[c] && i_list_rd[c].leave),
        .i_raddr({i_list_rd[c].buf_sel, LIST_IDX_W'(i_list_rd[c].index)}),
        .o_rdata(leave_rdata),
        .i_we   (leave_we[c]),
        .i_waddr({i_buf, LIST_IDX_W'(leaving_r[c])}),
        .i_wdata(leave_row[c])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_valid_r <= 1'b0;
      end else begin
        rd_valid_r <= i_list_rd_en[c];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_list_rd_en[c]) begin
        rd_leave_r <= i_list_rd[c].leave;
      end
      if (rd_valid_r) begin
        o_list_rd_data[c] <= rd_leave_r ? leave_rdata : row_rdata;
      end
    end
  end

  // The list port's cluster field is implied by the port.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_list;
  assign unused_list = ^{i_list_rd, in_r, i_row_rd_data};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_leftover_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ((state_r == W_WORK) && (mode_r == M_LEFT) && (todo_r != '0)) |-> (eligible != '0));
  for (genvar c = 0; c < int'(N); c++) begin : g_list_assert
    // dsk_part lags the copy by the sums in the output registers.
    a_left_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ((mode_r == M_LEFT) && (state_r != W_IDLE) && !i_left_start) |->
      ((i_load[c] + o_load_add[c] == load_r[c]) && (i_rows[c] + o_rows_add[c] == rows_r[c])));
    a_list_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      list_we[c] |-> (32'(listed_r[c]) < LIST_DEPTH));
    a_leave_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      leave_we[c] |-> (32'(leaving_r[c]) < LIST_DEPTH));
  end
`endif

endmodule
