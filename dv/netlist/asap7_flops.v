// Flip-flops of the ASAP7 library for netlist simulation in Verilator. The
// stock cell models are UDPs, whose outputs Verilator updates before the
// nonblocking assignments of the same edge, so an RTL register fed by a
// netlist flop would take its new value a cycle early. These models take
// precedence over the stock ones, which are read as libraries.
module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) Q <= D;

endmodule
