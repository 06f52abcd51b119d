// Assertions on pk_plan, bound into every instance.
`include "pk_defs.vh"

module pk_plan_chk (
    input logic        clk,
    input logic        rst,
    input logic        run_start,
    input logic        run_cutoff,
    input logic        cutoff_drop,
    input logic [ 1:0] pend_reg,
    input logic [ 3:0] state_reg,
    input logic        gnt_valid,
    input logic        gnt_first,
    input logic        gnt_last,
    input logic        eqd_valid,
    input logic        eqd_ready,
    input logic        map_open,
    input logic        map_close,
    input logic        rec_valid,
    input logic [63:0] rec_data,
    input logic        burst_valid,
    input logic [`PK_BURST_W-1:0] burst_data,
    input logic        obs_push,
    input logic        obs_in_ready,
    input logic        grp_push,
    input logic        grp_in_ready,
    input logic        gf_push,
    input logic        gf_in_ready,
    input logic        qw_valid,
    input logic        qw_ready,
    input logic        qw_room
);

  localparam int FRAME = `PK_FRAME_WORDS;

  logic        in_group;
  logic        in_map;
  logic [ 3:0] eqd_taken;
  logic [17:0] last_end;

  wire  [ 3:0] rtype = rec_data[`PK_REC_TYPE];
  wire  [16:0] rstart = rec_data[`PK_REC_START];
  wire  [16:0] rlen = rec_data[`PK_REC_LEN];
  wire         is_burst = rec_valid && (rtype == `PK_RT_BURST);
  wire         is_grant = rec_valid && (rtype == `PK_RT_GRANT || rtype == `PK_RT_PINNED);
  wire         is_window = rec_valid && (rtype == `PK_RT_RANGING || rtype == `PK_RT_DISCOVERY);
  wire  [ 1:0] bkind = burst_data[`PK_BD_KIND];
  wire         win_desc = burst_valid && bkind[1];

  always_ff @(posedge clk) begin
    if (rst) begin
      in_group  <= 1'b0;
      in_map    <= 1'b0;
      eqd_taken <= '0;
      last_end  <= '0;
    end else begin
      if (gnt_valid) in_group <= !gnt_last;
      if (map_open) begin
        in_map    <= 1'b1;
        eqd_taken <= (eqd_valid && eqd_ready) ? 4'd1 : 4'd0;
        last_end  <= '0;
      end else if (eqd_valid && eqd_ready) begin
        eqd_taken <= eqd_taken + 1'b1;
      end
      if (map_close) in_map <= 1'b0;
      if (is_burst || is_window) last_end <= 18'(rstart) + 18'(rlen);
    end
  end

  // RUN PROTOCOL
  a_run_idle: assert property (@(posedge clk) disable iff (rst) run_start |-> state_reg == 4'd0);
  a_gnt_first: assert property (@(posedge clk) disable iff (rst)
      gnt_valid && !in_group |-> gnt_first);
  a_gnt_inner: assert property (@(posedge clk) disable iff (rst)
      gnt_valid && in_group |-> !gnt_first);
  a_eqd_limit: assert property (@(posedge clk) disable iff (rst)
      eqd_valid && eqd_ready && !map_open |-> eqd_taken < `PK_MAX_EQD_UPD);
  a_qw_room: assert property (@(posedge clk) disable iff (rst) qw_valid && qw_ready |-> qw_room);

  // RECORDS
  a_rec_in_map: assert property (@(posedge clk) disable iff (rst) rec_valid |-> in_map);
  a_burst_in_map: assert property (@(posedge clk) disable iff (rst) burst_valid |-> in_map);
  a_frame_end: assert property (@(posedge clk) disable iff (rst)
      (is_burst || is_grant) |-> 18'(rstart) + 18'(rlen) <= 18'(FRAME));
  a_len_nonzero: assert property (@(posedge clk) disable iff (rst)
      (is_burst || is_grant) |-> rlen != 0);
  a_time_order: assert property (@(posedge clk) disable iff (rst)
      (is_burst || is_window) |-> 18'(rstart) >= last_end);

  // WINDOWS
  a_window_in_frame: assert property (@(posedge clk) disable iff (rst)
      is_window |-> 18'(rstart) + 18'(rlen) <= 18'(FRAME) && rlen != 0);
  a_window_desc: assert property (@(posedge clk) disable iff (rst)
      win_desc |-> burst_data[`PK_BD_PROF] == '0 && burst_data[`PK_BD_COUNT] == '0);
  a_window_strobe: assert property (@(posedge clk) disable iff (rst)
      win_desc |-> burst_data[`PK_BD_CLOSE] != `PK_BD_NONE || burst_data[`PK_BD_OPEN] != `PK_BD_NONE);
  a_burst_strobes: assert property (@(posedge clk) disable iff (rst)
      burst_valid && !bkind[1] |-> burst_data[`PK_BD_RESET] != `PK_BD_NONE &&
      burst_data[`PK_BD_OPEN] != `PK_BD_NONE && burst_data[`PK_BD_CLOSE] != `PK_BD_NONE &&
      burst_data[`PK_BD_COUNT] != '0);

  // CUTOFFS
  // pk_rpt starts or drops only a cutoff it has seen, and keeps one at most.
  a_cut_started: assert property (@(posedge clk) disable iff (rst)
      run_cutoff |-> pend_reg != 2'd0);
  a_cut_dropped: assert property (@(posedge clk) disable iff (rst)
      cutoff_drop |-> pend_reg == 2'd2);
  a_cut_pending: assert property (@(posedge clk) disable iff (rst) pend_reg != 2'd3);

  // FIFOS
  a_obs_fifo: assert property (@(posedge clk) disable iff (rst) obs_push |-> obs_in_ready);
  a_grp_fifo: assert property (@(posedge clk) disable iff (rst) grp_push |-> grp_in_ready);
  a_gnt_fifo: assert property (@(posedge clk) disable iff (rst) gf_push |-> gf_in_ready);


  // COVERAGE
  c_plan_window: cover property (@(posedge clk) disable iff (rst) is_window);
  c_plan_eqd_full: cover property (@(posedge clk) disable iff (rst)
      in_map && eqd_taken == 4'(`PK_MAX_EQD_UPD));

endmodule

bind pk_plan pk_plan_chk u_pk_plan_chk (
    .clk(clk),
    .rst(rst),
    .run_start(run_start),
    .run_cutoff(run_cutoff),
    .cutoff_drop(cutoff_drop),
    .pend_reg(pend_reg),
    .state_reg(state_reg),
    .gnt_valid(gnt_valid),
    .gnt_first(gnt_first),
    .gnt_last(gnt_last),
    .eqd_valid(eqd_valid),
    .eqd_ready(eqd_ready),
    .map_open(map_open),
    .map_close(map_close),
    .rec_valid(rec_valid),
    .rec_data(rec_data),
    .burst_valid(burst_valid),
    .burst_data(burst_data),
    .obs_push(obs_push),
    .obs_in_ready(obs_in_ready),
    .grp_push(grp_push),
    .grp_in_ready(grp_in_ready),
    .gf_push(gnt_valid && gnt_nonzero),
    .gf_in_ready(gf_in_ready),
    .qw_valid(qw_valid),
    .qw_ready(qw_ready),
    .qw_room(u_obs.qw_room)
);
