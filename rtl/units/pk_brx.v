// Port skeleton, body to be written.
`include "pk_defs.vh"

module pk_brx (
    input  wire  clk,
    input  wire  rst,
    input  wire [`PK_TAG_W-1:0] tb_l0_tag,
    input  wire [`PK_WORD_W-1:0] tb_l0_word,
    input  wire  tb_l1_valid,
    input  wire [`PK_TAG_W-1:0] tb_l1_tag,
    input  wire [`PK_WORD_W-1:0] tb_l1_word,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    input  wire  tb_slip,
    input  wire [7:0] slot_state,
    input  wire [11:0] slot_tag,
    input  wire [39:0] slot_bursts,
    output wire  ring_rd_en,
    output wire [1:0] ring_rd_slot,
    output wire [8:0] ring_rd_index,
    input  wire [63:0] ring_rd_data,
    output wire  brx_reset,
    output wire  brx_reset_lane,
    output wire [`PK_PROF_W-1:0] brx_profile,
    output wire  brx_lock_open,
    output wire  brx_lock_open_lane,
    output wire  brx_lock_close,
    output wire  brx_lock_close_lane,
    output wire  ev_late
);

  assign ring_rd_en = 0;
  assign ring_rd_slot = 0;
  assign ring_rd_index = 0;
  assign brx_reset = 0;
  assign brx_reset_lane = 0;
  assign brx_profile = 0;
  assign brx_lock_open = 0;
  assign brx_lock_open_lane = 0;
  assign brx_lock_close = 0;
  assign brx_lock_close_lane = 0;
  assign ev_late = 0;

endmodule
