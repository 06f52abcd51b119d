// Simulation model of the ASAP7 fake macro fakeregfile_128x64 (ports as in its LEF and liberty; synthesis uses the liberty view).
// Assumed from the liberty arcs: rising rclk/wclk, active-high ren_in/wen_in, rdata_out loaded at the rclk edge that samples ren_in and undefined (random) after a non-read edge, write of the wmask_in bits at the wclk edge, same-edge read of the written word random (rclk and wclk are one clock).
`ifdef SYNTHESIS
(* blackbox *)
`endif
module fakeregfile_128x64 (
    input  wire          rclk,
    input  wire          ren_in,
    input  wire [6:0]   raddr_in,
    output reg  [63:0]  rdata_out,
    input  wire          wclk,
    input  wire          wen_in,
    input  wire [6:0]   waddr_in,
    input  wire [63:0]  wdata_in,
    input  wire [63:0]  wmask_in
);
`ifndef SYNTHESIS
    reg [63:0] mem [0:127];
    reg        rvalid;

    function [63:0] rnd;
        input dummy;
        integer i;
        begin
            rnd = {64{dummy}};
            for (i = 0; i < 64; i = i + 1) rnd[i] = ^($random);
        end
    endfunction

    always @(posedge wclk) begin
        if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end

    always @(posedge rclk) begin
        if (ren_in) begin
            if (wen_in && (waddr_in == raddr_in)) rdata_out <= rnd(1'b0);
            else rdata_out <= mem[raddr_in];
            rvalid <= 1'b1;
        end else if (rvalid) begin
            rdata_out <= rnd(1'b0);
            rvalid <= 1'b0;
        end
    end
`endif
endmodule
