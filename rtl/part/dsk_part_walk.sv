// =============================================================================
// dsk_part_walk.sv : partition arrays and chain walker
// =============================================================================

module dsk_part_walk
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS  = 8,
    parameter  int unsigned WINDOW_NNZ  = 2048,
    localparam int unsigned CL_IDX_W    = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1,
    localparam int unsigned WIN_IDX_W   = $clog2(WINDOW_NNZ),
    localparam int unsigned KINFO_W     = WIN_IDX_W + CNT_W,
    localparam int unsigned PLACE_W     = 1 + CL_IDX_W,
    localparam int unsigned LIST_DEPTH  = ((1 << SLOT_W) < WINDOW_NNZ) ? (1 << SLOT_W) : WINDOW_NNZ,
    localparam int unsigned QUEUE_WORDS = (1 << CL_IDX_W) * LIST_DEPTH,
    localparam int unsigned QUEUE_IDX_W = $clog2(QUEUE_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // record tap, either buffer
    input logic                 i_buf_sel,
    input logic                 i_tap_we,
    input logic                 i_tap_buf,
    input logic [WIN_IDX_W-1:0] i_tap_index,
    input logic [WIN_IDX_W-1:0] i_tap_row_id,
    input logic [WIN_IDX_W-1:0] i_tap_key_id,
    input logic                 i_tap_link,
    input logic [WIN_IDX_W-1:0] i_tap_tail,
    input logic                 i_tap_key_link,
    input logic [WIN_IDX_W-1:0] i_tap_key_tail,

    // load writes
    input logic [          1:0]                i_key_we,
    input logic [          1:0][WIN_IDX_W-1:0] i_key_waddr,
    input logic [          1:0][  KINFO_W-1:0] i_key_wdata,
    input logic                                i_row_we,
    input logic [WIN_IDX_W-1:0]                i_row_waddr,
    input logic [WIN_IDX_W-1:0]                i_row_head,
    input logic [    CNT_W-1:0]                i_row_degree,
    input logic                                i_row_carried,
    input logic                                i_row_aff_valid,
    input logic [ CL_IDX_W-1:0]                i_row_aff,

    // home and placement writes
    input logic [            1:0]                i_home_we,
    input logic [            1:0][WIN_IDX_W-1:0] i_home_waddr,
    input logic [            1:0][  PLACE_W-1:0] i_home_wdata,
    input logic                                  i_place_we,
    input logic [  WIN_IDX_W-1:0]                i_place_row,
    input logic                                  i_place_valid,
    input logic [   CL_IDX_W-1:0]                i_place_to,
    input logic                                  i_queue_we,
    input logic [QUEUE_IDX_W-1:0]                i_queue_waddr,

    // reads, one-cycle latency
    input  logic                   i_rinfo_re,
    input  logic [  WIN_IDX_W-1:0] i_rinfo_raddr,
    output logic [  WIN_IDX_W-1:0] o_row_head,
    output logic [      CNT_W-1:0] o_row_degree,
    output logic                   o_row_carried,
    output logic                   o_row_aff_valid,
    output logic [   CL_IDX_W-1:0] o_row_aff,
    input  logic                   i_kinfo_re,
    input  logic [  WIN_IDX_W-1:0] i_kinfo_raddr,
    output logic [  WIN_IDX_W-1:0] o_key_head,
    output logic [      CNT_W-1:0] o_key_degree,
    input  logic                   i_home_re,
    input  logic [  WIN_IDX_W-1:0] i_home_raddr,
    output logic                   o_home_valid,
    output logic [   CL_IDX_W-1:0] o_home_cluster,
    input  logic                   i_plc_re,
    input  logic [  WIN_IDX_W-1:0] i_plc_raddr,
    output logic                   o_plc_valid,
    output logic [   CL_IDX_W-1:0] o_plc_cluster,
    input  logic                   i_queue_re,
    input  logic [QUEUE_IDX_W-1:0] i_queue_raddr,
    output logic [  WIN_IDX_W-1:0] o_queue_rdata,

    // chain walk
    input  logic                 i_walk_start,
    input  logic                 i_walk_start_row,
    input  logic [WIN_IDX_W-1:0] i_walk_start_ptr,
    input  logic [    CNT_W-1:0] i_walk_start_count,
    input  logic                 i_walk_kill,
    output logic                 o_e1_valid,
    output logic                 o_e1_row,
    output logic                 o_e1_end,
    output logic [WIN_IDX_W-1:0] o_e1_id,
    output logic                 o_e2_valid,
    output logic                 o_e2_row,
    output logic [WIN_IDX_W-1:0] o_e2_id,
    output logic [WIN_IDX_W-1:0] o_e2_next,
    output logic [    CNT_W-1:0] o_e2_left,
    output logic                 o_e2_end,
    output logic                 o_e2_key_free,
    output logic                 o_e2_key_small,
    output logic                 o_e2_row_placed,
    output logic                 o_walk_busy
);

  localparam int unsigned HUB = WINDOW_NNZ / N_CLUSTERS;
  localparam int unsigned RINFO_W = WIN_IDX_W + CNT_W + 2 + CL_IDX_W;

  typedef struct packed {
    logic [WIN_IDX_W-1:0] row_id;
    logic [WIN_IDX_W-1:0] key_id;
  } rec_t;

  typedef struct packed {
    logic [WIN_IDX_W-1:0] head;
    logic [CNT_W-1:0]     degree;
    logic                 carried;
    logic                 aff_valid;
    logic [CL_IDX_W-1:0]  aff;
  } rinfo_t;

  typedef struct packed {
    logic [WIN_IDX_W-1:0] head;
    logic [CNT_W-1:0]     degree;
  } kinfo_t;

  typedef struct packed {
    logic                valid;
    logic [CL_IDX_W-1:0] cluster;
  } place_t;

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------
  // read address per array: records, row next, key next
  logic   [          2:0]                array_re;
  logic   [          2:0][WIN_IDX_W-1:0] array_raddr;
  rec_t                                  rec_rdata;
  logic   [WIN_IDX_W-1:0]                row_next_rdata;
  logic   [WIN_IDX_W-1:0]                key_next_rdata;
  rinfo_t                                rinfo_rdata;
  rinfo_t                                rinfo_wdata;
  kinfo_t                                kinfo_rdata;
  place_t                                home_rdata;
  place_t                                plc_rdata;

  // Records of both buffers. The tap writes the new record and the next
  // field of its row tail and key tail in one cycle, so the two next fields
  // sit in arrays of their own. A chain ends on its count, because the next
  // field of a chain's last record is left from an older window.
  dsk_ram_1r1w #(
      .WIDTH($bits(rec_t)),
      .DEPTH(2 * WINDOW_NNZ)
  ) u_rec (
      .i_clk  (i_clk),
      .i_re   (array_re[0]),
      .i_raddr({i_buf_sel, array_raddr[0]}),
      .o_rdata(rec_rdata),
      .i_we   (i_tap_we),
      .i_waddr({i_tap_buf, i_tap_index}),
      .i_wdata({i_tap_row_id, i_tap_key_id})
  );

  dsk_ram_1r1w #(
      .WIDTH(WIN_IDX_W),
      .DEPTH(2 * WINDOW_NNZ)
  ) u_row_next (
      .i_clk  (i_clk),
      .i_re   (array_re[1]),
      .i_raddr({i_buf_sel, array_raddr[1]}),
      .o_rdata(row_next_rdata),
      .i_we   (i_tap_we && i_tap_link),
      .i_waddr({i_tap_buf, i_tap_tail}),
      .i_wdata(i_tap_index)
  );

  dsk_ram_1r1w #(
      .WIDTH(WIN_IDX_W),
      .DEPTH(2 * WINDOW_NNZ)
  ) u_key_next (
      .i_clk  (i_clk),
      .i_re   (array_re[2]),
      .i_raddr({i_buf_sel, array_raddr[2]}),
      .o_rdata(key_next_rdata),
      .i_we   (i_tap_we && i_tap_key_link),
      .i_waddr({i_tap_buf, i_tap_key_tail}),
      .i_wdata(i_tap_index)
  );

  dsk_part_bank2 #(
      .WIDTH(KINFO_W),
      .DEPTH(WINDOW_NNZ)
  ) u_kinfo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_key_we),
      .i_waddr(i_key_waddr),
      .i_wdata(i_key_wdata),
      .i_re   (i_kinfo_re),
      .i_raddr(i_kinfo_raddr),
      .o_rdata(kinfo_rdata)
  );

  dsk_part_bank2 #(
      .WIDTH(PLACE_W),
      .DEPTH(WINDOW_NNZ)
  ) u_home (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_home_we),
      .i_waddr(i_home_waddr),
      .i_wdata(i_home_wdata),
      .i_re   (i_home_re),
      .i_raddr(i_home_raddr),
      .o_rdata(home_rdata)
  );

  assign rinfo_wdata = '{
          head: i_row_head,
          degree: i_row_degree,
          carried: i_row_carried,
          aff_valid: i_row_aff_valid,
          aff: i_row_aff
      };

  dsk_ram_1r1w #(
      .WIDTH(RINFO_W),
      .DEPTH(WINDOW_NNZ)
  ) u_rinfo (
      .i_clk  (i_clk),
      .i_re   (i_rinfo_re),
      .i_raddr(i_rinfo_raddr),
      .o_rdata(rinfo_rdata),
      .i_we   (i_row_we),
      .i_waddr(i_row_waddr),
      .i_wdata(rinfo_wdata)
  );

  dsk_ram_1r1w #(
      .WIDTH(PLACE_W),
      .DEPTH(WINDOW_NNZ)
  ) u_place (
      .i_clk  (i_clk),
      .i_re   (i_plc_re),
      .i_raddr(i_plc_raddr),
      .o_rdata(plc_rdata),
      .i_we   (i_place_we),
      .i_waddr(i_place_row),
      .i_wdata({i_place_valid, i_place_to})
  );

  dsk_ram_1r1w #(
      .WIDTH(WIN_IDX_W),
      .DEPTH(QUEUE_WORDS)
  ) u_queue (
      .i_clk  (i_clk),
      .i_re   (i_queue_re),
      .i_raddr(i_queue_raddr),
      .o_rdata(o_queue_rdata),
      .i_we   (i_queue_we),
      .i_waddr(i_queue_waddr),
      .i_wdata(i_place_row)
  );

  // read data
  assign o_row_head      = rinfo_rdata.head;
  assign o_row_degree    = rinfo_rdata.degree;
  assign o_row_carried   = rinfo_rdata.carried;
  assign o_row_aff_valid = rinfo_rdata.aff_valid;
  assign o_row_aff       = rinfo_rdata.aff;
  assign o_key_head      = kinfo_rdata.head;
  assign o_key_degree    = kinfo_rdata.degree;
  assign o_home_valid    = home_rdata.valid;
  assign o_home_cluster  = home_rdata.cluster;
  assign o_plc_valid     = plc_rdata.valid;
  assign o_plc_cluster   = plc_rdata.cluster;

  // ---------------------------------------------------------------------------
  // Chain walker: one entry per cycle, lookups one cycle behind
  // ---------------------------------------------------------------------------
  // A walk starts with i_walk_start, a head and the chain's entry count. e1
  // holds the record, e2 the lookups of the entry. i_walk_kill drops the
  // entry in e1 and stops the walk.
  logic                 e1_valid_r;
  logic                 e1_row_r;
  logic [    CNT_W-1:0] e1_left_r;
  logic [    CNT_W-1:0] e2_left_r;
  logic                 e2_valid_r;
  logic                 e2_row_r;
  logic [WIN_IDX_W-1:0] e2_id_r;
  logic [WIN_IDX_W-1:0] e2_next_r;
  logic                 e2_end_r;
  logic [WIN_IDX_W-1:0] e1_next;
  logic                 e1_end;
  logic [WIN_IDX_W-1:0] e1_id;
  logic                 walk_continue;

  assign e1_next       = e1_row_r ? row_next_rdata : key_next_rdata;
  assign e1_end        = e1_left_r == CNT_W'(1);
  assign e1_id         = e1_row_r ? rec_rdata.key_id : rec_rdata.row_id;
  assign walk_continue = e1_valid_r && !e1_end && !i_walk_kill;

  for (genvar a = 0; a < 3; a++) begin : g_raddr
    dsk_part_raddr #(
        .ADDR_W(WIN_IDX_W)
    ) u_raddr (
        .i_start     (i_walk_start),
        .i_start_addr(i_walk_start_ptr),
        .i_continue  (walk_continue),
        .i_next_addr (e1_next),
        .o_re        (array_re[a]),
        .o_raddr     (array_raddr[a])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      e1_valid_r <= 1'b0;
      e2_valid_r <= 1'b0;
    end else begin
      e1_valid_r <= i_walk_start || walk_continue;
      e2_valid_r <= e1_valid_r && !i_walk_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_walk_start) begin
      e1_row_r  <= i_walk_start_row;
      e1_left_r <= i_walk_start_count;
    end else if (walk_continue) begin
      e1_left_r <= e1_left_r - 1'b1;
    end
    e2_left_r <= e1_left_r;
    e2_row_r  <= e1_row_r;
    e2_id_r   <= e1_id;
    e2_next_r <= e1_next;
    e2_end_r  <= e1_end;
  end

  // e2 view of the lookups
  logic                 fwd_valid_r;
  logic [WIN_IDX_W-1:0] fwd_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fwd_valid_r <= 1'b0;
    end else begin
      fwd_valid_r <= i_place_we && i_place_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    fwd_row_r <= i_place_row;
  end

  assign o_e1_valid      = e1_valid_r;
  assign o_e1_row        = e1_row_r;
  assign o_e1_end        = e1_end;
  assign o_e1_id         = e1_id;
  assign o_e2_valid      = e2_valid_r;
  assign o_e2_row        = e2_row_r;
  assign o_e2_id         = e2_id_r;
  assign o_e2_next       = e2_next_r;
  assign o_e2_left       = e2_left_r;
  assign o_e2_end        = e2_end_r;
  assign o_e2_key_free   = !home_rdata.valid;
  assign o_e2_key_small  = 32'(kinfo_rdata.degree) <= HUB;

  // A row placed by the entry before is not yet in the RAM read of this one.
  assign o_e2_row_placed = plc_rdata.valid || (fwd_valid_r && (fwd_row_r == e2_id_r));

  assign o_walk_busy     = e1_valid_r || e2_valid_r;

`ifndef SYNTHESIS
  a_walk_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_walk_start |-> (!walk_continue || i_walk_kill));
  a_walk_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_walk_start |-> (i_walk_start_count != '0));
  a_tap_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_tap_we && i_tap_link) |-> (i_tap_tail < i_tap_index));
  a_tap_key_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_tap_we && i_tap_key_link) |-> (i_tap_key_tail < i_tap_index));
`endif

endmodule
