// Flop of the ASAP7 netlist for Verilator, which takes no UDP table of the cell library.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);

  always @(posedge CLK) Q <= D;

endmodule
