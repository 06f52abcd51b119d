// One fake register file picked by kind, written a whole word at a time.
module pk_ram_tile_1r1w #(
    parameter KIND = 0,
    parameter TAW  = 7,
    parameter TW   = 64
) (
    input  wire           clk,
    input  wire           wen,
    input  wire [TAW-1:0] waddr,
    input  wire [ TW-1:0] wdata,
    input  wire           ren,
    input  wire [TAW-1:0] raddr,
    output wire [ TW-1:0] rdata
);

  pk_ram_tile_1r1w_mask #(
      .KIND(KIND),
      .TAW (TAW),
      .TW  (TW)
  ) u_tile (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata),
      .wmask({TW{1'b1}}),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata)
  );

endmodule
