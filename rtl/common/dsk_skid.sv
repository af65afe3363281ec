// =============================================================================
// dsk_skid.sv : two-entry skid buffer with registered outputs
// =============================================================================

module dsk_skid #(
  parameter int unsigned WIDTH = 8
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_flush,
  input  logic             i_valid,
  output logic             o_ready,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_valid,
  input  logic             i_ready,
  output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             spare_valid_r;
  logic [WIDTH-1:0] spare_data_r;

  assign o_ready = !spare_valid_r;
  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      if (!out_valid_r || i_ready) begin
        out_valid_r   <= spare_valid_r || i_valid;
        spare_valid_r <= 1'b0;
      end else if (i_valid && o_ready) begin
        spare_valid_r <= 1'b1;
      end
    end
  end

  // data
  always_ff @(posedge i_clk) begin
    if (!out_valid_r || i_ready) begin
      out_data_r <= spare_valid_r ? spare_data_r : i_data;
    end
    if (out_valid_r && !i_ready && !spare_valid_r) begin
      spare_data_r <= i_data;
    end
  end

`ifndef SYNTHESIS
  // A client may drop valid in the cycle after a flush.
  logic flush_q;
  always_ff @(posedge i_clk) flush_q <= i_flush;

  a_out_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || flush_q)
    (o_valid && !i_ready) |=> (o_valid && $stable(o_data)));
`endif

endmodule
