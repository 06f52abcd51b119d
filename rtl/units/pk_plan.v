// Port skeleton, body to be written.
`include "pk_defs.vh"

module pk_plan (
    input  wire  clk,
    input  wire  rst,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    input  wire  tb_cutoff,
    input  wire  tb_slip,
    input  wire  run_start,
    input  wire [255:0] cfg_profiles,
    input  wire [9:0] cfg_ovh_max,
    input  wire  pin_valid,
    output wire  pin_ready,
    input  wire [`PK_WORD_W-1:0] pin_offset,
    input  wire [`PK_GRANT_W-1:0] pin_words,
    input  wire [`PK_ALLOC_W-1:0] pin_alloc,
    input  wire [`PK_ONU_W-1:0] pin_onu,
    input  wire [`PK_PROF_W-1:0] pin_prof,
    input  wire  pin_last,
    input  wire  qw_valid,
    output wire  qw_ready,
    input  wire [`PK_WORD_W-1:0] qw_start,
    input  wire [`PK_GRANT_W-1:0] qw_words,
    input  wire  qw_last,
    input  wire  eqd_valid,
    output wire  eqd_ready,
    input  wire [`PK_ONU_W-1:0] eqd_onu,
    input  wire [`PK_EQD_W-1:0] eqd_value,
    output wire  cap_valid,
    output wire [`PK_WORD_W-1:0] cap_free_words,
    output wire [5:0] cap_obstacles,
    output wire [5:0] cap_pinned,
    input  wire  gnt_valid,
    input  wire [`PK_ONU_W-1:0] gnt_onu,
    input  wire [`PK_ALLOC_W-1:0] gnt_alloc,
    input  wire [`PK_GRANT_W-1:0] gnt_words,
    input  wire [`PK_PROF_W-1:0] gnt_prof,
    input  wire  gnt_first,
    input  wire  gnt_last,
    input  wire  dba_done,
    output wire  rec_valid,
    output wire [`PK_STREAM_W-1:0] rec_data,
    output wire  burst_valid,
    output wire [63:0] burst_data,
    output wire  map_open,
    output wire [`PK_TAG_W-1:0] map_tag,
    output wire [`PK_FRAME_W-1:0] map_frame,
    output wire  map_close,
    output wire  ev_pin_drop
);

  assign pin_ready = 0;
  assign qw_ready = 0;
  assign eqd_ready = 0;
  assign cap_valid = 0;
  assign cap_free_words = 0;
  assign cap_obstacles = 0;
  assign cap_pinned = 0;
  assign rec_valid = 0;
  assign rec_data = 0;
  assign burst_valid = 0;
  assign burst_data = 0;
  assign map_open = 0;
  assign map_tag = 0;
  assign map_frame = 0;
  assign map_close = 0;
  assign ev_pin_drop = 0;

endmodule
