// =============================================================================
// tb_mem_rules.sv : order, response, address, read and merge rules
// =============================================================================

// Testbench state starts at its declared value and clocked monitors update
// it with blocking assignments, so both style warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_mem_rules (
    input logic i_clk,
    input logic i_rst_n,

    // CSR writes, for the ring base and aborts
    input logic        i_csr_awvalid,
    input logic        i_csr_awready,
    input logic [11:0] i_csr_awaddr,
    input logic        i_csr_wvalid,
    input logic        i_csr_wready,
    input logic [31:0] i_csr_wdata,
    input logic [ 3:0] i_csr_wstrb,
    input logic        i_csr_bvalid,
    input logic        i_csr_bready,
    input logic [ 1:0] i_csr_bresp,

    // Memory port
    input logic        i_awvalid,
    input logic        i_awready,
    input logic [ 5:0] i_awid,
    input logic [63:0] i_awaddr,
    input logic [ 7:0] i_awlen,

    input logic         i_wvalid,
    input logic         i_wready,
    input logic [ 63:0] i_wstrb,

    input logic       i_bvalid,
    input logic       i_bready,
    input logic [5:0] i_bid,
    input logic [1:0] i_bresp,

    input logic        i_arvalid,
    input logic        i_arready,
    input logic [ 5:0] i_arid,
    input logic [63:0] i_araddr,
    input logic [ 7:0] i_arlen,

    input logic       i_rvalid,
    input logic       i_rready,
    input logic [5:0] i_rid,
    input logic [1:0] i_rresp,
    input logic       i_rlast
);
  import tb_pkg::*;

  localparam logic [11:0] OFS_CTRL = 12'h008;
  localparam logic [11:0] OFS_RING_BASE_LO = 12'h010;
  localparam logic [11:0] OFS_RING_BASE_HI = 12'h014;
  localparam int unsigned RING_ENTRIES = 64;
  localparam int unsigned DESC_BYTES = 128;
  localparam int unsigned MAX_ORDER = 6;
  localparam logic [63:0] STATUS_STRB = 64'h0000_0000_0000_F000;
  localparam int unsigned MAX_BEATS = 64;
  localparam int unsigned PAGE_BYTES = 4096;

  // A descriptor that passes its checks is decided 143 + 65 x ORDER cycles
  // after its last beat (dsk_cmd notes, section 4.1). An abort is taken as
  // landing in the checks only when it acts a margin ahead of that, so the
  // rule never depends on the exact decision cycle.
  localparam int unsigned DECODE_BASE = 143;
  localparam int unsigned DECODE_PER_MODE = 65;
  localparam int unsigned DECODE_MARGIN = 16;

  typedef enum int {
    KIND_C,
    KIND_STATUS,
    KIND_STRAY
  } kind_e;

  typedef enum int {
    AREA_NONE,
    AREA_DESC,
    AREA_INDEX,
    AREA_VALUE,
    AREA_B,
    AREA_C
  } area_e;

  typedef struct {
    logic [63:0] addr;
    int unsigned beats;
    bit          c_read;
  } rd_burst_t;

  typedef struct {
    int unsigned     job;
    kind_e           kind;
    logic [63:0]     addr;
    int unsigned     beats;
    int unsigned     written;
    longint unsigned issued;
  } wr_burst_t;

  // ---------------------------------------------------------------------------
  // Job of the last descriptor fetch
  // ---------------------------------------------------------------------------
  // A job opens at its descriptor read and closes for writes at its status
  // write. Fields come from the descriptor in memory, read through the
  // memory model's backdoor.
  int unsigned            job_count = 0;
  bit                     job_open = 1'b0;
  bit                     job_status_issued = 1'b0;
  bit                     job_runs = 1'b0;
  bit                     desc_pending = 1'b0;
  logic            [ 5:0] desc_id = '0;
  logic            [63:0] desc_addr = '0;
  int unsigned            job_c_out = 0;
  int unsigned            job_order = 0;
  logic            [ 7:0] job_cmask = '0;
  int unsigned            job_k = 0;
  int unsigned            job_c_lines = 0;
  longint unsigned        job_nnz = 0;
  logic            [31:0] job_extent [MAX_ORDER];
  logic            [63:0] job_idx_base [MAX_ORDER];
  logic            [63:0] job_c_base = '0;
  logic            [63:0] job_c_stride = '0;
  logic            [63:0] job_val_base = '0;
  logic            [63:0] job_b_base = '0;
  logic            [63:0] job_b_stride = '0;
  int unsigned            job_bytes = 0;
  int unsigned            job_b_lines = 0;

  // Causes seen at the port: an error response or an abort during the job
  bit                     job_cause = 1'b0;
  bit                     job_data_read = 1'b0;
  longint unsigned        desc_done_at = 0;

  // Rows and keys reached by in-range nonzeros, filled as far as the
  // transfers need
  bit                     row_seen     [longint unsigned];
  bit                     key_seen     [longint unsigned];
  bit                     scan_bad = 1'b0;
  longint unsigned        scan_next = 0;
  logic            [57:0] scan_line    [MAX_ORDER];
  logic            [511:0] scan_data   [MAX_ORDER];
  bit                     scan_valid   [MAX_ORDER];

  // ---------------------------------------------------------------------------
  // Port state
  // ---------------------------------------------------------------------------
  logic            [63:0] ring_base = '0;
  logic            [11:0] csr_aw_ofs = '0;
  logic            [31:0] csr_w_data = '0;
  logic            [ 3:0] csr_w_strb = '0;

  wr_burst_t              aw_order     [$];
  wr_burst_t              b_wait       [64][$];
  int unsigned            line_out     [logic [57:0]];
  longint unsigned        line_since   [logic [57:0]];
  logic            [63:0] line_from    [logic [57:0]];
  rd_burst_t              rd_open      [64];

  // Open merges: a C line read and its write response not yet taken
  longint unsigned        merge_since  [logic [57:0]];
  logic            [63:0] merge_from   [logic [57:0]];
  bit                     aw_held = 1'b0;
  bit                     ar_held = 1'b0;
  longint unsigned        cycle = 0;
  string                  case_name = "";

  // count_only records violations without failing the run (checker self-test)
  bit                     count_only = 1'b0;
  int unsigned            violations = 0;
  string                  last_rule = "";

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  longint unsigned        stat_jobs = 0;
  longint unsigned        stat_c_beats = 0;
  longint unsigned        stat_status = 0;
  longint unsigned        stat_reads = 0;
  longint unsigned        stat_c_reads = 0;
  longint unsigned        stat_rows = 0;
  longint unsigned        stat_keys = 0;
  longint unsigned        stat_b_lines = 0;
  longint unsigned        stat_array_lines = 0;

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "?";
    for (int i = case_name.len() - 1; i > 0; i--) begin
      if (case_name[i-1] == "/") begin
        case_name = case_name.substr(i, case_name.len() - 1);
        break;
      end
    end
  end

  function automatic void rule_fail(input string rule, input string message);
    violations++;
    last_rule = rule;
    if (!count_only) tb_fail($sformatf("rule %s, case %s: %s", rule, case_name, message));
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptor checks of the interface specification, section 4.2
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] desc_field(input logic [1023:0] raw, input int offset,
                                             input int bytes);
    logic [63:0] value = '0;
    for (int b = 0; b < bytes; b++) value[8*b+:8] = raw[8*(offset+b)+:8];
    return value;
  endfunction

  function automatic int unsigned value_bytes(input logic [7:0] format);
    case (format)
      8'd0: return 4;
      8'd1, 8'd2: return 2;
      default: return 1;
    endcase
  endfunction

  // True when the descriptor passes every check, so that the job may run
  function automatic bit desc_passes(input logic [1023:0] raw);
    logic [  7:0] order;
    logic [  7:0] format;
    logic [  7:0] cmask;
    logic [ 15:0] k;
    logic [ 63:0] nnz;
    logic [ 63:0] val_base;
    logic [ 63:0] b_base;
    logic [ 63:0] b_stride;
    logic [ 63:0] c_base;
    logic [ 63:0] c_stride;
    logic [ 63:0] idx_base;
    logic [255:0] p_c;
    logic [255:0] p_f;
    logic [255:0] b_end;
    logic [255:0] c_end;
    logic [255:0] limit;
    int unsigned  bytes;
    int unsigned  bits;

    order    = raw[7:0];
    format   = raw[15:8];
    cmask    = raw[23:16];
    k        = 16'(desc_field(raw, 'h04, 2));
    nnz      = desc_field(raw, 'h08, 4);
    val_base = desc_field(raw, 'h28, 8);
    b_base   = desc_field(raw, 'h30, 8);
    b_stride = desc_field(raw, 'h38, 8);
    c_base   = desc_field(raw, 'h40, 8);
    c_stride = desc_field(raw, 'h48, 8);
    limit    = 256'(1) << 64;

    // ORDER, CMASK, EXTENT
    if (order < 8'd2 || order > 8'd6) return 1'b0;
    bits = 0;
    for (int m = 0; m < 8; m++) bits += int'(cmask[m]);
    if (bits < 1 || bits > 3 || (cmask >> order) != 8'd0) return 1'b0;
    p_c = 256'(1);
    p_f = 256'(1);
    for (int m = 0; m < int'(order); m++) begin
      if (desc_field(raw, 'h10 + 4 * m, 4) == 64'd0) return 1'b0;
      if (cmask[m]) p_c = p_c * 256'(desc_field(raw, 'h10 + 4 * m, 4));
      else p_f = p_f * 256'(desc_field(raw, 'h10 + 4 * m, 4));
    end

    // KEYWIDTH, K, FORMAT
    if (p_c >= (256'(1) << 48) || p_f >= (256'(1) << 48)) return 1'b0;
    if (k == 16'd0 || k > 16'd512) return 1'b0;
    if (format > 8'd5) return 1'b0;
    bytes = value_bytes(format);

    // ALIGN, STRIDE
    if (val_base[5:0] != 6'd0 || b_base[5:0] != 6'd0 || c_base[5:0] != 6'd0) return 1'b0;
    for (int m = 0; m < int'(order); m++) begin
      if (desc_field(raw, 'h50 + 8 * m, 8) % 64 != 64'd0) return 1'b0;
    end
    if (b_stride[5:0] != 6'd0 || c_stride[5:0] != 6'd0) return 1'b0;
    if (b_stride < 64'(k) * 64'(bytes) || c_stride < 64'(k) * 64'd4) return 1'b0;

    // ADDR: last bytes of the arrays, B and C within 2^64
    if (nnz != 64'd0) begin
      for (int m = 0; m < int'(order); m++) begin
        idx_base = desc_field(raw, 'h50 + 8 * m, 8);
        if (256'(idx_base) + 256'(nnz) * 256'd4 - 256'd1 >= limit) return 1'b0;
      end
      if (256'(val_base) + 256'(nnz) * 256'(bytes) - 256'd1 >= limit) return 1'b0;
    end
    b_end = 256'(b_base) + (p_c - 256'd1) * 256'(b_stride) + 256'(k) * 256'(bytes) - 256'd1;
    c_end = 256'(c_base) + (p_f - 256'd1) * 256'(c_stride) + 256'(k) * 256'd4 - 256'd1;
    if (b_end >= limit || c_end >= limit) return 1'b0;

    // OVERLAP
    if (256'(b_base) <= c_end && 256'(c_base) <= b_end) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Job open and reached rows
  // ---------------------------------------------------------------------------
  function automatic void open_job(input logic [63:0] addr, input logic [5:0] id);
    logic [1023:0] raw;
    raw = {u_mem.peek(addr + 64'd64), u_mem.peek(addr)};
    job_count++;
    stat_jobs++;
    job_open          = 1'b1;
    job_status_issued = 1'b0;
    job_c_out         = 0;
    desc_pending      = 1'b1;
    desc_id           = id;
    desc_addr         = addr;
    job_runs          = desc_passes(raw) && desc_field(raw, 'h08, 4) != 64'd0;
    job_order         = int'(raw[7:0]);
    job_cmask         = raw[23:16];
    job_k             = int'(desc_field(raw, 'h04, 2));
    job_c_lines       = (job_k + 15) / 16;
    job_nnz           = desc_field(raw, 'h08, 4);
    job_c_base        = desc_field(raw, 'h40, 8);
    job_c_stride      = desc_field(raw, 'h48, 8);
    job_val_base      = desc_field(raw, 'h28, 8);
    job_b_base        = desc_field(raw, 'h30, 8);
    job_b_stride      = desc_field(raw, 'h38, 8);
    job_bytes         = value_bytes(raw[15:8]);
    job_b_lines       = (job_k * job_bytes + 63) / 64;
    job_cause         = 1'b0;
    job_data_read     = 1'b0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      job_extent[m]   = 32'(desc_field(raw, 'h10 + 4 * m, 4));
      job_idx_base[m] = desc_field(raw, 'h50 + 8 * m, 8);
      scan_valid[m]   = 1'b0;
    end
    row_seen.delete();
    key_seen.delete();
    scan_bad  = 1'b0;
    scan_next = 0;
  endfunction

  function automatic logic [31:0] index_word(input int mode, input longint unsigned n);
    logic [63:0] addr = job_idx_base[mode] + 64'(n) * 64'd4;
    if (!scan_valid[mode] || scan_line[mode] != addr[63:6]) begin
      scan_line[mode]  = addr[63:6];
      scan_data[mode]  = u_mem.peek(addr);
      scan_valid[mode] = 1'b1;
    end
    return scan_data[mode][32*addr[5:2]+:32];
  endfunction

  // A nonzero with an index at or above its extent reaches no row and no
  // key of B.
  function automatic void scan_one();
    logic [31:0] index;
    logic [63:0] row;
    logic [63:0] key;
    bit          in_range;
    row      = '0;
    key      = '0;
    in_range = 1'b1;
    for (int m = 0; m < job_order; m++) begin
      index = index_word(m, scan_next);
      if (index >= job_extent[m]) in_range = 1'b0;
      if (job_cmask[m]) key = key * 64'(job_extent[m]) + 64'(index);
      else row = row * 64'(job_extent[m]) + 64'(index);
    end
    if (!in_range) begin
      scan_bad = 1'b1;
    end else begin
      if (!row_seen.exists(longint'(row))) begin
        row_seen[longint'(row)] = 1'b1;
        stat_rows++;
      end
      if (!key_seen.exists(longint'(key))) begin
        key_seen[longint'(key)] = 1'b1;
        stat_keys++;
      end
    end
    scan_next++;
  endfunction

  // Scan until the row or key is found or every nonzero is seen
  function automatic bit row_reached(input longint unsigned row);
    while (!row_seen.exists(row) && scan_next < job_nnz) scan_one();
    return row_seen.exists(row);
  endfunction

  function automatic bit key_reached(input longint unsigned key);
    while (!key_seen.exists(key) && scan_next < job_nnz) scan_one();
    return key_seen.exists(key);
  endfunction

  // True when a nonzero of the job has an index out of range (cause INDEX)
  function automatic bit index_error();
    while (scan_next < job_nnz) scan_one();
    return scan_bad;
  endfunction

  // ---------------------------------------------------------------------------
  // Write classification
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] c_strobes(input int unsigned line);
    int unsigned words;
    if (line + 1 < job_c_lines) return '1;
    words = job_k - 16 * (job_c_lines - 1);
    return (words == 16) ? '1 : ((64'd1 << (4 * words)) - 64'd1);
  endfunction

  // True when the line is one of the first c_lines lines of a reached row
  function automatic bit c_line(input logic [63:0] addr);
    logic [63:0] offset;
    if (!job_open || job_status_issued || !job_runs || addr < job_c_base) return 1'b0;
    offset = addr - job_c_base;
    if (((offset % job_c_stride) >> 6) >= 64'(job_c_lines)) return 1'b0;
    return row_reached(longint'(offset / job_c_stride));
  endfunction

  // ---------------------------------------------------------------------------
  // Read classification
  // ---------------------------------------------------------------------------
  function automatic bit in_array(input logic [63:0] addr, input logic [63:0] base,
                                  input longint unsigned bytes);
    logic [64:0] stop = {1'b0, base} + 65'(bytes);
    return addr[63:6] >= base[63:6] && {1'b0, addr} < stop;
  endfunction

  // The part of the job's footprint that holds the line: its descriptor,
  // an index or value array line, one of the first b_lines lines of a B row
  // of a reached key, or one of the first c_lines lines of a reached C row
  function automatic area_e read_area(input logic [63:0] addr);
    logic [63:0] offset;
    if (addr[63:7] == desc_addr[63:7]) return AREA_DESC;
    if (!job_runs) return AREA_NONE;
    for (int m = 0; m < job_order; m++)
    if (in_array(addr, job_idx_base[m], job_nnz * 4)) return AREA_INDEX;
    if (in_array(addr, job_val_base, job_nnz * longint'(job_bytes))) return AREA_VALUE;
    if (addr >= job_b_base) begin
      offset = addr - job_b_base;
      if (((offset % job_b_stride) >> 6) < 64'(job_b_lines) &&
          key_reached(longint'(offset / job_b_stride)))
        return AREA_B;
    end
    if (c_line(addr)) return AREA_C;
    return AREA_NONE;
  endfunction

  // Every line of a read burst lies in the footprint of the open job, and
  // the burst keeps the length and page limits of the interface.
  function automatic void check_read(input logic [63:0] araddr, input int unsigned beats,
                                     input bit opens);
    logic [63:0] addr;
    area_e       area;
    if (beats > MAX_BEATS || 64'(araddr[11:0]) + 64'(beats) * 64'd64 > 64'(PAGE_BYTES) ||
        araddr[5:0] != 6'd0)
      rule_fail("read", $sformatf(
                "read burst at %016h of %0d beats: expected a 64-byte aligned burst of 1 to %0d beats inside one 4 KiB page",
                araddr, beats, MAX_BEATS));
    if (!opens && (!job_open || job_status_issued)) begin
      rule_fail("read", $sformatf(
                "read burst at %016h of %0d beats at cycle %0d outside every job: expected no read after the status write or before a descriptor fetch other than a ring entry",
                araddr, beats, cycle));
      return;
    end
    for (int i = 0; i < int'(beats); i++) begin
      addr = araddr + 64'(i) * 64'd64;
      area = read_area(addr);
      if (opens && area != AREA_DESC) begin
        rule_fail("read", $sformatf(
                  "descriptor read at %016h of %0d beats: expected the 128-byte entry only, actual line %016h",
                  araddr, beats, addr));
        return;
      end
      if (area == AREA_NONE) begin
        rule_fail("read", $sformatf(
                  "read burst at %016h of %0d beats at cycle %0d, line %016h: expected a line of the descriptor at %016h%s, actual none (k %0d, B_BASE %016h stride %0h, C_BASE %016h stride %0h)",
                  araddr, beats, cycle, addr, desc_addr,
                  job_runs ? ", an index or value array, a B row of a reached key or a reached C row" :
                  " only, because the job must not run", job_k, job_b_base, job_b_stride,
                  job_c_base, job_c_stride));
        return;
      end
      if (area == AREA_B) stat_b_lines++;
      if (area == AREA_INDEX || area == AREA_VALUE) stat_array_lines++;
      if (area != AREA_DESC) job_data_read = 1'b1;
    end
  endfunction

  // Burst kind at issue: the status word of the open job, or its C
  function automatic kind_e burst_kind(input logic [63:0] addr);
    if (!job_open || job_status_issued) return KIND_STRAY;
    if (addr == desc_addr) return KIND_STATUS;
    return KIND_C;
  endfunction

  // Every beat lands on a line of a reached C row with the row's strobes,
  // or on the status word of its job.
  function automatic void check_beat(input wr_burst_t burst, input logic [63:0] strb);
    logic [63:0] addr = burst.addr + 64'(burst.written) * 64'd64;
    logic [63:0] offset;
    logic [63:0] row;
    logic [63:0] line;
    logic [63:0] expect_strb;

    if (burst.kind == KIND_STRAY || burst.job != job_count) begin
      rule_fail("address", $sformatf(
                "write beat at %016h (burst issued at cycle %0d) outside every job: expected no write after the status write or before a descriptor fetch, actual strobes %016h",
                addr, burst.issued, strb));
      return;
    end
    if (burst.kind == KIND_STATUS) begin
      if (burst.written != 0 || strb != STATUS_STRB)
        rule_fail("address", $sformatf(
                  "status write beat %0d at %016h: expected one beat with strobes %016h, actual strobes %016h",
                  burst.written, addr, STATUS_STRB, strb));
      else stat_status++;
      return;
    end

    if (!job_runs || addr < job_c_base) begin
      rule_fail("address", $sformatf(
                "write beat at %016h, strobes %016h: expected a C row of the job at %016h (C_BASE %016h, %s)",
                addr, strb, desc_addr, job_c_base,
                job_runs ? "below C_BASE" : "job must not write C"));
      return;
    end
    offset = addr - job_c_base;
    row    = offset / job_c_stride;
    line   = (offset % job_c_stride) >> 6;
    if (line >= 64'(job_c_lines) || !row_reached(longint'(row))) begin
      rule_fail("address", $sformatf(
                "write beat at %016h, strobes %016h: row %0d line %0d, expected lines 0 to %0d of a row reached by the job at %016h",
                addr, strb, row, line, job_c_lines - 1, desc_addr));
      return;
    end
    expect_strb = c_strobes(int'(line));
    if (strb != expect_strb) begin
      rule_fail("address", $sformatf(
                "write beat at %016h (row %0d line %0d, k %0d): expected strobes %016h, actual %016h",
                addr, row, line, job_k, expect_strb, strb));
      return;
    end
    stat_c_beats++;
  endfunction

  function automatic void clear_state();
    aw_order.delete();
    foreach (b_wait[i]) b_wait[i].delete();
    line_out.delete();
    line_since.delete();
    line_from.delete();
    merge_since.delete();
    merge_from.delete();
    aw_held           = 1'b0;
    ar_held           = 1'b0;
    job_open          = 1'b0;
    job_status_issued = 1'b0;
    desc_pending      = 1'b0;
    job_c_out         = 0;
    job_cause         = 1'b0;
    ring_base         = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    wr_burst_t   burst;
    logic [57:0] line;
    logic [63:0] addr;
    logic [31:0] word;
    bit          opens;

    cycle++;
    if (!i_rst_n) begin
      // Outstanding transactions are completed by the isolator in reset
      clear_state();
    end else begin

      // CSR writes: the ring base, and an abort during the descriptor read
      if (i_csr_awvalid && i_csr_awready) csr_aw_ofs = i_csr_awaddr;
      if (i_csr_wvalid && i_csr_wready) begin
        csr_w_data = i_csr_wdata;
        csr_w_strb = i_csr_wstrb;
      end
      if (i_csr_bvalid && i_csr_bready && i_csr_bresp == RESP_OKAY) begin
        word = (csr_aw_ofs == OFS_RING_BASE_HI) ? ring_base[63:32] : ring_base[31:0];
        for (int b = 0; b < 4; b++) if (csr_w_strb[b]) word[8*b+:8] = csr_w_data[8*b+:8];
        if (csr_aw_ofs == OFS_RING_BASE_LO) ring_base[31:0] = {word[31:7], 7'd0};
        if (csr_aw_ofs == OFS_RING_BASE_HI) ring_base[63:32] = word;
        if (csr_aw_ofs == OFS_CTRL && csr_w_strb[0] && csr_w_data[1] && job_open &&
            !job_status_issued) begin
          job_cause = 1'b1;
          if (desc_pending) job_runs = 1'b0;
          else if (!job_data_read && cycle + 64'(DECODE_MARGIN) <
                   desc_done_at + 64'(DECODE_BASE) + 64'(DECODE_PER_MODE) * 64'(job_order))
            job_runs = 1'b0;
        end
      end

      // Write responses retire before the issues of the same cycle
      if (i_bvalid && i_bready) begin
        if (b_wait[i_bid].size() > 0) begin
          burst = b_wait[i_bid].pop_front();
          if (i_bresp != RESP_OKAY && burst.job == job_count) job_cause = 1'b1;
          for (int i = 0; i < int'(burst.beats); i++) begin
            addr = burst.addr + 64'(i) * 64'd64;
            line = addr[63:6];
            if (line_out.exists(line)) begin
              line_out[line]--;
              if (line_out[line] == 0) line_out.delete(line);
            end
            if (burst.kind == KIND_C && merge_since.exists(line)) begin
              merge_since.delete(line);
              merge_from.delete(line);
            end
          end
          if (burst.kind == KIND_C && burst.job == job_count && job_c_out > 0) job_c_out--;
        end
      end

      // Descriptor read data: an error beat leaves the job without C writes
      if (i_rvalid && i_rready && desc_pending && i_rid == desc_id) begin
        if (i_rresp != RESP_OKAY) job_runs = 1'b0;
        if (i_rlast) begin
          desc_pending = 1'b0;
          desc_done_at = cycle;
        end
      end
      if (i_rvalid && i_rready && i_rresp != RESP_OKAY && job_open) job_cause = 1'b1;

      // A C read with an error ends its merges, because the row is dropped
      // without a write.
      if (i_rvalid && i_rready && i_rresp != RESP_OKAY && rd_open[i_rid].c_read) begin
        for (int i = 0; i < int'(rd_open[i_rid].beats); i++) begin
          addr = rd_open[i_rid].addr + 64'(i) * 64'd64;
          merge_since.delete(addr[63:6]);
          merge_from.delete(addr[63:6]);
        end
        rd_open[i_rid].c_read = 1'b0;
      end

      // Read issue: no read of a line with a write outstanding, and no C
      // read of a line whose previous merge has no write response
      if (i_arvalid && !ar_held) begin
        stat_reads++;
        opens = i_araddr >= ring_base && i_araddr < ring_base + 64'(RING_ENTRIES * DESC_BYTES) &&
                (i_araddr - ring_base) % 64'(DESC_BYTES) == 64'd0;
        if (opens) open_job(i_araddr, i_arid);
        check_read(i_araddr, int'(i_arlen) + 1, opens);
        rd_open[i_arid].addr   = i_araddr;
        rd_open[i_arid].beats  = int'(i_arlen) + 1;
        rd_open[i_arid].c_read = 1'b0;
        for (int i = 0; i <= int'(i_arlen); i++) begin
          addr = i_araddr + 64'(i) * 64'd64;
          line = addr[63:6];
          if (line_out.exists(line))
            rule_fail("order", $sformatf(
                      "read of line %016h at cycle %0d while the write burst at %016h issued at cycle %0d has no response: expected the read after that response",
                      addr, cycle, line_from[line], line_since[line]));
          else if (merge_since.exists(line))
            rule_fail("order", $sformatf(
                      "C read of line %016h at cycle %0d while the merge that read it with the burst at %016h at cycle %0d has no write response: expected the read after that response",
                      addr, cycle, merge_from[line], merge_since[line]));
          if (c_line(addr)) begin
            rd_open[i_arid].c_read = 1'b1;
            merge_since[line] = cycle;
            merge_from[line]  = i_araddr;
            stat_c_reads++;
          end
        end
      end

      // Write issue: order per line, and the responses before the status write
      if (i_awvalid && !aw_held) begin
        burst.job     = job_count;
        burst.kind    = burst_kind(i_awaddr);
        burst.addr    = i_awaddr;
        burst.beats   = int'(i_awlen) + 1;
        burst.written = 0;
        burst.issued  = cycle;
        for (int i = 0; i < int'(burst.beats); i++) begin
          addr = i_awaddr + 64'(i) * 64'd64;
          line = addr[63:6];
          if (line_out.exists(line)) begin
            rule_fail("order", $sformatf(
                      "write burst at %016h issued at cycle %0d while the write burst at %016h issued at cycle %0d to line %016h has no response: expected no write outstanding to the line",
                      i_awaddr, cycle, line_from[line], line_since[line], addr));
            line_out[line]++;
          end else begin
            line_out[line] = 1;
          end
          line_since[line] = cycle;
          line_from[line]  = i_awaddr;
        end
        if (burst.kind == KIND_STATUS) begin
          if (job_c_out != 0)
            rule_fail("response", $sformatf(
                      "status write at %016h issued at cycle %0d: expected every C write of the job answered, actual %0d C write bursts without a response",
                      i_awaddr, cycle, job_c_out));
          if (merge_since.size() != 0 && !job_cause && !index_error()) begin
            void'(merge_since.first(line));
            rule_fail("merge", $sformatf(
                      "status write at %016h issued at cycle %0d with %0d C lines read for a merge and not written, the first %016h read at cycle %0d: expected every merge read of a job without an error or abort written back",
                      i_awaddr, cycle, merge_since.size(), {line, 6'd0}, merge_since[line]));
          end
          job_status_issued = 1'b1;
          merge_since.delete();
          merge_from.delete();
        end else if (burst.kind == KIND_C) begin
          job_c_out++;
        end
        aw_order.push_back(burst);
        b_wait[i_awid].push_back(burst);
      end

      // Write beats in issue order
      if (i_wvalid && i_wready) begin
        if (aw_order.size() == 0) begin
          rule_fail("address", $sformatf("write beat with strobes %016h before any write address",
                                         i_wstrb));
        end else begin
          check_beat(aw_order[0], i_wstrb);
          aw_order[0].written++;
          if (aw_order[0].written == aw_order[0].beats) void'(aw_order.pop_front());
        end
      end

      aw_held = i_awvalid && !i_awready;
      ar_held = i_arvalid && !i_arready;
    end
  end

  final begin
    $display(
        "RULES jobs %0d c_beats %0d c_read_lines %0d status_writes %0d reads %0d rows %0d keys %0d b_read_lines %0d array_read_lines %0d",
        stat_jobs, stat_c_beats, stat_c_reads, stat_status, stat_reads, stat_rows, stat_keys,
        stat_b_lines, stat_array_lines);
  end

endmodule

/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
