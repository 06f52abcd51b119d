// One fake register file picked by kind, with its bit write mask.
module pk_ram_tile_1r1w_mask #(
    parameter KIND = 0,
    parameter TAW  = 7,
    parameter TW   = 64
) (
    input  wire           clk,
    input  wire           wen,
    input  wire [TAW-1:0] waddr,
    input  wire [ TW-1:0] wdata,
    input  wire [ TW-1:0] wmask,
    input  wire           ren,
    input  wire [TAW-1:0] raddr,
    output wire [ TW-1:0] rdata
);

  generate
    if (KIND == 0) begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk(clk),
          .ren_in(ren),
          .raddr_in(raddr),
          .rdata_out(rdata),
          .wclk(clk),
          .wen_in(wen),
          .waddr_in(waddr),
          .wdata_in(wdata),
          .wmask_in(wmask)
      );
    end else if (KIND == 1) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk(clk),
          .ren_in(ren),
          .raddr_in(raddr),
          .rdata_out(rdata),
          .wclk(clk),
          .wen_in(wen),
          .waddr_in(waddr),
          .wdata_in(wdata),
          .wmask_in(wmask)
      );
    end else begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk(clk),
          .ren_in(ren),
          .raddr_in(raddr),
          .rdata_out(rdata),
          .wclk(clk),
          .wen_in(wen),
          .waddr_in(waddr),
          .wdata_in(wdata),
          .wmask_in(wmask)
      );
    end
  endgenerate

endmodule
