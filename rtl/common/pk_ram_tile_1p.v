// pk_ram_tile_1p: one single-port ASAP7 fakeram macro selected by KIND, used
// by pk_ram_1p. TAW/TW must match the macro (pk_ram_1p computes them from the
// same table):
//    0 fakeram7_128x64
//    1 fakeram7_2048x39
//    2 fakeram7_256x256
//    3 fakeram7_256x32
//    4 fakeram7_256x34
//    5 fakeram7_64x21
//    6 fakeram7_64x25
//    7 fakeram7_64x28
//    8 fakeram_256x128
//    9 fakeram_256x64
//   10 fakeram_32x46
//   11 fakeram_512x8
//   12 fakeram_64x20
//   13 fakeram_64x22
module pk_ram_tile_1p #(
    parameter KIND = 9,
    parameter TAW  = 8,
    parameter TW   = 64
) (
    input  wire           clk,
    input  wire           ce,
    input  wire           we,
    input  wire [TAW-1:0] addr,
    input  wire [TW-1:0]  wdata,
    output wire [TW-1:0]  rdata
);

    generate
        if (KIND == 0) begin : g_r7_128x64
            fakeram7_128x64 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else if (KIND == 1) begin : g_r7_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else if (KIND == 2) begin : g_r7_256x256
            fakeram7_256x256 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else if (KIND == 3) begin : g_r7_256x32
            fakeram7_256x32 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else if (KIND == 4) begin : g_r7_256x34
            fakeram7_256x34 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else if (KIND == 5) begin : g_r7_64x21
            fakeram7_64x21 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else if (KIND == 6) begin : g_r7_64x25
            fakeram7_64x25 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else if (KIND == 7) begin : g_r7_64x28
            fakeram7_64x28 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else if (KIND == 8) begin : g_r_256x128
            fakeram_256x128 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else if (KIND == 9) begin : g_r_256x64
            fakeram_256x64 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else if (KIND == 10) begin : g_r_32x46
            fakeram_32x46 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else if (KIND == 11) begin : g_r_512x8
            fakeram_512x8 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else if (KIND == 12) begin : g_r_64x20
            fakeram_64x20 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end else begin : g_r_64x22
            fakeram_64x22 u_macro (
                .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr), .wd_in(wdata), .rd_out(rdata)
            );
        end
    endgenerate

endmodule
