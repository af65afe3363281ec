// =============================================================================
// dsk_rowcache_slots.sv : tag table, slot state and victim queue
// =============================================================================

module dsk_rowcache_slots
  import dsk_pkg::*;
  import dsk_rowcache_pkg::*;
#(
    parameter  int unsigned RC_LINES = 4096,
    parameter  int unsigned MSHRS    = 32,
    localparam int unsigned TAG_SETS = RC_LINES / RC_TAG_WAYS,
    localparam int unsigned SET_W    = $clog2(TAG_SETS),
    localparam int unsigned MCNT_W   = $clog2(MSHRS + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_clear,
    input logic [GEN_W-1:0] i_gen,
    input logic [LPR_W-1:0] i_b_lines,

    // keys in allocation order
    input  logic       i_asg_valid,
    output logic       o_asg_ready,
    input  rc_assign_t i_asg,

    // rows whose window has no use left
    input  logic      i_death_valid,
    output logic      o_death_ready,
    input  rc_death_t i_death,

    // MSHR allocation
    input  logic [   MCNT_W-1:0] i_mshr_free,
    input  logic [RC_MSHR_W-1:0] i_mshr_id,
    output logic                 o_mshr_take,

    // results
    output logic                          o_set_valid,
    output logic                          o_set_wpar,
    output logic          [     ID_W-1:0] o_set_key_id,
    output rc_slot_ref_t                  o_set_slot,
    output logic                          o_fetch_valid,
    output rc_fetch_t                     o_fetch,
    output logic          [RC_LINE_W-1:0] o_fetch_base,
    output logic                          o_release_valid,
    output logic                          o_release_wpar,
    output rc_tag_write_t                 o_tag_write,

    // tag sweep
    input logic             i_sweep_valid,
    input logic [SET_W-1:0] i_sweep_set
);

  localparam int unsigned LADDR_W = $clog2(RC_LINES);
  localparam int unsigned VR_DEPTH = 4;
  localparam int unsigned FILL_W = RC_LINE_W + 2;

  typedef enum logic [1:0] {
    SOP_ASSIGN  = 2'd0,
    SOP_RELEASE = 2'd1,
    SOP_CHECK   = 2'd2
  } slot_op_e;

  function automatic logic [SET_W-1:0] set_of(input logic [KEY_W-1:0] ckey);
    logic [SET_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < KEY_W; i += SET_W) begin
      folded = folded ^ SET_W'(ckey >> i);
    end
    return folded;
  endfunction

  // ---------------------------------------------------------------------------
  // Intake registers
  // ---------------------------------------------------------------------------
  // Keys wait in a two-entry skid, so the walk sees a registered ready.
  typedef struct packed {
    rc_assign_t       asg;
    logic [SET_W-1:0] set;
  } asg_entry_t;

  asg_entry_t asg_in;
  asg_entry_t asg_head;
  logic       asg_valid;
  logic       pick_assign;

  assign asg_in.asg = i_asg;
  assign asg_in.set = set_of(i_asg.ckey);

  dsk_skid #(
      .WIDTH($bits(asg_entry_t))
  ) u_asg_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_clear),
      .i_valid(i_asg_valid),
      .o_ready(o_asg_ready),
      .i_data (asg_in),
      .o_valid(asg_valid),
      .i_ready(pick_assign),
      .o_data (asg_head)
  );

  // A registered death is always picked in the next cycle, because deaths
  // go first, so the death port takes one death per cycle without a skid.
  logic      death_ready_r;
  logic      death_valid_r;
  rc_death_t death_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      death_ready_r <= 1'b0;
    end else begin
      death_ready_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      death_valid_r <= 1'b0;
    end else begin
      death_valid_r <= i_death_valid && death_ready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_death_valid) begin
      death_r <= i_death;
    end
  end

  assign o_death_ready = death_ready_r;

  // ---------------------------------------------------------------------------
  // Free slots : never used in this job, or checked victims
  // ---------------------------------------------------------------------------
  logic [  FILL_W-1:0]                fresh_base_r;
  logic [  FILL_W-1:0]                fresh_end1;
  logic [  FILL_W-1:0]                fresh_end2;
  logic [  FILL_W-1:0]                fresh_end3;
  logic [  FILL_W-1:0]                fresh_end4;
  logic [         2:0]                fresh_avail;
  logic [VR_DEPTH-1:0]                vr_valid_r;
  logic [VR_DEPTH-1:0][RC_LINE_W-1:0] vr_base_r;
  logic [VR_DEPTH-1:0]                vr_tagged_r;
  logic [VR_DEPTH-1:0][    SET_W-1:0] vr_set_r;
  logic [VR_DEPTH-1:0][ RC_WAY_W-1:0] vr_way_r;
  logic [         2:0]                vr_count;
  logic [         3:0]                victims;
  logic [   LPR_W-1:0]                b_lines_r;

  // The row length is constant within a job, so it is registered here to
  // keep the job configuration port off the slot choice.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_lines_r <= '0;
    end else begin
      b_lines_r <= i_b_lines;
    end
  end

  assign fresh_end1 = fresh_base_r + FILL_W'(b_lines_r);
  assign fresh_end2 = fresh_end1 + FILL_W'(b_lines_r);
  assign fresh_end3 = fresh_end2 + FILL_W'(b_lines_r);
  assign fresh_end4 = fresh_end3 + FILL_W'(b_lines_r);

  // four fresh slots ahead cover the assignments in flight
  assign fresh_avail = 3'(fresh_end1 <= FILL_W'(RC_LINES))
                       + 3'(fresh_end2 <= FILL_W'(RC_LINES))
                       + 3'(fresh_end3 <= FILL_W'(RC_LINES))
                       + 3'(fresh_end4 <= FILL_W'(RC_LINES));

  always_comb begin
    vr_count = '0;
    for (int i = 0; i < VR_DEPTH; i++) begin
      vr_count = vr_count + 3'(vr_valid_r[i]);
    end
  end

  assign victims = 4'(fresh_avail) + 4'(vr_count);

  // ---------------------------------------------------------------------------
  // Victim queues, one per class, each in death order
  // ---------------------------------------------------------------------------
  // A slot sits in at most one queue at a time (its queued flag), so each
  // queue needs no more entries than there are lines.
  logic                                 vq_push;
  logic [RC_CLASS_W-1:0]                vq_push_class;
  logic [ RC_LINE_W-1:0]                vq_push_base;
  logic [RC_CLASSES-1:0]                vq_push_ready;
  logic [RC_CLASSES-1:0]                vq_valid;
  logic [RC_CLASSES-1:0]                vq_held;
  logic [RC_CLASSES-1:0][RC_LINE_W-1:0] vq_head;
  logic                                 vq_pop;
  logic [RC_CLASS_W-1:0]                vq_class;

  for (genvar c = 0; c < RC_CLASSES; c++) begin : g_victims
    logic [$clog2(RC_LINES + 3)-1:0] vq_count;

    dsk_fifo_ram #(
        .WIDTH(RC_LINE_W),
        .DEPTH(RC_LINES)
    ) u_victims (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_clear),
        .i_push_valid(vq_push && (vq_push_class == RC_CLASS_W'(c))),
        .o_push_ready(vq_push_ready[c]),
        .i_push_data (vq_push_base),
        .o_pop_valid (vq_valid[c]),
        .i_pop_ready (vq_pop && (vq_class == RC_CLASS_W'(c))),
        .o_pop_data  (vq_head[c]),
        .o_count     (vq_count)
    );

    assign vq_held[c] = (vq_count != '0);
  end

  // Lowest class first. The class is chosen by occupancy, not by the
  // output flag, because a RAM queue shows no head for a cycle or two after
  // back-to-back pops, and a higher class must not be taken in that gap.
  always_comb begin
    vq_class = '0;
    for (int c = RC_CLASSES - 1; c >= 0; c--) begin
      if (vq_held[c]) begin
        vq_class = RC_CLASS_W'(c);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A : pick one operation
  // ---------------------------------------------------------------------------
  logic                                  b_valid_r;
  slot_op_e                              b_kind_r;
  logic     [ RC_CLASS_W-1:0]            b_class_r;
  logic                                  b_wpar_r;
  logic     [       ID_W-1:0]            b_key_id_r;
  logic     [      KEY_W-1:0]            b_ckey_r;
  logic     [  RC_LINE_W-1:0]            b_slot_r;
  logic     [      SET_W-1:0]            b_set_r;
  logic                                  r_valid_r;
  slot_op_e                              r_kind_r;
  logic     [ RC_CLASS_W-1:0]            r_class_r;
  logic                                  r_wpar_r;
  logic     [       ID_W-1:0]            r_key_id_r;
  logic     [      KEY_W-1:0]            r_ckey_r;
  logic     [  RC_LINE_W-1:0]            r_slot_r;
  logic     [      SET_W-1:0]            r_set_r;
  logic                                  r_tag_hit_r;
  logic     [   RC_WAY_W-1:0]            r_tag_way_r;
  logic     [RC_TAG_WAYS-1:0]            r_way_free_r;
  logic                                  c_valid_r;
  slot_op_e                              c_kind_r;
  logic     [ RC_CLASS_W-1:0]            c_class_r;
  logic                                  c_wpar_r;
  logic     [       ID_W-1:0]            c_key_id_r;
  logic     [      KEY_W-1:0]            c_ckey_r;
  logic     [  RC_LINE_W-1:0]            c_slot_r;
  logic     [      SET_W-1:0]            c_set_r;
  logic                                  c_tag_hit_r;
  logic     [   RC_WAY_W-1:0]            c_tag_way_r;
  logic     [RC_TAG_WAYS-1:0]            c_way_free_r;

  logic     [            1:0]            assigns_in_flight;
  logic     [            2:0]            checks_in_flight;
  logic                                  same_set_in_flight;
  logic     [      SET_W-1:0]            asg_set;
  logic     [RC_TAG_WAYS-1:0]            tagw_way_we_r;
  logic     [RC_TAG_WAYS-1:0][SET_W-1:0] tagw_addr_r;
  rc_tag_t  [RC_TAG_WAYS-1:0]            tagw_data_r;
  logic                                  tagw_assign_r;
  logic     [      SET_W-1:0]            tagw_set_r;
  logic                                  need_victim;
  logic                                  admit;
  logic                                  pick_release;
  logic                                  pick_check;

  assign assigns_in_flight = 2'(b_valid_r && (b_kind_r == SOP_ASSIGN))
                             + 2'(r_valid_r && (r_kind_r == SOP_ASSIGN))
                             + 2'(c_valid_r && (c_kind_r == SOP_ASSIGN));
  assign checks_in_flight  = 3'(b_valid_r && (b_kind_r == SOP_CHECK))
                             + 3'(r_valid_r && (r_kind_r == SOP_CHECK))
                             + 3'(c_valid_r && (c_kind_r == SOP_CHECK));

  // A key of a set that an assignment in flight may still write waits, so it
  // sees that tag and never takes the same free way.
  assign asg_set = asg_head.set;
  assign same_set_in_flight =
      (b_valid_r && (b_kind_r == SOP_ASSIGN) && (b_set_r == asg_set))
      || (r_valid_r && (r_kind_r == SOP_ASSIGN) && (r_set_r == asg_set))
      || (c_valid_r && (c_kind_r == SOP_ASSIGN) && (c_set_r == asg_set))
      || (tagw_assign_r && (tagw_set_r == asg_set));

  assign admit = (victims > 4'(assigns_in_flight))
                 && (i_mshr_free > MCNT_W'(assigns_in_flight))
                 && !same_set_in_flight && !i_sweep_valid;

  // Rows of the lowest class are checked ahead of need. Higher classes are
  // checked only for a waiting key, so that a row of a lower class that dies
  // in the meantime is taken first.
  assign need_victim = asg_valid && (victims <= 4'(assigns_in_flight));
  assign pick_release = death_valid_r;
  assign pick_assign = !pick_release && asg_valid && admit;
  assign pick_check   = !pick_release && !pick_assign
                        && (vq_held[0] || ((vq_held != '0) && need_victim))
                        && vq_valid[vq_class]
                        && ((vr_count + checks_in_flight) < 3'(VR_DEPTH));

  assign vq_pop = pick_check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= pick_release || pick_assign || pick_check;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_release) begin
      b_kind_r <= SOP_RELEASE;
      b_wpar_r <= death_r.wpar;
      b_slot_r <= death_r.base;
    end else if (pick_assign) begin
      b_kind_r   <= SOP_ASSIGN;
      b_wpar_r   <= asg_head.asg.wpar;
      b_key_id_r <= asg_head.asg.key_id;
      b_ckey_r   <= asg_head.asg.ckey;
      b_set_r    <= asg_set;
    end else if (pick_check) begin
      b_kind_r  <= SOP_CHECK;
      b_class_r <= vq_class;
      b_slot_r  <= vq_head[vq_class];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B : tag compare, slot state read
  // ---------------------------------------------------------------------------
  rc_tag_t [RC_TAG_WAYS-1:0]            tag_rdata;
  logic                                 tag_we;
  logic    [RC_TAG_WAYS-1:0]            tag_way_we;
  logic    [RC_TAG_WAYS-1:0][SET_W-1:0] tag_waddr;
  rc_tag_t [RC_TAG_WAYS-1:0]            tag_wdata;
  logic    [RC_TAG_WAYS-1:0]            tag_match;
  logic    [RC_TAG_WAYS-1:0]            way_free;
  logic                                 tag_hit;
  logic    [   RC_WAY_W-1:0]            tag_way;
  logic    [  RC_LINE_W-1:0]            tag_base;
  logic    [  RC_LINE_W-1:0]            ss_raddr;

  for (genvar w = 0; w < RC_TAG_WAYS; w++) begin : g_way
    dsk_ram_1r1w #(
        .WIDTH($bits(rc_tag_t)),
        .DEPTH(TAG_SETS)
    ) u_tag_ram (
        .i_clk  (i_clk),
        .i_re   (asg_valid),
        .i_raddr(asg_set),
        .o_rdata(tag_rdata[w]),
        .i_we   (tagw_way_we_r[w]),
        .i_waddr(tagw_addr_r[w]),
        .i_wdata(tagw_data_r[w])
    );

    assign tag_match[w] = tag_rdata[w].valid && (tag_rdata[w].gen == i_gen)
                          && (tag_rdata[w].ckey == b_ckey_r);
    assign way_free[w] = !tag_rdata[w].valid || (tag_rdata[w].gen != i_gen);
  end

  always_comb begin
    tag_hit  = 1'b0;
    tag_way  = '0;
    tag_base = '0;
    for (int w = RC_TAG_WAYS - 1; w >= 0; w--) begin
      if (tag_match[w]) begin
        tag_hit  = 1'b1;
        tag_way  = RC_WAY_W'(w);
        tag_base = tag_rdata[w].base;
      end
    end
  end

  assign ss_raddr = (b_kind_r == SOP_ASSIGN) ? tag_base : b_slot_r;

  rc_slot_state_t                 ss_rdata;
  rc_slot_state_t                 ss_rdata_r;
  logic                           ss_we;
  logic           [RC_LINE_W-1:0] ss_waddr;
  rc_slot_state_t                 ss_wdata;
  logic                           fwd_valid_r;
  logic           [RC_LINE_W-1:0] fwd_addr_r;
  rc_slot_state_t                 fwd_data_r;

  // The write is made a cycle after the decision, from the forwarding
  // registers, because the RAM pins of every tile load the decision logic.
  dsk_ram_1r1w #(
      .WIDTH($bits(rc_slot_state_t)),
      .DEPTH(RC_LINES)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_re   (b_valid_r),
      .i_raddr(LADDR_W'(ss_raddr)),
      .o_rdata(ss_rdata),
      .i_we   (fwd_valid_r),
      .i_waddr(LADDR_W'(fwd_addr_r)),
      .i_wdata(fwd_data_r)
  );

  // ---------------------------------------------------------------------------
  // Stage R : slot state read data registered
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      r_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      r_valid_r <= b_valid_r;
      c_valid_r <= r_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      r_kind_r     <= b_kind_r;
      r_class_r    <= b_class_r;
      r_wpar_r     <= b_wpar_r;
      r_key_id_r   <= b_key_id_r;
      r_ckey_r     <= b_ckey_r;
      r_slot_r     <= ss_raddr;
      r_set_r      <= b_set_r;
      r_tag_hit_r  <= (b_kind_r == SOP_ASSIGN) && tag_hit;
      r_tag_way_r  <= tag_way;
      r_way_free_r <= way_free;
    end
    if (r_valid_r) begin
      c_kind_r     <= r_kind_r;
      c_class_r    <= r_class_r;
      c_wpar_r     <= r_wpar_r;
      c_key_id_r   <= r_key_id_r;
      c_ckey_r     <= r_ckey_r;
      c_slot_r     <= r_slot_r;
      c_set_r      <= r_set_r;
      c_tag_hit_r  <= r_tag_hit_r;
      c_tag_way_r  <= r_tag_way_r;
      c_way_free_r <= r_way_free_r;
      ss_rdata_r   <= ss_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C : decide and write back
  // ---------------------------------------------------------------------------
  logic                            fwd2_valid_r;
  logic           [ RC_LINE_W-1:0] fwd2_addr_r;
  rc_slot_state_t                  fwd2_data_r;
  logic                            fwd3_valid_r;
  logic           [ RC_LINE_W-1:0] fwd3_addr_r;
  rc_slot_state_t                  fwd3_data_r;
  rc_slot_state_t                  ss;
  logic                            c_assign;
  logic                            c_release;
  logic                            c_check;
  logic                            hit;
  logic                            use_fresh;
  logic           [ RC_LINE_W-1:0] vr_first_base;
  logic           [  VR_DEPTH-1:0] vr_first;
  logic           [  VR_DEPTH-1:0] vr_free_first;
  logic           [  VR_DEPTH-1:0] vr_match;
  logic                            vr_first_tagged;
  logic           [     SET_W-1:0] vr_first_set;
  logic           [  RC_WAY_W-1:0] vr_first_way;
  logic           [ RC_LINE_W-1:0] victim;
  logic           [           1:0] claim_left;
  logic           [  RC_WAY_W-1:0] repl_way;
  logic                            repl_found;
  logic                            evict;
  logic                            reclass;
  logic           [RC_CLASS_W-1:0] uses_next;

  // The slot state was read two cycles ago and the RAM is written a cycle
  // late, so the last three decisions are forwarded, newest first.
  always_comb begin
    if (fwd_valid_r && (fwd_addr_r == c_slot_r)) begin
      ss = fwd_data_r;
    end else if (fwd2_valid_r && (fwd2_addr_r == c_slot_r)) begin
      ss = fwd2_data_r;
    end else if (fwd3_valid_r && (fwd3_addr_r == c_slot_r)) begin
      ss = fwd3_data_r;
    end else begin
      ss = ss_rdata_r;
    end
  end

  assign c_assign  = c_valid_r && (c_kind_r == SOP_ASSIGN);
  assign c_release = c_valid_r && (c_kind_r == SOP_RELEASE);
  assign c_check   = c_valid_r && (c_kind_r == SOP_CHECK);
  assign hit       = c_assign && c_tag_hit_r && (ss.ckey == c_ckey_r);
  assign use_fresh = (fresh_avail != '0);

  always_comb begin
    vr_first        = '0;
    vr_free_first   = '0;
    vr_first_base   = '0;
    vr_first_tagged = 1'b0;
    vr_first_set    = '0;
    vr_first_way    = '0;
    for (int i = VR_DEPTH - 1; i >= 0; i--) begin
      if (vr_valid_r[i]) begin
        vr_first        = VR_DEPTH'(1) << i;
        vr_first_base   = vr_base_r[i];
        vr_first_tagged = vr_tagged_r[i];
        vr_first_set    = vr_set_r[i];
        vr_first_way    = vr_way_r[i];
      end
      if (!vr_valid_r[i]) begin
        vr_free_first = VR_DEPTH'(1) << i;
      end
    end
    for (int i = 0; i < VR_DEPTH; i++) begin
      vr_match[i] = vr_valid_r[i] && (vr_base_r[i] == c_slot_r);
    end
  end

  assign victim = use_fresh ? RC_LINE_W'(fresh_base_r) : vr_first_base;

  // Replacement way: the stale way of this key, else an unused way, one
  // other than the way that the victim's tag gives up in another set where
  // possible. A key whose set is full takes its slot without a tag, so that
  // it never replaces the tag of a row that is still held. Such a row serves
  // its own window only and leaves through the victim queues.
  logic invalidate;
  logic inv_other_set;

  assign invalidate    = c_assign && !hit && !use_fresh && vr_first_tagged;
  assign inv_other_set = invalidate && (vr_first_set != c_set_r);

  always_comb begin
    repl_way   = '0;
    repl_found = 1'b0;
    for (int w = RC_TAG_WAYS - 1; w >= 0; w--) begin
      if (c_way_free_r[w] && !(repl_found && inv_other_set && (w == int'(vr_first_way)))) begin
        repl_way   = RC_WAY_W'(w);
        repl_found = 1'b1;
      end
    end
    if (c_tag_hit_r) begin
      repl_way   = c_tag_way_r;
      repl_found = 1'b1;
    end
  end

  assign claim_left = ss.claim & ~(2'b01 << c_wpar_r);

  // A checked row that was used by another window since it was queued has
  // moved up a class, and goes to the tail of that class's queue.
  assign reclass = c_check && (ss.claim == '0) && (ss.uses != c_class_r);
  assign evict = c_check && (ss.claim == '0) && !reclass;
  assign uses_next = (ss.uses == '1) ? ss.uses : ss.uses + 1'b1;

  always_comb begin
    ss_we         = c_valid_r;
    ss_waddr      = c_slot_r;
    ss_wdata      = ss;
    vq_push       = 1'b0;
    vq_push_class = ss.uses;
    vq_push_base  = c_slot_r;
    unique case (c_kind_r)
      SOP_ASSIGN: begin
        if (hit) begin
          ss_wdata.claim[c_wpar_r] = 1'b1;
          ss_wdata.uses            = uses_next;
        end else begin
          ss_waddr         = victim;
          ss_wdata.ckey    = c_ckey_r;
          ss_wdata.claim   = 2'b01 << c_wpar_r;
          ss_wdata.pend    = 1'b1;
          ss_wdata.mshr    = i_mshr_id;
          ss_wdata.queued  = 1'b0;
          ss_wdata.uses    = '0;
          ss_wdata.has_tag = repl_found;
          ss_wdata.way     = repl_way;
        end
      end
      SOP_RELEASE: begin
        ss_wdata.claim = claim_left;
        if ((claim_left == '0) && !ss.queued) begin
          vq_push         = c_release;
          ss_wdata.queued = 1'b1;
        end
      end
      default: begin
        vq_push         = reclass;
        ss_wdata.queued = reclass;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fwd_valid_r  <= 1'b0;
      fwd2_valid_r <= 1'b0;
      fwd3_valid_r <= 1'b0;
    end else begin
      fwd_valid_r  <= ss_we;
      fwd2_valid_r <= fwd_valid_r;
      fwd3_valid_r <= fwd2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fwd_addr_r  <= ss_waddr;
    fwd_data_r  <= ss_wdata;
    fwd2_addr_r <= fwd_addr_r;
    fwd2_data_r <= fwd_data_r;
    fwd3_addr_r <= fwd2_addr_r;
    fwd3_data_r <= fwd2_data_r;
  end

  // Tag writes: the key's tag on a miss, and the tag of the row that the
  // victim slot held, which is cleared so that the set keeps a free way and
  // no stale tag is left. The two go to different ways. Where both would
  // use one way of two sets, the victim's tag stays as a stale tag, which
  // the next miss of its key takes over. A sweep overrides both.
  logic inv_write;

  assign tag_we    = c_assign && !hit && repl_found;
  assign inv_write = invalidate && !(tag_we && inv_other_set && (repl_way == vr_first_way));

  for (genvar w = 0; w < RC_TAG_WAYS; w++) begin : g_way_we
    logic new_tag;
    logic old_tag;

    assign new_tag = tag_we && (repl_way == RC_WAY_W'(w));
    assign old_tag = inv_write && (vr_first_way == RC_WAY_W'(w)) && !new_tag;
    assign tag_way_we[w] = i_sweep_valid || new_tag || old_tag;
    assign tag_waddr[w] = i_sweep_valid ? i_sweep_set : (new_tag ? c_set_r : vr_first_set);

    always_comb begin
      tag_wdata[w]       = '0;
      tag_wdata[w].valid = !i_sweep_valid && new_tag;
      tag_wdata[w].gen   = i_gen;
      tag_wdata[w].ckey  = c_ckey_r;
      tag_wdata[w].base  = victim;
    end
  end

  // The tag write is made a cycle late from registers, because its address
  // and data reach every tile of the four ways. A key written here still
  // counts as in flight.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tagw_way_we_r <= '0;
      tagw_assign_r <= 1'b0;
    end else begin
      tagw_way_we_r <= tag_way_we;
      tagw_assign_r <= tag_we && !i_sweep_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    tagw_addr_r <= tag_waddr;
    tagw_data_r <= tag_wdata;
    tagw_set_r  <= c_set_r;
  end

  // free slot bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fresh_base_r <= '0;
      vr_valid_r   <= '0;
    end else begin
      if (c_assign && !hit && use_fresh) begin
        fresh_base_r <= fresh_end1;
      end
      if (c_assign && hit) begin
        vr_valid_r <= vr_valid_r & ~vr_match;
      end else if (c_assign && !use_fresh) begin
        vr_valid_r <= vr_valid_r & ~vr_first;
      end else if (evict) begin
        vr_valid_r <= vr_valid_r | vr_free_first;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < VR_DEPTH; i++) begin
      if (evict && vr_free_first[i]) begin
        vr_base_r[i]   <= c_slot_r;
        vr_tagged_r[i] <= ss.has_tag;
        vr_set_r[i]    <= set_of(ss.ckey);
        vr_way_r[i]    <= ss.way;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The slot reference is registered before it fans out to the key banks.
  logic                    set_valid_r;
  logic                    set_wpar_r;
  logic         [ID_W-1:0] set_key_id_r;
  rc_slot_ref_t            set_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      set_valid_r <= 1'b0;
    end else begin
      set_valid_r <= c_assign;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_assign) begin
      set_wpar_r      <= c_wpar_r;
      set_key_id_r    <= c_key_id_r;
      set_slot_r.base <= hit ? c_slot_r : victim;
      set_slot_r.pend <= hit ? ss.pend : 1'b1;
      set_slot_r.mshr <= hit ? ss.mshr : i_mshr_id;
    end
  end

  // The MSHR take and the fetch leave from registers, with the slot
  // reference. Until the take lands, the MSHR on o_fetch is counted as
  // taken by the allocator in dsk_rowcache.
  logic                      miss;
  logic                      miss_r;
  rc_fetch_t                 fetch_r;
  logic      [RC_LINE_W-1:0] fetch_base_r;

  assign miss = c_assign && !hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      miss_r <= 1'b0;
    end else begin
      miss_r <= miss;
    end
  end

  always_ff @(posedge i_clk) begin
    if (miss) begin
      fetch_r.mshr <= i_mshr_id;
      fetch_r.ckey <= c_ckey_r;
      fetch_base_r <= victim;
    end
  end

  assign o_set_valid     = set_valid_r;
  assign o_set_wpar      = set_wpar_r;
  assign o_set_key_id    = set_key_id_r;
  assign o_set_slot      = set_slot_r;
  assign o_mshr_take     = miss_r;
  assign o_fetch_valid   = miss_r;
  assign o_fetch         = fetch_r;
  assign o_fetch_base    = fetch_base_r;
  assign o_release_valid = c_release;
  assign o_release_wpar  = c_wpar_r;

  // Tag writes for the probe copy of the tag table
  always_comb begin
    o_tag_write = '0;
    for (int w = 0; w < int'(RC_TAG_WAYS); w++) begin
      o_tag_write.we[w]   = tagw_way_we_r[w];
      o_tag_write.set[w]  = RC_SET_W'(tagw_addr_r[w]);
      o_tag_write.data[w] = tagw_data_r[w];
    end
  end

`ifndef SYNTHESIS
  a_victim_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vq_push |-> vq_push_ready[vq_push_class]);
  a_reclass_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reclass |-> (ss.uses > c_class_r));
  a_check_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pick_check && (vq_class != '0)) |-> (need_victim && !vq_held[0]));
  a_victim_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c_assign && !hit) |-> (use_fresh || (vr_valid_r != '0)));
  a_hit_unclaimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit |-> !ss.claim[c_wpar_r]);
  a_release_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_release |-> ss.claim[c_wpar_r]);
  a_no_sweep_assign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sweep_valid |-> !(b_valid_r && (b_kind_r == SOP_ASSIGN))
      && !(r_valid_r && (r_kind_r == SOP_ASSIGN)) && !c_assign);
  a_vr_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_check |-> (vr_match == '0));
  a_fetch_with_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    miss_r |-> set_valid_r && set_slot_r.pend && (set_slot_r.mshr == fetch_r.mshr)
      && (set_slot_r.base == fetch_base_r));
  a_tag_writes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tag_we && inv_write) |-> ((repl_way != vr_first_way) || (vr_first_set == c_set_r)));
`endif

endmodule
