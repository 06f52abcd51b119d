// Simulation model of the ASAP7 fake macro fakeram7_64x21 (ports as in its LEF and liberty; synthesis uses the liberty view).
// Assumed from the liberty arcs: rising clk, active-high ce_in/we_in, write of wd_in at the edge with ce_in and we_in, rd_out loaded at the edge with ce_in and !we_in and undefined (random) after any other edge.
// verilog_format: off
`ifdef SYNTHESIS
(* blackbox *)
`endif
// verilog_format: on
module fakeram7_64x21 (
    output wire [20:0] rd_out,
    input  wire [ 5:0] addr_in,
    input  wire        we_in,
    input  wire [20:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

`ifndef SYNTHESIS
  reg [20:0] rd_out_reg;

  assign rd_out = rd_out_reg;

  reg [20:0] mem_reg      [0:63];
  reg        rd_valid_reg;

  function [20:0] rnd;
    input dummy;
    integer i;
    begin
      rnd = {21{dummy}};
      for (i = 0; i < 21; i = i + 1) rnd[i] = ^($random);
    end
  endfunction

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_reg[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out_reg   <= mem_reg[addr_in];
      rd_valid_reg <= 1'b1;
    end else if (rd_valid_reg) begin
      rd_out_reg   <= rnd(1'b0);
      rd_valid_reg <= 1'b0;
    end
  end
`endif
endmodule
