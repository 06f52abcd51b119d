// Register block: AXI access, flags, counters, shadow and active configuration, commit and table ports.
`include "pk_defs.vh"

module pk_csr #(
    parameter NOTICE_EN = 1,
    parameter STAT_EN   = 1,
    parameter ROGUE_EN  = 1
) (
    input  wire                                s_axil_aclk,
    input  wire                                s_axil_aresetn,
    input  wire [             `PK_AXIL_AW-1:0] s_axil_awaddr,
    input  wire                                s_axil_awvalid,
    output wire                                s_axil_awready,
    input  wire [             `PK_AXIL_DW-1:0] s_axil_wdata,
    input  wire [                         3:0] s_axil_wstrb,
    input  wire                                s_axil_wvalid,
    output wire                                s_axil_wready,
    output wire [                         1:0] s_axil_bresp,
    output wire                                s_axil_bvalid,
    input  wire                                s_axil_bready,
    input  wire [             `PK_AXIL_AW-1:0] s_axil_araddr,
    input  wire                                s_axil_arvalid,
    output wire                                s_axil_arready,
    output wire [             `PK_AXIL_DW-1:0] s_axil_rdata,
    output wire [                         1:0] s_axil_rresp,
    output wire                                s_axil_rvalid,
    input  wire                                s_axil_rready,
    output wire                                irq,
    input  wire                                clk,
    input  wire                                rst,
    input  wire [              `PK_INIT_N-1:0] unit_init_done,
    output wire                                sys_ready,
    input  wire [             `PK_FRAME_W-1:0] tb_frame,
    /* verilator lint_off UNUSEDSIGNAL */  // the snapshot comes from pk_tbase
    input  wire [              `PK_FCYC_W-1:0] tb_fcyc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                tb_sf_start,
    input  wire                                tb_locked,
    input  wire [              `PK_WORD_W-1:0] tb_snap_word,
    input  wire [              `PK_FCYC_W-1:0] tb_snap_fcyc,
    output wire                                snap_req,
    input  wire                                dba_busy,
    output wire [              `PK_FCYC_W-1:0] cfg_cutoff,
    output wire [              `PK_FCYC_W-1:0] cfg_deadline,
    output wire [                         7:0] run_poll_period,
    output wire [                        15:0] run_poll_words,
    output wire [                         7:0] run_poll_limit,
    output wire [                         7:0] run_stale_frames,
    output wire [              `PK_WORD_W-1:0] cfg_qw_allow,
    output wire [                        17:0] cfg_abort_lead,
    output wire [               `PK_EQD_W-1:0] cfg_eqd_max,
    output wire [                        15:0] cfg_resp_time,
    output wire [               `PK_PRF_W-1:0] cfg_prof0,
    output wire [                       255:0] run_profiles,
    output wire [                         9:0] run_ovh_max,
    output wire [       `PK_NUM_PINNED*64-1:0] cfg_pinned,
    output wire [`PK_NUM_PINNED*`PK_ONU_W-1:0] cfg_pin_onu,
    output wire [        `PK_NUM_PINNED*2-1:0] cfg_pin_prof,
    output wire [`PK_NUM_PINNED*`PK_PIN_W-1:0] cfg_pin_order,
    output wire [                         5:0] cfg_pin_count,
    output wire                                cfg_swap,
    output wire                                cfg_bank,
    input  wire                                run_bank,
    input  wire                                bank_hold,
    output wire                                cfg_swap_wait,
    output wire                                cfg_swap_wait_next,
    output wire [              `PK_FCYC_W-1:0] cfg_cutoff_new,
    output wire [             `PK_NUM_ONU-1:0] cfg_onu_changed,
    output wire [             `PK_NUM_ONU-1:0] cfg_block_moved,
    output wire                                moved_wr_en,
    output wire [               `PK_ALLOC_W:0] moved_wr_addr,
    output wire                                moved_wr_data,
    output wire [                        15:0] cfg_disc_period,
    output wire [                        16:0] cfg_disc_spread,
    output wire [                         3:0] cfg_range_retry,
    output wire                                disc_now,
    output wire [                        15:0] cfg_drift_window,
    output wire [                        15:0] cfg_drift_thresh,
    output wire [                         3:0] cfg_drift_shift,
    output wire [                         7:0] cfg_miss_limit,
    input  wire                                dba_sla_rd_en,
    input  wire [             `PK_ALLOC_W-1:0] dba_sla_rd_addr,
    input  wire                                rpt_sla_rd_en,
    input  wire [             `PK_ALLOC_W-1:0] rpt_sla_rd_addr,
    output wire                                rpt_sla_rd_gnt,
    output wire                                sla_rd_valid_dba,
    output wire                                sla_rd_valid_rpt,
    output wire [                       127:0] sla_rd_data,
    input  wire                                dba_onu_rd_en,
    input  wire [               `PK_ONU_W-1:0] dba_onu_rd_addr,
    input  wire                                range_onu_rd_en,
    input  wire [               `PK_ONU_W-1:0] range_onu_rd_addr,
    output wire                                range_onu_rd_gnt,
    output wire                                onu_rd_valid_dba,
    output wire                                onu_rd_valid_range,
    output wire [                        63:0] onu_rd_data,
    output wire                                dbg_req,
    output wire                                dbg_sel,
    output wire [             `PK_ALLOC_W-1:0] dbg_addr,
    input  wire                                dbg_ack,
    input  wire [                       127:0] dbg_rdata,
    input  wire                                ev_deadline,
    input  wire                                ev_pin_drop,
    input  wire                                tb_missing,
    input  wire                                tb_slip,
    input  wire                                ev_rpt_accepted,
    input  wire [              `PK_DROP_N-1:0] ev_rpt_drop,
    input  wire                                ev_stale,
    input  wire                                ev_map_sent,
    input  wire                                ev_map_abort,
    input  wire                                ev_cut,
    input  wire                                ev_brx_late,
    input  wire                                ev_ntc_accepted,
    input  wire [                         6:0] ev_ntc_miss,
    input  wire                                ev_range_fail,
    input  wire [               `PK_ONU_W-1:0] range_fail_onu,
    input  wire                                ev_ranged,
    input  wire                                ev_disc_ovf,
    input  wire                                ev_mon_unmatched,
    input  wire                                ev_mon_missing,
    input  wire                                ev_mon_suspend,
    input  wire [               `PK_ONU_W-1:0] mon_suspend_onu,
    input  wire [                         1:0] mon_suspend_cause,
    input  wire [                         1:0] ev_rogue,
    input  wire [                        31:0] rogue_frame_count,
    input  wire [                        21:0] disc_log_data,
    input  wire                                disc_log_valid,
    input  wire [                         5:0] disc_log_level,
    output wire                                disc_log_pop,
    output wire                                stat_req,
    output wire [                         1:0] stat_op,
    output wire [             `PK_ALLOC_W-1:0] stat_index,
    output wire                                stat_sel,
    input  wire                                stat_ack,
    input  wire [                        47:0] stat_rdata,
    input  wire                                stat_busy
);

  localparam [31:0] ID_VALUE = 32'h504B_4442;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam [2:0] CAP_OPTIONS = {ROGUE_EN != 0, STAT_EN != 0, NOTICE_EN != 0};
  localparam [31:0] CAP_VALUE = {8'd10, 8'd8, 13'd0, CAP_OPTIONS};

  // Word addresses
  localparam [9:0] A_ID = 10'h000;
  localparam [9:0] A_VERSION = 10'h001;
  localparam [9:0] A_CAP = 10'h002;
  localparam [9:0] A_STATUS = 10'h005;
  localparam [9:0] A_TIME_FRAME = 10'h00C;
  localparam [9:0] A_TIME_WORD = 10'h00D;
  localparam [9:0] A_TIME_CYCLE = 10'h00E;
  localparam [9:0] A_TBL_CMD = 10'h0C0;
  localparam [9:0] A_STAT_INDEX = 10'h0C8;
  localparam [9:0] A_STAT_LO = 10'h0C9;
  localparam [9:0] A_STAT_HI = 10'h0CA;
  localparam [9:0] A_STAT_CLEAR = 10'h0CB;
  localparam [9:0] A_STAT_STATUS = 10'h0CC;
  localparam [9:0] A_DISC_LOG = 10'h0D0;
  localparam [9:0] A_DISC_LEVEL = 10'h0D1;


  localparam [1:0] STAT_OP_READ = 2'd0;
  localparam [1:0] STAT_OP_CLEAR = 2'd1;
  localparam [1:0] STAT_OP_CLEAR_ALL = 2'd2;

  localparam [2:0] E_IDLE = 3'd0;
  localparam [2:0] E_EXEC = 3'd1;
  localparam [2:0] E_WIN = 3'd2;
  localparam [2:0] E_RESP = 3'd3;
  localparam [2:0] E_STAT = 3'd4;

  // INTERNAL PORTS
  wire                   chk_onu_rd_en;
  wire [            7:0] chk_onu_rd_addr;
  wire                   chk_sla_rd_en;
  wire [            9:0] chk_sla_rd_addr;
  wire                   onu_sh_rd_valid;
  wire [           63:0] onu_sh_rd_data;
  wire                   sla_sh_rd_valid;
  wire [          127:0] sla_sh_rd_data;
  wire                   chk_busy;
  wire                   sla_copy_busy;
  wire                   onu_copy_busy;
  wire [`PK_NUM_ONU-1:0] onu_diff;
  wire                   bank_sel;
  wire                   swap_now;
  wire                   sweep_done;
  wire                   win_done;
  wire                   commit_pending;
  wire                   commit_refused;

  // CROSSING
  wire                   hs_req;
  wire                   hs_ack;
  wire                   hs_busy;
  wire                   hs_take;
  wire                   req_write;
  /* verilator lint_off UNUSEDSIGNAL */  // registers are decoded by word
  wire [`PK_AXIL_AW-1:0] req_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`PK_AXIL_DW-1:0] req_wdata;
  reg                    rsp_err_reg;
  reg  [`PK_AXIL_DW-1:0] rsp_rdata_reg;
  wire                   irq_level;
  reg                    sys_ready_reg;
  reg  [            2:0] exec_state_reg;

  pk_csr_axil u_axil (
      .s_axil_aclk   (s_axil_aclk),
      .s_axil_aresetn(s_axil_aresetn),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .irq_async     (irq_level),
      .ready_async   (sys_ready_reg),
      .req           (hs_req),
      .ack_async     (hs_ack),
      .busy_async    (hs_busy),
      .req_write     (req_write),
      .req_addr      (req_addr),
      .req_wdata     (req_wdata),
      .rsp_err       (rsp_err_reg),
      .rsp_rdata     (rsp_rdata_reg)
  );

  pk_hs_dst #(
      .STAGES   (2),
      .RT_CYCLES(16)
  ) u_hs_dst (
      .clk      (clk),
      .rst      (rst),
      .req_async(hs_req),
      .finish   (exec_state_reg == E_RESP),
      .take     (hs_take),
      .ack      (hs_ack),
      .busy     (hs_busy)
  );

  // ACCESS
  reg                   acc_write_reg;
  reg [            9:0] acc_word_reg;
  reg [`PK_AXIL_DW-1:0] acc_wdata_reg;
  reg                   snap_req_reg;

  always @(posedge clk) begin
    if (hs_take) begin
      acc_write_reg <= req_write;
      acc_word_reg  <= req_addr[11:2];
      acc_wdata_reg <= req_wdata;
    end
  end

  always @(posedge clk) begin
    if (rst) snap_req_reg <= 1'b0;
    else snap_req_reg <= hs_take && !req_write && (req_addr[11:2] == A_TIME_FRAME);
  end

  wire in_exec = (exec_state_reg == E_EXEC) && sys_ready_reg;
  wire wr_exec = in_exec && acc_write_reg;
  wire rd_exec = in_exec && !acc_write_reg;

  // TABLE COMMAND DECODE
  wire [2:0] cmd_table = acc_wdata_reg[18:16];
  wire [9:0] cmd_index = acc_wdata_reg[9:0];
  wire cmd_write = acc_wdata_reg[31];
  wire cmd_onu_table = cmd_table[0];  // tables 1, 3 and 5 have 256 entries
  wire cmd_bad = (cmd_table[2:1] == 2'b11) || (cmd_onu_table && (cmd_index[9:8] != 2'b00)) ||
      (cmd_write && (cmd_table[2:1] != 2'b00));

  wire cfg_reg_shadow;
  wire shadow_refused = wr_exec && commit_pending &&
      (cfg_reg_shadow || ((acc_word_reg == A_TBL_CMD) && !cmd_bad && cmd_write));
  wire cmd_go = wr_exec && (acc_word_reg == A_TBL_CMD) && !cmd_bad && !shadow_refused;
  wire exec_err = !sys_ready_reg ||
      (acc_write_reg && (acc_word_reg == A_TBL_CMD) && cmd_bad) || shadow_refused;
  wire reg_wr = wr_exec && !shadow_refused;

  // CONFIGURATION AND COMMIT
  wire cfg_rd_hit;
  wire [31:0] cfg_rd_value;

  pk_csr_config u_config (
      .clk               (clk),
      .rst               (rst),
      .reg_wr            (reg_wr),
      .reg_word          (acc_word_reg),
      .reg_wdata         (acc_wdata_reg),
      .reg_shadow        (cfg_reg_shadow),
      .rd_hit            (cfg_rd_hit),
      .rd_value          (cfg_rd_value),
      .tb_sf_start       (tb_sf_start),
      .commit_pending    (commit_pending),
      .refused           (commit_refused),
      .swap_now          (swap_now),
      .swap              (cfg_swap),
      .bank_sel          (bank_sel),
      .run_bank          (run_bank),
      .sla_copy_busy     (sla_copy_busy),
      .onu_copy_busy     (onu_copy_busy),
      .onu_diff          (onu_diff),
      .chk_busy          (chk_busy),
      .chk_onu_rd_en     (chk_onu_rd_en),
      .chk_onu_rd_addr   (chk_onu_rd_addr),
      .onu_sh_rd_valid   (onu_sh_rd_valid),
      .onu_sh_rd_data    (onu_sh_rd_data),
      .chk_sla_rd_en     (chk_sla_rd_en),
      .chk_sla_rd_addr   (chk_sla_rd_addr),
      .sla_sh_rd_valid   (sla_sh_rd_valid),
      .sla_sh_rd_data    (sla_sh_rd_data),
      .cfg_cutoff        (cfg_cutoff),
      .cfg_deadline      (cfg_deadline),
      .run_poll_period   (run_poll_period),
      .run_poll_words    (run_poll_words),
      .run_poll_limit    (run_poll_limit),
      .run_stale_frames  (run_stale_frames),
      .cfg_qw_allow      (cfg_qw_allow),
      .cfg_abort_lead    (cfg_abort_lead),
      .cfg_eqd_max       (cfg_eqd_max),
      .cfg_resp_time     (cfg_resp_time),
      .cfg_prof0         (cfg_prof0),
      .run_profiles      (run_profiles),
      .run_ovh_max       (run_ovh_max),
      .cfg_pinned        (cfg_pinned),
      .cfg_pin_onu       (cfg_pin_onu),
      .cfg_pin_prof      (cfg_pin_prof),
      .cfg_pin_order     (cfg_pin_order),
      .cfg_pin_count     (cfg_pin_count),
      .cfg_swap_wait     (cfg_swap_wait),
      .cfg_swap_wait_next(cfg_swap_wait_next),
      .cfg_cutoff_new    (cfg_cutoff_new),
      .cfg_onu_changed   (cfg_onu_changed),
      .cfg_disc_period   (cfg_disc_period),
      .cfg_disc_spread   (cfg_disc_spread),
      .cfg_range_retry   (cfg_range_retry),
      .disc_now          (disc_now),
      .cfg_drift_window  (cfg_drift_window),
      .cfg_drift_thresh  (cfg_drift_thresh),
      .cfg_drift_shift   (cfg_drift_shift),
      .cfg_miss_limit    (cfg_miss_limit)
  );

  // TABLES
  wire tbl_rd_hit;
  wire [31:0] tbl_rd_value;

  pk_csr_table u_table (
      .clk               (clk),
      .rst               (rst),
      .reg_wr            (reg_wr),
      .reg_word          (acc_word_reg),
      .reg_wdata         (acc_wdata_reg),
      .rd_hit            (tbl_rd_hit),
      .rd_value          (tbl_rd_value),
      .cmd_go            (cmd_go),
      .cmd_table         (cmd_table),
      .cmd_index         (cmd_index),
      .cmd_write         (cmd_write),
      .win_done          (win_done),
      .bank_sel          (bank_sel),
      .run_bank          (run_bank),
      .bank_hold         (bank_hold),
      .swap              (cfg_swap),
      .swap_now          (swap_now),
      .sla_copy_busy     (sla_copy_busy),
      .onu_copy_busy     (onu_copy_busy),
      .onu_diff          (onu_diff),
      .moved_wr_en       (moved_wr_en),
      .moved_wr_addr     (moved_wr_addr),
      .moved_wr_data     (moved_wr_data),
      .block_moved       (cfg_block_moved),
      .sweep_done        (sweep_done),
      .chk_busy          (chk_busy),
      .chk_onu_rd_en     (chk_onu_rd_en),
      .chk_onu_rd_addr   (chk_onu_rd_addr),
      .onu_sh_rd_valid   (onu_sh_rd_valid),
      .onu_sh_rd_data    (onu_sh_rd_data),
      .chk_sla_rd_en     (chk_sla_rd_en),
      .chk_sla_rd_addr   (chk_sla_rd_addr),
      .sla_sh_rd_valid   (sla_sh_rd_valid),
      .sla_sh_rd_data    (sla_sh_rd_data),
      .dba_sla_rd_en     (dba_sla_rd_en),
      .dba_sla_rd_addr   (dba_sla_rd_addr),
      .rpt_sla_rd_en     (rpt_sla_rd_en),
      .rpt_sla_rd_addr   (rpt_sla_rd_addr),
      .rpt_sla_rd_gnt    (rpt_sla_rd_gnt),
      .sla_rd_valid_dba  (sla_rd_valid_dba),
      .sla_rd_valid_rpt  (sla_rd_valid_rpt),
      .sla_rd_data       (sla_rd_data),
      .dba_onu_rd_en     (dba_onu_rd_en),
      .dba_onu_rd_addr   (dba_onu_rd_addr),
      .range_onu_rd_en   (range_onu_rd_en),
      .range_onu_rd_addr (range_onu_rd_addr),
      .range_onu_rd_gnt  (range_onu_rd_gnt),
      .onu_rd_valid_dba  (onu_rd_valid_dba),
      .onu_rd_valid_range(onu_rd_valid_range),
      .onu_rd_data       (onu_rd_data),
      .dbg_req           (dbg_req),
      .dbg_sel           (dbg_sel),
      .dbg_addr          (dbg_addr),
      .dbg_ack           (dbg_ack),
      .dbg_rdata         (dbg_rdata)
  );

  always @(posedge clk) begin
    if (rst) sys_ready_reg <= 1'b0;
    else sys_ready_reg <= (&unit_init_done) && sweep_done;
  end

  // DISCOVERY LOG
  reg disc_log_pop_reg;

  always @(posedge clk) begin
    if (rst) disc_log_pop_reg <= 1'b0;
    else disc_log_pop_reg <= rd_exec && (acc_word_reg == A_DISC_LOG) && disc_log_valid;
  end

  // STATISTICS WINDOW
  // A read of STAT_LO or a write of STAT_CLEAR holds its AXI access until pk_stat answers. With
  // STAT_EN = 0 no request is made and the window reads 0.
  reg [`PK_ALLOC_W-1:0] stat_index_reg;
  reg stat_sel_reg;
  reg [15:0] stat_hi_reg;
  reg stat_req_reg;
  reg [1:0] stat_op_reg;
  reg [`PK_ALLOC_W-1:0] stat_req_index_reg;

  wire stat_read = (acc_word_reg == A_STAT_LO) && !acc_write_reg;
  wire stat_clear = (acc_word_reg == A_STAT_CLEAR) && acc_write_reg;
  wire stat_go = in_exec && (STAT_EN != 0) && (stat_read || stat_clear);

  always @(posedge clk) begin
    if (rst) begin
      stat_index_reg     <= {`PK_ALLOC_W{1'b0}};
      stat_sel_reg       <= 1'b0;
      stat_hi_reg        <= 16'd0;
      stat_req_reg       <= 1'b0;
      stat_op_reg        <= STAT_OP_READ;
      stat_req_index_reg <= {`PK_ALLOC_W{1'b0}};
    end else begin
      if (reg_wr && (acc_word_reg == A_STAT_INDEX) && (STAT_EN != 0)) begin
        stat_index_reg <= acc_wdata_reg[`PK_ALLOC_W-1:0];
        stat_sel_reg   <= acc_wdata_reg[16];
      end
      if (stat_go) begin
        stat_req_reg <= 1'b1;
        if (stat_read) begin
          stat_op_reg        <= STAT_OP_READ;
          stat_req_index_reg <= stat_index_reg;
        end else begin
          stat_op_reg        <= acc_wdata_reg[31] ? STAT_OP_CLEAR_ALL : STAT_OP_CLEAR;
          stat_req_index_reg <= acc_wdata_reg[`PK_ALLOC_W-1:0];
        end
      end else if (stat_ack) begin
        stat_req_reg <= 1'b0;
      end
      if (stat_req_reg && stat_ack && (stat_op_reg == STAT_OP_READ)) begin
        stat_hi_reg <= stat_rdata[47:32];
      end
    end
  end

  // EVENTS, FLAGS AND COUNTERS
  wire ev_rd_hit;
  wire [31:0] ev_rd_value;

  pk_csr_event #(
      .ROGUE_EN(ROGUE_EN)
  ) u_event (
      .clk              (clk),
      .rst              (rst),
      .reg_wr           (reg_wr),
      .reg_word         (acc_word_reg),
      .reg_wdata        (acc_wdata_reg),
      .rd_hit           (ev_rd_hit),
      .rd_value         (ev_rd_value),
      .irq_level        (irq_level),
      .tb_locked        (tb_locked),
      .tb_missing       (tb_missing),
      .tb_slip          (tb_slip),
      .ev_refused       (commit_refused),
      .ev_shadow_wr     (shadow_refused),
      .ev_swapped       (swap_now),
      .ev_deadline      (ev_deadline),
      .ev_pin_drop      (ev_pin_drop),
      .ev_rpt_accepted  (ev_rpt_accepted),
      .ev_rpt_drop      (ev_rpt_drop),
      .ev_stale         (ev_stale),
      .ev_map_sent      (ev_map_sent),
      .ev_map_abort     (ev_map_abort),
      .ev_cut           (ev_cut),
      .ev_brx_late      (ev_brx_late),
      .ev_ntc_accepted  (ev_ntc_accepted),
      .ev_ntc_miss      (ev_ntc_miss),
      .ev_range_fail    (ev_range_fail),
      .range_fail_onu   (range_fail_onu),
      .ev_ranged        (ev_ranged),
      .ev_disc_ovf      (ev_disc_ovf),
      .ev_mon_unmatched (ev_mon_unmatched),
      .ev_mon_missing   (ev_mon_missing),
      .ev_mon_suspend   (ev_mon_suspend),
      .mon_suspend_onu  (mon_suspend_onu),
      .mon_suspend_cause(mon_suspend_cause),
      .ev_rogue         (ev_rogue),
      .rogue_frame_count(rogue_frame_count)
  );

  // READ MUX
  reg [31:0] rd_value;

  always @(*) begin
    rd_value = 32'd0;
    case (acc_word_reg)
      A_ID: rd_value = ID_VALUE;
      A_VERSION: rd_value = VERSION_VALUE;
      A_CAP: rd_value = CAP_VALUE;
      A_STATUS: rd_value = {27'd0, dba_busy, bank_sel, commit_pending, sys_ready_reg, tb_locked};
      A_TIME_FRAME: rd_value = tb_frame;
      A_TIME_WORD: rd_value = {15'd0, tb_snap_word};
      A_TIME_CYCLE: rd_value = {15'd0, tb_snap_fcyc};
      A_STAT_INDEX: rd_value = {15'd0, stat_sel_reg, 6'd0, stat_index_reg};
      A_STAT_HI: rd_value = {16'd0, stat_hi_reg};
      A_STAT_STATUS: rd_value = {31'd0, stat_busy && (STAT_EN != 0)};
      A_DISC_LOG: rd_value = disc_log_valid ? {1'b1, 9'd0, disc_log_data} : 32'd0;
      A_DISC_LEVEL: rd_value = {26'd0, disc_log_level};
      default: begin
        if (ev_rd_hit) rd_value = ev_rd_value;
        else if (cfg_rd_hit) rd_value = cfg_rd_value;
        else if (tbl_rd_hit) rd_value = tbl_rd_value;
      end
    endcase
  end

  // EXECUTION
  // A request taken before sys_ready is answered SLVERR without effect. The destination cell takes
  // nothing while rst is high, so an access caught by rst is taken again after it and refused here.
  always @(posedge clk) begin
    if (rst) begin
      exec_state_reg <= E_IDLE;
    end else begin
      case (exec_state_reg)
        E_IDLE: begin
          if (hs_take) exec_state_reg <= E_EXEC;
        end
        E_EXEC: begin
          if (cmd_go) exec_state_reg <= E_WIN;
          else if (stat_go) exec_state_reg <= E_STAT;
          else exec_state_reg <= E_RESP;
        end
        E_WIN: begin
          if (win_done) exec_state_reg <= E_RESP;
        end
        E_STAT: begin
          if (stat_ack) exec_state_reg <= E_RESP;
        end
        default: exec_state_reg <= E_IDLE;
      endcase
    end
  end

  // Response registers are not reset: the AXI side may still sample them after a reset here.
  always @(posedge clk) begin
    if (exec_state_reg == E_EXEC) begin
      rsp_err_reg   <= exec_err;
      rsp_rdata_reg <= (exec_err || acc_write_reg) ? 32'd0 : rd_value;
    end else if (exec_state_reg == E_WIN) begin
      rsp_err_reg   <= 1'b0;
      rsp_rdata_reg <= 32'd0;
    end else if (exec_state_reg == E_STAT) begin
      rsp_err_reg   <= 1'b0;
      rsp_rdata_reg <= (stat_op_reg == STAT_OP_READ) ? stat_rdata[31:0] : 32'd0;
    end
  end

  // OUTPUTS
  assign sys_ready    = sys_ready_reg;
  assign cfg_bank     = bank_sel;
  assign snap_req     = snap_req_reg;
  assign disc_log_pop = disc_log_pop_reg;
  assign stat_req     = stat_req_reg;
  assign stat_op      = stat_op_reg;
  assign stat_index   = stat_req_index_reg;
  assign stat_sel     = stat_sel_reg;

endmodule
