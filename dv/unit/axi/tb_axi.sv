// =============================================================================
// tb_axi.sv : dsk_axi testbench with a random-latency AXI memory
// =============================================================================

`timescale 1ns / 1ps

module tb_axi;
  import dsk_pkg::*;

  localparam int N_IDS = 64;
  localparam int ROW_MIN_IDS = 32;

  // Stream budgets of the design notes: reserves of 1, (N - ROW_MIN) / 4,
  // ROW_MIN and (N - ROW_MIN) / 4; each quota is what the others' reserves leave.
  localparam int SHARED = N_IDS - ROW_MIN_IDS;
  localparam int RES_D = 1;
  localparam int RES_C = SHARED / 4;
  localparam int RES_M = SHARED / 4;
  localparam int QUOTA[N_RD_STREAMS] = '{
      2,
      SHARED - RES_D - RES_M,
      N_IDS - RES_D - RES_C - RES_M,
      SHARED - RES_D - RES_C
  };

  // address regions, one per client so the bus side can tell streams apart
  localparam longint unsigned RD_REGION[N_RD_STREAMS] = '{
      64'h0000_1000_0000_0000,
      64'h0000_2000_0000_0000,
      64'h0000_3000_0000_0000,
      64'h0000_4000_0000_0000
  };
  localparam longint unsigned WR_REGION[N_WR_STREAMS] = '{
      64'h0000_8000_0000_0000,
      64'h0000_9000_0000_0000
  };
  localparam longint unsigned REGION_MASK = 64'hFFFF_F000_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                            stop;
  logic                            flush;
  logic                            idle;
  logic         [N_RD_STREAMS-1:0] rd_req_valid;
  logic         [N_RD_STREAMS-1:0] rd_req_ready;
  dsk_mreq_t    [N_RD_STREAMS-1:0] rd_req;
  logic         [N_RD_STREAMS-1:0] rd_rsp_valid;
  dsk_rrsp_t                       rd_rsp;
  logic         [N_WR_STREAMS-1:0] wr_req_valid;
  logic         [N_WR_STREAMS-1:0] wr_req_ready;
  dsk_mreq_t    [N_WR_STREAMS-1:0] wr_req;
  logic         [N_WR_STREAMS-1:0] wr_dat_valid;
  logic         [N_WR_STREAMS-1:0] wr_dat_ready;
  dsk_wdat_t    [N_WR_STREAMS-1:0] wr_dat;
  logic         [N_WR_STREAMS-1:0] wr_rsp_valid;
  dsk_wrsp_t                       wr_rsp;
  logic                            err_valid;
  dsk_axi_err_t                    err;

  logic                            awvalid;
  logic                            awready;
  logic         [    AXI_ID_W-1:0] awid;
  logic         [      ADDR_W-1:0] awaddr;
  logic         [             7:0] awlen;
  logic         [             2:0] awsize;
  logic         [             1:0] awburst;
  logic                            wvalid;
  logic                            wready;
  logic         [      LINE_W-1:0] wdata;
  logic         [      STRB_W-1:0] wstrb;
  logic                            wlast;
  logic                            bvalid;
  logic                            bready;
  logic         [    AXI_ID_W-1:0] bid;
  logic         [             1:0] bresp;
  logic                            arvalid;
  logic                            arready;
  logic         [    AXI_ID_W-1:0] arid;
  logic         [      ADDR_W-1:0] araddr;
  logic         [             7:0] arlen;
  logic         [             2:0] arsize;
  logic         [             1:0] arburst;
  logic                            rvalid;
  logic                            rready;
  logic         [    AXI_ID_W-1:0] rid;
  logic         [      LINE_W-1:0] rdata;
  logic         [             1:0] rresp;
  logic                            rlast;

  dsk_axi #(
      .N_IDS      (N_IDS),
      .ROW_MIN_IDS(ROW_MIN_IDS)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_stop        (stop),
      .i_flush       (flush),
      .o_idle        (idle),
      .i_rd_req_valid(rd_req_valid),
      .o_rd_req_ready(rd_req_ready),
      .i_rd_req      (rd_req),
      .o_rd_rsp_valid(rd_rsp_valid),
      .o_rd_rsp      (rd_rsp),
      .i_wr_req_valid(wr_req_valid),
      .o_wr_req_ready(wr_req_ready),
      .i_wr_req      (wr_req),
      .i_wr_dat_valid(wr_dat_valid),
      .o_wr_dat_ready(wr_dat_ready),
      .i_wr_dat      (wr_dat),
      .o_wr_rsp_valid(wr_rsp_valid),
      .o_wr_rsp      (wr_rsp),
      .o_err_valid   (err_valid),
      .o_err         (err),
      .o_mem_awvalid (awvalid),
      .i_mem_awready (awready),
      .o_mem_awid    (awid),
      .o_mem_awaddr  (awaddr),
      .o_mem_awlen   (awlen),
      .o_mem_awsize  (awsize),
      .o_mem_awburst (awburst),
      .o_mem_wvalid  (wvalid),
      .i_mem_wready  (wready),
      .o_mem_wdata   (wdata),
      .o_mem_wstrb   (wstrb),
      .o_mem_wlast   (wlast),
      .i_mem_bvalid  (bvalid),
      .o_mem_bready  (bready),
      .i_mem_bid     (bid),
      .i_mem_bresp   (bresp),
      .o_mem_arvalid (arvalid),
      .i_mem_arready (arready),
      .o_mem_arid    (arid),
      .o_mem_araddr  (araddr),
      .o_mem_arlen   (arlen),
      .o_mem_arsize  (arsize),
      .o_mem_arburst (arburst),
      .i_mem_rvalid  (rvalid),
      .o_mem_rready  (rready),
      .i_mem_rid     (rid),
      .i_mem_rdata   (rdata),
      .i_mem_rresp   (rresp),
      .i_mem_rlast   (rlast)
  );

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if ($test$plusargs("trace") && cycle < 600) begin
      if (arvalid && arready && stream_of(araddr) == 0)
        $display("%0d AR id %0d addr %h len %0d", cycle, arid, araddr, arlen);
      if (rvalid && rready && rid < 64)
        $display("%0d R id %0d d %h last %0d", cycle, rid, rdata[31:0], rlast);
      if (rd_rsp_valid[0])
        $display(
            "%0d RSP0 tag %0d beat %0d d %h last %0d",
            cycle,
            rd_rsp.tag,
            rd_rsp.beat,
            rd_rsp.data[31:0],
            rd_rsp.last
        );
      if (rd_req_valid[0] && rd_req_ready[0])
        $display("%0d REQ0 tag %0d addr %h", cycle, rd_req[0].tag, rd_req[0].addr);
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR [%0d] check failed: %s", cycle, what);
      if (errors > 20) $fatal(1, "tb_axi: too many failures");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  int                ar_ready_pct = 100;
  int                aw_ready_pct = 100;
  int                w_ready_pct = 100;
  int                r_valid_pct = 100;
  int                b_valid_pct = 100;
  int                lat_min = 4;
  int                lat_max = 40;
  bit                hold_read = 1'b0;
  bit                inject_err = 1'b0;
  int                dat_pct = 80;

  // ---------------------------------------------------------------------------
  // Memory model
  // ---------------------------------------------------------------------------
  logic [LINE_W-1:0] mem                [longint unsigned];

  function automatic logic [LINE_W-1:0] init_line(input longint unsigned line);
    logic [LINE_W-1:0] value;
    for (int j = 0; j < 16; j++) begin
      value[32*j+:32] = 32'(line * 32'h9E37_79B9) ^ 32'(j * 32'h85EB_CA6B) ^ 32'(line >> 20);
    end
    return value;
  endfunction

  function automatic logic [LINE_W-1:0] read_line(input longint unsigned line);
    if (mem.exists(line)) begin
      return mem[line];
    end
    return init_line(line);
  endfunction

  // error lines: one line in 23 of the low part of each region when enabled
  function automatic logic [1:0] line_resp(input longint unsigned line, input bit enabled);
    if (!enabled) begin
      return 2'b00;
    end
    if ((line % 23) == 7) begin
      return 2'b10;
    end
    if ((line % 29) == 3) begin
      return 2'b11;
    end
    return 2'b00;
  endfunction

  function automatic int stream_of(input longint unsigned addr);
    for (int s = 0; s < N_RD_STREAMS; s++) begin
      if ((addr & REGION_MASK) == RD_REGION[s]) begin
        return s;
      end
    end
    return -1;
  endfunction

  function automatic int wstream_of(input longint unsigned addr);
    for (int s = 0; s < N_WR_STREAMS; s++) begin
      if ((addr & REGION_MASK) == WR_REGION[s]) begin
        return s;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI read slave: random latency, out of order and interleaved
  // ---------------------------------------------------------------------------
  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
    int              beat;
    int              ready_at;
    bit              err_en;
  } rburst_t;

  rburst_t                       rq                   [           $];
  bit                            err_bursts           [longint unsigned];
  bit                            rid_busy             [       N_IDS];
  int                            bus_out              [N_RD_STREAMS];
  int                            bus_out_max          [N_RD_STREAMS];
  int                            ar_count = 0;
  int                            ar_split_seen = 0;
  bit                            ar_prev_stall = 1'b0;
  logic    [ADDR_W+AXI_ID_W+7:0] ar_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rq.delete();
      foreach (rid_busy[i]) rid_busy[i] = 1'b0;
      foreach (bus_out[i]) bus_out[i] = 0;
      ar_prev_stall = 1'b0;
    end else begin
      // AR channel rules
      if (ar_prev_stall) begin
        check(arvalid && ({araddr, arid, arlen} == ar_prev), "AR held stable while stalled");
      end
      ar_prev_stall = arvalid && !arready;
      ar_prev       = {araddr, arid, arlen};
      if (arvalid && arready) begin
        automatic int s = stream_of(araddr);
        check(arsize == 3'd6 && arburst == 2'b01, "AR size 64 B and INCR");
        check(araddr[5:0] == 0, "AR address line aligned");
        check((int'(araddr[11:6]) + int'(arlen)) < 64, "AR burst inside one 4 KiB page");
        check(!rid_busy[arid], "AR ID not outstanding");
        check(s >= 0, "AR address in a client region");
        rid_busy[arid] = 1'b1;
        ar_count++;
        if (araddr[11:0] == 12'h000) ar_split_seen++;
        if (s >= 0) begin
          bus_out[s]++;
          check(bus_out[s] <= QUOTA[s], $sformatf("stream %0d within its quota of %0d", s, QUOTA[s]
                ));
          if (bus_out[s] > bus_out_max[s]) bus_out_max[s] = bus_out[s];
        end
        rq.push_back('{id: arid, addr: araddr, len: arlen, beat: 0,
                     ready_at: cycle + lat_min + $urandom_range(lat_max - lat_min),
                     err_en: inject_err});
      end
      arready <= ($urandom_range(99) < ar_ready_pct);

      // R channel: a beat is taken at every edge where rready is high
      if (rvalid && rready) begin
        rvalid <= 1'b0;
      end
      if (!(rvalid && !rready) && !hold_read && ($urandom_range(
              99
          ) < r_valid_pct) && rq.size() > 0) begin
        int pick[$];
        pick.delete();
        foreach (rq[i]) if (rq[i].ready_at <= cycle) pick.push_back(i);
        if (pick.size() > 0) begin
          automatic int i = pick[$urandom_range(pick.size()-1)];
          automatic longint unsigned line = (rq[i].addr >> 6) + rq[i].beat;
          rvalid <= 1'b1;
          rid    <= AXI_ID_W'(rq[i].id);
          rdata  <= read_line(line);
          rresp  <= line_resp(line, rq[i].err_en);
          if (line_resp(line, rq[i].err_en) != 0) err_bursts[rq[i].addr] = 1'b1;
          rlast <= (rq[i].beat == rq[i].len);
          if (rq[i].beat == rq[i].len) begin
            automatic int s = stream_of(rq[i].addr);
            rid_busy[rq[i].id] = 1'b0;
            if (s >= 0) bus_out[s]--;
            rq.delete(i);
          end else begin
            rq[i].beat++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI write slave
  // ---------------------------------------------------------------------------
  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
    int              beat;
    bit              err;
    bit              err_en;
  } wburst_t;

  typedef struct {
    int id;
    bit err;
    int ready_at;
  } bresp_t;

  wburst_t                       awq                  [$];
  bresp_t                        bq                   [$];
  int                            aw_count = 0;
  int                            w_beats = 0;
  bit                            aw_prev_stall = 1'b0;
  bit                            w_prev_stall = 1'b0;
  bit                            w_in_burst = 1'b0;
  logic    [ADDR_W+AXI_ID_W+7:0] aw_prev;
  logic    [    LINE_W+STRB_W:0] w_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      awq.delete();
      bq.delete();
      aw_prev_stall = 1'b0;
      w_prev_stall  = 1'b0;
      w_in_burst    = 1'b0;
    end else begin
      if (aw_prev_stall) begin
        check(awvalid && ({awaddr, awid, awlen} == aw_prev), "AW held stable while stalled");
      end
      if (w_prev_stall) begin
        check(wvalid && ({wdata, wstrb, wlast} == w_prev), "W held stable while stalled");
      end
      aw_prev_stall = awvalid && !awready;
      aw_prev       = {awaddr, awid, awlen};
      w_prev_stall  = wvalid && !wready;
      w_prev        = {wdata, wstrb, wlast};

      if (awvalid && awready) begin
        check(awsize == 3'd6 && awburst == 2'b01, "AW size 64 B and INCR");
        check((int'(awaddr[11:6]) + int'(awlen)) < 64, "AW burst inside one 4 KiB page");
        check(wstream_of(awaddr) >= 0, "AW address in a client region");
        awq.push_back('{id: awid, addr: awaddr, len: awlen, beat: 0, err: 1'b0,
                      err_en: inject_err});
        aw_count++;
      end
      // once a burst has started its beats come without gaps
      if (w_in_burst) check(wvalid, "no gap inside a write burst");
      if (wvalid && wready) w_in_burst = !wlast;
      if (wvalid && wready) begin
        w_beats++;
        // the data of a burst never comes ahead of its address
        check(awq.size() > 0, "W beat follows its AW");
        if (awq.size() > 0) begin
          automatic longint unsigned line = (awq[0].addr >> 6) + awq[0].beat;
          automatic logic [LINE_W-1:0] old = read_line(line);
          for (int b = 0; b < STRB_W; b++) begin
            if (wstrb[b]) old[8*b+:8] = wdata[8*b+:8];
          end
          mem[line] = old;
          if (line_resp(line, awq[0].err_en) != 2'b00) begin
            awq[0].err = 1'b1;
            err_bursts[awq[0].addr] = 1'b1;
          end
          check(wlast == (awq[0].beat == awq[0].len), "WLAST on the final beat only");
          if (awq[0].beat == awq[0].len) begin
            bq.push_back('{id: awq[0].id, err: awq[0].err,
                         ready_at: cycle + lat_min + $urandom_range(lat_max - lat_min)});
            void'(awq.pop_front());
          end else begin
            awq[0].beat++;
          end
        end
      end
      awready <= ($urandom_range(99) < aw_ready_pct);
      wready  <= ($urandom_range(99) < w_ready_pct);

      // B: any ready response whose ID has no older one waiting
      if (bvalid && bready) bvalid <= 1'b0;
      if (!(bvalid && !bready) && ($urandom_range(99) < b_valid_pct) && bq.size() > 0) begin
        int pick[$];
        pick.delete();
        foreach (bq[i]) begin
          automatic bit older = 1'b0;
          for (int j = 0; j < i; j++) if (bq[j].id == bq[i].id) older = 1'b1;
          if (!older && bq[i].ready_at <= cycle) pick.push_back(i);
        end
        if (pick.size() > 0) begin
          automatic int i = pick[$urandom_range(pick.size()-1)];
          bvalid <= 1'b1;
          bid    <= AXI_ID_W'(bq[i].id);
          bresp  <= bq[i].err ? 2'b10 : 2'b00;
          bq.delete(i);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read clients
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned addr;
    int              len;
    longint unsigned got;
    bit              err_en;
  } rexp_t;

  rexp_t rexp            [N_RD_STREAMS] [int];
  int    rd_tag          [N_RD_STREAMS];
  int    rd_pct          [N_RD_STREAMS];
  int    rd_left         [N_RD_STREAMS];
  int    rd_limit        [N_RD_STREAMS];
  int    rd_max_len = 63;
  int    rd_done = 0;
  int    rd_issued = 0;
  int    rd_crossing = 0;
  int    wr_issued = 0;
  int    wr_crossing = 0;
  int    rd_beats = 0;
  int    err_beats = 0;
  bit    rd_err_en       [N_RD_STREAMS] [int];

  function automatic longint unsigned rand_read_addr(input int s);
    longint unsigned line = $urandom_range(16383);
    if (s == RD_DESC) line = line & ~64'h1;
    return RD_REGION[s] + (line << 6);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid <= '0;
      for (int s = 0; s < N_RD_STREAMS; s++) begin
        rexp[s].delete();
      end
    end else begin
      for (int s = 0; s < N_RD_STREAMS; s++) begin
        if (rd_req_valid[s] && rd_req_ready[s]) begin
          rd_issued++;
          if ((int'(rd_req[s].addr[11:6]) + int'(rd_req[s].len)) >= 64) rd_crossing++;
          rd_req_valid[s] <= 1'b0;
        end
        if (!(rd_req_valid[s] && !rd_req_ready[s]) && rd_left[s] > 0
            && rexp[s].num() < rd_limit[s] && !rexp[s].exists(
                rd_tag[s] & 8'hFF
            ) && ($urandom_range(
                99
            ) < rd_pct[s])) begin
          automatic dsk_mreq_t r;
          r.addr = rand_read_addr(s);
          r.len  = (s == RD_DESC) ? LEN_W'(1) : LEN_W'($urandom_range(rd_max_len));
          r.tag  = TAG_W'(rd_tag[s]);
          rd_req_valid[s] <= 1'b1;
          rd_req[s]       <= r;
          rexp[s][int'(r.tag)] = '{addr: r.addr, len: r.len, got: 0, err_en: inject_err};
          rd_tag[s]++;
          rd_left[s]--;
        end
      end

      // responses
      check($onehot0(rd_rsp_valid), "one read response per cycle");
      for (int s = 0; s < N_RD_STREAMS; s++) begin
        if (rd_rsp_valid[s]) begin
          automatic int t = int'(rd_rsp.tag);
          rd_beats++;
          check(rexp[s].exists(t), $sformatf("stream %0d response tag %0d expected", s, t));
          if (rexp[s].exists(t)) begin
            automatic rexp_t e = rexp[s][t];
            automatic longint unsigned line = (e.addr >> 6) + rd_rsp.beat;
            automatic longint unsigned all = (e.len == 63) ? '1 : ((64'd1 << (e.len + 1)) - 1);
            check(int'(rd_rsp.beat) <= e.len, "beat index within the request");
            check(!e.got[rd_rsp.beat], "beat delivered once");
            check(rd_rsp.data == read_line(line), $sformatf(
                  "stream %0d tag %0d beat %0d data (addr %h len %0d got %h exp %h)",
                  s,
                  t,
                  rd_rsp.beat,
                  e.addr,
                  e.len,
                  rd_rsp.data[31:0],
                  read_line(
                      line
                  ) >> 0
                  ));
            check(rd_rsp.err == (line_resp(line, e.err_en) != 0),
                  "err on the beats with an error response");
            if (rd_rsp.err) err_beats++;
            e.got[rd_rsp.beat] = 1'b1;
            check(rd_rsp.last == (e.got == all), "last on the final beat delivered");
            if (e.got == all) begin
              rexp[s].delete(t);
              rd_done++;
            end else begin
              rexp[s][t] = e;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write clients
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned addr;
    int              len;
    bit              err;
  } wexp_t;

  typedef struct {
    logic [LINE_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wbeat_t;

  wexp_t                        wexp                [N_WR_STREAMS]     [int];
  wbeat_t                       wbeats              [N_WR_STREAMS]     [$];
  int                           wr_tag              [N_WR_STREAMS];
  int                           wr_pct              [N_WR_STREAMS];
  int                           wr_left             [N_WR_STREAMS];
  int                           wr_limit            [N_WR_STREAMS];
  int                           wr_max_len = 63;
  longint unsigned              wr_next             [N_WR_STREAMS];
  int                           wr_done = 0;
  bit                           wr_full_strb = 1'b0;
  logic            [LINE_W-1:0] expect_mem          [longint unsigned];

  function automatic logic [LINE_W-1:0] rand_line();
    logic [LINE_W-1:0] v;
    for (int j = 0; j < 16; j++) v[32*j+:32] = $urandom;
    return v;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_valid <= '0;
      wr_dat_valid <= '0;
      for (int s = 0; s < N_WR_STREAMS; s++) begin
        wexp[s].delete();
        wbeats[s].delete();
      end
    end else begin
      for (int s = 0; s < N_WR_STREAMS; s++) begin
        if (wr_req_valid[s] && wr_req_ready[s]) begin
          wr_req_valid[s] <= 1'b0;
          wr_issued++;
          if ((int'(wr_req[s].addr[11:6]) + int'(wr_req[s].len)) >= 64) wr_crossing++;
        end
        if (!(wr_req_valid[s] && !wr_req_ready[s]) && wr_left[s] > 0
            && wexp[s].num() < wr_limit[s] && !wexp[s].exists(
                wr_tag[s] & 8'hFF
            ) && wbeats[s].size() < 200 && ($urandom_range(
                99
            ) < wr_pct[s])) begin
          automatic dsk_mreq_t r;
          automatic int len = (s == WR_STATUS) ? 0 : $urandom_range(wr_max_len);
          automatic bit e = 1'b0;
          r.addr = wr_next[s];
          r.len  = LEN_W'(len);
          r.tag  = TAG_W'(wr_tag[s]);
          wr_next[s] += 64 * (len + 1 + $urandom_range(3));
          for (int b = 0; b <= len; b++) begin
            automatic wbeat_t w;
            automatic longint unsigned line = (r.addr >> 6) + b;
            automatic logic [LINE_W-1:0] old = read_line(line);
            w.data = rand_line();
            if (s == WR_STATUS) w.strb = 64'h0000_0000_0000_F000;
            else if (wr_full_strb || $urandom_range(1)) w.strb = '1;
            else w.strb = {$urandom, $urandom};
            w.last = (b == len);
            for (int k = 0; k < STRB_W; k++) if (w.strb[k]) old[8*k+:8] = w.data[8*k+:8];
            expect_mem[line] = old;
            if (line_resp(line, inject_err) != 0) e = 1'b1;
            wbeats[s].push_back(w);
          end
          wr_req_valid[s] <= 1'b1;
          wr_req[s]       <= r;
          wexp[s][int'(r.tag)] = '{addr: r.addr, len: len, err: e};
          wr_tag[s]++;
          wr_left[s]--;
        end

        // data beats follow in request order, possibly ahead of the request
        if (wr_dat_valid[s] && wr_dat_ready[s]) begin
          void'(wbeats[s].pop_front());
          wr_dat_valid[s] <= 1'b0;
        end
        // the beat on the port is always the queue head
        if ((!wr_dat_valid[s] || wr_dat_ready[s]) && wbeats[s].size() > 0 && $urandom_range(
                99
            ) < dat_pct) begin
          wr_dat_valid[s] <= 1'b1;
          wr_dat[s].data  <= wbeats[s][0].data;
          wr_dat[s].strb  <= wbeats[s][0].strb;
          wr_dat[s].last  <= wbeats[s][0].last;
        end
      end

      check($onehot0(wr_rsp_valid), "one write response per cycle");
      for (int s = 0; s < N_WR_STREAMS; s++) begin
        if (wr_rsp_valid[s]) begin
          automatic int t = int'(wr_rsp.tag);
          check(wexp[s].exists(t), $sformatf("write stream %0d response tag %0d expected", s, t));
          if (wexp[s].exists(t)) begin
            check(wr_rsp.err == wexp[s][t].err, "write response err");
            for (int b = 0; b <= wexp[s][t].len; b++) begin
              automatic longint unsigned line = (wexp[s][t].addr >> 6) + b;
              check(read_line(line) == expect_mem[line], "memory holds the written line");
            end
            wexp[s].delete(t);
            wr_done++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error reports
  // ---------------------------------------------------------------------------
  int err_reports = 0;
  dsk_axi_err_t last_err;

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      err_reports++;
      last_err = err;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int outstanding_total();
    int n = 0;
    for (int s = 0; s < N_RD_STREAMS; s++) n += rexp[s].num() + rd_left[s];
    for (int s = 0; s < N_WR_STREAMS; s++) n += wexp[s].num() + wr_left[s];
    return n;
  endfunction

  task automatic wait_drain(input int limit, input string what);
    int n = 0;
    while (outstanding_total() != 0 && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(outstanding_total() == 0, $sformatf("%s: every request completed", what));
  endtask

  task automatic set_traffic(input int pct, input int count);
    for (int s = 0; s < N_RD_STREAMS; s++) begin
      rd_pct[s]   = pct;
      rd_left[s]  = count;
      rd_limit[s] = 200;
    end
    rd_left[RD_DESC] = count / 8;
    for (int s = 0; s < N_WR_STREAMS; s++) begin
      wr_pct[s]   = pct;
      wr_left[s]  = count;
      wr_limit[s] = 64;
    end
    wr_left[WR_STATUS] = count / 8;
  endtask

  task automatic backpressure(input int pct);
    ar_ready_pct = pct;
    aw_ready_pct = pct;
    w_ready_pct  = pct;
    r_valid_pct  = pct;
    b_valid_pct  = pct;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    stop  = 1'b0;
    flush = 1'b0;
    wait_cycles(5);
    mem.delete();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic stop_flush(input string what);
    int n = 0;
    @(negedge clk);
    stop = 1'b1;
    while (!idle && n < 5000) begin
      @(negedge clk);
      n++;
    end
    check(idle, $sformatf("%s: idle under stop", what));
    check(rq.size() == 0 && awq.size() == 0 && bq.size() == 0, $sformatf(
          "%s: nothing outstanding on the bus at idle", what));
    // stop falls as the flush pulses, as the command unit drives them
    flush = 1'b1;
    stop  = 1'b0;
    @(negedge clk);
    flush = 1'b0;
  endtask

  int c0;
  int group_errors;

  task automatic group(input string name);
    $display("%-44s %s (%0d checks so far)", name, (errors == group_errors) ? "ok" : "FAILED",
             checks);
    group_errors = errors;
  endtask

  initial begin
    int ar_before;
    int ar_rate;
    int r_rate;
    int w_rate;
    int aw_before;
    int r_before;
    int w_before;
    bit quiet;

    void'($urandom(20261220));
    for (int s = 0; s < N_WR_STREAMS; s++) wr_next[s] = WR_REGION[s] + 64'h0F80;
    set_traffic(0, 0);
    stop  = 1'b0;
    flush = 1'b0;

    // reset: every valid output low while in reset
    quiet = 1'b1;
    repeat (4) begin
      @(negedge clk);
      quiet &= !arvalid && !awvalid && !wvalid && !rready && !bready && (rd_rsp_valid == 0)
               && (wr_rsp_valid == 0) && !err_valid && (rd_req_ready == 0) && (wr_req_ready == 0);
    end
    check(quiet, "outputs quiet in reset");
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(3);
    check(idle && rready && bready, "idle with RREADY and BREADY high after reset");
    group("reset");

    // random traffic, no backpressure
    set_traffic(60, 150);
    wait_drain(40000, "free-flowing traffic");
    group("random traffic, all channels ready");

    // random traffic with backpressure everywhere
    backpressure(60);
    lat_max = 120;
    set_traffic(70, 200);
    wait_drain(100000, "backpressure");
    group("random traffic, backpressure on every channel");

    // 4 KiB split on reads and writes
    backpressure(100);
    lat_max = 40;
    c0 = ar_split_seen;
    rd_max_len = 63;
    wr_max_len = 63;
    begin
      int ar0 = ar_count;
      int aw0 = aw_count;
      int ri0 = rd_issued;
      int rc0 = rd_crossing;
      int wi0 = wr_issued;
      int wc0 = wr_crossing;
      for (int s = 0; s < N_WR_STREAMS; s++) wr_next[s] = WR_REGION[s] + 64'h1000 - 64 * 3;
      set_traffic(100, 60);
      wait_drain(40000, "4 KiB split");
      check(ar_split_seen > c0, "reads split at a 4 KiB page start");
      check(rd_crossing > rc0 && wr_crossing > wc0, "requests crossing a page were sent");
      check(ar_count - ar0 == (rd_issued - ri0) + (rd_crossing - rc0),
            "one AR per read request plus one per page crossing");
      check(aw_count - aw0 == (wr_issued - wi0) + (wr_crossing - wc0),
            "one AW per write request plus one per page crossing");
    end
    group("4 KiB split on reads and writes");

    // quota limits: hold read data, flood every stream, check the budget
    hold_read = 1'b1;
    for (int s = 0; s < N_RD_STREAMS; s++) bus_out_max[s] = 0;
    for (int s = 0; s < N_RD_STREAMS; s++) begin
      rd_pct[s]   = 100;
      rd_left[s]  = 400;
      rd_limit[s] = 100;
    end
    rd_max_len = 3;
    wait_cycles(400);
    for (int s = 0; s < N_RD_STREAMS; s++) begin
      check(bus_out[s] <= QUOTA[s], $sformatf("stream %0d at most its quota", s));
    end
    check(bus_out[RD_ROW] >= ROW_MIN_IDS, "row stream holds at least ROW_MIN_IDS IDs under flood");
    check(bus_out[RD_COORD] >= RES_C && bus_out[RD_MERGE] >= RES_M && bus_out[RD_DESC] >= RES_D,
          "every stream holds at least its reserve under flood");
    begin
      int total = 0;
      for (int s = 0; s < N_RD_STREAMS; s++) total += bus_out[s];
      check(total == N_IDS, "all 64 IDs in use under flood");
    end
    hold_read = 1'b0;
    wait_drain(100000, "quota flood");
    rd_max_len = 63;
    group("ID quotas and row reserve");

    // ID reuse is checked on every AR, show it happened
    check(ar_count > N_IDS * 4, "IDs reused many times");
    group("ID reuse");

    // error responses routed to clients and reported once
    inject_err = 1'b1;
    c0 = err_reports;
    set_traffic(60, 60);
    wait_drain(60000, "error injection");
    check(err_beats > 0, "error beats delivered");
    check(err_reports == c0 + 1, "o_err reported once before flush");
    stop_flush("after errors");
    inject_err = 1'b0;
    c0 = err_reports;
    inject_err = 1'b1;
    rd_pct = '{0, 0, 100, 0};
    rd_left = '{0, 0, 40, 0};
    wait_drain(20000, "row errors");
    check(err_reports == c0 + 1 && !last_err.write && last_err.stream == 2'(RD_ROW),
          "row stream error reported with its stream");
    check(err_bursts.exists(last_err.addr) && stream_of(last_err.addr) == RD_ROW,
          "row error address is a burst with an error response");
    stop_flush("after row errors");
    c0 = err_reports;
    wr_pct = '{100, 0};
    wr_left = '{20, 0};
    wait_drain(20000, "merge write errors");
    check(err_reports == c0 + 1 && last_err.write && last_err.stream == 2'(WR_MERGE),
          "merge write error reported with its stream");
    check(err_bursts.exists(last_err.addr) && wstream_of(last_err.addr) == WR_MERGE,
          "write error address is a burst with an error response");
    inject_err = 1'b0;
    stop_flush("after write errors");
    group("error responses");

    // idle follows the traffic
    wait_cycles(5);
    check(idle, "idle with nothing outstanding");
    rd_pct  = '{0, 0, 100, 0};
    rd_left = '{0, 0, 1, 0};
    wait_cycles(4);
    check(!idle, "not idle with a read outstanding");
    wait_drain(2000, "single read");
    wait_cycles(4);
    check(idle, "idle again after the read");
    group("o_idle");

    // stop with traffic outstanding
    backpressure(70);
    lat_max = 200;
    set_traffic(100, 1000);
    wait_cycles(300);
    @(negedge clk);
    stop = 1'b1;
    @(negedge clk);
    ar_before = ar_count;
    aw_before = aw_count;
    begin
      int n = 0;
      while (!idle && n < 5000) begin
        @(negedge clk);
        n++;
      end
      check(idle, "idle reached under stop");
      check(ar_count - ar_before <= 2, "at most the registered ARs leave after stop");
      check(aw_count - aw_before <= 3,
            "at most the registered AWs and one second part leave after stop");
      check(rq.size() == 0 && awq.size() == 0 && bq.size() == 0,
            "every burst completed before idle");
      ar_before = ar_count;
      aw_before = aw_count;
      wait_cycles(50);
      check(ar_count == ar_before && aw_count == aw_before, "no issue while stopped");
    end
    // clients are flushed with the block and drop their requests
    flush = 1'b1;
    stop  = 1'b0;
    set_traffic(0, 0);
    for (int s = 0; s < N_RD_STREAMS; s++) rexp[s].delete();
    for (int s = 0; s < N_WR_STREAMS; s++) begin
      wexp[s].delete();
      wbeats[s].delete();
    end
    wr_dat_valid = '0;
    wr_req_valid = '0;
    rd_req_valid = '0;
    @(negedge clk);
    flush = 1'b0;
    wait_cycles(20);
    check(idle, "idle after flush");
    backpressure(100);
    lat_max = 40;
    set_traffic(80, 50);
    wait_drain(40000, "traffic after stop and flush");
    group("stop with traffic outstanding, then flush");

    // throughput: AR, R and W at one per cycle
    backpressure(100);
    lat_min = 20;
    lat_max = 20;
    rd_max_len = 0;
    rd_pct = '{0, 0, 100, 0};
    rd_left = '{0, 0, 400, 0};
    rd_limit = '{0, 0, 60, 0};
    wait_cycles(60);
    ar_before = ar_count;
    r_before  = rd_beats;
    wait_cycles(200);
    ar_rate = ar_count - ar_before;
    r_rate  = rd_beats - r_before;
    $display("  measured: %0d ARs and %0d read beats in 200 cycles", ar_rate, r_rate);
    check(ar_rate >= 190, "AR issue at one per cycle");
    check(r_rate >= 190, "read beats routed at one per cycle");
    wait_drain(20000, "read throughput");
    wr_full_strb = 1'b1;
    dat_pct = 100;
    wr_max_len = 15;
    wr_pct = '{100, 0};
    wr_left = '{100, 0};
    wr_limit = '{64, 0};
    wait_cycles(80);
    w_before = w_beats;
    wait_cycles(400);
    w_rate = w_beats - w_before;
    $display("  measured: %0d write beats in 400 cycles", w_rate);
    check(w_rate >= 380, "write beats at one per cycle");
    wait_drain(40000, "write throughput");
    rd_max_len = 63;
    wr_max_len = 63;
    dat_pct = 80;
    lat_min = 4;
    lat_max = 40;
    group("throughput, one beat per cycle");

    // reset in mid-traffic, memory reset with the block
    backpressure(70);
    set_traffic(100, 500);
    wait_cycles(200);
    set_traffic(0, 0);
    do_reset();
    for (int s = 0; s < N_RD_STREAMS; s++) rexp[s].delete();
    for (int s = 0; s < N_WR_STREAMS; s++) begin
      wexp[s].delete();
      wbeats[s].delete();
    end
    expect_mem.delete();
    check(!arvalid && !awvalid && !wvalid && (rd_rsp_valid == 0) && (wr_rsp_valid == 0),
          "quiet in the first cycle after reset");
    set_traffic(80, 60);
    wait_drain(40000, "traffic after reset");
    group("reset in mid-traffic");

    $display("tb_axi: %0d checks, %0d failed", checks, errors);
    if (errors != 0) $fatal(1, "tb_axi failed");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "tb_axi timed out");
  end

endmodule
