// =============================================================================
// dsk_sched_resident.sv : one cluster's resident rows, slots and drains
// =============================================================================

module dsk_sched_resident
  import dsk_pkg::*;
#(
    parameter  int unsigned ACC_LINES = 512,
    parameter  int unsigned LOC_W     = 13,
    localparam int unsigned ROWS_W    = SLOT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // job constants
    input logic [ LPR_W-1:0] i_c_lines,
    input logic [ROWS_W-1:0] i_cap,

    // window of the cluster's current section
    input logic             i_win_start,
    input logic             i_relax_ok,
    input logic [WIN_W-1:0] i_window,

    // install stage of this cluster's open
    input  logic              i_inst_next,
    input  logic [       1:0] i_inflight,
    input  logic              i_victim_gate,
    input  logic              i_inst_valid,
    input  logic              i_inst_leave,
    input  logic              i_inst_hit,
    input  logic [SLOT_W-1:0] i_inst_hit_slot,
    input  logic [ LOC_W-1:0] i_inst_hit_loc,
    input  logic [ KEY_W-1:0] i_inst_okey,
    input  logic              i_inst_room,
    input  logic [ LOC_W-1:0] i_inst_free_loc,
    output logic              o_inst_ok,
    output logic [SLOT_W-1:0] o_inst_slot,
    output logic              o_can_open,
    output logic [       3:0] o_slot_avail,

    // key index updates
    output logic             o_ins_en,
    output logic [LOC_W-1:0] o_ins_loc,
    output logic             o_del_en,
    output logic [LOC_W-1:0] o_del_loc,

    // drains of a section's first step and of the final flush
    input  logic i_unidx_go,
    input  logic i_flush_go,
    output logic o_idle,
    output logic o_flush_done,

    output logic    o_drain_valid,
    input  logic    i_drain_ready,
    output dsk_op_t o_drain,

    // slots returned after their drain
    input logic              i_slot_free_valid,
    input logic [SLOT_W-1:0] i_slot_free,

    output logic o_evict,
    output logic o_move,
    output logic o_stall_slot
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned SLOT_CNT_W = $clog2(ACC_LINES + 3);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned LEAVE_DEPTH = 4;
  localparam int unsigned LEAVE_CNT_W = $clog2(LEAVE_DEPTH + 1);

  typedef struct packed {
    logic [KEY_W-1:0] okey;
    logic [WIN_W-1:0] first;
    logic [LOC_W-1:0] loc;
    logic             indexed;
  } info_t;

  // class-queue membership, use class and latest window of a slot
  typedef struct packed {
    logic             queued;
    logic [1:0]       uses;
    logic [WIN_W-1:0] latest;
  } use_t;

  typedef enum logic [1:0] {
    SRC_LEAVE,
    SRC_UNIDX,
    SRC_FLUSH
  } source_e;

  // ---------------------------------------------------------------------------
  // Per-slot state
  // ---------------------------------------------------------------------------
  // Queue membership, use class and latest window sit in RAM (the use word
  // below). A row was used in window x exactly when its latest window is x,
  // so no per-window use bits are kept.
  logic [ACC_LINES-1:0]      valid_r;
  logic [ACC_LINES-1:0]      unidx_r;
  logic [ACC_LINES-1:0][1:0] ignore_r;

  function automatic logic [1:0] uses_up(input logic [1:0] uses);
    return (uses == 2'd3) ? 2'd3 : uses + 2'd1;
  endfunction

  // With relax_r set, rows of the window before may be taken as well. The
  // flag is cleared one cycle after i_window moves on, so it is ignored in
  // that cycle, or a row of the new window's predecessor could be found.
  logic relax_r;

  function automatic logic evictable(input logic [SLOT_W-1:0] s, input logic [WIN_W-1:0] latest);
    return valid_r[s] && !unidx_r[s] && (latest != i_window)
           && ((relax_r && !i_win_start) || (latest != WIN_W'(i_window - 1'b1)));
  endfunction

  // ---------------------------------------------------------------------------
  // Slot sources: never-used slots, returned slots, a prefetched victim
  // ---------------------------------------------------------------------------
  logic [    ROWS_W-1:0] fresh_cnt_r;
  logic [      SLOT_W:0] fresh_base_r;
  logic                  fresh_avail;
  logic                  free_valid;
  logic [    SLOT_W-1:0] free_slot;
  logic                  free_pop;
  logic                  free_push;
  logic                  free_push_ready;
  logic [SLOT_CNT_W-1:0] free_count;

  assign fresh_avail = (fresh_cnt_r < i_cap);

  dsk_fifo_ram #(
      .WIDTH(SLOT_W),
      .DEPTH(ACC_LINES)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_clear),
      .i_push_valid(free_push),
      .o_push_ready(free_push_ready),
      .i_push_data (i_slot_free),
      .o_pop_valid (free_valid),
      .i_pop_ready (free_pop),
      .o_pop_data  (free_slot),
      .o_count     (free_count)
  );

  // A victim's slot is reused before dsk_acc returns it, so that return is
  // dropped here.
  assign free_push = i_slot_free_valid && (ignore_r[i_slot_free] == 2'd0);

  // Victims found ahead of use, oldest at entry 0. An entry whose row is
  // used, leaves or drains before its install is dropped, so the entry at
  // the head is always a legal victim.
  localparam int unsigned VICTIM_DEPTH = 4;
  localparam int unsigned VICTIM_CNT_W = $clog2(VICTIM_DEPTH + 1);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    info_t             info;
    use_t              word;
  } victim_t;

  victim_t [VICTIM_DEPTH-1:0] vq_r;
  logic    [VICTIM_DEPTH-1:0] vq_valid_r;
  logic    [VICTIM_CNT_W-1:0] vq_count_r;
  victim_t                    victim;
  logic                       victim_use;

  // ---------------------------------------------------------------------------
  // Install
  // ---------------------------------------------------------------------------
  logic                       alloc;
  logic                       take_fresh;
  logic                       take_free;
  logic                       take_victim;
  logic                       reuse;
  logic                       leave_hit;
  logic                       touch;
  logic    [      SLOT_W-1:0] touch_slot;

  always_comb begin
    take_fresh  = 1'b0;
    take_free   = 1'b0;
    take_victim = 1'b0;
    o_inst_ok   = 1'b0;
    o_inst_slot = i_inst_hit_slot;
    if (i_inst_valid && !i_inst_leave) begin
      if (i_inst_hit) begin
        o_inst_ok = 1'b1;
      end else if (fresh_avail) begin
        take_fresh  = 1'b1;
        o_inst_ok   = 1'b1;
        o_inst_slot = fresh_base_r[SLOT_W-1:0];
      end else if (free_valid) begin
        take_free   = 1'b1;
        o_inst_ok   = 1'b1;
        o_inst_slot = free_slot;
      end else if (victim_use) begin
        take_victim = 1'b1;
        o_inst_ok   = 1'b1;
        o_inst_slot = victim.slot;
      end
    end
  end

  assign reuse        = i_inst_valid && !i_inst_leave && i_inst_hit;
  assign alloc        = take_fresh || take_free || take_victim;
  assign leave_hit    = i_inst_valid && i_inst_leave && i_inst_hit;
  assign touch        = reuse || alloc;
  assign touch_slot   = o_inst_slot;
  assign free_pop     = take_free;
  assign o_stall_slot = i_inst_valid && !i_inst_leave && !o_inst_ok;
  assign o_evict      = take_victim;
  assign o_move       = leave_hit;

  assign o_ins_en     = alloc && i_inst_room;
  assign o_ins_loc    = i_inst_free_loc;
  assign o_del_en     = leave_hit || (take_victim && victim.info.indexed);
  assign o_del_loc    = leave_hit ? i_inst_hit_loc : victim.info.loc;

  // ---------------------------------------------------------------------------
  // Use word of an install, written one cycle later
  // ---------------------------------------------------------------------------
  // The word of a reused row or of a returned slot is read in the install
  // cycle, so the install writes it, and the slot joins its class queue, in
  // the next cycle (pend). A never-used slot is in no queue, and a victim's
  // word is in the victim register. The word is written by one source per
  // cycle (pend or stage B of the search), and every read forwards the
  // write of the cycle before.
  logic              pend_v_r;
  logic [SLOT_W-1:0] pend_slot_r;
  logic              pend_reuse_r;
  logic              pend_read_r;
  logic              pend_queued_r;
  logic              pend_room_r;
  logic [ WIN_W-1:0] pend_window_r;
  use_t              pend_old;
  logic              pend_queued;
  use_t              pend_word;
  logic              pend_push;
  logic              last_v_r;
  logic [SLOT_W-1:0] last_slot_r;
  use_t              last_word_r;
  logic              word_we;
  logic [SLOT_W-1:0] word_waddr;
  use_t              word_wdata;
  logic              rd_en;
  logic [SLOT_W-1:0] rd_slot;
  use_t              use_rdata;
  logic              inst_read;

  assign inst_read = reuse || take_free;
  assign pend_old = (last_v_r && (last_slot_r == pend_slot_r)) ? last_word_r : use_rdata;
  assign pend_queued = pend_read_r ? pend_old.queued : pend_queued_r;
  assign pend_push = pend_v_r && !pend_queued && (pend_reuse_r || pend_room_r);
  assign pend_word = '{
          queued: pend_queued || pend_push,
          uses: pend_reuse_r ? uses_up(pend_old.uses) : 2'd0,
          latest: pend_window_r
      };

  assign victim = vq_r[0];
  assign victim_use = vq_valid_r[0] && i_victim_gate;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pend_v_r <= 1'b0;
      last_v_r <= 1'b0;
    end else begin
      pend_v_r <= touch;
      last_v_r <= word_we;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_slot_r   <= touch_slot;
    pend_reuse_r  <= reuse;
    pend_read_r   <= inst_read;
    pend_queued_r <= take_victim && victim.word.queued;
    pend_room_r   <= i_inst_room;
    pend_window_r <= i_window;
    last_slot_r   <= word_waddr;
    last_word_r   <= word_wdata;
  end

  // Read by the install, else by the drain engine, else by the victim search
  dsk_ram_1r1w #(
      .WIDTH($bits(use_t)),
      .DEPTH(ACC_LINES)
  ) u_use (
      .i_clk  (i_clk),
      .i_re   (rd_en),
      .i_raddr(rd_slot),
      .o_rdata(use_rdata),
      .i_we   (word_we),
      .i_waddr(word_waddr),
      .i_wdata(word_wdata)
  );

  // ---------------------------------------------------------------------------
  // Row records: key, first window and index place
  // ---------------------------------------------------------------------------
  info_t rd_info;
  info_t wr_info;

  assign wr_info = '{
          okey: i_inst_okey,
          first: i_window,
          loc: i_inst_free_loc,
          indexed: i_inst_room
      };

  dsk_ram_1r1w #(
      .WIDTH($bits(info_t)),
      .DEPTH(ACC_LINES)
  ) u_info (
      .i_clk  (i_clk),
      .i_re   (rd_en),
      .i_raddr(rd_slot),
      .o_rdata(rd_info),
      .i_we   (alloc),
      .i_waddr(touch_slot),
      .i_wdata(wr_info)
  );

  // ---------------------------------------------------------------------------
  // Drain engine: leaving rows, unindexed rows, final flush
  // ---------------------------------------------------------------------------
  logic                   leave_push;
  logic                   leave_valid;
  logic [     SLOT_W-1:0] leave_slot;
  logic                   leave_pop;
  logic [LEAVE_CNT_W-1:0] leave_count;
  logic                   leave_push_ready;

  assign leave_push = leave_hit;

  dsk_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(LEAVE_DEPTH)
  ) u_leave (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_clear),
      .i_push_valid(leave_push),
      .o_push_ready(leave_push_ready),
      .i_push_data (i_inst_hit_slot),
      .o_pop_valid (leave_valid),
      .i_pop_ready (leave_pop),
      .o_pop_data  (leave_slot),
      .o_count     (leave_count)
  );

  logic                  unidx_push;
  logic                  unidx_valid;
  logic [    SLOT_W-1:0] unidx_slot;
  logic                  unidx_pop;
  logic                  unidx_push_ready;
  logic [SLOT_CNT_W-1:0] unidx_count;

  assign unidx_push = alloc && !i_inst_room;

  dsk_fifo_ram #(
      .WIDTH(SLOT_W),
      .DEPTH(ACC_LINES)
  ) u_unidx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_clear),
      .i_push_valid(unidx_push),
      .o_push_ready(unidx_push_ready),
      .i_push_data (touch_slot),
      .o_pop_valid (unidx_valid),
      .i_pop_ready (unidx_pop),
      .o_pop_data  (unidx_slot),
      .o_count     (unidx_count)
  );

  logic                    out_push;
  dsk_op_t                 out_op;
  logic                    out_push_ready;
  logic    [OUT_CNT_W-1:0] out_count;
  logic                    eng_s1_r;
  logic    [   SLOT_W-1:0] eng_slot_r;
  logic                    eng_room;
  logic                    eng_issue;
  logic    [   SLOT_W-1:0] eng_slot;
  source_e                 eng_src;
  logic                    eng_any;
  logic    [     SLOT_W:0] scan_r;
  logic                    scan_live;

  // An entry stays free for the victim drain of each open in flight.
  assign eng_room  = (32'(out_count) + 32'(eng_s1_r) + 32'(i_inflight)) < OUT_DEPTH;
  assign scan_live = i_flush_go && (scan_r < fresh_base_r);

  always_comb begin
    eng_any  = 1'b1;
    eng_src  = SRC_LEAVE;
    eng_slot = leave_slot;
    if (leave_valid) begin
      eng_src  = SRC_LEAVE;
      eng_slot = leave_slot;
    end else if (i_unidx_go && unidx_valid) begin
      eng_src  = SRC_UNIDX;
      eng_slot = unidx_slot;
    end else if (scan_live) begin
      eng_src  = SRC_FLUSH;
      eng_slot = scan_r[SLOT_W-1:0];
    end else begin
      eng_any = 1'b0;
    end
  end

  // The engine stays off the cycle before an install, whose victim drain
  // takes the output push that cycle, and off an install that reads the use
  // word.
  assign eng_issue = eng_any && eng_room && !i_inst_next && !inst_read
                     && !((eng_src == SRC_FLUSH) && !valid_r[scan_r[SLOT_W-1:0]]);
  assign leave_pop = eng_issue && (eng_src == SRC_LEAVE);
  assign unidx_pop = eng_issue && (eng_src == SRC_UNIDX);

  // ---------------------------------------------------------------------------
  // Victim prefetch in use-class order
  // ---------------------------------------------------------------------------
  // Every owned, indexed slot waits in the queue of its use class. The search
  // makes one pass per class, lowest first, of as many pops as the class held
  // when its pass started, and keeps popping while the victim queue has
  // room. A pass that goes on after a victim finds what a new pass would,
  // because every slot that joins a class during a window is a row of that
  // window. A class whose whole pass found no victim is skipped until the
  // next window starts or a slot other than a new row joins it, because
  // until then it cannot offer a victim.
  //
  // A popped slot's use word is read in its pop cycle and the slot is
  // judged in the next (stage B). No slot is popped in an install cycle,
  // because the install's class push takes the queue port in the next
  // cycle. A rejected install does not hold the search, or rows waiting for
  // a victim would keep it from finding one.
  localparam int unsigned CLASSES = 4;

  logic [   CLASSES-1:0]                 class_valid;
  logic [   CLASSES-1:0][    SLOT_W-1:0] class_slot;
  logic [   CLASSES-1:0]                 class_pop;
  logic [   CLASSES-1:0]                 class_push;
  logic [   CLASSES-1:0]                 class_push_ready;
  logic [   CLASSES-1:0][SLOT_CNT_W-1:0] class_count;
  logic [           1:0]                 pass_class_r;
  logic [SLOT_CNT_W-1:0]                 pass_left_r;
  logic                                  pass_load_r;
  logic                                  pass_hit_r;
  logic [   CLASSES-1:0]                 spent_r;
  logic                                  clock_valid;
  logic [    SLOT_W-1:0]                 clock_slot;
  logic                                  clock_push;
  logic [    SLOT_W-1:0]                 clock_push_slot;
  logic [           1:0]                 clock_push_class;
  logic                                  clock_push_ready;
  logic                                  scan_act;
  logic                                  b_v_r;
  logic [    SLOT_W-1:0]                 b_slot_r;
  logic [           1:0]                 b_class_r;
  use_t                                  b_word;
  logic                                  b_drop;
  logic                                  b_keep;
  logic                                  b_pick;
  logic                                  relax_go;
  logic                                  vq_room;

  // Above C_LEVEL 4 a window can need the slots of the window before it on
  // this cluster. Once every class is spent and that window has taken its
  // WEND here, it has left the compute side, and the search runs again over
  // its rows too. Rows of neither compute-side window still go first.
  assign relax_go = i_relax_ok && !relax_r && (&spent_r) && !i_win_start;
  assign clock_valid = class_valid[pass_class_r] && !pass_load_r && (pass_left_r != '0);
  assign clock_slot = class_slot[pass_class_r];


  // stage B: the use word read at the pop, with the write since forwarded
  assign b_word = (last_v_r && (last_slot_r == b_slot_r)) ? last_word_r : use_rdata;
  assign b_drop = b_v_r && (!valid_r[b_slot_r] || unidx_r[b_slot_r]);
  assign b_pick = b_v_r && evictable(b_slot_r, b_word.latest) && (b_word.uses <= b_class_r);
  assign b_keep = b_v_r && !b_drop && !b_pick;

  assign vq_room = (32'(vq_count_r) + 32'(b_v_r)) < VICTIM_DEPTH;
  assign scan_act = clock_valid && vq_room && !touch && !eng_issue;

  // A row that opens goes to class 0, and a resident row that is used
  // again goes to its raised class.
  always_comb begin
    clock_push       = 1'b0;
    clock_push_slot  = pend_slot_r;
    clock_push_class = pend_word.uses;
    if (pend_push) begin
      clock_push = 1'b1;
    end else if (b_keep) begin
      clock_push       = 1'b1;
      clock_push_slot  = b_slot_r;
      clock_push_class = b_word.uses;
    end
  end

  for (genvar q = 0; q < int'(CLASSES); q++) begin : g_class
    assign class_push[q] = clock_push && (clock_push_class == 2'(q));
    assign class_pop[q]  = scan_act && (pass_class_r == 2'(q));

    dsk_fifo_ram #(
        .WIDTH(SLOT_W),
        .DEPTH(ACC_LINES)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_clear),
        .i_push_valid(class_push[q]),
        .o_push_ready(class_push_ready[q]),
        .i_push_data (clock_push_slot),
        .o_pop_valid (class_valid[q]),
        .i_pop_ready (class_pop[q]),
        .o_pop_data  (class_slot[q]),
        .o_count     (class_count[q])
    );
  end

  assign clock_push_ready = class_push_ready[clock_push_class];

  assign rd_en = inst_read || eng_issue || scan_act;
  assign rd_slot = reuse ? i_inst_hit_slot : take_free ? free_slot : eng_issue ? eng_slot : clock_slot;

  // one write of the use word per cycle
  always_comb begin
    word_we           = pend_v_r || b_drop || b_pick;
    word_waddr        = b_slot_r;
    word_wdata        = b_word;
    word_wdata.queued = 1'b0;
    if (pend_v_r) begin
      word_waddr = pend_slot_r;
      word_wdata = pend_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Victim queue
  // ---------------------------------------------------------------------------
  // An entry is dropped when its row is used again (the use word, whose
  // queued mark the pick cleared, then returns the slot to its class queue),
  // leaves, or drains. A slot picked in the same cycle is checked the same
  // way.
  victim_t [VICTIM_DEPTH-1:0] vq_nxt;
  logic    [VICTIM_DEPTH-1:0] vq_valid_nxt;
  logic    [VICTIM_DEPTH-1:0] vq_keep;
  victim_t                    vq_in;
  logic                       vq_in_keep;
  logic                       eng_clear;

  assign eng_clear = eng_issue && (eng_src != SRC_LEAVE);

  function automatic logic vq_gone(input logic [SLOT_W-1:0] slot);
    return (reuse && (i_inst_hit_slot == slot)) || (leave_hit && (i_inst_hit_slot == slot))
           || (eng_clear && (eng_slot == slot));
  endfunction

  assign vq_in = '{
          slot: b_slot_r,
          info: rd_info,
          word: '{queued: 1'b0, uses: b_word.uses, latest: b_word.latest}
      };
  assign vq_in_keep = b_pick && !vq_gone(b_slot_r);

  always_comb begin
    int n;
    n            = 0;
    vq_nxt       = vq_r;
    vq_valid_nxt = '0;
    for (int j = 0; j < int'(VICTIM_DEPTH); j++) begin
      vq_keep[j] = vq_valid_r[j] && !vq_gone(vq_r[j].slot) && !((j == 0) && take_victim);
      if (vq_keep[j]) begin
        vq_nxt[n]       = vq_r[j];
        vq_valid_nxt[n] = 1'b1;
        n               = n + 1;
      end
    end
    if (vq_in_keep && (n < int'(VICTIM_DEPTH))) begin
      vq_nxt[n]       = vq_in;
      vq_valid_nxt[n] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slots on hand for the lookups in flight
  // ---------------------------------------------------------------------------
  // Each source counts up to four, one more than the lookups in flight.
  // Victims count only once they may be taken.
  logic [ROWS_W-1:0] fresh_left;
  logic [       2:0] fresh_sat;
  logic [       2:0] free_sat;

  assign fresh_left   = fresh_avail ? (i_cap - fresh_cnt_r) : '0;
  assign fresh_sat    = (fresh_left >= ROWS_W'(4)) ? 3'd4 : fresh_left[2:0];
  assign free_sat     = (free_count >= SLOT_CNT_W'(4)) ? 3'd4 : free_count[2:0];
  assign o_slot_avail = 4'(fresh_sat) + 4'(free_sat) + (i_victim_gate ? 4'(vq_count_r) : 4'd0);

  // ---------------------------------------------------------------------------
  // Output FIFO of drain operations
  // ---------------------------------------------------------------------------
  always_comb begin
    out_push = 1'b0;
    out_op = '0;
    out_op.kind = OP_DRAIN;
    if (take_victim) begin
      out_push            = 1'b1;
      out_op.slot         = victim.slot;
      out_op.okey         = victim.info.okey;
      out_op.window       = victim.word.latest;
      out_op.wpar         = victim.word.latest[0];
      out_op.first_window = victim.info.first;
    end else if (eng_s1_r) begin
      out_push            = 1'b1;
      out_op.slot         = eng_slot_r;
      out_op.okey         = rd_info.okey;
      out_op.window       = use_rdata.latest;
      out_op.wpar         = use_rdata.latest[0];
      out_op.first_window = rd_info.first;
    end
  end

  dsk_fifo #(
      .WIDTH($bits(dsk_op_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_clear),
      .i_push_valid(out_push),
      .o_push_ready(out_push_ready),
      .i_push_data (out_op),
      .o_pop_valid (o_drain_valid),
      .i_pop_ready (i_drain_ready),
      .o_pop_data  (o_drain),
      .o_count     (out_count)
  );

  assign o_can_open   = ((32'(out_count) + 32'(eng_s1_r) + 32'(i_inflight)) < OUT_DEPTH)
                        && ((32'(leave_count) + 32'(i_inflight)) < LEAVE_DEPTH);
  assign o_idle = !leave_valid && !eng_s1_r && !o_drain_valid && !(i_unidx_go && unidx_valid);
  assign o_flush_done = i_flush_go && !scan_live && !eng_s1_r && !o_drain_valid && !leave_valid;

  // ---------------------------------------------------------------------------
  // State updates
  // ---------------------------------------------------------------------------
  // returns to ignore: one more per victim, one less per dropped return
  logic [ACC_LINES-1:0][1:0] ignore_nxt;

  always_comb begin
    for (int s = 0; s < int'(ACC_LINES); s++) begin
      ignore_nxt[s] = ignore_r[s] + 2'(take_victim && (victim.slot == SLOT_W'(s)))
                      - 2'(i_slot_free_valid && (i_slot_free == SLOT_W'(s)) && (ignore_r[s] != 2'd0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r      <= '0;
      unidx_r      <= '0;
      pass_class_r <= '0;
      pass_left_r  <= '0;
      pass_load_r  <= 1'b1;
      pass_hit_r   <= 1'b0;
      spent_r      <= '0;
      relax_r      <= 1'b0;
      ignore_r     <= '0;
      fresh_cnt_r  <= '0;
      fresh_base_r <= '0;
      vq_valid_r   <= '0;
      vq_count_r   <= '0;
      eng_s1_r     <= 1'b0;
      b_v_r        <= 1'b0;
      scan_r       <= '0;
    end else begin
      eng_s1_r <= eng_issue;
      b_v_r    <= scan_act;

      ignore_r <= ignore_nxt;

      // install
      if (touch) begin
        valid_r[touch_slot] <= 1'b1;
      end
      if (alloc) begin
        unidx_r[touch_slot] <= !i_inst_room;
      end
      if (take_fresh) begin
        fresh_cnt_r  <= fresh_cnt_r + 1'b1;
        fresh_base_r <= fresh_base_r + (SLOT_W + 1)'(i_c_lines);
      end
      vq_valid_r <= vq_valid_nxt;
      vq_count_r <= VICTIM_CNT_W'($countones(vq_valid_nxt));
      if (leave_hit) begin
        valid_r[i_inst_hit_slot] <= 1'b0;
      end

      // drain engine
      if (eng_issue && (eng_src != SRC_LEAVE)) begin
        valid_r[eng_slot] <= 1'b0;
        unidx_r[eng_slot] <= 1'b0;
      end
      if (i_flush_go) begin
        if (scan_live && (eng_issue || !valid_r[scan_r[SLOT_W-1:0]])
            && !leave_valid && !(i_unidx_go && unidx_valid)) begin
          scan_r <= scan_r + (SLOT_W + 1)'(i_c_lines);
        end
      end else begin
        scan_r <= '0;
      end

      // search passes over the class queues
      if (pass_load_r) begin
        pass_left_r <= spent_r[pass_class_r] ? '0 : class_count[pass_class_r];
        pass_hit_r  <= 1'b0;
        pass_load_r <= 1'b0;
      end else if ((pass_left_r == '0) && !b_v_r) begin
        if (!pass_hit_r) begin
          spent_r[pass_class_r] <= 1'b1;
        end
        pass_class_r <= pass_class_r + 2'd1;
        pass_load_r  <= 1'b1;
      end else if (scan_act) begin
        pass_left_r <= pass_left_r - 1'b1;
      end
      if (b_pick) begin
        pass_hit_r <= 1'b1;
      end
      // A row that moves up to a class may be a victim there.
      for (int q = 0; q < int'(CLASSES); q++) begin
        if (class_push[q] && !(pend_push && !pend_reuse_r)) begin
          spent_r[q] <= 1'b0;
        end
      end
      // Rows of window w - 2 become victims when window w starts, also in the
      // pass under way, so the search starts again.
      if (i_win_start) begin
        spent_r      <= '0;
        pass_class_r <= '0;
        pass_load_r  <= 1'b1;
        relax_r      <= 1'b0;
      end else if (relax_go) begin
        spent_r      <= '0;
        pass_class_r <= '0;
        pass_load_r  <= 1'b1;
        relax_r      <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (eng_issue) begin
      eng_slot_r <= eng_slot;
    end
    if (scan_act) begin
      b_slot_r  <= clock_slot;
      b_class_r <= pass_class_r;
    end
    vq_r <= vq_nxt;
  end

  // FIFO levels kept for the assertions, and the old window of a word that
  // an install rewrites
  /* verilator lint_off UNUSEDSIGNAL */
  logic resident_unused;
  assign resident_unused = ^{free_count, unidx_count, pend_old.latest};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_alloc_unowned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (take_fresh || take_free) |-> !valid_r[touch_slot]);
  a_victim_old :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) take_victim |-> evictable(
      victim.slot, victim.word.latest
  ) && ((victim.word.latest + 16'd2 <= i_window) ||
        (relax_r && i_relax_ok && (victim.word.latest + 16'd1 == i_window))));
  a_reuse_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    reuse |-> valid_r[i_inst_hit_slot] && !unidx_r[i_inst_hit_slot]);
  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    touch |-> (32'(touch_slot) < ACC_LINES));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) out_push |-> out_push_ready);
  a_one_out_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !(take_victim && eng_s1_r));
  a_leave_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    leave_push |-> leave_push_ready);
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (free_push |-> free_push_ready) and (unidx_push |-> unidx_push_ready)
    and (clock_push |-> clock_push_ready));
  a_return_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    free_push |-> !valid_r[i_slot_free]);
  a_victim_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    take_victim |-> victim.info.indexed);
  a_stage_b_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) b_v_r |-> !pend_v_r);
  a_one_word_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $onehot0(
      {pend_v_r, b_drop || b_pick}
  ));
  a_push_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) b_keep |-> b_word.queued);
  a_victim_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    b_pick |-> (32'(vq_count_r) < VICTIM_DEPTH));
  a_victim_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (vq_valid_r & (vq_valid_r + 1'b1)) == '0);
  a_victim_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    vq_valid_r[0] |-> valid_r[victim.slot] && !unidx_r[victim.slot]
                      && evictable(
      victim.slot, victim.word.latest
  ));
  a_drain_word_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    eng_issue |-> !(pend_v_r && (pend_slot_r == eng_slot)));
`endif

endmodule
