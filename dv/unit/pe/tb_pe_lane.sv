// =============================================================================
// tb_pe_lane.sv : lane against the numerics model vectors
// =============================================================================

module tb_pe_lane;
  import dsk_pkg::*;
  import dsk_pe_pkg::*;

  localparam int unsigned N_GROUPS = 5;
  localparam int unsigned MAX_VEC = 400000;

  logic clk;
  logic [VAL_W-1:0] a;
  logic [WORD_W-1:0] b;
  logic [MAX_PROD-1:0] valid;
  logic [WORD_W-1:0] acc;
  logic [WORD_W-1:0] result;
  dsk_fmt_e fmt;

  int unsigned vec_group[MAX_VEC];
  int unsigned vec_fmt[MAX_VEC];
  logic [31:0] vec_a[MAX_VEC];
  logic [31:0] vec_b[MAX_VEC];
  logic [3:0] vec_valid[MAX_VEC];
  logic [31:0] vec_acc[MAX_VEC];
  logic [31:0] vec_expected[MAX_VEC];
  int n_vec;
  int n_pad;
  int cycle;
  int checks[N_GROUPS];
  int errors[N_GROUPS];
  int result_file;
  string group_name[N_GROUPS] = '{"fp8 pairs", "bf16", "fp16", "fp32", "int8"};

  dsk_pe_lane u_lane (
      .i_clk    (clk),
      .i_advance(1'b1),
      .i_fmt    (fmt),
      .i_a      (a),
      .i_b      (b),
      .i_valid  (valid),
      .i_acc    (acc),
      .i_fwd    ('0),
      .o_result (result)
  );

  // ---------------------------------------------------------------------------
  // Vector load
  // ---------------------------------------------------------------------------
  initial begin
    string path;
    int    fd;
    int    fields;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors file");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    n_vec = 0;
    while (!$feof(
        fd
    ) && n_vec < MAX_VEC) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h\n",
          vec_group[n_vec],
          vec_fmt[n_vec],
          vec_a[n_vec],
          vec_b[n_vec],
          vec_valid[n_vec],
          vec_acc[n_vec],
          vec_expected[n_vec]
      );
      if (fields != 7) begin
        $fatal(1, "vector line %0d unparsed", n_vec + 1);
      end
      if (vec_group[n_vec] >= N_GROUPS) begin
        n_pad++;
      end
      n_vec++;
    end
    $fclose(fd);
    if (n_vec == 0) begin
      $fatal(1, "no vectors");
    end
  end

  // ---------------------------------------------------------------------------
  // Drive: inputs at cycle c, accumulator at c + ACC_STAGE, result at
  // c + LANE_STAGES
  // ---------------------------------------------------------------------------
  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #5 clk = 1'b1;
      #1 cycle = cycle + 1;
      #4 clk = 1'b0;
    end
  end

  function automatic int idx(input int c);
    return (c >= 0 && c < n_vec) ? c : 0;
  endfunction

  // Every beat of a run uses one format, so the format steps between groups
  // only after the pipeline has emptied.
  always_comb begin
    fmt   = dsk_fmt_e'(vec_fmt[idx(cycle)]);
    a     = vec_a[idx(cycle)];
    b     = vec_b[idx(cycle)];
    valid = vec_valid[idx(cycle)];
    acc   = vec_acc[idx(cycle-int'(ACC_STAGE))];
  end

  always @(negedge clk) begin
    int v;
    v = cycle - int'(LANE_STAGES);
    if (v >= 0 && v < n_vec && vec_group[v] < N_GROUPS) begin
      checks[vec_group[v]]++;
      $fdisplay(result_file, "%08h", result);
      if (result !== vec_expected[v]) begin
        errors[vec_group[v]]++;
        if (errors[vec_group[v]] <= 10) begin
          $display(
              "MISMATCH %s vector %0d: fmt %0d a %08h b %08h valid %h acc %08h got %08h expected %08h",
              group_name[vec_group[v]], v, vec_fmt[v], vec_a[v], vec_b[v], vec_valid[v],
              vec_acc[v], result, vec_expected[v]);
        end
      end
    end
  end

  initial begin
    string path;
    int    total;
    int    failed;
    if (!$value$plusargs("results=%s", path)) begin
      $fatal(1, "no +results file");
    end
    result_file = $fopen(path, "w");
    wait (n_vec > 0);
    wait (cycle == n_vec + int'(LANE_STAGES) + 2);
    $fclose(result_file);
    total  = 0;
    failed = 0;
    for (int g = 0; g < N_GROUPS; g++) begin
      $display("lane %-9s : %0d checks, %0d bit mismatches against the model", group_name[g],
               checks[g], errors[g]);
      total += checks[g];
      failed += errors[g];
    end
    if (total != n_vec - n_pad) begin
      $fatal(1, "ran %0d of %0d vectors", total, n_vec);
    end
    if (failed != 0) begin
      $fatal(1, "lane test FAILED: %0d of %0d checks", failed, total);
    end
    $display("lane test passed: %0d checks", total);
    $finish;
  end

endmodule
