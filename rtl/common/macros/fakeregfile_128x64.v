// Simulation model of the ASAP7 fake macro fakeregfile_128x64 (ports as in its LEF and liberty; synthesis uses the liberty view).
// Assumed from the liberty arcs: rising rclk/wclk, active-high ren_in/wen_in, rdata_out loaded at the rclk edge that samples ren_in and undefined (random) after a non-read edge, write of the wmask_in bits at the wclk edge, same-edge read of the written word random (rclk and wclk are one clock).
// verilog_format: off
`ifdef SYNTHESIS
(* blackbox *)
`endif
// verilog_format: on
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

`ifndef SYNTHESIS
  reg [63:0] rdata_out_reg;

  assign rdata_out = rdata_out_reg;

  reg [63:0] mem_reg      [0:127];
  reg        rd_valid_reg;

  function [63:0] rnd;
    input dummy;
    integer i;
    begin
      rnd = {64{dummy}};
      for (i = 0; i < 64; i = i + 1) rnd[i] = ^($random);
    end
  endfunction

  always @(posedge wclk) begin
    if (wen_in) mem_reg[waddr_in] <= (wdata_in & wmask_in) | (mem_reg[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) rdata_out_reg <= rnd(1'b0);
      else rdata_out_reg <= mem_reg[raddr_in];
      rd_valid_reg <= 1'b1;
    end else if (rd_valid_reg) begin
      rdata_out_reg <= rnd(1'b0);
      rd_valid_reg  <= 1'b0;
    end
  end
`endif
endmodule
