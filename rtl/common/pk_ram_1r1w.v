// One-read one-write RAM wrapper over flops or ASAP7 fake register files.
module pk_ram_1r1w #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter WR_WIDTH = WIDTH,  // bits per write, a power-of-two part of WIDTH
    parameter FLOP_BITS = 4096,  // largest array kept in flops
    parameter REQ_REG = 0  // register the requests instead of the read data
) (
    input  wire                                                                           clk,
    input  wire                                                                           wr_en,
    input  wire [((DEPTH * WIDTH > WR_WIDTH) ? $clog2(DEPTH * WIDTH / WR_WIDTH) : 1)-1:0] wr_addr,
    input  wire [                                                           WR_WIDTH-1:0] wr_data,
    input  wire                                                                           rd_en,
    input  wire [                                  ((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    output wire [                                                              WIDTH-1:0] rd_data
);

  localparam integer AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer SLICES = WIDTH / WR_WIDTH;
  localparam integer WAW = (DEPTH * SLICES > 1) ? $clog2(DEPTH * SLICES) : 1;
  localparam USE_TILES = (DEPTH * WIDTH) > FLOP_BITS;

  // Tile catalogue (1R1W macros): depth, width, area in 0.1 um^2.
  //   0 fakeregfile_128x64  1 fakeregfile_64x64  2 fakeregfile_32x46
  localparam integer NKIND = 3;

  function integer tile_d;
    input integer k;
    begin
      case (k)
        0:       tile_d = 128;
        1:       tile_d = 64;
        default: tile_d = 32;
      endcase
    end
  endfunction

  function integer tile_w;
    input integer k;
    begin
      case (k)
        0:       tile_w = 64;
        1:       tile_w = 64;
        default: tile_w = 46;
      endcase
    end
  endfunction

  function integer tile_a;
    input integer k;
    begin
      case (k)
        0:       tile_a = 2752;
        1:       tile_a = 2293;
        default: tile_a = 824;
      endcase
    end
  endfunction

  `include "pk_ram_pick.vh"

  // REQUEST STAGE
  // With REQ_REG the write and read requests are both registered, so their
  // order is kept, and the stage after the array is dropped. The read latency
  // stays at two cycles, but the read data is valid only in that cycle.
  wire                wr_en_q;
  wire [     WAW-1:0] wr_addr_q;
  wire [WR_WIDTH-1:0] wr_data_q;
  wire                rd_en_q;
  wire [      AW-1:0] rd_addr_q;

  generate
    if (REQ_REG) begin : g_req_reg
      reg                wr_en_reg;
      reg [     WAW-1:0] wr_addr_reg;
      reg [WR_WIDTH-1:0] wr_data_reg;
      reg                rd_en_reg;
      reg [      AW-1:0] rd_addr_reg;

      always @(posedge clk) begin
        wr_en_reg   <= wr_en;
        wr_addr_reg <= wr_addr;
        wr_data_reg <= wr_data;
        rd_en_reg   <= rd_en;
        rd_addr_reg <= rd_addr;
      end

      assign wr_en_q   = wr_en_reg;
      assign wr_addr_q = wr_addr_reg;
      assign wr_data_q = wr_data_reg;
      assign rd_en_q   = rd_en_reg;
      assign rd_addr_q = rd_addr_reg;
    end else begin : g_req_wire
      assign wr_en_q   = wr_en;
      assign wr_addr_q = wr_addr;
      assign wr_data_q = wr_data;
      assign rd_en_q   = rd_en;
      assign rd_addr_q = rd_addr;
    end
  endgenerate

  // WRITE WORD
  // A write narrower than the word goes to its slice under a bit mask.
  wire [   AW-1:0] wr_word_addr;
  wire [WIDTH-1:0] wr_word;
  /* verilator lint_off UNUSEDSIGNAL */  // no load in flops written whole
  wire [WIDTH-1:0] wr_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (SLICES > 1) begin : g_narrow
      localparam integer SW = $clog2(SLICES);
      wire [SW-1:0] wr_slice = wr_addr_q[SW-1:0];

      assign wr_word_addr = wr_addr_q[WAW-1:SW];
      assign wr_word = {SLICES{wr_data_q}};
      assign wr_mask = {{(WIDTH - WR_WIDTH) {1'b0}}, {WR_WIDTH{1'b1}}} << (wr_slice * WR_WIDTH);
    end else begin : g_whole
      assign wr_word_addr = wr_addr_q;
      assign wr_word = wr_data_q;
      assign wr_mask = {WIDTH{1'b1}};
    end
  endgenerate

  wire [WIDTH-1:0] array_data;  // read data one cycle after the array read
  /* verilator lint_off UNUSEDSIGNAL */  // no load with REQ_REG
  wire             array_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (!USE_TILES) begin : g_flop
      reg [WIDTH-1:0] mem_reg         [0:DEPTH-1];
      reg [WIDTH-1:0] array_data_reg;
      reg             array_valid_reg;

      if (SLICES > 1) begin : g_bits
        integer i;

        always @(posedge clk) begin
          for (i = 0; i < WIDTH; i = i + 1) begin
            if (wr_en_q && wr_mask[i]) mem_reg[wr_word_addr][i] <= wr_word[i];
          end
        end
      end else begin : g_words
        always @(posedge clk) begin
          if (wr_en_q) mem_reg[wr_word_addr] <= wr_word;
        end
      end

      always @(posedge clk) begin
        array_valid_reg <= rd_en_q;
        if (rd_en_q) array_data_reg <= mem_reg[rd_addr_q];
`ifndef SYNTHESIS
        // Same-cycle read of the written word: undefined, as the macros.
        if (rd_en_q && wr_en_q && (rd_addr_q == wr_word_addr)) array_data_reg <= sim_rand(1'b0);
`endif
      end

      assign array_data  = array_data_reg;
      assign array_valid = array_valid_reg;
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

      wire [  PAW-1:0] wa_p;
      wire [  PAW-1:0] ra_p;
      wire [   PW-1:0] wd_p;
      wire [   PW-1:0] wm_p;
      wire [ND*PW-1:0] rd_all;
      reg  [   RW-1:0] rd_row_reg;
      reg              rd_valid_reg;

      if (PAW > AW) begin : g_apad
        assign wa_p = {{(PAW - AW) {1'b0}}, wr_word_addr};
        assign ra_p = {{(PAW - AW) {1'b0}}, rd_addr_q};
      end else begin : g_anopad
        assign wa_p = wr_word_addr;
        assign ra_p = rd_addr_q;
      end

      if (PW > WIDTH) begin : g_dpad
        assign wd_p = {{(PW - WIDTH) {1'b0}}, wr_word};
        assign wm_p = {{(PW - WIDTH) {1'b0}}, wr_mask};
      end else begin : g_dnopad
        assign wd_p = wr_word;
        assign wm_p = wr_mask;
      end

      wire [RW-1:0] wr_row = wa_p[PAW-1:TAW];
      wire [RW-1:0] rd_row = ra_p[PAW-1:TAW];

      genvar r, c;
      for (r = 0; r < ND; r = r + 1) begin : g_row
        localparam [RW-1:0] ROW = r;
        wire wen = wr_en_q && (wr_row == ROW);
        wire ren = rd_en_q && (rd_row == ROW);
        for (c = 0; c < NW; c = c + 1) begin : g_col
          pk_ram_tile_1r1w_mask #(
              .KIND(KIND),
              .TAW (TAW),
              .TW  (TW)
          ) u_tile (
              .clk  (clk),
              .wen  (wen),
              .waddr(wa_p[TAW-1:0]),
              .wdata(wd_p[c*TW+:TW]),
              .wmask(wm_p[c*TW+:TW]),
              .ren  (ren),
              .raddr(ra_p[TAW-1:0]),
              .rdata(rd_all[r*PW+c*TW+:TW])
          );
        end
      end

      always @(posedge clk) begin
        rd_valid_reg <= rd_en_q;
        if (rd_en_q) rd_row_reg <= rd_row;
      end

      // Output mux on the registered row select, into the output register.
      /* verilator lint_off UNUSEDSIGNAL */  // padding bits above WIDTH are dropped
      wire [PW-1:0] row_data = rd_all[rd_row_reg*PW+:PW];
      /* verilator lint_on UNUSEDSIGNAL */

      assign array_data  = row_data[WIDTH-1:0];
      assign array_valid = rd_valid_reg;
    end
  endgenerate

  // OUTPUT STAGE
  // With REQ_REG the read data leaves straight from the array stage, so the
  // output register is left out of that build.
  generate
    if (REQ_REG) begin : g_out_wire
      assign rd_data = array_data;
    end else begin : g_out_reg
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (array_valid) rd_data_reg <= array_data;
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

`ifndef SYNTHESIS
  // WIDTH random bits for undefined read data in simulation.
  function [WIDTH-1:0] sim_rand;
    input dummy;
    /* verilator lint_off UNUSEDSIGNAL */  // top bits of the buffer are spare
    reg [WIDTH+31:0] buf_r;
    /* verilator lint_on UNUSEDSIGNAL */
    integer i;
    begin
      buf_r = {(WIDTH + 32) {dummy}};
      for (i = 0; i < WIDTH; i = i + 32) buf_r = {buf_r[WIDTH-1:0], $random};
      sim_rand = buf_r[WIDTH-1:0];
    end
  endfunction
`endif

endmodule
