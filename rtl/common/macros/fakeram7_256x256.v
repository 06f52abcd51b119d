// Simulation model of the ASAP7 fake macro fakeram7_256x256 (ports as in its LEF and liberty; synthesis uses the liberty view).
// Assumed from the liberty arcs: rising clk, active-high ce_in/we_in, write of wd_in at the edge with ce_in and we_in, rd_out loaded at the edge with ce_in and !we_in and undefined (random) after any other edge.
`ifdef SYNTHESIS
(* blackbox *)
`endif
module fakeram7_256x256 (
    output reg  [255:0]  rd_out,
    input  wire [7:0]   addr_in,
    input  wire          we_in,
    input  wire [255:0]  wd_in,
    input  wire          clk,
    input  wire          ce_in
);
`ifndef SYNTHESIS
    reg [255:0] mem [0:255];
    reg        rvalid;

    function [255:0] rnd;
        input dummy;
        integer i;
        begin
            rnd = {256{dummy}};
            for (i = 0; i < 256; i = i + 1) rnd[i] = ^($random);
        end
    endfunction

    always @(posedge clk) begin
        if (ce_in && we_in) begin
            mem[addr_in] <= wd_in;
        end
        if (ce_in && !we_in) begin
            rd_out <= mem[addr_in];
            rvalid <= 1'b1;
        end else if (rvalid) begin
            rd_out <= rnd(1'b0);
            rvalid <= 1'b0;
        end
    end
`endif
endmodule
