// =============================================================================
// tb_coord_check.sv : dsk_coord idle rule at its ports
// =============================================================================

module tb_coord_check
  import tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_job_start,
    input logic i_flush,
    input logic i_nz_valid
);

  logic idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      idle_r <= 1'b1;
    end else if (i_job_start) begin
      idle_r <= 1'b0;
    end
  end

  // from a reset or a flush until the next job start no nonzero is offered
  sva_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_r |-> !i_nz_valid)
  else tb_fail("coord sva_idle_quiet: nonzero offered before the job start");

endmodule
