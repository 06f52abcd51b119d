// Port skeleton, body to be written.
`include "pk_defs.vh"

module pk_tbase (
    input  wire  clk,
    input  wire  rst,
    input  wire  frame_strobe,
    input  wire  frame_strobe_lane,
    input  wire [`PK_FCYC_W-1:0] cfg_cutoff,
    input  wire [`PK_FCYC_W-1:0] cfg_deadline,
    input  wire  snap_req,
    output wire [`PK_FRAME_W-1:0] tb_frame,
    output wire [`PK_FCYC_W-1:0] tb_fcyc,
    output wire [1:0] tb_mod3,
    output wire [`PK_TAG_W-1:0] tb_l0_tag,
    output wire [`PK_WORD_W-1:0] tb_l0_word,
    output wire  tb_l1_valid,
    output wire [`PK_TAG_W-1:0] tb_l1_tag,
    output wire [`PK_WORD_W-1:0] tb_l1_word,
    output wire  tb_frame_start,
    output wire  tb_sf_start,
    output wire  tb_cutoff,
    output wire  tb_deadline,
    output wire  tb_locked,
    output wire  tb_slip,
    output wire  tb_missing,
    output wire [`PK_WORD_W-1:0] tb_snap_word,
    output wire [`PK_FCYC_W-1:0] tb_snap_fcyc
);

  assign tb_frame = 0;
  assign tb_fcyc = 0;
  assign tb_mod3 = 0;
  assign tb_l0_tag = 0;
  assign tb_l0_word = 0;
  assign tb_l1_valid = 0;
  assign tb_l1_tag = 0;
  assign tb_l1_word = 0;
  assign tb_frame_start = 0;
  assign tb_sf_start = 0;
  assign tb_cutoff = 0;
  assign tb_deadline = 0;
  assign tb_locked = 0;
  assign tb_slip = 0;
  assign tb_missing = 0;
  assign tb_snap_word = 0;
  assign tb_snap_fcyc = 0;

endmodule
