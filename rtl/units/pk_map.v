// Port skeleton, body to be written.
`include "pk_defs.vh"

module pk_map (
    input  wire  clk,
    input  wire  rst,
    input  wire  sys_ready,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    input  wire [`PK_FCYC_W-1:0] tb_fcyc,
    input  wire [`PK_TAG_W-1:0] tb_l0_tag,
    input  wire [`PK_WORD_W-1:0] tb_l0_word,
    input  wire  tb_deadline,
    input  wire  tb_slip,
    input  wire [17:0] cfg_abort_lead,
    input  wire  map_open,
    input  wire [`PK_TAG_W-1:0] map_tag,
    input  wire [`PK_FRAME_W-1:0] map_frame,
    input  wire  map_close,
    input  wire  rec_valid,
    input  wire [`PK_STREAM_W-1:0] rec_data,
    input  wire  burst_valid,
    input  wire [63:0] burst_data,
    output wire  m_map_tvalid,
    input  wire  m_map_tready,
    output wire [`PK_STREAM_W-1:0] m_map_tdata,
    output wire  m_map_tlast,
    input  wire  ring_rd_en,
    input  wire [1:0] ring_rd_slot,
    input  wire [8:0] ring_rd_index,
    output wire [63:0] ring_rd_data,
    output wire [7:0] slot_state,
    output wire [11:0] slot_tag,
    output wire [39:0] slot_bursts,
    output wire  done_valid,
    output wire [`PK_TAG_W-1:0] done_tag,
    output wire  done_aborted,
    output wire  map_init_done,
    output wire  ev_sent,
    output wire  ev_abort,
    output wire  ev_deadline
);

  assign m_map_tvalid = 0;
  assign m_map_tdata = 0;
  assign m_map_tlast = 0;
  assign ring_rd_data = 0;
  assign slot_state = 0;
  assign slot_tag = 0;
  assign slot_bursts = 0;
  assign done_valid = 0;
  assign done_tag = 0;
  assign done_aborted = 0;
  assign map_init_done = 0;
  assign ev_sent = 0;
  assign ev_abort = 0;
  assign ev_deadline = 0;

endmodule
