// =============================================================================
// cells_seq.sv : ASAP7 flop cell for the Verilator gate-level builds
// =============================================================================

// The platform model of this flop is a UDP table clocked through the delayed
// clock of its $setuphold. In the full top-level build Verilator lets some
// readers on the same clock edge see its new output, which the RTL flops
// and the macro models never do, so the Verilator builds take this
// nonblocking model instead. The Icarus checks keep the platform model.
`timescale 1ns / 10ps

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) Q <= D;

endmodule
