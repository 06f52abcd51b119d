// One-port RAM wrapper over flops or ASAP7 fake macros.
module pk_ram_1p #(
    parameter DEPTH = 1024,
    parameter WIDTH = 128
) (
    input  wire                                         clk,
    input  wire                                         en,
    input  wire                                         we,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input  wire [                            WIDTH-1:0] wr_data,
    output wire [                            WIDTH-1:0] rd_data
);

  localparam integer AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer FLOP_BITS = 4096;
  localparam USE_TILES = (DEPTH * WIDTH) > FLOP_BITS;

  // Tile catalogue (single-port macros, see pk_ram_tile_1p for the names):
  // depth, width, area in 0.1 um^2.
  localparam integer NKIND = 14;

  function integer tile_d;
    input integer k;
    begin
      case (k)
        0:       tile_d = 128;
        1:       tile_d = 2048;
        2:       tile_d = 256;
        3:       tile_d = 256;
        4:       tile_d = 256;
        5:       tile_d = 64;
        6:       tile_d = 64;
        7:       tile_d = 64;
        8:       tile_d = 256;
        9:       tile_d = 256;
        10:      tile_d = 32;
        11:      tile_d = 512;
        12:      tile_d = 64;
        default: tile_d = 64;
      endcase
    end
  endfunction

  function integer tile_w;
    input integer k;
    begin
      case (k)
        0:       tile_w = 64;
        1:       tile_w = 39;
        2:       tile_w = 256;
        3:       tile_w = 32;
        4:       tile_w = 34;
        5:       tile_w = 21;
        6:       tile_w = 25;
        7:       tile_w = 28;
        8:       tile_w = 128;
        9:       tile_w = 64;
        10:      tile_w = 46;
        11:      tile_w = 8;
        12:      tile_w = 20;
        default: tile_w = 22;
      endcase
    end
  endfunction

  function integer tile_a;
    input integer k;
    begin
      case (k)
        0:       tile_a = 3440;
        1:       tile_a = 33539;
        2:       tile_a = 27519;
        3:       tile_a = 3440;
        4:       tile_a = 3655;
        5:       tile_a = 564;
        6:       tile_a = 672;
        7:       tile_a = 752;
        8:       tile_a = 13759;
        9:       tile_a = 6880;
        10:      tile_a = 618;
        11:      tile_a = 1720;
        12:      tile_a = 537;
        default: tile_a = 591;
      endcase
    end
  endfunction

  `include "pk_ram_pick.vh"

  reg [WIDTH-1:0] rd_data_reg;  // output register of either build

  assign rd_data = rd_data_reg;

  generate
    if (!USE_TILES) begin : g_flop
      reg [WIDTH-1:0] mem_reg         [0:DEPTH-1];
      reg [WIDTH-1:0] array_data_reg;
      reg             array_valid_reg;

      always @(posedge clk) begin
        array_valid_reg <= en && !we;
        if (en) begin
          if (we) mem_reg[addr] <= wr_data;
          else array_data_reg <= mem_reg[addr];
        end
      end

      always @(posedge clk) begin
        if (array_valid_reg) rd_data_reg <= array_data_reg;
      end
    end else begin : g_tile
      localparam integer KIND = pick_kind(DEPTH, WIDTH);
      localparam integer TD = tile_d(KIND);
      localparam integer TW = tile_w(KIND);
      localparam integer TAW = $clog2(TD);
      localparam integer ND = cdiv(DEPTH, TD);
      localparam integer NW = cdiv(WIDTH, TW);
      localparam integer RW = (ND > 1) ? $clog2(ND) : 1;
      localparam integer PAW = TAW + RW;
      localparam integer PW = NW * TW;

      wire [  PAW-1:0] a_p;
      wire [   PW-1:0] wd_p;
      wire [ND*PW-1:0] rd_all;
      reg  [   RW-1:0] rd_row_reg;
      reg              rd_valid_reg;

      if (PAW > AW) begin : g_apad
        assign a_p = {{(PAW - AW) {1'b0}}, addr};
      end else begin : g_anopad
        assign a_p = addr;
      end

      if (PW > WIDTH) begin : g_dpad
        assign wd_p = {{(PW - WIDTH) {1'b0}}, wr_data};
      end else begin : g_dnopad
        assign wd_p = wr_data;
      end

      wire [RW-1:0] row = a_p[PAW-1:TAW];

      genvar r, c;
      for (r = 0; r < ND; r = r + 1) begin : g_row
        localparam [RW-1:0] ROW = r;
        wire ce = en && (row == ROW);
        for (c = 0; c < NW; c = c + 1) begin : g_col
          pk_ram_tile_1p #(
              .KIND(KIND),
              .TAW (TAW),
              .TW  (TW)
          ) u_tile (
              .clk  (clk),
              .ce   (ce),
              .we   (we),
              .addr (a_p[TAW-1:0]),
              .wdata(wd_p[c*TW+:TW]),
              .rdata(rd_all[r*PW+c*TW+:TW])
          );
        end
      end

      always @(posedge clk) begin
        rd_valid_reg <= en && !we;
        if (en && !we) rd_row_reg <= row;
      end

      // Output mux on the registered row select, into the output register.
      /* verilator lint_off UNUSEDSIGNAL */  // padding bits above WIDTH are dropped
      wire [PW-1:0] row_data = rd_all[rd_row_reg*PW+:PW];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (rd_valid_reg) rd_data_reg <= row_data[WIDTH-1:0];
      end
    end
  endgenerate

endmodule
