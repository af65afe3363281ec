// =============================================================================
// dsk_cmd_decode.sv : descriptor checks and derived job fields
// =============================================================================

module dsk_cmd_decode
  import dsk_pkg::*;
#(
    parameter int unsigned RC_LINES  = 4096,
    parameter int unsigned ACC_LINES = 512
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic                            i_start,
    // reserved bytes and the status word are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [8*DESC_BYTES-1:0] i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [      ADDR_W-1:0] i_desc_addr,
    input  logic         [             3:0] i_c_level,
    output logic                            o_done,
    output logic                            o_fail,
    output dsk_field_e                      o_field,
    output dsk_job_cfg_t                    o_cfg
);

  localparam int unsigned PROD_W = 2 * ADDR_W;
  localparam int unsigned CAP_W = 13;
  localparam int unsigned TABLE_N = 32;
  localparam int unsigned RC_SHIFT = $clog2(4096 / RC_LINES);
  localparam int unsigned ACC_SHIFT = $clog2(4096 / ACC_LINES);
  localparam int unsigned LEVEL_W = SLOT_W + 4;

  // floor(4096 / n) for n = 1 to 32
  localparam logic [TABLE_N-1:0][CAP_W-1:0] CAP_TABLE = {
    13'd128,
    13'd132,
    13'd136,
    13'd141,
    13'd146,
    13'd151,
    13'd157,
    13'd163,
    13'd170,
    13'd178,
    13'd186,
    13'd195,
    13'd204,
    13'd215,
    13'd227,
    13'd240,
    13'd256,
    13'd273,
    13'd292,
    13'd315,
    13'd341,
    13'd372,
    13'd409,
    13'd455,
    13'd512,
    13'd585,
    13'd682,
    13'd819,
    13'd1024,
    13'd1365,
    13'd2048,
    13'd4096
  };

  typedef enum logic [3:0] {
    D_IDLE,
    D_CHECK_SHAPE,
    D_MODE,
    D_MODE_WAIT,
    D_CHECK_FIELDS,
    D_B_MUL,
    D_C_MUL,
    D_SUM_BASE,
    D_SUM_END,
    D_CHECK_RANGE,
    D_DONE
  } state_e;

  // ---------------------------------------------------------------------------
  // Descriptor fields
  // ---------------------------------------------------------------------------
  logic [          7:0]             order;
  logic [          7:0]             format;
  logic [          7:0]             cmask;
  logic [         15:0]             k;
  logic [    NNZ_W-1:0]             nnz;
  logic [MAX_ORDER-1:0][ IDX_W-1:0] extent;
  logic [   ADDR_W-1:0]             val_base;
  logic [   ADDR_W-1:0]             b_base;
  logic [   ADDR_W-1:0]             b_stride;
  logic [   ADDR_W-1:0]             c_base;
  logic [   ADDR_W-1:0]             c_stride;
  logic [MAX_ORDER-1:0][ADDR_W-1:0] idx_base;

  assign order    = i_desc[8*DESC_OFS_ORDER+:8];
  assign format   = i_desc[8*DESC_OFS_FMT+:8];
  assign cmask    = i_desc[8*DESC_OFS_CMASK+:8];
  assign k        = i_desc[8*DESC_OFS_K+:16];
  assign nnz      = i_desc[8*DESC_OFS_NNZ+:NNZ_W];
  assign val_base = i_desc[8*DESC_OFS_VAL+:ADDR_W];
  assign b_base   = i_desc[8*DESC_OFS_BBASE+:ADDR_W];
  assign b_stride = i_desc[8*DESC_OFS_BSTR+:ADDR_W];
  assign c_base   = i_desc[8*DESC_OFS_CBASE+:ADDR_W];
  assign c_stride = i_desc[8*DESC_OFS_CSTR+:ADDR_W];

  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_field
    assign extent[m]   = i_desc[8*DESC_OFS_EXTENT+IDX_W*m+:IDX_W];
    assign idx_base[m] = i_desc[8*DESC_OFS_IDX+ADDR_W*m+:ADDR_W];
  end

  // ---------------------------------------------------------------------------
  // Field checks without products
  // ---------------------------------------------------------------------------
  logic [MAX_ORDER-1:0] used_modes;
  logic [          2:0] cmask_bits;
  logic                 order_bad;
  logic                 cmask_bad;
  logic                 extent_bad;
  logic                 k_bad;
  logic                 format_bad;
  logic                 align_bad;
  logic                 stride_bad;
  logic [          1:0] val_bytes_log2;
  logic [          1:0] prod_log2;
  logic [         12:0] row_bytes_b;
  logic [         12:0] row_bytes_c;

  always_comb begin
    used_modes = '0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      used_modes[m] = (32'(m) < 32'(order));
    end
    cmask_bits = '0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      cmask_bits = cmask_bits + 3'(cmask[m]);
    end
  end

  assign order_bad = (order < 8'd2) || (order > 8'd6);
  assign cmask_bad  = (cmask_bits == '0) || (cmask_bits > 3'd3) || (cmask[7:6] != '0)
                      || ((cmask[MAX_ORDER-1:0] & ~used_modes) != '0);
  always_comb begin
    extent_bad = 1'b0;
    align_bad  = (val_base[5:0] != '0) || (b_base[5:0] != '0) || (c_base[5:0] != '0);
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (used_modes[m] && (extent[m] == '0)) begin
        extent_bad = 1'b1;
      end
      if (used_modes[m] && (idx_base[m][5:0] != '0)) begin
        align_bad = 1'b1;
      end
    end
  end

  assign k_bad      = (k == '0) || (k > 16'd512);
  assign format_bad = (format > 8'd5);

  always_comb begin
    unique case (format[2:0])
      3'd0:    val_bytes_log2 = 2'd2;
      3'd1,
      3'd2:    val_bytes_log2 = 2'd1;
      default: val_bytes_log2 = 2'd0;
    endcase
    unique case (format[2:0])
      3'd0:    prod_log2 = 2'd0;
      3'd5:    prod_log2 = 2'd2;
      default: prod_log2 = 2'd1;
    endcase
  end

  assign row_bytes_b = 13'(k[9:0]) << val_bytes_log2;
  assign row_bytes_c = 13'(k[9:0]) << 2;
  assign stride_bad  = (b_stride[5:0] != '0) || (c_stride[5:0] != '0)
                       || (b_stride < ADDR_W'(row_bytes_b)) || (c_stride < ADDR_W'(row_bytes_c));

  // ---------------------------------------------------------------------------
  // Products, places and ranges
  // ---------------------------------------------------------------------------
  state_e                                state_r;
  logic       [          2:0]            mode_r;
  logic       [    KEY_W-1:0]            prod_c_r;
  logic       [    KEY_W-1:0]            prod_f_r;
  logic       [MAX_ORDER-1:0][KEY_W-1:0] place_r;
  logic       [   PROD_W-1:0]            b_prod_r;
  logic       [     ADDR_W:0]            b_sum_r;
  logic       [     ADDR_W:0]            c_sum_r;
  logic                                  b_over_r;
  logic                                  c_over_r;
  logic                                  array_over_r;
  logic       [   ADDR_W-1:0]            b_end_r;
  logic       [   ADDR_W-1:0]            c_end_r;
  logic                                  fail_r;
  dsk_field_e                            field_r;
  logic                                  done_r;
  logic                                  mul_start;
  logic       [   ADDR_W-1:0]            mul_a;
  logic       [   ADDR_W-1:0]            mul_b;
  logic                                  mul_busy;
  logic                                  mul_done;
  logic       [   PROD_W-1:0]            mul_product;
  logic                                  mode_contracted;
  logic       [    KEY_W-1:0]            mode_running;
  logic                                  array_over;
  logic       [   ADDR_W+1:0]            b_end_sum;
  logic       [   ADDR_W+1:0]            c_end_sum;

  assign mode_contracted = cmask[mode_r];
  assign mode_running    = mode_contracted ? prod_c_r : prod_f_r;

  dsk_cmd_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (mul_start),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_busy   (mul_busy),
      .o_done   (mul_done),
      .o_product(mul_product)
  );

  // The last byte of every array must stay below 2^64. An empty array has no
  // last byte, so NNZ = 0 never fails here.
  always_comb begin
    // only the carry bits of the end address are needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ADDR_W+1:0] end_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    end_sum    = '0;
    array_over = 1'b0;
    if (nnz != '0) begin
      end_sum = {2'b00, val_base} + ((ADDR_W + 2)'(nnz) << val_bytes_log2) - 1'b1;
      if (end_sum[ADDR_W+1:ADDR_W] != '0) begin
        array_over = 1'b1;
      end
      for (int m = 0; m < MAX_ORDER; m++) begin
        end_sum = {2'b00, idx_base[m]} + ((ADDR_W + 2)'(nnz) << 2) - 1'b1;
        if (used_modes[m] && (end_sum[ADDR_W+1:ADDR_W] != '0)) begin
          array_over = 1'b1;
        end
      end
    end
  end

  assign b_end_sum = {1'b0, b_sum_r} + (ADDR_W + 2)'(row_bytes_b) - 1'b1;
  assign c_end_sum = {1'b0, c_sum_r} + (ADDR_W + 2)'(row_bytes_c) - 1'b1;

  always_comb begin
    mul_start = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    unique case (state_r)
      D_MODE: begin
        mul_start = used_modes[mode_r];
        mul_a     = ADDR_W'(mode_running);
        mul_b     = ADDR_W'(extent[mode_r]);
      end
      D_CHECK_FIELDS: begin
        mul_start = !(k_bad || format_bad || align_bad || stride_bad);
        mul_a     = b_stride;
        mul_b     = ADDR_W'(prod_c_r - 1'b1);
      end
      D_B_MUL: begin
        mul_start = mul_done;
        mul_a     = c_stride;
        mul_b     = ADDR_W'(prod_f_r - 1'b1);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= D_IDLE;
      done_r  <= 1'b0;
      fail_r  <= 1'b0;
      field_r <= FIELD_NONE;
      mode_r  <= '0;
    end else begin
      done_r <= 1'b0;
      unique case (state_r)
        D_IDLE: begin
          if (i_start) begin
            fail_r  <= 1'b0;
            field_r <= FIELD_NONE;
            state_r <= D_CHECK_SHAPE;
          end
        end

        D_CHECK_SHAPE: begin
          mode_r <= 3'(MAX_ORDER - 1);
          if (order_bad) begin
            fail_r  <= 1'b1;
            field_r <= FIELD_ORDER;
            state_r <= D_DONE;
          end else if (cmask_bad) begin
            fail_r  <= 1'b1;
            field_r <= FIELD_CMASK;
            state_r <= D_DONE;
          end else if (extent_bad) begin
            fail_r  <= 1'b1;
            field_r <= FIELD_EXTENT;
            state_r <= D_DONE;
          end else begin
            state_r <= D_MODE;
          end
        end

        D_MODE: begin
          if (used_modes[mode_r]) begin
            state_r <= D_MODE_WAIT;
          end else begin
            mode_r <= mode_r - 1'b1;
          end
        end

        // a product of 2^48 or more fails the key width check at once
        D_MODE_WAIT: begin
          if (mul_done) begin
            if (mul_product[PROD_W-1:KEY_W] != '0) begin
              fail_r  <= 1'b1;
              field_r <= FIELD_KEYWIDTH;
              state_r <= D_DONE;
            end else if (mode_r == '0) begin
              state_r <= D_CHECK_FIELDS;
            end else begin
              mode_r  <= mode_r - 1'b1;
              state_r <= D_MODE;
            end
          end
        end

        D_CHECK_FIELDS: begin
          if (k_bad) begin
            fail_r  <= 1'b1;
            field_r <= FIELD_K;
            state_r <= D_DONE;
          end else if (format_bad) begin
            fail_r  <= 1'b1;
            field_r <= FIELD_FORMAT;
            state_r <= D_DONE;
          end else if (align_bad) begin
            fail_r  <= 1'b1;
            field_r <= FIELD_ALIGN;
            state_r <= D_DONE;
          end else if (stride_bad) begin
            fail_r  <= 1'b1;
            field_r <= FIELD_STRIDE;
            state_r <= D_DONE;
          end else begin
            state_r <= D_B_MUL;
          end
        end

        D_B_MUL: begin
          if (mul_done) begin
            state_r <= D_C_MUL;
          end
        end

        D_C_MUL: begin
          if (mul_done) begin
            state_r <= D_SUM_BASE;
          end
        end

        D_SUM_BASE: begin
          state_r <= D_SUM_END;
        end

        D_SUM_END: begin
          state_r <= D_CHECK_RANGE;
        end

        D_CHECK_RANGE: begin
          if (array_over_r || b_over_r || c_over_r) begin
            fail_r  <= 1'b1;
            field_r <= FIELD_ADDR;
          end else if ((b_base <= c_end_r) && (c_base <= b_end_r)) begin
            fail_r  <= 1'b1;
            field_r <= FIELD_OVERLAP;
          end
          state_r <= D_DONE;
        end

        D_DONE: begin
          done_r  <= 1'b1;
          state_r <= D_IDLE;
        end

        default: begin
          state_r <= D_IDLE;
        end
      endcase
    end
  end

  // running products and place values
  always_ff @(posedge i_clk) begin
    if (state_r == D_CHECK_SHAPE) begin
      prod_c_r <= KEY_W'(1);
      prod_f_r <= KEY_W'(1);
      place_r  <= '0;
    end
    if ((state_r == D_MODE) && used_modes[mode_r]) begin
      place_r[mode_r] <= mode_running;
    end
    if ((state_r == D_MODE_WAIT) && mul_done) begin
      if (mode_contracted) begin
        prod_c_r <= mul_product[KEY_W-1:0];
      end else begin
        prod_f_r <= mul_product[KEY_W-1:0];
      end
    end
  end

  // byte ranges of B and C
  always_ff @(posedge i_clk) begin
    if ((state_r == D_B_MUL) && mul_done) begin
      b_prod_r <= mul_product;
    end
    if (state_r == D_SUM_BASE) begin
      b_sum_r      <= {1'b0, b_base} + {1'b0, b_prod_r[ADDR_W-1:0]};
      c_sum_r      <= {1'b0, c_base} + {1'b0, mul_product[ADDR_W-1:0]};
      b_over_r     <= (b_prod_r[PROD_W-1:ADDR_W] != '0);
      c_over_r     <= (mul_product[PROD_W-1:ADDR_W] != '0);
      array_over_r <= array_over;
    end
    if (state_r == D_SUM_END) begin
      b_end_r  <= b_end_sum[ADDR_W-1:0];
      c_end_r  <= c_end_sum[ADDR_W-1:0];
      b_over_r <= b_over_r || (b_end_sum[ADDR_W+1:ADDR_W] != '0);
      c_over_r <= c_over_r || (c_end_sum[ADDR_W+1:ADDR_W] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  logic [        5:0] b_lines;
  logic [        5:0] c_lines;
  logic [   SLOT_W:0] c_rows_cap;
  logic [   SLOT_W:0] c_cap_r;
  logic [   SLOT_W:0] c_level_rows_r;
  logic [LEVEL_W-1:0] c_level_sum;

  assign b_lines    = 6'((row_bytes_b + 13'd63) >> 6);
  assign c_lines    = 6'((16'(k[9:0]) + 16'd15) >> 4);
  assign c_rows_cap = (SLOT_W + 1)'(CAP_TABLE[5'(c_lines-1'b1)] >> ACC_SHIFT);

  // C-row level, c_rows_cap x C_LEVEL / 8 by shift and add in two steps
  always_comb begin
    c_level_sum = '0;
    for (int b = 0; b < 4; b++) begin
      if (i_c_level[b]) begin
        c_level_sum = c_level_sum + (LEVEL_W'(c_cap_r) << b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == D_SUM_BASE) begin
      c_cap_r <= c_rows_cap;
    end
    if (state_r == D_SUM_END) begin
      c_level_rows_r <= (SLOT_W + 1)'(c_level_sum >> 3);
    end
  end

  always_comb begin
    o_cfg                = '0;
    o_cfg.order          = order[2:0];
    o_cfg.cmask          = cmask[MAX_ORDER-1:0];
    o_cfg.fmt            = dsk_fmt_e'(format[2:0]);
    o_cfg.k              = k[K_W-1:0];
    o_cfg.nnz            = nnz;
    o_cfg.extent         = extent;
    o_cfg.idx_base       = idx_base;
    o_cfg.val_base       = val_base;
    o_cfg.b_base         = b_base;
    o_cfg.b_stride       = b_stride;
    o_cfg.c_base         = c_base;
    o_cfg.c_stride       = c_stride;
    o_cfg.desc_addr      = i_desc_addr;
    o_cfg.place          = place_r;
    o_cfg.val_bytes_log2 = val_bytes_log2;
    o_cfg.prod_log2      = prod_log2;
    o_cfg.b_lines        = LPR_W'(b_lines);
    o_cfg.c_lines        = LPR_W'(c_lines);
    o_cfg.b_rows_cap     = (RC_LINE_W + 1)'(CAP_TABLE[5'(b_lines-1'b1)] >> RC_SHIFT);
    o_cfg.c_rows_cap     = c_rows_cap;
    o_cfg.c_rows_level   = c_level_rows_r;
  end

  assign o_done  = done_r;
  assign o_fail  = fail_r;
  assign o_field = field_r;

`ifndef SYNTHESIS
  initial begin
    assert ((RC_LINES <= 4096) && (RC_LINES == (1 << $clog2(RC_LINES))))
    else $error("dsk_cmd_decode: RC_LINES must be a power of two up to 4096");
    assert ((ACC_LINES <= 4096) && (ACC_LINES == (1 << $clog2(ACC_LINES))))
    else $error("dsk_cmd_decode: ACC_LINES must be a power of two up to 4096");
  end
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_start |-> (state_r == D_IDLE));
  a_mul_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) mul_start |-> !mul_busy);
  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (state_r == D_SUM_END) |-> ((i_c_level >= 4'd1) && (i_c_level <= 4'd8)));
  a_lines_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (done_r && !fail_r) |-> ((b_lines >= 6'd1) && (b_lines <= 6'd32)
                             && (c_lines >= 6'd1) && (c_lines <= 6'd32)));
`endif

endmodule
