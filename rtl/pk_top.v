// Top level of the upstream burst scheduler.
`include "pk_defs.vh"

module pk_top #(
    parameter NOTICE_EN = 1,
    parameter STAT_EN   = 1,
    parameter ROGUE_EN  = 1
) (
    input wire clk,
    input wire rst,
    input wire s_axil_aclk,
    input wire s_axil_aresetn,
    input wire [`PK_AXIL_AW-1:0] s_axil_awaddr,
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`PK_AXIL_DW-1:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [`PK_AXIL_AW-1:0] s_axil_araddr,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [`PK_AXIL_DW-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire irq,
    input wire s_rpt_tvalid,
    output wire s_rpt_tready,
    input wire [`PK_STREAM_W-1:0] s_rpt_tdata,
    input wire s_ntc_tvalid,
    output wire s_ntc_tready,
    input wire [`PK_STREAM_W-1:0] s_ntc_tdata,
    output wire m_map_tvalid,
    input wire m_map_tready,
    output wire [`PK_STREAM_W-1:0] m_map_tdata,
    output wire m_map_tlast,
    input wire frame_strobe,
    input wire frame_strobe_lane,
    input wire phy_meas_valid,
    input wire [`PK_WORD_W-1:0] phy_meas_word,
    input wire [4:0] phy_meas_bit,
    input wire phy_meas_lane,
    input wire [1:0] phy_energy,
    output wire brx_reset,
    output wire brx_reset_lane,
    output wire [`PK_PROF_W-1:0] brx_profile,
    output wire brx_lock_open,
    output wire brx_lock_open_lane,
    output wire brx_lock_close,
    output wire brx_lock_close_lane
);

  // INTERNAL NETS
  wire sys_ready;
  wire snap_req;
  wire [`PK_FCYC_W-1:0] cfg_cutoff;
  wire [`PK_FCYC_W-1:0] cfg_deadline;
  wire [7:0] run_poll_period;
  wire [15:0] run_poll_words;
  wire [7:0] run_poll_limit;
  wire [7:0] run_stale_frames;
  wire [`PK_WORD_W-1:0] cfg_qw_allow;
  wire [17:0] cfg_abort_lead;
  wire [`PK_EQD_W-1:0] cfg_eqd_max;
  wire [15:0] cfg_resp_time;
  wire [`PK_PRF_W-1:0] cfg_prof0;
  wire [255:0] run_profiles;
  wire [9:0] run_ovh_max;
  wire [2047:0] cfg_pinned;
  wire [159:0] cfg_pin_order;
  wire [5:0] cfg_pin_count;
  wire cfg_swap;
  wire cfg_bank;
  wire rpt_run_bank;
  wire rpt_bank_hold;
  wire [`PK_NUM_ONU-1:0] rpt_run_grant_en;
  wire cfg_swap_wait;
  wire cfg_swap_wait_next;
  wire [`PK_FCYC_W-1:0] cfg_cutoff_new;
  wire [`PK_NUM_ONU-1:0] cfg_onu_changed;
  wire [`PK_NUM_ONU-1:0] cfg_block_moved;
  wire moved_wr_en;
  wire [`PK_ALLOC_W:0] moved_wr_addr;
  wire moved_wr_data;
  wire rpt_sla_rd_gnt;
  wire sla_rd_valid_dba;
  wire sla_rd_valid_rpt;
  wire [127:0] sla_rd_data;
  wire range_onu_rd_gnt;
  wire onu_rd_valid_dba;
  wire onu_rd_valid_range;
  wire [63:0] onu_rd_data;
  wire dbg_req;
  wire dbg_sel;
  wire [`PK_ALLOC_W-1:0] dbg_addr;
  wire [`PK_FRAME_W-1:0] tb_frame;
  wire [`PK_FCYC_W-1:0] tb_fcyc;
  wire [1:0] tb_mod3;
  wire [`PK_TAG_W-1:0] tb_l0_tag;
  wire [`PK_WORD_W-1:0] tb_l0_word;
  wire tb_l1_valid;
  wire [`PK_TAG_W-1:0] tb_l1_tag;
  wire [`PK_WORD_W-1:0] tb_l1_word;
  wire tb_frame_start;
  wire tb_sf_start;
  wire tb_cutoff;
  wire tb_cutoff_soon;
  wire tb_cutoff_taken;
  wire tb_deadline;
  wire tb_locked;
  wire tb_slip;
  wire tb_missing;
  wire tb_realign;
  wire tb_realign_lane;
  wire [`PK_TAG_W-1:0] tb_align_tag;
  wire tb_realign_soon;
  wire tb_realign_lane_soon;
  wire [`PK_TAG_W-1:0] tb_align_tag_soon;
  wire tb_slip_soon;
  wire tb_fly_two;
  wire [`PK_TAG_W-1:0] tb_fly_last_tag;
  wire [`PK_WORD_W-1:0] tb_fly_last_word;
  wire [`PK_WORD_W-1:0] tb_snap_word;
  wire [`PK_FCYC_W-1:0] tb_snap_fcyc;
  wire rpt_sla_rd_en;
  wire [`PK_ALLOC_W-1:0] rpt_sla_rd_addr;
  wire rpt_op_valid;
  wire [`PK_ALLOC_W-1:0] rpt_op_addr;
  wire [`PK_OP_W-1:0] rpt_op_code;
  wire [63:0] rpt_op_arg;
  wire rpt_drained;
  wire rpt_run_cutoff;
  wire rpt_cutoff_drop;
  wire [`PK_FRAME_W-1:0] rpt_run_frame;
  wire [1:0] rpt_run_mod3;
  wire plan_idle;
  wire rpt_init_done;
  wire ev_rpt_accepted;
  wire [`PK_DROP_N-1:0] ev_rpt_drop;
  wire ctx_init_done;
  wire rpt_op_ready;
  wire [127:0] ctx_dba_rd_data;
  wire range_ctx_ready;
  wire range_ctx_rvalid;
  wire [63:0] range_ctx_rdata;
  wire dbg_ack;
  wire [127:0] dbg_rdata;
  wire dba_init_done;
  wire dba_sla_rd_en;
  wire [`PK_ALLOC_W-1:0] dba_sla_rd_addr;
  wire dba_onu_rd_en;
  wire [`PK_ONU_W-1:0] dba_onu_rd_addr;
  wire dba_ctx_active;
  wire dba_ctx_gap;
  wire dba_ctx_rd_en;
  wire [`PK_ALLOC_W-1:0] dba_ctx_rd_addr;
  wire dba_ctx_wr_en;
  wire [`PK_ALLOC_W-1:0] dba_ctx_wr_addr;
  wire [127:0] dba_ctx_wr_data;
  wire gnt_valid;
  wire [`PK_ONU_W-1:0] gnt_onu;
  wire [`PK_ALLOC_W-1:0] gnt_alloc;
  wire [`PK_GRANT_W-1:0] gnt_words;
  wire [`PK_PROF_W-1:0] gnt_prof;
  wire gnt_first;
  wire gnt_last;
  wire dba_busy;
  wire dba_done;
  wire ev_stale;
  wire ev_cut;
  wire plan_pin_ready;
  wire plan_qw_ready;
  wire plan_eqd_ready;
  wire cap_valid;
  wire [`PK_WORD_W-1:0] cap_free_words;
  wire [5:0] cap_obstacles;
  wire [5:0] cap_pinned;
  wire rec_valid;
  wire [`PK_STREAM_W-1:0] rec_data;
  wire burst_valid;
  wire [`PK_BURST_W-1:0] burst_data;
  wire map_open;
  wire [`PK_TAG_W-1:0] map_tag;
  wire [`PK_FRAME_W-1:0] map_frame;
  wire map_close;
  wire ev_pin_drop;
  wire [`PK_BURST_W-1:0] ring_rd_data;
  wire [7:0] slot_state;
  wire [11:0] slot_tag;
  wire [39:0] slot_bursts;
  wire done_valid;
  wire [`PK_TAG_W-1:0] done_tag;
  wire done_aborted;
  wire map_init_done;
  wire ev_map_sent;
  wire ev_map_abort;
  wire ev_deadline;
  wire ring_rd_en;
  wire [1:0] ring_rd_slot;
  wire [8:0] ring_rd_index;
  wire ev_brx_late;
  wire range_init_done;
  wire range_onu_rd_en;
  wire [`PK_ONU_W-1:0] range_onu_rd_addr;
  wire range_ctx_valid;
  wire [`PK_ONU_W-1:0] range_ctx_addr;
  wire [`PK_OP_W-1:0] range_ctx_code;
  wire [63:0] range_ctx_arg;
  wire [`PK_NUM_ONU-1:0] onu_active;
  wire [`PK_NUM_ONU-1:0] grant_en;
  wire range_swap_busy;
  wire range_eqd_valid;
  wire [`PK_ONU_W-1:0] range_eqd_onu;
  wire [`PK_EQD_W-1:0] range_eqd_value;

  // NOTICE
  wire notice_init_done;
  wire ntc_pin_valid;
  wire [`PK_WORD_W-1:0] ntc_pin_offset;
  wire [`PK_GRANT_W-1:0] ntc_pin_words;
  wire [`PK_ALLOC_W-1:0] ntc_pin_alloc;
  wire [`PK_ONU_W-1:0] ntc_pin_onu;
  wire [`PK_PROF_W-1:0] ntc_pin_prof;
  wire ntc_pin_last;
  wire ev_ntc_accepted;
  wire [`PK_NTC_MISS_N-1:0] ev_ntc_miss;
  wire [255:0] cfg_pin_onu;
  wire [63:0] cfg_pin_prof;
  wire pin_kept_valid;
  wire [`PK_ALLOC_W-1:0] pin_kept_alloc;
  wire [`PK_GRANT_W-1:0] pin_kept_words;


  generate
    if (NOTICE_EN) begin : g_notice
      pk_notice u_notice (
          .clk(clk),
          .rst(rst),
          .sys_ready(sys_ready),
          .notice_init_done(notice_init_done),
          .s_ntc_tvalid(s_ntc_tvalid),
          .s_ntc_tready(s_ntc_tready),
          .s_ntc_tdata(s_ntc_tdata),
          .tb_frame(tb_frame),
          .tb_cutoff(tb_cutoff),
          .tb_cutoff_soon(tb_cutoff_soon),
          .tb_cutoff_taken(tb_cutoff_taken),
          .cutoff_drop(rpt_cutoff_drop),
          .cfg_pinned(cfg_pinned),
          .cfg_pin_order(cfg_pin_order),
          .cfg_pin_onu(cfg_pin_onu),
          .cfg_pin_prof(cfg_pin_prof),
          .grant_en(grant_en),
          .pin_valid(ntc_pin_valid),
          .pin_ready(plan_pin_ready),
          .pin_offset(ntc_pin_offset),
          .pin_words(ntc_pin_words),
          .pin_alloc(ntc_pin_alloc),
          .pin_onu(ntc_pin_onu),
          .pin_prof(ntc_pin_prof),
          .pin_last(ntc_pin_last),
          .ev_ntc_accepted(ev_ntc_accepted),
          .ev_ntc_miss(ev_ntc_miss)
      );
    end else begin : g_notice_off
      pk_notice_off u_notice_off (
          .clk(clk),
          .rst(rst),
          .sys_ready(sys_ready),
          .s_ntc_tvalid(s_ntc_tvalid),
          .s_ntc_tready(s_ntc_tready),
          .s_ntc_tdata(s_ntc_tdata)
      );

      assign notice_init_done = 1'b1;
      assign ntc_pin_valid = 1'b0;
      assign ntc_pin_offset = {`PK_WORD_W{1'b0}};
      assign ntc_pin_words = {`PK_GRANT_W{1'b0}};
      assign ntc_pin_alloc = {`PK_ALLOC_W{1'b0}};
      assign ntc_pin_onu = {`PK_ONU_W{1'b0}};
      assign ntc_pin_prof = {`PK_PROF_W{1'b0}};
      assign ntc_pin_last = 1'b0;
      assign ev_ntc_accepted = 1'b0;
      assign ev_ntc_miss = {`PK_NTC_MISS_N{1'b0}};
      wire unused_pin_list = ^{
        grant_en,
        cfg_pinned,
        cfg_pin_onu,
        cfg_pin_prof,
        cfg_pin_order,
        plan_pin_ready,
        tb_cutoff_soon,
        tb_cutoff_taken,
        rpt_cutoff_drop
      };
    end
  endgenerate
  // MON NETS
  wire onu_op_valid;
  wire onu_op_ready;
  wire [`PK_ONU_W-1:0] onu_op_addr;
  wire [`PK_OP_W-1:0] onu_op_code;
  wire [63:0] onu_op_arg;
  wire onu_op_rvalid;
  wire [63:0] onu_op_rdata;
  wire mon_ctx_valid;
  wire mon_ctx_ready;
  wire [`PK_ONU_W-1:0] mon_ctx_addr;
  wire [`PK_OP_W-1:0] mon_ctx_code;
  wire [63:0] mon_ctx_arg;
  wire mon_ctx_rvalid;
  wire [63:0] mon_ctx_rdata;
  wire exp_valid;
  wire [`PK_BURST_W-1:0] exp_data;
  wire [`PK_TAG_W-1:0] exp_tag;
  wire [1:0] exp_slot;
  wire mon_init_done;
  wire mon_eqd_valid;
  wire mon_eqd_ready;
  wire [`PK_ONU_W-1:0] mon_eqd_onu;
  wire [`PK_EQD_W-1:0] mon_eqd_value;
  wire eqd_done_valid;
  wire [`PK_ONU_W-1:0] eqd_done_onu;
  wire mon_suspend_valid;
  wire [`PK_ONU_W-1:0] mon_suspend_onu;
  wire [1:0] mon_suspend_cause;
  // CSR NETS
  wire [15:0] cfg_disc_period;
  wire [16:0] cfg_disc_spread;
  wire [3:0] cfg_range_retry;
  wire disc_now;
  wire [15:0] cfg_drift_window;
  wire [15:0] cfg_drift_thresh;
  wire [3:0] cfg_drift_shift;
  wire [7:0] cfg_miss_limit;
  wire disc_log_pop;
  wire stat_req;
  wire [1:0] stat_op;
  wire [`PK_ALLOC_W-1:0] stat_index;
  wire stat_sel;

  // STAT NETS
  // The ring port and the burst events have no load without pk_stat.
  wire stat_ring_rd_en;
  wire [1:0] stat_ring_rd_slot;
  wire [`PK_REC_CNT_W-1:0] stat_ring_rd_index;
  wire stat_ring_rd_gnt;
  wire [`PK_STREAM_W-1:0] stat_ring_rd_data;
  wire rx_valid;
  wire [`PK_ONU_W-1:0] rx_onu;
  wire [`PK_TAG_W-1:0] rx_tag;
  wire [1:0] rx_slot;
  wire [9:0] rx_first;
  wire [4:0] rx_count;
  wire ev_mon_unmatched;
  wire ev_mon_missing;
  wire ev_mon_suspend;
  wire [1:0] ev_rogue;
  wire [31:0] rogue_frame_count;

  // UNIT EVENT NETS
  wire stat_init_done;
  wire ev_range_fail;
  wire [`PK_ONU_W-1:0] range_fail_onu;
  wire ev_ranged;
  wire ev_disc_ovf;
  wire [21:0] disc_log_data;
  wire disc_log_valid;
  wire [5:0] disc_log_level;
  wire stat_ack;
  wire [47:0] stat_rdata;
  wire stat_busy;

  // RANGE NETS
  wire range_qw_valid;
  wire [`PK_WORD_W-1:0] range_qw_start;
  wire [`PK_GRANT_W-1:0] range_qw_words;
  wire range_qw_last;
  wire [`PK_QWI_W-1:0] range_qw_info;

  // CSR
  pk_csr #(
      .NOTICE_EN(NOTICE_EN),
      .STAT_EN  (STAT_EN),
      .ROGUE_EN (ROGUE_EN)
  ) u_csr (
      .s_axil_aclk(s_axil_aclk),
      .s_axil_aresetn(s_axil_aresetn),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .clk(clk),
      .rst(rst),
      .unit_init_done({
        rpt_init_done,
        ctx_init_done,
        dba_init_done,
        map_init_done,
        range_init_done,
        notice_init_done,
        mon_init_done,
        stat_init_done
      }),
      .sys_ready(sys_ready),
      .tb_frame(tb_frame),
      .tb_fcyc(tb_fcyc),
      .tb_sf_start(tb_sf_start),
      .tb_locked(tb_locked),
      .tb_snap_word(tb_snap_word),
      .tb_snap_fcyc(tb_snap_fcyc),
      .snap_req(snap_req),
      .dba_busy(dba_busy),
      .cfg_cutoff(cfg_cutoff),
      .cfg_deadline(cfg_deadline),
      .run_poll_period(run_poll_period),
      .run_poll_words(run_poll_words),
      .run_poll_limit(run_poll_limit),
      .run_stale_frames(run_stale_frames),
      .cfg_qw_allow(cfg_qw_allow),
      .cfg_abort_lead(cfg_abort_lead),
      .cfg_eqd_max(cfg_eqd_max),
      .cfg_resp_time(cfg_resp_time),
      .cfg_prof0(cfg_prof0),
      .run_profiles(run_profiles),
      .run_ovh_max(run_ovh_max),
      .cfg_pinned(cfg_pinned),
      .cfg_pin_onu(cfg_pin_onu),
      .cfg_pin_prof(cfg_pin_prof),
      .cfg_pin_order(cfg_pin_order),
      .cfg_pin_count(cfg_pin_count),
      .cfg_swap(cfg_swap),
      .cfg_bank(cfg_bank),
      .run_bank(rpt_run_bank),
      .bank_hold(rpt_bank_hold),
      .cfg_swap_wait(cfg_swap_wait),
      .cfg_swap_wait_next(cfg_swap_wait_next),
      .cfg_cutoff_new(cfg_cutoff_new),
      .cfg_onu_changed(cfg_onu_changed),
      .cfg_block_moved(cfg_block_moved),
      .moved_wr_en(moved_wr_en),
      .moved_wr_addr(moved_wr_addr),
      .moved_wr_data(moved_wr_data),
      .cfg_disc_period(cfg_disc_period),
      .cfg_disc_spread(cfg_disc_spread),
      .cfg_range_retry(cfg_range_retry),
      .disc_now(disc_now),
      .cfg_drift_window(cfg_drift_window),
      .cfg_drift_thresh(cfg_drift_thresh),
      .cfg_drift_shift(cfg_drift_shift),
      .cfg_miss_limit(cfg_miss_limit),
      .dba_sla_rd_en(dba_sla_rd_en),
      .dba_sla_rd_addr(dba_sla_rd_addr),
      .rpt_sla_rd_en(rpt_sla_rd_en),
      .rpt_sla_rd_addr(rpt_sla_rd_addr),
      .rpt_sla_rd_gnt(rpt_sla_rd_gnt),
      .sla_rd_valid_dba(sla_rd_valid_dba),
      .sla_rd_valid_rpt(sla_rd_valid_rpt),
      .sla_rd_data(sla_rd_data),
      .dba_onu_rd_en(dba_onu_rd_en),
      .dba_onu_rd_addr(dba_onu_rd_addr),
      .range_onu_rd_en(range_onu_rd_en),
      .range_onu_rd_addr(range_onu_rd_addr),
      .range_onu_rd_gnt(range_onu_rd_gnt),
      .onu_rd_valid_dba(onu_rd_valid_dba),
      .onu_rd_valid_range(onu_rd_valid_range),
      .onu_rd_data(onu_rd_data),
      .dbg_req(dbg_req),
      .dbg_sel(dbg_sel),
      .dbg_addr(dbg_addr),
      .dbg_ack(dbg_ack),
      .dbg_rdata(dbg_rdata),
      .ev_deadline(ev_deadline),
      .ev_pin_drop(ev_pin_drop),
      .tb_missing(tb_missing),
      .tb_slip(tb_slip),
      .ev_rpt_accepted(ev_rpt_accepted),
      .ev_rpt_drop(ev_rpt_drop),
      .ev_stale(ev_stale),
      .ev_map_sent(ev_map_sent),
      .ev_map_abort(ev_map_abort),
      .ev_cut(ev_cut),
      .ev_brx_late(ev_brx_late),
      .ev_ntc_accepted(ev_ntc_accepted),
      .ev_ntc_miss(ev_ntc_miss),
      .ev_range_fail(ev_range_fail),
      .range_fail_onu(range_fail_onu),
      .ev_ranged(ev_ranged),
      .ev_disc_ovf(ev_disc_ovf),
      .ev_mon_unmatched(ev_mon_unmatched),
      .ev_mon_missing(ev_mon_missing),
      .ev_mon_suspend(ev_mon_suspend),
      .mon_suspend_onu(mon_suspend_onu),
      .mon_suspend_cause(mon_suspend_cause),
      .ev_rogue(ev_rogue),
      .rogue_frame_count(rogue_frame_count),
      .disc_log_data(disc_log_data),
      .disc_log_valid(disc_log_valid),
      .disc_log_level(disc_log_level),
      .disc_log_pop(disc_log_pop),
      .stat_req(stat_req),
      .stat_op(stat_op),
      .stat_index(stat_index),
      .stat_sel(stat_sel),
      .stat_ack(stat_ack),
      .stat_rdata(stat_rdata),
      .stat_busy(stat_busy)
  );

  // TBASE
  pk_tbase u_tbase (
      .clk(clk),
      .rst(rst),
      .frame_strobe(frame_strobe),
      .frame_strobe_lane(frame_strobe_lane),
      .cfg_cutoff(cfg_cutoff),
      .cfg_cutoff_new(cfg_cutoff_new),
      .cfg_swap_wait(cfg_swap_wait),
      .cfg_swap_wait_next(cfg_swap_wait_next),
      .range_swap_busy(range_swap_busy),
      .cfg_deadline(cfg_deadline),
      .snap_req(snap_req),
      .tb_frame(tb_frame),
      .tb_fcyc(tb_fcyc),
      .tb_mod3(tb_mod3),
      .tb_l0_tag(tb_l0_tag),
      .tb_l0_word(tb_l0_word),
      .tb_l1_valid(tb_l1_valid),
      .tb_l1_tag(tb_l1_tag),
      .tb_l1_word(tb_l1_word),
      .tb_realign(tb_realign),
      .tb_realign_lane(tb_realign_lane),
      .tb_align_tag(tb_align_tag),
      .tb_realign_soon(tb_realign_soon),
      .tb_realign_lane_soon(tb_realign_lane_soon),
      .tb_align_tag_soon(tb_align_tag_soon),
      .tb_slip_soon(tb_slip_soon),
      .tb_fly_two(tb_fly_two),
      .tb_fly_last_tag(tb_fly_last_tag),
      .tb_fly_last_word(tb_fly_last_word),
      .tb_frame_start(tb_frame_start),
      .tb_sf_start(tb_sf_start),
      .tb_cutoff(tb_cutoff),
      .tb_cutoff_soon(tb_cutoff_soon),
      .tb_cutoff_taken(tb_cutoff_taken),
      .tb_deadline(tb_deadline),
      .tb_locked(tb_locked),
      .tb_slip(tb_slip),
      .tb_missing(tb_missing),
      .tb_snap_word(tb_snap_word),
      .tb_snap_fcyc(tb_snap_fcyc)
  );

  // RPT
  pk_rpt u_rpt (
      .clk(clk),
      .rst(rst),
      .sys_ready(sys_ready),
      .s_rpt_tvalid(s_rpt_tvalid),
      .s_rpt_tready(s_rpt_tready),
      .s_rpt_tdata(s_rpt_tdata),
      .tb_frame(tb_frame),
      .tb_cutoff(tb_cutoff),
      .tb_slip(tb_slip),
      .tb_mod3(tb_mod3),
      .onu_active(onu_active),
      .bank_sel(cfg_bank),
      .cfg_swap(cfg_swap),
      .cfg_block_moved(cfg_block_moved),
      .moved_wr_en(moved_wr_en),
      .moved_wr_addr(moved_wr_addr),
      .moved_wr_data(moved_wr_data),
      .sla_rd_en(rpt_sla_rd_en),
      .sla_rd_addr(rpt_sla_rd_addr),
      .sla_rd_gnt(rpt_sla_rd_gnt),
      .sla_rd_valid(sla_rd_valid_rpt),
      .sla_rd_data(sla_rd_data),
      .ctx_op_valid(rpt_op_valid),
      .ctx_op_ready(rpt_op_ready),
      .ctx_op_addr(rpt_op_addr),
      .ctx_op_code(rpt_op_code),
      .ctx_op_arg(rpt_op_arg),
      .dba_done(dba_done),
      .plan_idle(plan_idle),
      .rpt_drained(rpt_drained),
      .run_cutoff(rpt_run_cutoff),
      .cutoff_drop(rpt_cutoff_drop),
      .run_frame(rpt_run_frame),
      .run_mod3(rpt_run_mod3),
      .run_grant_en(rpt_run_grant_en),
      .run_bank(rpt_run_bank),
      .bank_hold(rpt_bank_hold),
      .rpt_init_done(rpt_init_done),
      .ev_accepted(ev_rpt_accepted),
      .ev_drop(ev_rpt_drop)
  );

  // CTX
  pk_ctx u_ctx (
      .clk(clk),
      .rst(rst),
      .ctx_init_done(ctx_init_done),
      .rpt_op_valid(rpt_op_valid),
      .rpt_op_ready(rpt_op_ready),
      .rpt_op_addr(rpt_op_addr),
      .rpt_op_code(rpt_op_code),
      .rpt_op_arg(rpt_op_arg),
      .tb_frame(tb_frame),
      .dba_active(dba_ctx_active),
      .dba_gap(dba_ctx_gap),
      .dba_rd_en(dba_ctx_rd_en),
      .dba_rd_addr(dba_ctx_rd_addr),
      .dba_rd_data(ctx_dba_rd_data),
      .dba_wr_en(dba_ctx_wr_en),
      .dba_wr_addr(dba_ctx_wr_addr),
      .dba_wr_data(dba_ctx_wr_data),
      .onu_op_valid(onu_op_valid),
      .onu_op_ready(onu_op_ready),
      .onu_op_addr(onu_op_addr),
      .onu_op_code(onu_op_code),
      .onu_op_arg(onu_op_arg),
      .onu_op_rvalid(onu_op_rvalid),
      .onu_op_rdata(onu_op_rdata),
      .dbg_req(dbg_req),
      .dbg_sel(dbg_sel),
      .dbg_addr(dbg_addr),
      .dbg_ack(dbg_ack),
      .dbg_rdata(dbg_rdata)
  );

  // DBA
  pk_dba u_dba (
      .clk(clk),
      .rst(rst),
      .dba_init_done(dba_init_done),
      .tb_frame(rpt_run_frame),
      .tb_cutoff(rpt_run_cutoff),
      .tb_mod3(rpt_run_mod3),
      .tb_slip(tb_slip),
      .run_start(rpt_drained),
      .cfg_profiles(run_profiles),
      .cfg_ovh_max(run_ovh_max),
      .cfg_poll_period(run_poll_period),
      .cfg_poll_words(run_poll_words),
      .cfg_poll_limit(run_poll_limit),
      .cfg_stale_frames(run_stale_frames),
      .grant_en(rpt_run_grant_en),
      .sla_rd_en(dba_sla_rd_en),
      .sla_rd_addr(dba_sla_rd_addr),
      .sla_rd_valid(sla_rd_valid_dba),
      .sla_rd_data(sla_rd_data),
      .onu_rd_en(dba_onu_rd_en),
      .onu_rd_addr(dba_onu_rd_addr),
      .onu_rd_valid(onu_rd_valid_dba),
      .onu_rd_data(onu_rd_data),
      .ctx_active(dba_ctx_active),
      .ctx_gap(dba_ctx_gap),
      .ctx_rd_en(dba_ctx_rd_en),
      .ctx_rd_addr(dba_ctx_rd_addr),
      .ctx_rd_data(ctx_dba_rd_data),
      .ctx_wr_en(dba_ctx_wr_en),
      .ctx_wr_addr(dba_ctx_wr_addr),
      .ctx_wr_data(dba_ctx_wr_data),
      .cap_valid(cap_valid),
      .cap_free_words(cap_free_words),
      .cap_obstacles(cap_obstacles),
      .cap_pinned(cap_pinned),
      .pin_kept_valid(pin_kept_valid),
      .pin_kept_alloc(pin_kept_alloc),
      .pin_kept_words(pin_kept_words),
      .gnt_valid(gnt_valid),
      .gnt_onu(gnt_onu),
      .gnt_alloc(gnt_alloc),
      .gnt_words(gnt_words),
      .gnt_prof(gnt_prof),
      .gnt_first(gnt_first),
      .gnt_last(gnt_last),
      .dba_busy(dba_busy),
      .dba_done(dba_done),
      .ev_stale(ev_stale),
      .ev_cut(ev_cut)
  );

  // PLAN
  pk_plan #(
      .PIN_WAIT(NOTICE_EN)
  ) u_plan (
      .clk(clk),
      .rst(rst),
      .tb_cutoff(tb_cutoff),
      .tb_slip(tb_slip),
      .run_cutoff(rpt_run_cutoff),
      .run_frame(rpt_run_frame),
      .cutoff_drop(rpt_cutoff_drop),
      .run_start(rpt_drained),
      .cfg_profiles(run_profiles),
      .cfg_ovh_max(run_ovh_max),
      .pin_valid(ntc_pin_valid),
      .pin_ready(plan_pin_ready),
      .pin_offset(ntc_pin_offset),
      .pin_words(ntc_pin_words),
      .pin_alloc(ntc_pin_alloc),
      .pin_onu(ntc_pin_onu),
      .pin_prof(ntc_pin_prof),
      .pin_last(ntc_pin_last),
      .qw_valid(range_qw_valid),
      .qw_ready(plan_qw_ready),
      .qw_start(range_qw_start),
      .qw_words(range_qw_words),
      .qw_last(range_qw_last),
      .qw_info(range_qw_info),
      .eqd_valid(range_eqd_valid),
      .eqd_ready(plan_eqd_ready),
      .eqd_onu(range_eqd_onu),
      .eqd_value(range_eqd_value),
      .cap_valid(cap_valid),
      .cap_free_words(cap_free_words),
      .cap_obstacles(cap_obstacles),
      .cap_pinned(cap_pinned),
      .gnt_valid(gnt_valid),
      .gnt_onu(gnt_onu),
      .gnt_alloc(gnt_alloc),
      .gnt_words(gnt_words),
      .gnt_prof(gnt_prof),
      .gnt_first(gnt_first),
      .gnt_last(gnt_last),
      .dba_done(dba_done),
      .rec_valid(rec_valid),
      .rec_data(rec_data),
      .burst_valid(burst_valid),
      .burst_data(burst_data),
      .map_open(map_open),
      .map_tag(map_tag),
      .map_frame(map_frame),
      .map_close(map_close),
      .idle(plan_idle),
      .ev_pin_drop(ev_pin_drop),
      .pin_kept_valid(pin_kept_valid),
      .pin_kept_alloc(pin_kept_alloc),
      .pin_kept_words(pin_kept_words)
  );

  // MAP
  pk_map u_map (
      .clk(clk),
      .rst(rst),
      .sys_ready(sys_ready),
      .tb_frame(tb_frame),
      .tb_l0_tag(tb_l0_tag),
      .tb_l0_word(tb_l0_word),
      .tb_deadline(tb_deadline),
      .tb_slip(tb_slip),
      .cfg_abort_lead(cfg_abort_lead),
      .map_open(map_open),
      .map_tag(map_tag),
      .map_frame(map_frame),
      .map_close(map_close),
      .rec_valid(rec_valid),
      .rec_data(rec_data),
      .burst_valid(burst_valid),
      .burst_data(burst_data),
      .m_map_tvalid(m_map_tvalid),
      .m_map_tready(m_map_tready),
      .m_map_tdata(m_map_tdata),
      .m_map_tlast(m_map_tlast),
      .ring_rd_en(ring_rd_en),
      .ring_rd_slot(ring_rd_slot),
      .ring_rd_index(ring_rd_index),
      .ring_rd_data(ring_rd_data),
      .stat_ring_rd_en(stat_ring_rd_en),
      .stat_ring_rd_slot(stat_ring_rd_slot),
      .stat_ring_rd_index(stat_ring_rd_index),
      .stat_ring_rd_gnt(stat_ring_rd_gnt),
      .stat_ring_rd_data(stat_ring_rd_data),
      .slot_state(slot_state),
      .slot_tag(slot_tag),
      .slot_bursts(slot_bursts),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .done_aborted(done_aborted),
      .map_init_done(map_init_done),
      .ev_sent(ev_map_sent),
      .ev_abort(ev_map_abort),
      .ev_deadline(ev_deadline)
  );

  // BRX
  pk_brx u_brx (
      .clk(clk),
      .rst(rst),
      .tb_l0_tag(tb_l0_tag),
      .tb_l0_word(tb_l0_word),
      .tb_l1_valid(tb_l1_valid),
      .tb_l1_tag(tb_l1_tag),
      .tb_l1_word(tb_l1_word),
      .tb_frame(tb_frame),
      .tb_slip(tb_slip),
      .tb_realign(tb_realign),
      .tb_realign_lane(tb_realign_lane),
      .tb_align_tag(tb_align_tag),
      .tb_realign_soon(tb_realign_soon),
      .tb_realign_lane_soon(tb_realign_lane_soon),
      .tb_align_tag_soon(tb_align_tag_soon),
      .tb_slip_soon(tb_slip_soon),
      .tb_fly_two(tb_fly_two),
      .tb_fly_last_tag(tb_fly_last_tag),
      .tb_fly_last_word(tb_fly_last_word),
      .slot_state(slot_state),
      .slot_tag(slot_tag),
      .slot_bursts(slot_bursts),
      .ring_rd_en(ring_rd_en),
      .ring_rd_slot(ring_rd_slot),
      .ring_rd_index(ring_rd_index),
      .ring_rd_data(ring_rd_data),
      .brx_reset(brx_reset),
      .brx_reset_lane(brx_reset_lane),
      .brx_profile(brx_profile),
      .brx_lock_open(brx_lock_open),
      .brx_lock_open_lane(brx_lock_open_lane),
      .brx_lock_close(brx_lock_close),
      .brx_lock_close_lane(brx_lock_close_lane),
      .ev_late(ev_brx_late),
      .exp_valid(exp_valid),
      .exp_data(exp_data),
      .exp_tag(exp_tag),
      .exp_slot(exp_slot)
  );

  // RANGE
  pk_range u_range (
      .clk(clk),
      .rst(rst),
      .range_init_done(range_init_done),
      .tb_frame(tb_frame),
      .tb_cutoff(tb_cutoff),
      .tb_slip(tb_slip),
      .tb_l0_tag(tb_l0_tag),
      .tb_l0_word(tb_l0_word),
      .cfg_swap(cfg_swap),
      .cfg_onu_changed(cfg_onu_changed),
      .cfg_eqd_max(cfg_eqd_max),
      .cfg_resp_time(cfg_resp_time),
      .cfg_qw_allow(cfg_qw_allow),
      .cfg_disc_period(cfg_disc_period),
      .cfg_disc_spread(cfg_disc_spread),
      .cfg_range_retry(cfg_range_retry),
      .cfg_prof0(cfg_prof0),
      .disc_now(disc_now),
      .disc_log_pop(disc_log_pop),
      .disc_log_data(disc_log_data),
      .disc_log_valid(disc_log_valid),
      .disc_log_level(disc_log_level),
      .ev_disc_ovf(ev_disc_ovf),
      .ev_ranged(ev_ranged),
      .ev_range_fail(ev_range_fail),
      .range_fail_onu(range_fail_onu),
      .phy_meas_valid(phy_meas_valid),
      .phy_meas_word(phy_meas_word),
      .phy_meas_bit(phy_meas_bit),
      .qw_valid(range_qw_valid),
      .qw_ready(plan_qw_ready),
      .qw_start(range_qw_start),
      .qw_words(range_qw_words),
      .qw_last(range_qw_last),
      .qw_info(range_qw_info),
      .mon_suspend_valid(mon_suspend_valid),
      .mon_suspend_onu(mon_suspend_onu),
      .mon_eqd_valid(mon_eqd_valid),
      .mon_eqd_ready(mon_eqd_ready),
      .mon_eqd_onu(mon_eqd_onu),
      .mon_eqd_value(mon_eqd_value),
      .eqd_done_valid(eqd_done_valid),
      .eqd_done_onu(eqd_done_onu),
      .onu_rd_en(range_onu_rd_en),
      .onu_rd_addr(range_onu_rd_addr),
      .onu_rd_gnt(range_onu_rd_gnt),
      .onu_rd_valid(onu_rd_valid_range),
      .onu_rd_data(onu_rd_data),
      .ctx_op_valid(range_ctx_valid),
      .ctx_op_ready(range_ctx_ready),
      .ctx_op_addr(range_ctx_addr),
      .ctx_op_code(range_ctx_code),
      .ctx_op_arg(range_ctx_arg),
      .ctx_op_rvalid(range_ctx_rvalid),
      .ctx_op_rdata(range_ctx_rdata),
      .onu_active(onu_active),
      .grant_en(grant_en),
      .range_swap_busy(range_swap_busy),
      .eqd_valid(range_eqd_valid),
      .eqd_ready(plan_eqd_ready),
      .eqd_onu(range_eqd_onu),
      .eqd_value(range_eqd_value),
      .map_open(map_open),
      .map_tag(map_tag),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .done_aborted(done_aborted)
  );

  // CTX ARB
  pk_ctx_arb u_ctx_arb (
      .clk(clk),
      .rst(rst),
      .range_op_valid(range_ctx_valid),
      .range_op_ready(range_ctx_ready),
      .range_op_addr(range_ctx_addr),
      .range_op_code(range_ctx_code),
      .range_op_arg(range_ctx_arg),
      .range_op_rvalid(range_ctx_rvalid),
      .range_op_rdata(range_ctx_rdata),
      .mon_op_valid(mon_ctx_valid),
      .mon_op_ready(mon_ctx_ready),
      .mon_op_addr(mon_ctx_addr),
      .mon_op_code(mon_ctx_code),
      .mon_op_arg(mon_ctx_arg),
      .mon_op_rvalid(mon_ctx_rvalid),
      .mon_op_rdata(mon_ctx_rdata),
      .onu_op_valid(onu_op_valid),
      .onu_op_ready(onu_op_ready),
      .onu_op_addr(onu_op_addr),
      .onu_op_code(onu_op_code),
      .onu_op_arg(onu_op_arg),
      .onu_op_rvalid(onu_op_rvalid),
      .onu_op_rdata(onu_op_rdata)
  );

  // MON
  pk_mon #(
      .ROGUE_EN(ROGUE_EN)
  ) u_mon (
      .clk(clk),
      .rst(rst),
      .mon_init_done(mon_init_done),
      .tb_l0_tag(tb_l0_tag),
      .tb_l0_word(tb_l0_word),
      .tb_l1_valid(tb_l1_valid),
      .tb_l1_tag(tb_l1_tag),
      .tb_l1_word(tb_l1_word),
      .tb_slip(tb_slip),
      .phy_meas_valid(phy_meas_valid),
      .phy_meas_word(phy_meas_word),
      .phy_meas_bit(phy_meas_bit),
      .phy_energy(phy_energy),
      .exp_valid(exp_valid),
      .exp_data(exp_data),
      .exp_tag(exp_tag),
      .exp_slot(exp_slot),
      .cfg_drift_window(cfg_drift_window),
      .cfg_drift_thresh(cfg_drift_thresh),
      .cfg_drift_shift(cfg_drift_shift),
      .cfg_miss_limit(cfg_miss_limit),
      .ctx_op_valid(mon_ctx_valid),
      .ctx_op_ready(mon_ctx_ready),
      .ctx_op_addr(mon_ctx_addr),
      .ctx_op_code(mon_ctx_code),
      .ctx_op_arg(mon_ctx_arg),
      .ctx_op_rvalid(mon_ctx_rvalid),
      .ctx_op_rdata(mon_ctx_rdata),
      .mon_eqd_valid(mon_eqd_valid),
      .mon_eqd_ready(mon_eqd_ready),
      .mon_eqd_onu(mon_eqd_onu),
      .mon_eqd_value(mon_eqd_value),
      .eqd_done_valid(eqd_done_valid),
      .eqd_done_onu(eqd_done_onu),
      .mon_suspend_valid(mon_suspend_valid),
      .mon_suspend_onu(mon_suspend_onu),
      .mon_suspend_cause(mon_suspend_cause),
      .rx_valid(rx_valid),
      .rx_onu(rx_onu),
      .rx_tag(rx_tag),
      .rx_slot(rx_slot),
      .rx_first(rx_first),
      .rx_count(rx_count),
      .ev_mon_unmatched(ev_mon_unmatched),
      .ev_mon_missing(ev_mon_missing),
      .ev_mon_suspend(ev_mon_suspend),
      .ev_rogue(ev_rogue),
      .rogue_frame_count(rogue_frame_count)
  );
  // STAT
  generate
    if (STAT_EN != 0) begin : g_stat
      pk_stat u_stat (
          .clk(clk),
          .rst(rst),
          .stat_init_done(stat_init_done),
          .map_valid(m_map_tvalid),
          .map_ready(m_map_tready),
          .map_data(m_map_tdata),
          .rx_valid(rx_valid),
          .rx_onu(rx_onu),
          .rx_tag(rx_tag),
          .rx_slot(rx_slot),
          .rx_first(rx_first),
          .rx_count(rx_count),
          .ring_rd_en(stat_ring_rd_en),
          .ring_rd_slot(stat_ring_rd_slot),
          .ring_rd_index(stat_ring_rd_index),
          .ring_rd_gnt(stat_ring_rd_gnt),
          .ring_rd_data(stat_ring_rd_data),
          .stat_req(stat_req),
          .stat_op(stat_op),
          .stat_index(stat_index),
          .stat_sel(stat_sel),
          .stat_ack(stat_ack),
          .stat_rdata(stat_rdata),
          .stat_busy(stat_busy)
      );
    end else begin : g_no_stat
      assign stat_init_done     = 1'b1;
      assign stat_ack           = 1'b0;
      assign stat_rdata         = {`PK_STAT_W{1'b0}};
      assign stat_busy          = 1'b0;
      assign stat_ring_rd_en    = 1'b0;
      assign stat_ring_rd_slot  = 2'd0;
      assign stat_ring_rd_index = {`PK_REC_CNT_W{1'b0}};
      wire unused_stat = ^{
        stat_req,
        stat_op,
        stat_index,
        stat_sel,
        stat_ring_rd_gnt,
        stat_ring_rd_data,
        rx_valid,
        rx_onu,
        rx_tag,
        rx_slot,
        rx_first,
        rx_count
      };
    end
  endgenerate

endmodule
