// =============================================================================
// dsk_cmd.sv : CSR slave, descriptor ring and job control
// =============================================================================

module dsk_cmd
  import dsk_pkg::*;
#(
    parameter int unsigned N_CLUSTERS = 8,
    // the window size is part of the common parameter set only
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned WINDOW_NNZ = 2048,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned RC_LINES   = 4096,
    parameter int unsigned ACC_LINES  = 512
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite CSR slave
    input  logic        i_csr_awvalid,
    output logic        o_csr_awready,
    input  logic [11:0] i_csr_awaddr,
    input  logic        i_csr_wvalid,
    output logic        o_csr_wready,
    input  logic [31:0] i_csr_wdata,
    input  logic [ 3:0] i_csr_wstrb,
    output logic        o_csr_bvalid,
    input  logic        i_csr_bready,
    output logic [ 1:0] o_csr_bresp,
    input  logic        i_csr_arvalid,
    output logic        o_csr_arready,
    input  logic [11:0] i_csr_araddr,
    output logic        o_csr_rvalid,
    input  logic        i_csr_rready,
    output logic [31:0] o_csr_rdata,
    output logic [ 1:0] o_csr_rresp,

    // descriptor reads
    output logic      o_desc_req_valid,
    input  logic      i_desc_req_ready,
    output dsk_mreq_t o_desc_req,
    input  logic      i_desc_rsp_valid,
    // the tag of the only outstanding request is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  dsk_rrsp_t i_desc_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // status writes
    output logic      o_stat_req_valid,
    input  logic      i_stat_req_ready,
    output dsk_mreq_t o_stat_req,
    output logic      o_stat_dat_valid,
    input  logic      i_stat_dat_ready,
    output dsk_wdat_t o_stat_dat,
    input  logic      i_stat_rsp_valid,
    // the tag of the only outstanding status write is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  dsk_wrsp_t i_stat_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // job control
    output dsk_job_cfg_t             o_cfg,
    output logic                     o_job_start,
    output logic                     o_job_active,
    output logic         [GEN_W-1:0] o_job_gen,
    output logic                     o_stop,
    output logic                     o_flush,
    input  logic                     i_init_done,
    input  logic                     i_job_done,
    input  logic                     i_axi_idle,

    // errors
    input logic                     i_coord_err_valid,
    input logic         [      2:0] i_coord_err_mode,
    input logic         [NNZ_W-1:0] i_coord_err_nnz,
    input logic                     i_axi_err_valid,
    input dsk_axi_err_t             i_axi_err,

    // partition registers and counters
    output dsk_part_regs_t o_part_regs,
    input  dsk_perf_t      i_perf,

    output logic o_irq
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned STOP_SETTLE = 2;
  localparam logic [STRB_W-1:0] STATUS_STRB = STRB_W'(64'h0000_0000_0000_F000);
  localparam int unsigned STATUS_LSB = 8 * DESC_OFS_STATUS;
  localparam logic [3:0] C_LEVEL_MAX = 4'd8;

  typedef enum logic [3:0] {
    J_IDLE,
    J_FETCH_REQ,
    J_FETCH_WAIT,
    J_DECODE,
    J_RUN,
    J_STOP,
    J_FLUSH,
    J_STATUS_REQ,
    J_STATUS_WAIT,
    J_END
  } job_state_e;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic                              enable_r;
  logic                              halted_r;
  logic                              init_r;
  logic           [            24:0] ring_lo_r;
  logic           [            31:0] ring_hi_r;
  logic           [             5:0] ring_head_r;
  logic           [             5:0] ring_tail_r;
  logic           [             1:0] irq_status_r;
  logic           [             1:0] irq_enable_r;
  logic                              irq_r;
  dsk_part_regs_t                    part_r;
  logic           [             3:0] c_level_r;
  logic           [             3:0] c_level_job_r;
  logic           [             3:0] last_cause_r;
  logic           [             3:0] err_cause_r;
  logic           [             7:0] err_detail_r;
  logic           [             1:0] err_resp_r;
  logic           [      ADDR_W-1:0] err_addr_r;
  logic           [       NNZ_W-1:0] err_nnz_r;

  job_state_e                        state_r;
  job_state_e                        next_state;
  logic           [      ADDR_W-1:0] desc_addr_r;
  logic           [8*DESC_BYTES-1:0] desc_r;
  logic           [             1:0] beats_r;
  logic                              fetch_err_r;
  logic                              status_failed_r;
  logic                              cause_valid_r;
  logic                              abort_late_r;
  logic           [             1:0] stop_wait_r;
  logic                              stat_req_done_r;
  logic                              stat_dat_done_r;
  logic                              stop_r;
  logic                              flush_r;
  logic                              job_start_r;
  logic                              job_active_r;
  logic           [       GEN_W-1:0] job_gen_r;
  dsk_job_cfg_t                      cfg_r;

  // ---------------------------------------------------------------------------
  // CSR handshakes
  // ---------------------------------------------------------------------------
  logic                              wr_do;
  logic                              aw_have_r;
  logic                              w_have_r;
  logic           [            11:0] wr_addr_r;
  logic           [            31:0] wr_data_r;
  logic           [             3:0] wr_strb_r;
  logic                              rd_fire;
  logic                              bvalid_r;
  logic           [             1:0] bresp_r;
  logic                              rvalid_r;
  logic           [            31:0] rdata_r;
  logic           [             1:0] rresp_r;
  logic           [            31:0] wmask;
  logic                              wr_mapped;
  logic                              rd_mapped;
  logic           [            31:0] rd_value;
  logic           [            31:0] count_rdata;
  logic                              count_space;

  // Address and data are taken separately into registers and the write is
  // done once both are held. The ready outputs come from flops and are gated
  // only by the reset input.
  assign o_csr_awready = i_rst_n && !aw_have_r && !bvalid_r;
  assign o_csr_wready  = i_rst_n && !w_have_r && !bvalid_r;
  assign o_csr_arready = i_rst_n && !rvalid_r;
  assign wr_do         = aw_have_r && w_have_r;
  assign rd_fire       = i_csr_arvalid && o_csr_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_have_r <= 1'b0;
      w_have_r  <= 1'b0;
    end else begin
      if (wr_do) begin
        aw_have_r <= 1'b0;
        w_have_r  <= 1'b0;
      end else begin
        if (i_csr_awvalid && o_csr_awready) begin
          aw_have_r <= 1'b1;
        end
        if (i_csr_wvalid && o_csr_wready) begin
          w_have_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_csr_awvalid && o_csr_awready) begin
      wr_addr_r <= i_csr_awaddr;
    end
    if (i_csr_wvalid && o_csr_wready) begin
      wr_data_r <= i_csr_wdata;
      wr_strb_r <= i_csr_wstrb;
    end
  end
  assign o_csr_bvalid = bvalid_r;
  assign o_csr_bresp = bresp_r;
  assign o_csr_rvalid = rvalid_r;
  assign o_csr_rdata = rdata_r;
  assign o_csr_rresp = rresp_r;

  assign wmask = {{8{wr_strb_r[3]}}, {8{wr_strb_r[2]}}, {8{wr_strb_r[1]}}, {8{wr_strb_r[0]}}};

  function automatic logic offset_mapped(input logic [11:0] offset);
    logic mapped;
    unique case (offset)
      CSR_ID, CSR_VERSION, CSR_CTRL, CSR_STATUS, CSR_RING_LO, CSR_RING_HI,
      CSR_RING_HEAD, CSR_RING_TAIL, CSR_IRQ_STATUS, CSR_IRQ_ENABLE,
      CSR_ERR_CAUSE, CSR_ERR_ADDR_LO, CSR_ERR_ADDR_HI, CSR_ERR_NNZ,
      CSR_PART_ALPHA, CSR_PART_LCUT, CSR_PART_LBAL, CSR_PART_BUDGET,
      CSR_PART_CAP, CSR_PART_CTRL, CSR_PART_MOVE, CSR_WIN_CTRL: begin
        mapped = 1'b1;
      end
      default: begin
        mapped = (offset >= CSR_CNT_BASE) && (offset < (CSR_CNT_BASE + 12'(8 * N_COUNTERS)))
                 && (offset[1:0] == 2'b00);
      end
    endcase
    return mapped;
  endfunction

  assign wr_mapped   = offset_mapped(wr_addr_r);
  assign rd_mapped   = offset_mapped(i_csr_araddr);
  assign count_space = (i_csr_araddr >= CSR_CNT_BASE);

  // read value before any write of the same cycle
  always_comb begin
    rd_value = '0;
    unique case (i_csr_araddr)
      CSR_ID: rd_value = ID_VALUE;
      CSR_VERSION: rd_value = VERSION_VALUE;
      CSR_CTRL: rd_value = {31'b0, enable_r};
      CSR_STATUS: rd_value = {24'b0, last_cause_r, 1'b0, init_r, halted_r, (state_r != J_IDLE)};
      CSR_RING_LO: rd_value = {ring_lo_r, 7'b0};
      CSR_RING_HI: rd_value = ring_hi_r;
      CSR_RING_HEAD: rd_value = {26'b0, ring_head_r};
      CSR_RING_TAIL: rd_value = {26'b0, ring_tail_r};
      CSR_IRQ_STATUS: rd_value = {30'b0, irq_status_r};
      CSR_IRQ_ENABLE: rd_value = {30'b0, irq_enable_r};
      CSR_ERR_CAUSE: rd_value = {14'b0, err_resp_r, err_detail_r, 4'b0, err_cause_r};
      CSR_ERR_ADDR_LO: rd_value = err_addr_r[31:0];
      CSR_ERR_ADDR_HI: rd_value = err_addr_r[63:32];
      CSR_ERR_NNZ: rd_value = err_nnz_r;
      CSR_PART_ALPHA: rd_value = {16'b0, part_r.alpha};
      CSR_PART_LCUT: rd_value = {16'b0, part_r.lambda_cut};
      CSR_PART_LBAL: rd_value = {16'b0, part_r.lambda_bal};
      CSR_PART_BUDGET: rd_value = {16'b0, part_r.budget};
      CSR_PART_CAP: rd_value = {16'b0, part_r.cap};
      CSR_PART_CTRL: rd_value = {31'b0, part_r.yield_en};
      CSR_PART_MOVE: rd_value = {16'b0, part_r.move_cost};
      CSR_WIN_CTRL: rd_value = {28'b0, c_level_r};
      default: rd_value = count_space ? count_rdata : '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r  <= RESP_OKAY;
      rvalid_r <= 1'b0;
      rresp_r  <= RESP_OKAY;
      rdata_r  <= '0;
    end else begin
      if (wr_do) begin
        bvalid_r <= 1'b1;
        bresp_r  <= wr_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (i_csr_bready) begin
        bvalid_r <= 1'b0;
      end
      if (rd_fire) begin
        rvalid_r <= 1'b1;
        rresp_r  <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
        rdata_r  <= rd_mapped ? rd_value : '0;
      end else if (i_csr_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  logic       write_ctrl;
  logic       abort_req;
  logic       resume_req;
  logic [1:0] irq_clear;
  logic [1:0] irq_set;

  assign write_ctrl = wr_do && (wr_addr_r == CSR_CTRL) && wr_strb_r[0];
  assign abort_req = write_ctrl && wr_data_r[1];
  assign resume_req = write_ctrl && wr_data_r[2];
  assign irq_clear  = (wr_do && (wr_addr_r == CSR_IRQ_STATUS) && wr_strb_r[0])
                      ? wr_data_r[1:0] : 2'b00;

  function automatic logic [15:0] merge16(input logic [15:0] old, input logic [15:0] data,
                                          input logic [15:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r          <= 1'b0;
      ring_lo_r         <= '0;
      ring_hi_r         <= '0;
      ring_head_r       <= '0;
      irq_enable_r      <= '0;
      part_r.alpha      <= PART_ALPHA_RST;
      part_r.lambda_cut <= PART_LCUT_RST;
      part_r.lambda_bal <= PART_LBAL_RST;
      part_r.budget     <= PART_BUDGET_RST;
      part_r.cap        <= PART_CAP_RST;
      part_r.yield_en   <= 1'b0;
      part_r.move_cost  <= PART_MOVE_RST;
      c_level_r         <= C_LEVEL_RST;
    end else if (wr_do) begin
      unique case (wr_addr_r)
        CSR_CTRL: begin
          if (wr_strb_r[0]) begin
            enable_r <= wr_data_r[0];
          end
        end
        CSR_RING_LO: ring_lo_r <= (ring_lo_r & ~wmask[31:7]) | (wr_data_r[31:7] & wmask[31:7]);
        CSR_RING_HI: ring_hi_r <= (ring_hi_r & ~wmask) | (wr_data_r & wmask);
        CSR_RING_HEAD: begin
          if (wr_strb_r[0]) begin
            ring_head_r <= wr_data_r[5:0];
          end
        end
        CSR_IRQ_ENABLE: begin
          if (wr_strb_r[0]) begin
            irq_enable_r <= wr_data_r[1:0];
          end
        end
        CSR_PART_ALPHA: part_r.alpha <= merge16(part_r.alpha, wr_data_r[15:0], wmask[15:0]);
        CSR_PART_LCUT:
        part_r.lambda_cut <= merge16(part_r.lambda_cut, wr_data_r[15:0], wmask[15:0]);
        CSR_PART_LBAL:
        part_r.lambda_bal <= merge16(part_r.lambda_bal, wr_data_r[15:0], wmask[15:0]);
        CSR_PART_BUDGET: part_r.budget <= merge16(part_r.budget, wr_data_r[15:0], wmask[15:0]);
        CSR_PART_CAP: part_r.cap <= merge16(part_r.cap, wr_data_r[15:0], wmask[15:0]);
        CSR_PART_CTRL: begin
          if (wr_strb_r[0]) begin
            part_r.yield_en <= wr_data_r[0];
          end
        end
        CSR_PART_MOVE: part_r.move_cost <= merge16(part_r.move_cost, wr_data_r[15:0], wmask[15:0]);
        CSR_WIN_CTRL: begin
          if (wr_strb_r[0]) begin
            c_level_r <= wr_data_r[3:0];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ring base bits 6:0 read as zero
  logic [ADDR_W-1:0] ring_base;
  assign ring_base = {ring_hi_r, ring_lo_r, 7'b0};

  // ---------------------------------------------------------------------------
  // Descriptor decode
  // ---------------------------------------------------------------------------
  logic         decode_start;
  logic         decode_done;
  logic         decode_fail;
  dsk_field_e   decode_field;
  dsk_job_cfg_t decode_cfg;

  dsk_cmd_decode #(
      .RC_LINES (RC_LINES),
      .ACC_LINES(ACC_LINES)
  ) u_decode (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (o_flush),
      .i_start    (decode_start),
      .i_desc     (desc_r),
      .i_desc_addr(desc_addr_r),
      .i_c_level  (c_level_job_r),
      .o_done     (decode_done),
      .o_fail     (decode_fail),
      .o_field    (decode_field),
      .o_cfg      (decode_cfg)
  );

  // ---------------------------------------------------------------------------
  // Error capture, first cause of a job wins
  // ---------------------------------------------------------------------------
  logic       job_running;
  logic       take_axi_err;
  logic       take_coord_err;
  logic       take_abort;
  logic       take_desc_err;
  logic       take_late_abort;
  logic       status_fail;
  logic       job_begin;
  logic       end_error;
  logic [7:0] axi_detail;

  assign job_running    = (state_r == J_FETCH_REQ) || (state_r == J_FETCH_WAIT)
                          || (state_r == J_DECODE) || (state_r == J_RUN);
  assign axi_detail     = i_axi_err.write ? (STREAM_WR_BASE + 8'(i_axi_err.stream))
                                          : 8'(i_axi_err.stream);
  assign take_axi_err = !cause_valid_r && i_axi_err_valid && (job_running || (state_r == J_STOP));
  assign take_coord_err = !cause_valid_r && !take_axi_err && i_coord_err_valid
                          && (state_r == J_RUN);
  assign take_abort     = !cause_valid_r && !take_axi_err && !take_coord_err && abort_req
                          && job_running;
  assign take_desc_err = !cause_valid_r && (state_r == J_DECODE) && decode_done && decode_fail;
  assign status_fail = (state_r == J_STATUS_WAIT) && i_stat_rsp_valid && i_stat_rsp.err;
  assign job_begin = (state_r == J_IDLE) && (next_state == J_FETCH_REQ);

  // An abort during the status write leaves the word as issued and halts
  // the ring at the end of the job. A failed status write takes precedence.
  assign take_late_abort = !cause_valid_r && !status_fail && abort_req
                           && ((state_r == J_STATUS_REQ) || (state_r == J_STATUS_WAIT)
                               || (state_r == J_END));
  assign end_error = cause_valid_r || abort_late_r || take_late_abort;

  // A failed descriptor fetch with no AXI report by the flush is recorded as
  // a read error of the descriptor stream.
  logic take_fetch_fallback;
  assign take_fetch_fallback = !cause_valid_r && (state_r == J_FLUSH) && fetch_err_r;

  // The status response carries only an error flag. Its AXI response code
  // comes with the master's error report one cycle later, in STOP, and
  // replaces the SLVERR recorded with the failure.
  logic status_report;
  assign status_report = status_failed_r && (state_r == J_STOP) && i_axi_err_valid
                         && i_axi_err.write && (i_axi_err.stream == 2'(WR_STATUS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cause_valid_r <= 1'b0;
      abort_late_r  <= 1'b0;
      last_cause_r  <= CAUSE_NONE;
      err_cause_r   <= CAUSE_NONE;
      err_detail_r  <= '0;
      err_resp_r    <= '0;
      err_addr_r    <= '0;
      err_nnz_r     <= '0;
    end else begin
      // error registers describe the current or the last job only
      if (job_begin) begin
        cause_valid_r <= 1'b0;
        abort_late_r  <= 1'b0;
        err_cause_r   <= CAUSE_NONE;
        err_detail_r  <= '0;
        err_resp_r    <= '0;
        err_addr_r    <= '0;
        err_nnz_r     <= '0;
      end
      if (take_axi_err) begin
        cause_valid_r <= 1'b1;
        err_cause_r   <= i_axi_err.write ? CAUSE_WRERR : CAUSE_RDERR;
        err_detail_r  <= axi_detail;
        err_resp_r    <= i_axi_err.resp;
        err_addr_r    <= i_axi_err.addr;
        err_nnz_r     <= '0;
      end else if (take_coord_err) begin
        cause_valid_r <= 1'b1;
        err_cause_r   <= CAUSE_INDEX;
        err_detail_r  <= 8'(i_coord_err_mode);
        err_resp_r    <= '0;
        err_addr_r    <= '0;
        err_nnz_r     <= i_coord_err_nnz;
      end else if (take_abort) begin
        cause_valid_r <= 1'b1;
        err_cause_r   <= CAUSE_ABORT;
        err_detail_r  <= '0;
        err_resp_r    <= '0;
        err_addr_r    <= '0;
        err_nnz_r     <= '0;
      end else if (take_desc_err) begin
        cause_valid_r <= 1'b1;
        err_cause_r   <= CAUSE_DESC;
        err_detail_r  <= decode_field;
        err_resp_r    <= '0;
        err_addr_r    <= desc_addr_r;
        err_nnz_r     <= '0;
      end else if (take_fetch_fallback) begin
        cause_valid_r <= 1'b1;
        err_cause_r   <= CAUSE_RDERR;
        err_detail_r  <= 8'(RD_DESC);
        err_resp_r    <= RESP_SLVERR;
        err_addr_r    <= desc_addr_r;
        err_nnz_r     <= '0;
      end else if (status_fail) begin
        // the status word could not be written, so the cause moves to WRERR
        cause_valid_r <= 1'b1;
        err_cause_r   <= CAUSE_WRERR;
        err_detail_r  <= STREAM_WR_BASE + 8'(WR_STATUS);
        err_resp_r    <= RESP_SLVERR;
        err_addr_r    <= desc_addr_r;
        err_nnz_r     <= '0;
      end else if (take_late_abort) begin
        // cause_valid_r stays low so that the status word in flight is kept
        abort_late_r <= 1'b1;
        err_cause_r  <= CAUSE_ABORT;
        err_detail_r <= '0;
        err_resp_r   <= '0;
        err_addr_r   <= '0;
        err_nnz_r    <= '0;
      end
      if (status_report) begin
        err_resp_r <= i_axi_err.resp;
      end
      if (state_r == J_END) begin
        if (cause_valid_r) begin
          last_cause_r <= err_cause_r;
        end else if (abort_late_r || take_late_abort) begin
          last_cause_r <= CAUSE_ABORT;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job sequence
  // ---------------------------------------------------------------------------
  logic ring_ready;
  logic desc_beat;
  logic fetch_last;

  assign ring_ready = enable_r && !halted_r && init_r && (ring_head_r != ring_tail_r);
  assign desc_beat  = i_desc_rsp_valid && (state_r == J_FETCH_WAIT);
  assign fetch_last = desc_beat && i_desc_rsp.last;

  always_comb begin
    next_state = state_r;
    unique case (state_r)
      J_IDLE: begin
        if (ring_ready) begin
          next_state = J_FETCH_REQ;
        end
      end
      J_FETCH_REQ: begin
        if (i_desc_req_ready) begin
          next_state = (cause_valid_r || take_abort || take_axi_err) ? J_STOP : J_FETCH_WAIT;
        end
      end
      J_FETCH_WAIT: begin
        if (cause_valid_r || take_abort || take_axi_err) begin
          next_state = J_STOP;
        end else if (fetch_last) begin
          next_state = (fetch_err_r || i_desc_rsp.err) ? J_STOP : J_DECODE;
        end
      end
      J_DECODE: begin
        if (cause_valid_r || take_abort || take_axi_err || take_desc_err) begin
          next_state = J_STOP;
        end else if (decode_done) begin
          next_state = (decode_cfg.nnz == '0) ? J_STATUS_REQ : J_RUN;
        end
      end
      J_RUN: begin
        if (cause_valid_r || take_abort || take_axi_err || take_coord_err) begin
          next_state = J_STOP;
        end else if (i_job_done) begin
          next_state = J_STATUS_REQ;
        end
      end
      J_STOP: begin
        if ((stop_wait_r == 2'(STOP_SETTLE)) && i_axi_idle) begin
          next_state = J_FLUSH;
        end
      end
      J_FLUSH: begin
        next_state = status_failed_r ? J_END : J_STATUS_REQ;
      end
      J_STATUS_REQ: begin
        if ((stat_req_done_r || i_stat_req_ready) && (stat_dat_done_r || i_stat_dat_ready)) begin
          next_state = J_STATUS_WAIT;
        end
      end
      // A failed status write also passes through stop and flush, which
      // rearms the single AXI error report for the next job.
      J_STATUS_WAIT: begin
        if (i_stat_rsp_valid) begin
          next_state = i_stat_rsp.err ? J_STOP : J_END;
        end
      end
      J_END: begin
        next_state = J_IDLE;
      end
      default: begin
        next_state = J_IDLE;
      end
    endcase
  end

  // C_LEVEL of 0 or above 8 acts as 8
  logic [3:0] c_level_used;
  assign c_level_used = ((c_level_r == '0) || (c_level_r > C_LEVEL_MAX)) ? C_LEVEL_MAX : c_level_r;

  assign decode_start = (state_r == J_FETCH_WAIT) && (next_state == J_DECODE);
  assign irq_set      = (state_r == J_END) ? {end_error, !cause_valid_r} : 2'b00;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= J_IDLE;
      beats_r         <= '0;
      fetch_err_r     <= 1'b0;
      status_failed_r <= 1'b0;
      stop_wait_r     <= '0;
      stat_req_done_r <= 1'b0;
      stat_dat_done_r <= 1'b0;
      job_start_r     <= 1'b0;
      stop_r          <= 1'b0;
      flush_r         <= 1'b0;
      job_active_r    <= 1'b0;
      job_gen_r       <= '0;
      ring_tail_r     <= '0;
      halted_r        <= 1'b0;
      irq_status_r    <= '0;
      irq_r           <= 1'b0;
      init_r          <= 1'b0;
      desc_addr_r     <= '0;
      c_level_job_r   <= C_LEVEL_RST;
    end else begin
      state_r     <= next_state;
      init_r      <= i_init_done;
      job_start_r <= (state_r == J_DECODE) && (next_state == J_RUN);
      stop_r      <= (next_state == J_STOP);
      flush_r     <= (next_state == J_FLUSH);
      irq_r       <= |(irq_status_r & irq_enable_r);

      if (job_begin) begin
        desc_addr_r     <= ring_base + {51'b0, ring_tail_r, 7'b0};
        c_level_job_r   <= c_level_used;
        beats_r         <= '0;
        fetch_err_r     <= 1'b0;
        status_failed_r <= 1'b0;
      end
      if (status_fail) begin
        status_failed_r <= 1'b1;
      end
      if (desc_beat) begin
        beats_r <= beats_r + 1'b1;
        if (i_desc_rsp.err) begin
          fetch_err_r <= 1'b1;
        end
      end

      if (job_start_r) begin
        job_gen_r <= job_gen_r + 1'b1;
      end
      if ((state_r == J_DECODE) && (next_state == J_RUN)) begin
        job_active_r <= 1'b1;
      end else if ((state_r == J_STATUS_REQ) && (next_state == J_STATUS_WAIT)) begin
        job_active_r <= 1'b0;
      end

      if (state_r == J_STOP) begin
        if (stop_wait_r != 2'(STOP_SETTLE)) begin
          stop_wait_r <= stop_wait_r + 1'b1;
        end
      end else begin
        stop_wait_r <= '0;
      end

      if (state_r == J_STATUS_REQ) begin
        stat_req_done_r <= stat_req_done_r || i_stat_req_ready;
        stat_dat_done_r <= stat_dat_done_r || i_stat_dat_ready;
      end else begin
        stat_req_done_r <= 1'b0;
        stat_dat_done_r <= 1'b0;
      end

      // completion, interrupt and halt
      if (state_r == J_END) begin
        ring_tail_r <= ring_tail_r + 1'b1;
        if (end_error) begin
          halted_r <= 1'b1;
        end
      end
      if (resume_req && halted_r) begin
        halted_r <= 1'b0;
      end
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
    end
  end

  // descriptor beats by index
  always_ff @(posedge i_clk) begin
    if (desc_beat) begin
      if (i_desc_rsp.beat[0]) begin
        desc_r[LINE_W+:LINE_W] <= i_desc_rsp.data;
      end else begin
        desc_r[0+:LINE_W] <= i_desc_rsp.data;
      end
    end
  end

  // configuration held from the pass of the checks to the next job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if ((state_r == J_DECODE) && (next_state == J_RUN)) begin
      cfg_r <= decode_cfg;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory requests
  // ---------------------------------------------------------------------------
  logic [31:0] status_word;

  assign status_word = cause_valid_r
                       ? {16'b0, err_detail_r, err_cause_r, 2'b00, 2'b10}
                       : 32'h0000_0001;

  assign o_desc_req_valid = (state_r == J_FETCH_REQ);
  assign o_desc_req.addr = desc_addr_r;
  assign o_desc_req.len = LEN_W'(1);
  assign o_desc_req.tag = '0;

  assign o_stat_req_valid = (state_r == J_STATUS_REQ) && !stat_req_done_r;
  assign o_stat_req.addr = desc_addr_r;
  assign o_stat_req.len = '0;
  assign o_stat_req.tag = '0;
  assign o_stat_dat_valid = (state_r == J_STATUS_REQ) && !stat_dat_done_r;
  assign o_stat_dat.data = LINE_W'(status_word) << STATUS_LSB;
  assign o_stat_dat.strb = STATUS_STRB;
  assign o_stat_dat.last = 1'b1;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic count_run;
  logic count_clear;
  logic count_window_r;

  // the window closes with the status write, also when it fails later
  assign count_clear = job_begin;
  assign count_run   = count_window_r || count_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_window_r <= 1'b0;
    end else if (count_clear) begin
      count_window_r <= 1'b1;
    end else if ((state_r == J_STATUS_REQ) && (next_state == J_STATUS_WAIT)) begin
      count_window_r <= 1'b0;
    end
  end

  dsk_cmd_count #(
      .N_CLUSTERS(N_CLUSTERS)
  ) u_count (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (count_clear),
      .i_run    (count_run),
      .i_perf   (i_perf),
      .i_index  (i_csr_araddr[7:3]),
      .i_high   (i_csr_araddr[2]),
      .i_capture(rd_fire && count_space && rd_mapped && !i_csr_araddr[2]),
      .o_rdata  (count_rdata)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_cfg        = cfg_r;
  assign o_job_start  = job_start_r;
  assign o_job_active = job_active_r;
  assign o_job_gen    = job_gen_r;
  // Stop and flush reach every unit, so they leave from flops of their own.
  assign o_stop       = stop_r;
  assign o_flush      = flush_r;
  assign o_part_regs  = part_r;
  assign o_irq        = irq_r;

`ifndef SYNTHESIS
  a_desc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_desc_req_valid && !i_desc_req_ready) |=> (o_desc_req_valid && $stable(
      o_desc_req
  )));
  a_stat_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_stat_req_valid && !i_stat_req_ready) |=> o_stat_req_valid);
  a_stat_dat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_stat_dat_valid && !i_stat_dat_ready) |=> (o_stat_dat_valid && $stable(
      o_stat_dat
  )));
  a_late_abort_halts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (abort_late_r && (state_r == J_END)) |=> halted_r);
  a_level_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c_level_job_r >= 4'd1) && (c_level_job_r <= C_LEVEL_MAX));
  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_csr_bvalid && !i_csr_bready) |=> (o_csr_bvalid && $stable(
      o_csr_bresp
  )));
  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_csr_rvalid && !i_csr_rready) |=> (o_csr_rvalid && $stable(
      o_csr_rdata
  )));
  a_start_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_start |-> (init_r && o_job_active));
  a_status_report_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) status_report |-> i_axi_err.resp[1]);
  a_flush_after_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> $past(o_stop && i_axi_idle));
  a_stop_flush_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_stop == (state_r == J_STOP)) && (o_flush == (state_r == J_FLUSH)));
  a_beats_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_beat |-> (beats_r < 2'd2));
`endif

endmodule
