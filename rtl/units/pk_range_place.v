// Ranging and discovery window geometry and its placement in the frame, per kind.
`include "pk_defs.vh"

module pk_range_place (
    input  wire                    clk,
    input  wire [   `PK_EQD_W-1:0] cfg_eqd_max,
    input  wire [            15:0] cfg_resp_time,
    input  wire [  `PK_WORD_W-1:0] cfg_qw_allow,
    input  wire [  `PK_WORD_W-1:0] cfg_disc_spread,
    input  wire [             7:0] cfg_guard,
    input  wire [             7:0] cfg_preamble,
    input  wire [             7:0] cfg_delim,
    output wire [            10:0] blen,
    output wire [            19:0] rconst,
    output wire [             1:0] place_fits,
    output wire [             1:0] place_two,
    output wire [             1:0] place_gin2,
    output wire [             1:0] place_end2,
    output wire [2*`PK_WORD_W-1:0] place_w,
    output wire [2*`PK_WORD_W-1:0] place_gword,
    output wire [2*`PK_WORD_W-1:0] place_eword,
    output wire [            39:0] place_len,
    output wire [            39:0] place_k1
);

  localparam WW = `PK_WORD_W;
  localparam [19:0] FRAME = `PK_FRAME_WORDS;
  localparam [7:0] PAYLOAD = 8'd8;  // words after the delimiter of a window answer

  // GEOMETRY
  // Recomputed every cycle from the active values, which change only at a swap,
  // so the pipeline has long settled when a cutoff uses it.
  reg  [  17:0] ew_reg;  // EQD_MAX in whole words, rounded up
  reg  [  10:0] blen_reg;  // answer burst of profile 0
  reg  [   8:0] gp_reg;
  reg  [  18:0] ewr_reg;
  reg  [  17:0] bs_reg;
  reg  [  18:0] egp_reg;
  reg  [  19:0] len_r_reg;
  reg  [  19:0] len_d_reg;
  reg  [  19:0] rconst_reg;  // grant delimiter plus response time, from the window start
  reg  [  17:0] qw2_reg;
  reg           fit1_r_reg;
  reg           fit2_r_reg;
  reg           fit1_d_reg;
  reg           fit2_d_reg;
  reg  [WW-1:0] w1_r_reg;
  reg  [WW-1:0] w1_d_reg;
  reg  [WW-1:0] w2_reg;

  wire [  22:0] eqd_round = {1'b0, cfg_eqd_max} + 23'd31;

  always @(posedge clk) begin
    ew_reg     <= eqd_round[22:5];
    gp_reg     <= {1'b0, cfg_guard} + {1'b0, cfg_preamble};
    blen_reg   <= {3'd0, cfg_guard} + {3'd0, cfg_preamble} + {3'd0, cfg_delim} + {3'd0, PAYLOAD};
    ewr_reg    <= {1'b0, ew_reg} + {3'd0, cfg_resp_time};
    bs_reg     <= {7'd0, blen_reg} + {1'b0, cfg_disc_spread};
    egp_reg    <= {1'b0, ew_reg} + {10'd0, gp_reg};
    len_r_reg  <= {1'b0, ewr_reg} + {9'd0, blen_reg};
    len_d_reg  <= {1'b0, ewr_reg} + {2'd0, bs_reg};
    rconst_reg <= {1'b0, egp_reg} + {4'd0, cfg_resp_time};
    qw2_reg    <= {cfg_qw_allow, 1'b0};
    fit1_r_reg <= (len_r_reg <= {3'd0, cfg_qw_allow}) && (len_r_reg <= FRAME);
    fit1_d_reg <= (len_d_reg <= {3'd0, cfg_qw_allow}) && (len_d_reg <= FRAME);
    fit2_r_reg <= (len_r_reg <= {2'd0, qw2_reg}) && (len_r_reg <= FRAME);
    fit2_d_reg <= (len_d_reg <= {2'd0, qw2_reg}) && (len_d_reg <= FRAME);
    w1_r_reg   <= FRAME[WW-1:0] - len_r_reg[WW-1:0];
    w1_d_reg   <= FRAME[WW-1:0] - len_d_reg[WW-1:0];
    w2_reg     <= FRAME[WW-1:0] - cfg_qw_allow;
  end

  // PLACEMENT PER KIND
  // Kind 0 is ranging and kind 1 discovery. Each carry chain has its own stage.
  // A grant that would cross the end of frame T moves the window later, so the
  // grant starts at word 0 of the next frame, because no grant may straddle a
  // frame.
  genvar kind;
  generate
    for (kind = 0; kind < 2; kind = kind + 1) begin : g_place
      wire [19:0] len = (kind == 0) ? len_r_reg : len_d_reg;
      wire fit1 = (kind == 0) ? fit1_r_reg : fit1_d_reg;
      wire fit2 = (kind == 0) ? fit2_r_reg : fit2_d_reg;
      wire [WW-1:0] w1 = (kind == 0) ? w1_r_reg : w1_d_reg;

      reg [19:0] a_len_reg;
      reg [19:0] a_len_m1_reg;
      reg [19:0] a_ewb_reg;
      reg [19:0] a_p2alt_reg;
      reg b_p2alt_ok_reg;
      reg [WW-1:0] b_ealt_reg;
      reg [WW-1:0] b_walt_reg;
      reg [19:0] b_gb_reg;
      reg c_straddle_reg;
      reg c_p2alt_ok_reg;
      reg [WW-1:0] c_ealt_reg;
      reg [WW-1:0] c_walt_reg;
      reg [WW-1:0] a_w_reg;
      reg a_fits_reg;
      reg a_two_reg;
      reg [19:0] b_len_reg;
      reg [WW-1:0] b_w_reg;
      reg [19:0] b_g_reg;
      reg [19:0] b_e_reg;
      reg [19:0] b_k1_reg;
      reg b_fits_reg;
      reg b_two_reg;
      reg [19:0] c_len_reg;
      reg [WW-1:0] c_w_reg;
      reg [19:0] c_k1_reg;
      reg c_fits_reg;
      reg c_two_reg;
      reg c_gin2_reg;
      reg c_end2_reg;
      reg [WW-1:0] c_g_reg;
      reg [WW-1:0] c_gsub_reg;
      reg [WW-1:0] c_e_reg;
      reg [WW-1:0] c_esub_reg;

      always @(posedge clk) begin
        a_len_reg      <= len;
        a_len_m1_reg   <= len - 1'b1;
        a_ewb_reg      <= {2'd0, ew_reg} + {9'd0, blen_reg};
        a_p2alt_reg    <= len - {2'd0, ew_reg};
        a_w_reg        <= fit1 ? w1 : w2_reg;
        a_fits_reg     <= fit1 || fit2;
        a_two_reg      <= !fit1;

        b_len_reg      <= a_len_reg;
        b_w_reg        <= a_w_reg;
        b_g_reg        <= {3'd0, a_w_reg} + {2'd0, ew_reg};
        b_e_reg        <= {3'd0, a_w_reg} + a_len_m1_reg;
        b_k1_reg       <= FRAME - {3'd0, a_w_reg};
        b_fits_reg     <= a_fits_reg;
        b_two_reg      <= a_two_reg;
        b_gb_reg       <= {3'd0, a_w_reg} + a_ewb_reg;
        b_p2alt_ok_reg <= a_p2alt_reg <= {3'd0, cfg_qw_allow};
        b_ealt_reg     <= a_len_m1_reg[WW-1:0] - ew_reg[WW-1:0];
        b_walt_reg     <= FRAME[WW-1:0] - ew_reg[WW-1:0];

        c_len_reg      <= b_len_reg;
        c_w_reg        <= b_w_reg;
        c_k1_reg       <= b_k1_reg;
        c_fits_reg     <= b_fits_reg;
        c_two_reg      <= b_two_reg;
        c_gin2_reg     <= b_g_reg >= FRAME;
        c_end2_reg     <= b_e_reg >= FRAME;
        c_g_reg        <= b_g_reg[WW-1:0];
        c_gsub_reg     <= b_g_reg[WW-1:0] - FRAME[WW-1:0];
        c_e_reg        <= b_e_reg[WW-1:0];
        c_esub_reg     <= b_e_reg[WW-1:0] - FRAME[WW-1:0];
        c_straddle_reg <= (b_g_reg < FRAME) && (b_gb_reg > FRAME);
        c_p2alt_ok_reg <= b_p2alt_ok_reg;
        c_ealt_reg     <= b_ealt_reg;
        c_walt_reg     <= b_walt_reg;
      end

      assign place_fits[kind] = c_fits_reg && (!c_straddle_reg || c_p2alt_ok_reg);
      assign place_two[kind] = c_two_reg;
      assign place_gin2[kind] = c_gin2_reg || c_straddle_reg;
      assign place_end2[kind] = c_end2_reg || c_straddle_reg;
      assign place_w[kind*WW+:WW] = c_straddle_reg ? c_walt_reg : c_w_reg;
      assign place_gword[kind*WW+:WW] = c_straddle_reg ? {WW{1'b0}} :
          (c_gin2_reg ? c_gsub_reg : c_g_reg);
      assign place_eword[kind*WW+:WW] = c_straddle_reg ? c_ealt_reg :
          (c_end2_reg ? c_esub_reg : c_e_reg);
      assign place_len[kind*20+:20] = c_len_reg;
      assign place_k1[kind*20+:20] = c_straddle_reg ? {2'd0, ew_reg} : c_k1_reg;
    end
  endgenerate

  assign blen   = blen_reg;
  assign rconst = rconst_reg;

  wire unused_bits = ^eqd_round[4:0];

endmodule
