// One one-port fake macro picked by kind.
module pk_ram_tile_1p #(
    parameter KIND = 9,
    parameter TAW  = 8,
    parameter TW   = 64
) (
    input  wire           clk,
    input  wire           ce,
    input  wire           we,
    input  wire [TAW-1:0] addr,
    input  wire [ TW-1:0] wdata,
    output wire [ TW-1:0] rdata
);

  generate
    if (KIND == 0) begin : g_r7_128x64
      fakeram7_128x64 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (KIND == 1) begin : g_r7_2048x39
      fakeram7_2048x39 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (KIND == 2) begin : g_r7_256x256
      fakeram7_256x256 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (KIND == 3) begin : g_r7_256x32
      fakeram7_256x32 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (KIND == 4) begin : g_r7_256x34
      fakeram7_256x34 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (KIND == 5) begin : g_r7_64x21
      fakeram7_64x21 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (KIND == 6) begin : g_r7_64x25
      fakeram7_64x25 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (KIND == 7) begin : g_r7_64x28
      fakeram7_64x28 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (KIND == 8) begin : g_r_256x128
      fakeram_256x128 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (KIND == 9) begin : g_r_256x64
      fakeram_256x64 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (KIND == 10) begin : g_r_32x46
      fakeram_32x46 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (KIND == 11) begin : g_r_512x8
      fakeram_512x8 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (KIND == 12) begin : g_r_64x20
      fakeram_64x20 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else begin : g_r_64x22
      fakeram_64x22 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end
  endgenerate

endmodule
