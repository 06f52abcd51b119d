// Assertions on pk_map, bound into every instance.
`include "pk_defs.vh"

module pk_map_chk (
    input logic        clk,
    input logic        rst,
    input logic        sys_ready,
    input logic [31:0] tb_frame,
    input logic        m_map_tvalid,
    input logic        m_map_tready,
    input logic [63:0] m_map_tdata,
    input logic        m_map_tlast,
    input logic        map_open,
    input logic [ 1:0] open_slot,
    input logic [31:0] map_frame,
    input logic [ 3:0] queued,
    input logic [ 2:0] q_count,
    input logic        rec_valid,
    input logic        burst_valid,
    input logic [ 1:0] wr_slot,
    input logic [10:0] wr_rec,
    input logic [ 9:0] wr_burst,
    input logic [ 2:0] ser_state,
    input logic [ 1:0] ser_slot,
    input logic [ 3:0] closed,
    input logic [ 8:0] rd_row,
    input logic [ 1:0] rd_slot,
    input logic        rd_issue,
    input logic        rec_row_write,
    input logic        burst_row_write,
    input logic        done_valid,
    input logic        ring_rd_en,
    input logic [ 8:0] ring_rd_index,
    input logic [39:0] slot_bursts,
    input logic [ 7:0] slot_state,
    input logic [ 7:0] slot_state_int,
    input logic [11:0] slot_tag,
    input logic [ 1:0] ring_rd_slot,
    input logic        stat_ring_rd_en,
    input logic [ 1:0] stat_ring_rd_slot,
    input logic        stat_ring_rd_gnt
);

  localparam logic [2:0] T_IDLE = 3'd0;
  localparam logic [2:0] T_HDR = 3'd1;
  localparam logic [2:0] T_BODY = 3'd2;

  // MAP STREAM
  a_hold: assert property (@(posedge clk) disable iff (rst)
      m_map_tvalid && !m_map_tready |=>
      m_map_tvalid && $stable(m_map_tdata) && $stable(m_map_tlast));
  a_not_ready: assert property (@(posedge clk) disable iff (rst) !sys_ready |-> !m_map_tvalid);
  a_last_trailer: assert property (@(posedge clk) disable iff (rst)
      m_map_tvalid && m_map_tlast |-> m_map_tdata[`PK_REC_TYPE] == `PK_RT_TRAILER);

  // RING
  a_open_free: assert property (@(posedge clk) disable iff (rst) map_open |-> !queued[open_slot]);
  a_queue_room: assert property (@(posedge clk) disable iff (rst) map_open |-> q_count < 3'd4);
  a_write_open: assert property (@(posedge clk) disable iff (rst)
      rec_valid || burst_valid |-> !closed[wr_slot]);
  a_row_write_open: assert property (@(posedge clk) disable iff (rst)
      rec_row_write || burst_row_write |-> !closed[wr_slot]);
  a_rec_room: assert property (@(posedge clk) disable iff (rst) rec_valid |-> wr_rec < 11'd1024);
  a_burst_room: assert property (@(posedge clk) disable iff (rst)
      burst_valid |-> wr_burst < 10'd512);

  // Reads of a delivered slot stay within its bursts.
  a_ring_index: assert property (@(posedge clk) disable iff (rst)
      ring_rd_en && slot_state[2*ring_rd_slot+:2] == 2'd2 |->
      10'(ring_rd_index) < slot_bursts[10*ring_rd_slot+:10]);
  a_stat_gnt: assert property (@(posedge clk) disable iff (rst)
      stat_ring_rd_gnt |-> stat_ring_rd_en && !rd_issue);
  a_stat_served: assert property (@(posedge clk) disable iff (rst)
      stat_ring_rd_en && !rd_issue && !(rec_row_write && wr_slot == stat_ring_rd_slot) |->
      stat_ring_rd_gnt);
  a_rd_map: assert property (@(posedge clk) disable iff (rst)
      rd_issue |-> ser_state == T_IDLE || ser_state == T_HDR || ser_state == T_BODY);
  a_rd_start: assert property (@(posedge clk) disable iff (rst)
      rd_issue && ser_state == T_IDLE |-> rd_row == 9'd0);

  // One access a cycle on each macro, and the reader never passes the writer.
  a_rec_one_port: assert property (@(posedge clk) disable iff (rst)
      rec_row_write && (rd_issue || stat_ring_rd_gnt) |->
      wr_slot != (rd_issue ? rd_slot : stat_ring_rd_slot));
  a_burst_one_port: assert property (@(posedge clk) disable iff (rst)
      burst_row_write && ring_rd_en |-> wr_slot != ring_rd_slot);
  a_rd_written: assert property (@(posedge clk) disable iff (rst)
      rd_issue && !closed[rd_slot] |-> wr_slot == rd_slot && 11'(rd_row) < (wr_rec >> 2));

  // SLOT RELEASE
  // A stale slot keeps its 3-bit tag and could be taken for the frame eight
  // later. Counted in full from its open, a slot out of the send queue must be
  // freed one cycle after its frame is two or more behind, however far the
  // frame number has run, and from three behind the burst receiver must see it
  // empty even while its map is queued.
  logic [31:0] slot_frame[4];
  logic [3:0] free_due;
  logic [3:0] hide_due;
  logic [3:0] slot_empty;
  logic [3:0] slot_shown;
  logic [3:0] opened;

  always_ff @(posedge clk) begin
    if (map_open) slot_frame[open_slot] <= map_frame;
    for (int s = 0; s < 4; s++) opened[s] <= map_open && open_slot == 2'(s);
  end

  for (genvar s = 0; s < 4; s++) begin : g_release
    wire [31:0] behind = tb_frame - slot_frame[s];
    assign slot_empty[s] = slot_state_int[2*s+:2] == 2'd0;
    assign slot_shown[s] = slot_state[2*s+:2] != 2'd0;
    assign free_due[s] = !slot_empty[s] && !queued[s] && $signed(behind) >= 2 &&
        !(map_open && open_slot == 2'(s));
    assign hide_due[s] = !slot_empty[s] && !opened[s] && $signed(behind) >= 3;
  end

  a_slot_freed: assert property (@(posedge clk) disable iff (rst)
      free_due != 4'd0 |=> (slot_empty & $past(free_due)) == $past(free_due));
  a_slot_hidden: assert property (@(posedge clk) disable iff (rst) (hide_due & slot_shown) == 4'd0);


  // COVERAGE
  c_map_stall: cover property (@(posedge clk) disable iff (rst) m_map_tvalid && !m_map_tready);
  c_map_abort: cover property (@(posedge clk) disable iff (rst)
      m_map_tvalid && m_map_tready && m_map_tlast && m_map_tdata[59]);

endmodule

bind pk_map pk_map_chk u_pk_map_chk (
    .clk(clk),
    .rst(rst),
    .sys_ready(sys_ready),
    .tb_frame(tb_frame),
    .m_map_tvalid(m_map_tvalid),
    .m_map_tready(m_map_tready),
    .m_map_tdata(m_map_tdata),
    .m_map_tlast(m_map_tlast),
    .map_open(map_open),
    .open_slot(open_slot),
    .map_frame(map_frame),
    .queued(queued_reg),
    .q_count(q_count_reg),
    .rec_valid(rec_valid),
    .burst_valid(burst_valid),
    .wr_slot(wr_slot_reg),
    .wr_rec(wr_rec_reg),
    .wr_burst(wr_burst_reg),
    .ser_state(ser_state_reg),
    .ser_slot(ser_slot_reg),
    .closed(closed_reg),
    .rd_row(rd_row_reg),
    .rd_slot(rd_slot),
    .rd_issue(rd_issue),
    .rec_row_write(rec_row_write),
    .burst_row_write(burst_row_write),
    .done_valid(done_valid),
    .ring_rd_en(ring_rd_en),
    .ring_rd_index(ring_rd_index),
    .slot_bursts(slot_bursts),
    .slot_state(slot_state),
    .slot_state_int({state_reg[3], state_reg[2], state_reg[1], state_reg[0]}),
    .slot_tag(slot_tag),
    .ring_rd_slot(ring_rd_slot),
    .stat_ring_rd_en(stat_ring_rd_en),
    .stat_ring_rd_slot(stat_ring_rd_slot),
    .stat_ring_rd_gnt(stat_ring_rd_gnt)
);
