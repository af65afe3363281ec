// =============================================================================
// dsk_part_seed.sv : load seed rows and breadth-first seed turns
// =============================================================================

module dsk_part_seed
  import dsk_pkg::*;
#(
    parameter  int unsigned N_CLUSTERS  = 8,
    parameter  int unsigned WINDOW_NNZ  = 2048,
    localparam int unsigned CL_IDX_W    = (N_CLUSTERS > 1) ? $clog2(N_CLUSTERS) : 1,
    localparam int unsigned WIN_IDX_W   = $clog2(WINDOW_NNZ),
    localparam int unsigned ROOM_W      = SLOT_W + 1,
    localparam int unsigned LIST_DEPTH  = ((1 << SLOT_W) < WINDOW_NNZ) ? (1 << SLOT_W) : WINDOW_NNZ,
    localparam int unsigned LIST_IDX_W  = $clog2(LIST_DEPTH),
    localparam int unsigned QUEUE_IDX_W = $clog2((1 << CL_IDX_W) * LIST_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_stop,

    // phase
    input  logic i_start,
    input  logic i_enter,
    input  logic i_active,
    input  logic i_deadline,
    output logic o_done,

    // window constants and cluster state
    input logic [     CNT_W-1:0]             i_share,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_room,
    input logic [N_CLUSTERS-1:0][ CNT_W-1:0] i_load,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_count,
    input logic [N_CLUSTERS-1:0][ROOM_W-1:0] i_used,

    // seed row of a load row, from the row's own seed positions
    input  logic [N_CLUSTERS-1:0] i_load_seed_ok,
    output logic                  o_load_seed_valid,
    output logic [  CL_IDX_W-1:0] o_load_seed,
    output logic [N_CLUSTERS-1:0] o_load_seed_hot,

    // walker and lookups
    input logic                 i_e1_valid,
    input logic                 i_e1_row,
    input logic                 i_e1_end,
    input logic                 i_e2_valid,
    input logic                 i_e2_row,
    input logic [WIN_IDX_W-1:0] i_e2_next,
    input logic [    CNT_W-1:0] i_e2_left,
    input logic                 i_e2_end,
    input logic                 i_e2_key_free,
    input logic                 i_e2_key_small,
    input logic                 i_e2_row_placed,
    input logic                 i_walk_busy,
    input logic [WIN_IDX_W-1:0] i_row_head,
    input logic [    CNT_W-1:0] i_row_degree,
    input logic [WIN_IDX_W-1:0] i_key_head,
    input logic [    CNT_W-1:0] i_key_degree,
    input logic [WIN_IDX_W-1:0] i_queue_rdata,

    // requests
    output logic                   o_queue_re,
    output logic [QUEUE_IDX_W-1:0] o_queue_raddr,
    output logic                   o_rinfo_re,
    output logic [  WIN_IDX_W-1:0] o_rinfo_raddr,
    output logic                   o_walk_start,
    output logic                   o_walk_start_row,
    output logic [  WIN_IDX_W-1:0] o_walk_start_ptr,
    output logic [      CNT_W-1:0] o_walk_start_count,
    output logic                   o_walk_kill,
    output logic                   o_claim,
    output logic                   o_place,
    output logic [   CL_IDX_W-1:0] o_region
);

  typedef enum logic [2:0] {
    SD_PICK,
    SD_QUEUE,
    SD_ROW,
    SD_WALK
  } seed_e;

  typedef enum logic [2:0] {
    PF_IDLE,
    PF_QUEUE,
    PF_ROW,
    PF_INFO,
    PF_READY
  } prefetch_e;

  seed_e                                  seed_r;
  logic      [N_CLUSTERS-1:0][ROOM_W-1:0] qhead_r;
  logic      [N_CLUSTERS-1:0]             has_turn;
  logic      [  CL_IDX_W-1:0]             region_r;
  logic      [  CL_IDX_W-1:0]             turn_pick;
  logic                                   turn_any;
  logic                                   seed_walking;
  logic                                   resume_valid_r;
  logic      [ WIN_IDX_W-1:0]             resume_ptr_r;
  logic      [     CNT_W-1:0]             resume_left_r;
  logic                                   seed_claim;
  logic                                   seed_place;
  logic                                   seed_stop;
  logic                                   seed_done;
  logic                                   turn_end;
  logic                                   turn_chain;
  logic                                   other_any;
  logic      [  CL_IDX_W-1:0]             other_pick;
  prefetch_e                              pf_r;
  logic      [  CL_IDX_W-1:0]             pf_cluster_r;
  logic      [ WIN_IDX_W-1:0]             pf_row_r;
  logic      [ WIN_IDX_W-1:0]             pf_head_r;
  logic      [     CNT_W-1:0]             pf_degree_r;
  logic                                   pick_queue_re;
  logic                                   pf_queue_re;
  logic                                   pf_rinfo_re;

  // ---------------------------------------------------------------------------
  // Load rows: seed row of an empty region
  // ---------------------------------------------------------------------------
  logic      [N_CLUSTERS-1:0]             load_seed_mask;

  always_comb begin
    load_seed_mask = '0;
    for (int g = 0; g < int'(N_CLUSTERS); g++) begin
      load_seed_mask[g] = i_load_seed_ok[g] && (i_count[g] == '0) && (i_used[g] < i_room[g]);
    end
    o_load_seed_valid = |load_seed_mask;
    o_load_seed       = '0;
    for (int g = int'(N_CLUSTERS) - 1; g >= 0; g--) begin
      if (load_seed_mask[g]) begin
        o_load_seed = CL_IDX_W'(g);
      end
    end
    o_load_seed_hot = load_seed_mask & ~(load_seed_mask - 1'b1);
  end

  // ---------------------------------------------------------------------------
  // Turns
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int g = 0; g < int'(N_CLUSTERS); g++) begin
      has_turn[g] = (qhead_r[g] < i_count[g]) && (i_load[g] < i_share) && (i_used[g] < i_room[g]);
    end
  end

  // round-robin after the last region
  always_comb begin
    turn_any  = 1'b0;
    turn_pick = '0;
    for (int d = int'(N_CLUSTERS); d >= 1; d--) begin
      logic [CL_IDX_W-1:0] g;
      g = region_r + CL_IDX_W'(d);
      if (has_turn[g]) begin
        turn_any  = 1'b1;
        turn_pick = g;
      end
    end
  end

  // The next turn of another region is known as soon as a walk starts,
  // because a walk places rows only on its own region, so no other region's
  // turn can change before the walk ends. The region itself comes last in
  // the round-robin order and is never prefetched.
  always_comb begin
    other_any  = 1'b0;
    other_pick = '0;
    for (int d = int'(N_CLUSTERS) - 1; d >= 1; d--) begin
      logic [CL_IDX_W-1:0] g;
      g = region_r + CL_IDX_W'(d);
      if (has_turn[g]) begin
        other_any  = 1'b1;
        other_pick = g;
      end
    end
  end

  assign seed_walking = i_active && (seed_r == SD_WALK);
  assign seed_stop = i_active && i_deadline;
  assign seed_claim   = seed_walking && i_e2_valid && i_e2_row && i_e2_key_free && i_e2_key_small
                        && !seed_stop;
  assign seed_place   = seed_walking && i_e2_valid && !i_e2_row && !i_e2_row_placed
                        && !seed_stop
                        && ((32'(i_load[region_r]) + 32'(i_row_degree)) <= 32'(i_share))
                        && (i_used[region_r] < i_room[region_r]);
  assign seed_done = i_active && ((seed_r == SD_PICK && !turn_any && !i_walk_busy) || seed_stop);

  // last entry of the turn in e2, nothing behind it
  assign turn_end = seed_walking
                    && (!i_walk_busy || (i_e2_valid && i_e2_end && !i_e1_valid && !seed_claim
                                         && (i_e2_row || !resume_valid_r)));
  assign turn_chain = turn_end && (pf_r == PF_READY) && !i_stop && !seed_stop;

  // ---------------------------------------------------------------------------
  // Queue and row info reads
  // ---------------------------------------------------------------------------
  assign pick_queue_re = i_active && (seed_r == SD_PICK) && turn_any && !i_walk_busy && !i_stop
                         && !seed_stop;
  assign o_queue_re = pick_queue_re || pf_queue_re;

  // The prefetch reads row info only while e1 holds no key-chain entry,
  // whose row lookup owns the port.
  assign pf_queue_re = seed_walking && (pf_r == PF_IDLE) && other_any && !turn_end && !i_stop
                       && !seed_stop;
  assign pf_rinfo_re = seed_walking && (pf_r == PF_ROW) && !(i_e1_valid && !i_e1_row);

  always_comb begin
    if (pf_queue_re) begin
      o_queue_raddr = {other_pick, qhead_r[other_pick][LIST_IDX_W-1:0]};
    end else begin
      o_queue_raddr = {turn_pick, qhead_r[turn_pick][LIST_IDX_W-1:0]};
    end
    o_rinfo_re    = (i_active && (seed_r == SD_QUEUE)) || pf_rinfo_re;
    o_rinfo_raddr = pf_rinfo_re ? pf_row_r : i_queue_rdata;
  end

  // ---------------------------------------------------------------------------
  // Walker starts and kills
  // ---------------------------------------------------------------------------
  always_comb begin
    o_walk_start       = 1'b0;
    o_walk_start_row   = 1'b1;
    o_walk_start_ptr   = '0;
    o_walk_start_count = '0;
    o_walk_kill        = 1'b0;
    if (seed_stop) begin
      o_walk_kill = 1'b1;
    end else if (i_active && (seed_r == SD_ROW)) begin
      o_walk_start       = 1'b1;
      o_walk_start_row   = 1'b1;
      o_walk_start_ptr   = i_row_head;
      o_walk_start_count = i_row_degree;
    end else if (seed_claim) begin
      // switch to the key chain, the row chain resumes after it
      o_walk_kill        = 1'b1;
      o_walk_start       = 1'b1;
      o_walk_start_row   = 1'b0;
      o_walk_start_ptr   = i_key_head;
      o_walk_start_count = i_key_degree;
    end else if (seed_walking && i_e1_valid && !i_e1_row && i_e1_end && resume_valid_r) begin
      o_walk_start       = 1'b1;
      o_walk_start_row   = 1'b1;
      o_walk_start_ptr   = resume_ptr_r;
      o_walk_start_count = resume_left_r;
    end else if (turn_chain) begin
      o_walk_start       = 1'b1;
      o_walk_start_row   = 1'b1;
      o_walk_start_ptr   = pf_head_r;
      o_walk_start_count = pf_degree_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      seed_r         <= SD_PICK;
      region_r       <= CL_IDX_W'(N_CLUSTERS - 1);
      resume_valid_r <= 1'b0;
      resume_ptr_r   <= '0;
      resume_left_r  <= '0;
    end else if (i_enter) begin
      seed_r   <= SD_PICK;
      region_r <= CL_IDX_W'(N_CLUSTERS - 1);
    end else if (i_active && !seed_done) begin
      unique case (seed_r)
        SD_PICK: begin
          if (turn_any && !i_walk_busy && !i_stop) begin
            seed_r   <= SD_QUEUE;
            region_r <= turn_pick;
          end
        end
        SD_QUEUE: seed_r <= SD_ROW;
        SD_ROW: begin
          seed_r         <= SD_WALK;
          resume_valid_r <= 1'b0;
        end
        SD_WALK: begin
          if (seed_claim) begin
            resume_valid_r <= !i_e2_end;
            resume_ptr_r   <= i_e2_next;
            resume_left_r  <= i_e2_left - 1'b1;
          end else if (o_walk_start) begin
            resume_valid_r <= 1'b0;
          end
          if (turn_chain) begin
            region_r       <= pf_cluster_r;
            resume_valid_r <= 1'b0;
          end else if (turn_end) begin
            seed_r <= SD_PICK;
          end
        end
        default:  seed_r <= SD_PICK;
      endcase
    end
  end

  // prefetch of the next turn's row, dropped when the turn ends first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_enter || !seed_walking || turn_end) begin
      pf_r <= PF_IDLE;
    end else begin
      unique case (pf_r)
        PF_IDLE: begin
          if (pf_queue_re) begin
            pf_r         <= PF_QUEUE;
            pf_cluster_r <= other_pick;
          end
        end
        PF_QUEUE: begin
          pf_r     <= PF_ROW;
          pf_row_r <= i_queue_rdata;
        end
        PF_ROW: begin
          if (pf_rinfo_re) begin
            pf_r <= PF_INFO;
          end
        end
        PF_INFO: begin
          pf_r        <= PF_READY;
          pf_head_r   <= i_row_head;
          pf_degree_r <= i_row_degree;
        end
        default: begin
        end
      endcase
    end
  end

  // queue heads, advanced when a turn takes its row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      qhead_r <= '0;
    end else if (pick_queue_re) begin
      qhead_r[turn_pick] <= qhead_r[turn_pick] + 1'b1;
    end else if (turn_chain) begin
      qhead_r[pf_cluster_r] <= qhead_r[pf_cluster_r] + 1'b1;
    end
  end

  assign o_done   = seed_done;
  assign o_claim  = seed_claim;
  assign o_place  = seed_place;
  assign o_region = region_r;

`ifndef SYNTHESIS
  a_claim_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) seed_claim |-> o_walk_kill);
  // the prefetched region is still the next turn when the walk ends
  a_prefetch_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    turn_chain |-> (turn_any && (turn_pick == pf_cluster_r)));
  a_prefetch_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) pf_queue_re |-> !pick_queue_re);
  // a picked turn takes its row from its own queue read, never from stale
  // data; a deadline stop can hold the sequence in SD_QUEUE afterwards
  a_pick_reads_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (seed_r == SD_QUEUE) && ($past(seed_r) == SD_PICK) |-> $past(pick_queue_re));
`endif

endmodule
