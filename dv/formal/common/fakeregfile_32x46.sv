// Register file as its liberty describes it, for proofs.
module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);
  reg  [45:0] mem_reg  [0:31];
  // Left undriven, so the proof takes it as a free input: the read of a word
  // written on the same edge returns any data, and so does an edge without a
  // read, because the liberty does not hold the output.
  wire [45:0] free_data;

  always @(posedge wclk) begin
    if (wen_in) mem_reg[waddr_in] <= (wdata_in & wmask_in) | (mem_reg[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) rdata_out <= mem_reg[raddr_in];
    else rdata_out <= free_data;
  end
endmodule
