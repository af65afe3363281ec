// =============================================================================
// tb_axi_mem.sv : AXI4 memory model behind a reset isolator
// =============================================================================

// Testbench state starts at its declared value and clocked monitors update
// it with blocking assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_axi_mem (
    input logic i_clk,
    input logic i_rst_n,

    // Write address
    input  logic        i_awvalid,
    output logic        o_awready,
    input  logic [ 5:0] i_awid,
    input  logic [63:0] i_awaddr,
    input  logic [ 7:0] i_awlen,
    input  logic [ 2:0] i_awsize,
    input  logic [ 1:0] i_awburst,

    // Write data
    input  logic         i_wvalid,
    output logic         o_wready,
    input  logic [511:0] i_wdata,
    input  logic [ 63:0] i_wstrb,
    input  logic         i_wlast,

    // Write response
    output logic       o_bvalid,
    input  logic       i_bready,
    output logic [5:0] o_bid,
    output logic [1:0] o_bresp,

    // Read address
    input  logic        i_arvalid,
    output logic        o_arready,
    input  logic [ 5:0] i_arid,
    input  logic [63:0] i_araddr,
    input  logic [ 7:0] i_arlen,
    input  logic [ 2:0] i_arsize,
    input  logic [ 1:0] i_arburst,

    // Read data
    output logic         o_rvalid,
    input  logic         i_rready,
    output logic [  5:0] o_rid,
    output logic [511:0] o_rdata,
    output logic [  1:0] o_rresp,
    output logic         o_rlast
);
  import tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef logic [57:0] line_addr_t;
  typedef logic [511:0] line_t;

  typedef struct packed {
    logic [63:0] seq;
    logic [31:0] epoch;
    logic [5:0]  id;
    logic [63:0] addr;
    logic [8:0]  beats;
    logic [8:0]  sent;
    logic [63:0] ready_at;
    logic [1:0]  resp;
  } rd_burst_t;

  typedef struct packed {
    logic [5:0]  id;
    logic [63:0] addr;
    logic [8:0]  beats;
    logic [8:0]  written;
    logic [1:0]  resp;
    logic [31:0] delay;
  } wr_burst_t;

  typedef struct packed {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
  } wr_beat_t;

  typedef struct packed {
    logic [5:0]  id;
    logic [1:0]  resp;
    logic [63:0] ready_at;
    logic [63:0] queued_at;
    logic        held;
  } wr_resp_t;

  typedef struct packed {
    logic [63:0] lo;
    logic [63:0] hi;
    logic [1:0]  resp;
  } err_range_t;

  localparam line_t POISON = {64{8'hA5}};

  // ---------------------------------------------------------------------------
  // Storage and settings
  // ---------------------------------------------------------------------------
  line_t                  mem                 [line_addr_t];

  int unsigned            lat_min = 1;
  int unsigned            lat_max = 1;
  int unsigned            bp_percent = 0;
  bit                     reorder = 1'b0;
  err_range_t             rd_err              [          $];
  err_range_t             wr_err              [          $];
  logic            [63:0] trace_lo = '0;
  logic            [63:0] trace_hi = '0;
  logic            [63:0] delay_lo = '0;
  logic            [63:0] delay_hi = '0;
  int unsigned            delay_cycles = 0;

  // Write response profile: latency range after the last beat, responses
  // held until `wr_hold` wait or the oldest has waited `wr_hold_max`, and
  // responses of different IDs returned out of order
  int unsigned            wr_lat_min = 1;
  int unsigned            wr_lat_max = 4;
  int unsigned            wr_hold = 0;
  int unsigned            wr_hold_max = 0;
  bit                     wr_reorder = 1'b0;

  // ---------------------------------------------------------------------------
  // Transaction state
  // ---------------------------------------------------------------------------
  rd_burst_t              rd_q                [          $];
  wr_burst_t              aw_q                [          $];
  wr_beat_t               w_q                 [          $];
  wr_resp_t               b_q                 [          $];
  longint unsigned        cycle = 0;
  int unsigned            epoch = 0;
  longint unsigned        rd_seq = 0;
  logic            [63:0] last_pick_seq = '1;
  bit                     rst_n_q = 1'b0;

  logic                   arready_r = 1'b0;
  logic                   awready_r = 1'b0;
  logic                   wready_r = 1'b0;
  logic                   rvalid_r = 1'b0;
  logic                   bvalid_r = 1'b0;

  // Line address of the beat on the R channel, for testbench triggers
  logic            [63:0] rbeat_addr = '0;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  longint unsigned        stat_rd_bursts = 0;
  longint unsigned        stat_rd_beats = 0;
  longint unsigned        stat_wr_bursts = 0;
  longint unsigned        stat_wr_beats = 0;
  longint unsigned        stat_rd_err = 0;
  longint unsigned        stat_wr_err = 0;
  longint unsigned        stat_rd_dropped = 0;
  longint unsigned        stat_wr_held = 0;
  longint unsigned        stat_wr_passed = 0;
  longint unsigned        stat_wr_lat_max = 0;
  longint unsigned        stat_wr_dropped = 0;
  int unsigned            stat_rd_max_out = 0;

  // The isolator keeps every ready and valid toward the master low in reset
  assign o_arready = i_rst_n & arready_r;
  assign o_awready = i_rst_n & awready_r;
  assign o_wready  = i_rst_n & wready_r;
  assign o_rvalid  = i_rst_n & rvalid_r;
  assign o_bvalid  = i_rst_n & bvalid_r;

  // ---------------------------------------------------------------------------
  // Settings access
  // ---------------------------------------------------------------------------
  function automatic bit configure(input int unsigned latency_min, input int unsigned latency_max,
                                   input int unsigned beats_per_cycle,
                                   input int unsigned backpressure, input bit out_of_order);
    // The R channel itself carries at most one beat per cycle, so any rate
    // of one or more needs no further throttle and only zero is refused.
    if (latency_max < latency_min || beats_per_cycle == 0 || backpressure > 99) return 1'b0;

    // Latencies below one cycle are raised to one, the registered minimum
    lat_min    = (latency_min < 1) ? 1 : latency_min;
    lat_max    = (latency_max < 1) ? 1 : latency_max;
    bp_percent = backpressure;
    reorder    = out_of_order;
    return 1'b1;
  endfunction

  function automatic bit configure_writes(input int unsigned latency_min,
                                          input int unsigned latency_max,
                                          input int unsigned hold, input int unsigned hold_max,
                                          input bit out_of_order);
    if (latency_max < latency_min || (hold != 0 && hold_max == 0)) return 1'b0;
    wr_lat_min  = (latency_min < 1) ? 1 : latency_min;
    wr_lat_max  = (latency_max < 1) ? 1 : latency_max;
    wr_hold     = hold;
    wr_hold_max = hold_max;
    wr_reorder  = out_of_order;
    return 1'b1;
  endfunction

  function automatic void add_error(input bit write, input logic [63:0] lo, input logic [63:0] hi,
                                    input logic [1:0] resp);
    err_range_t range;
    range.lo   = lo;
    range.hi   = hi;
    range.resp = resp;
    if (write) wr_err.push_back(range);
    else rd_err.push_back(range);
  endfunction

  // Written beats in [lo, hi) are printed as MEMWR lines, in the order they
  // reach memory
  function automatic void set_trace(input logic [63:0] lo, input logic [63:0] hi);
    trace_lo = lo;
    trace_hi = hi;
  endfunction

  // Write bursts starting in [lo, hi) get their response `cycles` later
  function automatic void set_write_delay(input logic [63:0] lo, input logic [63:0] hi,
                                         input int unsigned cycles);
    delay_lo     = lo;
    delay_hi     = hi;
    delay_cycles = cycles;
  endfunction

  function automatic void clear_errors();
    rd_err.delete();
    wr_err.delete();
  endfunction

  function automatic logic [1:0] error_for(input bit write, input logic [63:0] addr,
                                           input int unsigned beats);
    logic [64:0] first;
    logic [64:0] last;
    err_range_t range;
    first = {1'b0, addr};
    last  = first + 65'(beats) * 65'd64;
    for (int i = 0; i < (write ? wr_err.size() : rd_err.size()); i++) begin
      range = write ? wr_err[i] : rd_err[i];
      if (first < {1'b0, range.hi} && last > {1'b0, range.lo}) return range.resp;
    end
    return RESP_OKAY;
  endfunction

  // ---------------------------------------------------------------------------
  // Backdoor access
  // ---------------------------------------------------------------------------
  function automatic line_t peek(input logic [63:0] addr);
    line_addr_t line = addr[63:6];
    return mem.exists(line) ? mem[line] : '0;
  endfunction

  function automatic void poke(input logic [63:0] addr, input line_t data);
    mem[addr[63:6]] = data;
  endfunction

  function automatic void write_strobed(input logic [63:0] addr, input line_t data,
                                        input logic [63:0] strb);
    line_t old_line = peek(addr);
    for (int b = 0; b < 64; b++) begin
      if (strb[b]) old_line[8*b+:8] = data[8*b+:8];
    end
    mem[addr[63:6]] = old_line;
  endfunction

  // Load lines from a mem.hex file, return the line count or -1
  function automatic int load(input string path);
    int           fd;
    int           count;
    int           line_no;
    int           fields;
    string        text;
    logic  [63:0] addr;
    line_t        data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot open %s", path));
      return -1;
    end
    count   = 0;
    line_no = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      line_no++;
      while (text.len() > 0 && (text[text.len()-1] == "\n" || text[text.len()-1] == 8'd13 ||
                                text[text.len()-1] == " "))
      text = text.substr(0, text.len() - 2);
      if (text.len() == 0) continue;
      fields = $sscanf(text, "%h %h", addr, data);
      if (fields != 2 || text.len() != 145 || text[16] != " " || addr[5:0] != 6'd0) begin
        tb_fail($sformatf("%s line %0d: malformed memory line", path, line_no));
        $fclose(fd);
        return -1;
      end
      mem[addr[63:6]] = data;
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // Write whole lines covering [addr, addr + bytes) in the mem.hex format
  function automatic bit dump(input logic [63:0] addr, input logic [63:0] bytes, input string path);
    int          fd;
    logic [64:0] first;
    logic [64:0] stop;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_fail($sformatf("cannot write %s", path));
      return 1'b0;
    end
    first = {7'd0, addr[63:6]};
    stop  = ({1'b0, addr} + {1'b0, bytes} + 65'd63) >> 6;
    for (logic [64:0] line = first; line < stop; line++) begin
      $fdisplay(fd, "%h %h", {line[57:0], 6'd0}, peek({line[57:0], 6'd0}));
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic int unsigned outstanding_reads();
    int unsigned count = 0;
    foreach (rd_q[i]) if (rd_q[i].epoch == epoch) count++;
    return count;
  endfunction

  function automatic void report();
    $display("MEMSTAT rd_bursts %0d", stat_rd_bursts);
    $display("MEMSTAT rd_beats %0d", stat_rd_beats);
    $display("MEMSTAT wr_bursts %0d", stat_wr_bursts);
    $display("MEMSTAT wr_beats %0d", stat_wr_beats);
    $display("MEMSTAT rd_err_bursts %0d", stat_rd_err);
    $display("MEMSTAT wr_err_bursts %0d", stat_wr_err);
    $display("MEMSTAT rd_dropped_bursts %0d", stat_rd_dropped);
    $display("MEMSTAT wr_dropped_bursts %0d", stat_wr_dropped);
    $display("MEMSTAT rd_max_outstanding %0d", stat_rd_max_out);
    $display("MEMSTAT wr_profile %0d %0d %0d %0d %0d", wr_lat_min, wr_lat_max, wr_hold,
             wr_hold_max, wr_reorder);
    $display("MEMSTAT wr_held_releases %0d", stat_wr_held);
    $display("MEMSTAT wr_resp_passed %0d", stat_wr_passed);
    $display("MEMSTAT wr_resp_max_wait %0d", stat_wr_lat_max);
  endfunction

  // ---------------------------------------------------------------------------
  // Read burst selection
  // ---------------------------------------------------------------------------
  // Bursts of one ID keep their order. Bursts of an older reset epoch are
  // picked too, so the isolator drains them at the memory's own rate.
  function automatic int pick_read();
    int          candidates[$];
    logic [63:0] seen;
    if (rd_q.size() == 0) return -1;
    if (!reorder) return (rd_q[0].ready_at <= cycle) ? 0 : -1;
    seen = '0;
    for (int i = 0; i < rd_q.size(); i++) begin
      if (rd_q[i].epoch != epoch) begin
        if (rd_q[i].ready_at <= cycle) candidates.push_back(i);
      end else begin
        if (!seen[rd_q[i].id] && rd_q[i].ready_at <= cycle) candidates.push_back(i);
        seen[rd_q[i].id] = 1'b1;
      end
    end
    if (candidates.size() == 0) return -1;
    if (chance(50)) begin
      foreach (candidates[c]) if (rd_q[candidates[c]].seq == last_pick_seq) return candidates[c];
    end
    return candidates[$urandom%candidates.size()];
  endfunction

  // ---------------------------------------------------------------------------
  // Write response selection
  // ---------------------------------------------------------------------------
  // Held responses are released together once enough are waiting or the
  // oldest has waited its limit. Responses of one ID keep their order.
  function automatic void release_held();
    int unsigned waiting = 0;
    bit          due = 1'b0;
    foreach (b_q[i]) begin
      if (b_q[i].held) begin
        waiting++;
        if (cycle - b_q[i].queued_at >= 64'(wr_hold_max)) due = 1'b1;
      end
    end
    if (waiting == 0 || (waiting < wr_hold && !due)) return;
    stat_wr_held++;
    foreach (b_q[i]) b_q[i].held = 1'b0;
  endfunction

  function automatic int pick_response();
    int          candidates[$];
    logic [63:0] seen;
    if (b_q.size() == 0) return -1;
    if (!wr_reorder) return (!b_q[0].held && b_q[0].ready_at <= cycle) ? 0 : -1;
    seen = '0;
    for (int i = 0; i < b_q.size(); i++) begin
      if (!seen[b_q[i].id] && !b_q[i].held && b_q[i].ready_at <= cycle) candidates.push_back(i);
      seen[b_q[i].id] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  // ---------------------------------------------------------------------------
  // Channel engine
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    bit               ar_hs;
    bit               aw_hs;
    bit               w_hs;
    bit               r_hs;
    bit               b_hs;
    bit               stale;
    int               pick;
    rd_burst_t        rd;
    wr_burst_t        aw;
    wr_beat_t         beat;
    wr_resp_t         rsp;
    logic      [63:0] beat_addr;
    int               answer;

    cycle++;
    ar_hs = i_rst_n && i_arvalid && arready_r;
    aw_hs = i_rst_n && i_awvalid && awready_r;
    w_hs  = i_rst_n && i_wvalid && wready_r;
    r_hs  = i_rst_n && rvalid_r && i_rready;
    b_hs  = i_rst_n && bvalid_r && i_bready;

    // Reset entry: writes of the old reset epoch are finished by the isolator
    // with empty strobes and their responses dropped, reads drain below.
    if (!i_rst_n && rst_n_q) begin
      epoch++;
      stat_wr_dropped += 64'(aw_q.size()) + 64'(b_q.size()) + (bvalid_r ? 64'd1 : 64'd0);
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      rvalid_r <= 1'b0;
      bvalid_r <= 1'b0;
    end
    rst_n_q = i_rst_n;

    // Read address
    if (ar_hs) begin
      rd.seq      = rd_seq++;
      rd.epoch    = epoch;
      rd.id       = i_arid;
      rd.addr     = {i_araddr[63:6], 6'd0};
      rd.beats    = {1'b0, i_arlen} + 9'd1;
      rd.sent     = '0;
      rd.ready_at = cycle + 64'(rand_range(lat_min, lat_max)) - 1;
      rd.resp     = error_for(1'b0, rd.addr, 32'(rd.beats));
      rd_q.push_back(rd);
      stat_rd_bursts++;
      if (rd.resp != RESP_OKAY) stat_rd_err++;
      if (outstanding_reads() > stat_rd_max_out) stat_rd_max_out = outstanding_reads();
    end

    // Write address and data
    if (aw_hs) begin
      aw.id      = i_awid;
      aw.addr    = {i_awaddr[63:6], 6'd0};
      aw.beats   = {1'b0, i_awlen} + 9'd1;
      aw.written = '0;
      aw.resp    = error_for(1'b1, aw.addr, 32'(aw.beats));
      aw.delay   = (aw.addr >= delay_lo && aw.addr < delay_hi) ? delay_cycles : 0;
      aw_q.push_back(aw);
      stat_wr_bursts++;
      if (aw.resp != RESP_OKAY) stat_wr_err++;
    end
    if (w_hs) begin
      beat.data = i_wdata;
      beat.strb = i_wstrb;
      beat.last = i_wlast;
      w_q.push_back(beat);
      stat_wr_beats++;
    end

    // Data is applied in AW order, and a burst with an error writes nothing
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      beat      = w_q.pop_front();
      beat_addr = aw_q[0].addr + 64'(aw_q[0].written) * 64;
      if (aw_q[0].resp == RESP_OKAY) begin
        write_strobed(beat_addr, beat.data, beat.strb);
        if (beat_addr >= trace_lo && beat_addr < trace_hi)
          $display("MEMWR %016h %0128h %016h", beat_addr, beat.data, beat.strb);
      end
      aw_q[0].written = aw_q[0].written + 9'd1;
      if (aw_q[0].written == aw_q[0].beats) begin
        rsp.id       = aw_q[0].id;
        rsp.resp     = aw_q[0].resp;
        rsp.ready_at  = cycle + 64'(rand_range(wr_lat_min, wr_lat_max)) + 64'(aw_q[0].delay);
        rsp.queued_at = cycle;
        rsp.held      = (wr_hold != 0);
        b_q.push_back(rsp);
        void'(aw_q.pop_front());
      end
    end

    // Read data
    if (r_hs) stat_rd_beats++;
    if (!rvalid_r || r_hs || !i_rst_n) begin
      rvalid_r <= 1'b0;
      pick = -1;
      if (!chance(bp_percent) || !i_rst_n) pick = pick_read();
      if (pick >= 0) begin
        rd        = rd_q[pick];
        stale     = (rd.epoch != epoch);
        beat_addr = rd.addr + 64'(rd.sent) * 64;
        if (!stale && i_rst_n) begin
          rvalid_r <= 1'b1;
          o_rid    <= rd.id;
          o_rdata  <= (rd.resp == RESP_OKAY) ? peek(beat_addr) : POISON;
          rbeat_addr <= beat_addr;
          o_rresp  <= rd.resp;
          o_rlast  <= (rd.sent + 9'd1 == rd.beats);
        end
        if (stale || i_rst_n) begin
          last_pick_seq   = rd.seq;
          rd_q[pick].sent = rd.sent + 9'd1;
          if (rd.sent + 9'd1 == rd.beats) begin
            if (stale) stat_rd_dropped++;
            rd_q.delete(pick);
          end
        end
      end
    end

    // Write response
    if (b_hs) bvalid_r <= 1'b0;
    if (wr_hold != 0) release_held();
    if (i_rst_n && (!bvalid_r || b_hs)) begin
      answer = chance(bp_percent) ? -1 : pick_response();
      if (answer >= 0) begin
        rsp = b_q[answer];
        b_q.delete(answer);
        if (answer != 0) stat_wr_passed++;
        if (cycle - rsp.queued_at > stat_wr_lat_max) stat_wr_lat_max = cycle - rsp.queued_at;
        bvalid_r <= 1'b1;
        o_bid    <= rsp.id;
        o_bresp  <= rsp.resp;
      end
    end

    // Ready withholding
    arready_r <= !chance(bp_percent);
    awready_r <= !chance(bp_percent);
    wready_r  <= !chance(bp_percent);
  end

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
