// Flop form of pk_ram_1r1w for proofs, with the read of a word written on the
// same edge left free as in the macros.
module pk_ram_1r1w #(
    parameter DEPTH = 4,
    parameter WIDTH = 4,
    parameter FLOP_BITS = 4096
) (
    input  wire                                         clk,
    input  wire                                         wr_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input  wire [                            WIDTH-1:0] wr_data,
    input  wire                                         rd_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    output reg  [                            WIDTH-1:0] rd_data
);
  reg  [WIDTH-1:0] mem_reg         [0:DEPTH-1];
  reg  [WIDTH-1:0] array_data_reg;
  reg              array_valid_reg;
  wire [WIDTH-1:0] free_data = $anyseq;

  always @(posedge clk) begin
    if (wr_en) mem_reg[wr_addr] <= wr_data;
    array_valid_reg <= rd_en;
    if (rd_en && wr_en && (rd_addr == wr_addr)) array_data_reg <= free_data;
    else if (rd_en) array_data_reg <= mem_reg[rd_addr];
    if (array_valid_reg) rd_data <= array_data_reg;
  end
endmodule
