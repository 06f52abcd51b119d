// Register block: AXI access, flags, counters, shadow and active configuration, commit and table ports.
`include "pk_defs.vh"

module pk_csr #(
    parameter NOTICE_EN = 1,
    parameter STAT_EN   = 1,
    parameter ROGUE_EN  = 1
) (
    input  wire                   s_axil_aclk,
    input  wire                   s_axil_aresetn,
    input  wire [`PK_AXIL_AW-1:0] s_axil_awaddr,
    input  wire                   s_axil_awvalid,
    output wire                   s_axil_awready,
    input  wire [`PK_AXIL_DW-1:0] s_axil_wdata,
    input  wire [            3:0] s_axil_wstrb,
    input  wire                   s_axil_wvalid,
    output wire                   s_axil_wready,
    output wire [            1:0] s_axil_bresp,
    output wire                   s_axil_bvalid,
    input  wire                   s_axil_bready,
    input  wire [`PK_AXIL_AW-1:0] s_axil_araddr,
    input  wire                   s_axil_arvalid,
    output wire                   s_axil_arready,
    output wire [`PK_AXIL_DW-1:0] s_axil_rdata,
    output wire [            1:0] s_axil_rresp,
    output wire                   s_axil_rvalid,
    input  wire                   s_axil_rready,
    output wire                   irq,
    input  wire                   clk,
    input  wire                   rst,
    input  wire [ `PK_INIT_N-1:0] unit_init_done,
    output wire                   sys_ready,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    /* verilator lint_off UNUSEDSIGNAL */  // the snapshot comes from pk_tbase
    input  wire [ `PK_FCYC_W-1:0] tb_fcyc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   tb_sf_start,
    input  wire                   tb_locked,
    input  wire [ `PK_WORD_W-1:0] tb_snap_word,
    input  wire [ `PK_FCYC_W-1:0] tb_snap_fcyc,
    output wire                   snap_req,
    input  wire                   dba_busy,
    output wire [ `PK_FCYC_W-1:0] cfg_cutoff,
    output wire [ `PK_FCYC_W-1:0] cfg_deadline,
    output wire [            7:0] cfg_poll_period,
    output wire [           15:0] cfg_poll_words,
    output wire [            7:0] cfg_poll_limit,
    output wire [            7:0] cfg_stale_frames,
    output wire [ `PK_WORD_W-1:0] cfg_qw_allow,
    output wire [           17:0] cfg_abort_lead,
    output wire [  `PK_EQD_W-1:0] cfg_eqd_max,
    output wire [           15:0] cfg_resp_time,
    output wire [          255:0] cfg_profiles,
    output wire [            9:0] cfg_ovh_max,
    output wire [         2047:0] cfg_pinned,
    output wire [          255:0] cfg_pin_onu,
    output wire [           63:0] cfg_pin_prof,
    output wire [          159:0] cfg_pin_order,
    output wire [            5:0] cfg_pin_count,
    output wire                   cfg_swap,
    output wire                   cfg_swap_wait,
    output wire                   cfg_swap_wait_next,
    output wire [ `PK_FCYC_W-1:0] cfg_cutoff_new,
    output wire [`PK_NUM_ONU-1:0] cfg_onu_changed,
    output wire [           15:0] cfg_disc_period,
    output wire [           16:0] cfg_disc_spread,
    output wire [            3:0] cfg_range_retry,
    output wire                   disc_now,
    output wire [           15:0] cfg_drift_window,
    output wire [           15:0] cfg_drift_thresh,
    output wire [            3:0] cfg_drift_shift,
    output wire [            7:0] cfg_miss_limit,
    input  wire                   dba_sla_rd_en,
    input  wire [`PK_ALLOC_W-1:0] dba_sla_rd_addr,
    input  wire                   rpt_sla_rd_en,
    input  wire [`PK_ALLOC_W-1:0] rpt_sla_rd_addr,
    output wire                   rpt_sla_rd_gnt,
    output wire                   sla_rd_valid_dba,
    output wire                   sla_rd_valid_rpt,
    output wire [          127:0] sla_rd_data,
    input  wire                   dba_onu_rd_en,
    input  wire [  `PK_ONU_W-1:0] dba_onu_rd_addr,
    input  wire                   range_onu_rd_en,
    input  wire [  `PK_ONU_W-1:0] range_onu_rd_addr,
    output wire                   range_onu_rd_gnt,
    output wire                   onu_rd_valid_dba,
    output wire                   onu_rd_valid_range,
    output wire [           63:0] onu_rd_data,
    output wire                   dbg_req,
    output wire                   dbg_sel,
    output wire [`PK_ALLOC_W-1:0] dbg_addr,
    input  wire                   dbg_ack,
    input  wire [          127:0] dbg_rdata,
    input  wire                   ev_deadline,
    input  wire                   ev_pin_drop,
    input  wire                   tb_missing,
    input  wire                   tb_slip,
    input  wire                   ev_rpt_accepted,
    input  wire [ `PK_DROP_N-1:0] ev_rpt_drop,
    input  wire                   ev_stale,
    input  wire                   ev_map_sent,
    input  wire                   ev_map_abort,
    input  wire                   ev_cut,
    input  wire                   ev_brx_late,
    input  wire                   ev_ntc_accepted,
    input  wire [            6:0] ev_ntc_miss,
    input  wire                   ev_range_fail,
    input  wire [  `PK_ONU_W-1:0] range_fail_onu,
    input  wire                   ev_ranged,
    input  wire                   ev_disc_ovf,
    input  wire                   ev_mon_unmatched,
    input  wire                   ev_mon_missing,
    input  wire                   ev_mon_suspend,
    input  wire [  `PK_ONU_W-1:0] mon_suspend_onu,
    input  wire [            1:0] mon_suspend_cause,
    input  wire [            1:0] ev_rogue,
    input  wire [           31:0] rogue_frame_count,
    input  wire [           21:0] disc_log_data,
    input  wire                   disc_log_valid,
    input  wire [            5:0] disc_log_level,
    output wire                   disc_log_pop,
    output wire                   stat_req,
    output wire [            1:0] stat_op,
    output wire [`PK_ALLOC_W-1:0] stat_index,
    output wire                   stat_sel,
    input  wire                   stat_ack,
    input  wire [           47:0] stat_rdata,
    input  wire                   stat_busy
);

  localparam [31:0] ID_VALUE = 32'h504B_4442;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam [2:0] CAP_OPTIONS = {ROGUE_EN != 0, STAT_EN != 0, NOTICE_EN != 0};
  localparam [31:0] CAP_VALUE = {8'd10, 8'd8, 13'd0, CAP_OPTIONS};

  // Word addresses
  localparam [9:0] A_ID = 10'h000;
  localparam [9:0] A_VERSION = 10'h001;
  localparam [9:0] A_CAP = 10'h002;
  localparam [9:0] A_CTRL = 10'h004;
  localparam [9:0] A_STATUS = 10'h005;
  localparam [9:0] A_REFUSE = 10'h006;
  localparam [9:0] A_TIME_FRAME = 10'h00C;
  localparam [9:0] A_TIME_WORD = 10'h00D;
  localparam [9:0] A_TIME_CYCLE = 10'h00E;
  localparam [9:0] A_CUTOFF = 10'h020;
  localparam [9:0] A_DEADLINE = 10'h021;
  localparam [9:0] A_POLL = 10'h022;
  localparam [9:0] A_STALE = 10'h023;
  localparam [9:0] A_QW_ALLOW = 10'h024;
  localparam [9:0] A_T_EQ = 10'h025;
  localparam [9:0] A_TX_LATENCY = 10'h026;
  localparam [9:0] A_EQD_MAX = 10'h027;
  localparam [9:0] A_RESP_TIME = 10'h028;
  localparam [9:0] A_DISC_PERIOD = 10'h029;
  localparam [9:0] A_DISC_SPREAD = 10'h02A;
  localparam [9:0] A_RANGE_RETRY = 10'h02B;
  localparam [9:0] A_RANGE_CMD = 10'h02C;
  localparam [9:0] A_DRIFT_WINDOW = 10'h02D;
  localparam [9:0] A_DRIFT_THRESH = 10'h02E;
  localparam [9:0] A_MISS_LIMIT = 10'h02F;
  localparam [9:0] A_TBL_CMD = 10'h0C0;
  localparam [9:0] A_STAT_INDEX = 10'h0C8;
  localparam [9:0] A_STAT_LO = 10'h0C9;
  localparam [9:0] A_STAT_HI = 10'h0CA;
  localparam [9:0] A_STAT_CLEAR = 10'h0CB;
  localparam [9:0] A_STAT_STATUS = 10'h0CC;
  localparam [9:0] A_DISC_LOG = 10'h0D0;
  localparam [9:0] A_DISC_LEVEL = 10'h0D1;

  // Reset values
  localparam [16:0] RST_CUTOFF = 17'd50000;
  localparam [16:0] RST_DEADLINE = 17'd60000;
  localparam [31:0] RST_POLL = 32'h0008_1008;
  localparam [7:0] RST_STALE = 8'd64;
  localparam [16:0] RST_T_EQ = 17'd10000;
  localparam [15:0] RST_TX_LATENCY = 16'd2000;
  localparam [21:0] RST_EQD_MAX = 22'd1600000;
  localparam [63:0] RST_PROFILE = 64'h0000_2808_5020_4020;
  localparam [17:0] RST_ABORT_LEAD = 18'd12000;
  localparam [9:0] RST_OVH_MAX = 10'd128;
  localparam [3:0] RST_RANGE_RETRY = 4'd3;
  localparam [15:0] RST_DRIFT_WINDOW = 16'd512;
  localparam [19:0] RST_DRIFT_THRESH = 20'h4_0010;
  localparam [7:0] RST_MISS_LIMIT = 8'd4;

  localparam [1:0] STAT_OP_READ = 2'd0;
  localparam [1:0] STAT_OP_CLEAR = 2'd1;
  localparam [1:0] STAT_OP_CLEAR_ALL = 2'd2;

  localparam [31:0] PROF_A_MASK = 32'hFFFF_FFFF;
  localparam [31:0] PROF_B_MASK = 32'h0000_FFFF;
  localparam [31:0] PIN_A_MASK = 32'h8001_FFFF;
  localparam [31:0] PIN_B_MASK = 32'h3FF1_FFFF;

  localparam [2:0] E_IDLE = 3'd0;
  localparam [2:0] E_EXEC = 3'd1;
  localparam [2:0] E_WIN = 3'd2;
  localparam [2:0] E_RESP = 3'd3;
  localparam [2:0] E_STAT = 3'd4;

  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_ACT = 3'd1;
  localparam [2:0] W_ACT_WAIT = 3'd2;
  localparam [2:0] W_SH = 3'd3;
  localparam [2:0] W_SH_WAIT = 3'd4;
  localparam [2:0] W_DBG = 3'd5;
  localparam [2:0] W_DONE = 3'd6;

  localparam [1:0] CM_IDLE = 2'd0;
  localparam [1:0] CM_CHECK = 2'd1;
  localparam [1:0] CM_WAIT = 2'd2;
  localparam [1:0] CM_COPY = 2'd3;


  // INTERNAL PORTS
  wire                   chk_onu_rd_en;
  wire [            7:0] chk_onu_rd_addr;
  wire                   chk_sla_rd_en;
  wire [            9:0] chk_sla_rd_addr;
  wire                   onu_sh_rd_valid;
  wire [           63:0] onu_sh_rd_data;
  wire                   sla_sh_rd_valid;
  wire [          127:0] sla_sh_rd_data;
  wire                   sla_sh_gnt;
  wire                   onu_sh_gnt;
  wire                   sla_win_gnt;
  wire                   onu_win_gnt;
  wire                   sla_win_valid;
  wire                   onu_win_valid;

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

  // Address groups
  wire is_global = (acc_word_reg >= A_CUTOFF) && (acc_word_reg <= A_RANGE_RETRY);
  wire is_profile = (acc_word_reg[9:3] == 7'h08);
  wire is_pinned = (acc_word_reg[9:6] == 4'h2);
  wire is_tbl_data = (acc_word_reg[9:2] == 8'h31);
  wire is_shadow_reg = is_global || is_profile || is_pinned;

  // TABLE COMMAND DECODE
  wire [2:0] cmd_table = acc_wdata_reg[18:16];
  wire [9:0] cmd_index = acc_wdata_reg[9:0];
  wire cmd_write = acc_wdata_reg[31];
  wire cmd_onu_table = cmd_table[0];  // tables 1, 3 and 5 have 256 entries
  wire cmd_bad = (cmd_table[2:1] == 2'b11) || (cmd_onu_table && (cmd_index[9:8] != 2'b00)) ||
      (cmd_write && (cmd_table[2:1] != 2'b00));

  wire commit_pending;
  wire shadow_refused = wr_exec && commit_pending &&
      (is_shadow_reg || ((acc_word_reg == A_TBL_CMD) && !cmd_bad && cmd_write));
  wire cmd_go = wr_exec && (acc_word_reg == A_TBL_CMD) && !cmd_bad && !shadow_refused;
  wire exec_err = !sys_ready_reg ||
      (acc_write_reg && (acc_word_reg == A_TBL_CMD) && cmd_bad) || shadow_refused;
  wire reg_wr = wr_exec && !shadow_refused;

  // SHADOW AND ACTIVE GLOBALS
  reg [16:0] sh_cutoff_reg;
  reg [16:0] sh_deadline_reg;
  reg [31:0] sh_poll_reg;
  reg [7:0] sh_stale_reg;
  reg [16:0] sh_qw_reg;
  reg [16:0] sh_t_eq_reg;
  reg [15:0] sh_tx_latency_reg;
  reg [21:0] sh_eqd_max_reg;
  reg [15:0] sh_resp_time_reg;
  reg [255:0] sh_profiles_reg;
  reg [2047:0] sh_pinned_reg;
  reg [15:0] sh_disc_period_reg;
  reg [16:0] sh_disc_spread_reg;
  reg [3:0] sh_range_retry_reg;

  always @(posedge clk) begin
    if (rst) begin
      sh_cutoff_reg      <= RST_CUTOFF;
      sh_deadline_reg    <= RST_DEADLINE;
      sh_poll_reg        <= RST_POLL;
      sh_stale_reg       <= RST_STALE;
      sh_qw_reg          <= 17'd0;
      sh_t_eq_reg        <= RST_T_EQ;
      sh_tx_latency_reg  <= RST_TX_LATENCY;
      sh_eqd_max_reg     <= RST_EQD_MAX;
      sh_resp_time_reg   <= 16'd0;
      sh_profiles_reg    <= {4{RST_PROFILE}};
      sh_pinned_reg      <= 2048'd0;
      sh_disc_period_reg <= 16'd0;
      sh_disc_spread_reg <= 17'd0;
      sh_range_retry_reg <= RST_RANGE_RETRY;
    end else if (reg_wr) begin
      case (acc_word_reg)
        A_CUTOFF: sh_cutoff_reg <= acc_wdata_reg[16:0];
        A_DEADLINE: sh_deadline_reg <= acc_wdata_reg[16:0];
        A_POLL: sh_poll_reg <= acc_wdata_reg;
        A_STALE: sh_stale_reg <= acc_wdata_reg[7:0];
        A_QW_ALLOW: sh_qw_reg <= acc_wdata_reg[16:0];
        A_T_EQ: sh_t_eq_reg <= acc_wdata_reg[16:0];
        A_TX_LATENCY: sh_tx_latency_reg <= acc_wdata_reg[15:0];
        A_EQD_MAX: sh_eqd_max_reg <= acc_wdata_reg[21:0];
        A_RESP_TIME: sh_resp_time_reg <= acc_wdata_reg[15:0];
        A_DISC_PERIOD: sh_disc_period_reg <= acc_wdata_reg[15:0];
        A_DISC_SPREAD: sh_disc_spread_reg <= acc_wdata_reg[16:0];
        A_RANGE_RETRY: sh_range_retry_reg <= acc_wdata_reg[3:0];
        default: begin
        end
      endcase
      if (is_profile) begin
        if (acc_word_reg[0])
          sh_profiles_reg[acc_word_reg[2:1]*64+32+:32] <= acc_wdata_reg & PROF_B_MASK;
        else sh_profiles_reg[acc_word_reg[2:1]*64+:32] <= acc_wdata_reg & PROF_A_MASK;
      end
      if (is_pinned) begin
        if (acc_word_reg[0])
          sh_pinned_reg[acc_word_reg[5:1]*64+32+:32] <= acc_wdata_reg & PIN_B_MASK;
        else sh_pinned_reg[acc_word_reg[5:1]*64+:32] <= acc_wdata_reg & PIN_A_MASK;
      end
    end
  end

  reg [16:0] act_cutoff_reg;
  reg [16:0] act_deadline_reg;
  reg [31:0] act_poll_reg;
  reg [7:0] act_stale_reg;
  reg [16:0] act_qw_reg;
  reg [21:0] act_eqd_max_reg;
  reg [15:0] act_resp_time_reg;
  reg [255:0] act_profiles_reg;
  reg [2047:0] act_pinned_reg;
  reg [17:0] act_abort_lead_reg;
  reg [9:0] act_ovh_max_reg;
  reg [159:0] act_pin_order_reg;
  reg [5:0] act_pin_count_reg;
  reg [`PK_NUM_ONU-1:0] act_onu_changed_reg;
  reg [255:0] act_pin_onu_reg;
  reg [63:0] act_pin_prof_reg;
  reg [15:0] act_disc_period_reg;
  reg [16:0] act_disc_spread_reg;
  reg [3:0] act_range_retry_reg;
  reg bank_sel_reg;
  reg swap_reg;

  wire swap_now;
  wire [17:0] chk_abort_lead;
  wire [9:0] chk_ovh_max;
  wire [159:0] chk_pin_order;
  wire [5:0] chk_pin_count;
  wire [255:0] chk_pin_onu;
  wire [63:0] chk_pin_prof;
  reg  [`PK_NUM_ONU-1:0] onu_diff_reg;  // shadow ONU entry differs from the active one in MODE or PRESET

  always @(posedge clk) begin
    if (rst) begin
      act_cutoff_reg      <= RST_CUTOFF;
      act_deadline_reg    <= RST_DEADLINE;
      act_poll_reg        <= RST_POLL;
      act_stale_reg       <= RST_STALE;
      act_qw_reg          <= 17'd0;
      act_eqd_max_reg     <= RST_EQD_MAX;
      act_resp_time_reg   <= 16'd0;
      act_profiles_reg    <= {4{RST_PROFILE}};
      act_pinned_reg      <= 2048'd0;
      act_abort_lead_reg  <= RST_ABORT_LEAD;
      act_ovh_max_reg     <= RST_OVH_MAX;
      act_pin_order_reg   <= 160'd0;
      act_pin_count_reg   <= 6'd0;
      act_onu_changed_reg <= {`PK_NUM_ONU{1'b0}};
      act_pin_onu_reg     <= 256'd0;
      act_pin_prof_reg    <= 64'd0;
      act_disc_period_reg <= 16'd0;
      act_disc_spread_reg <= 17'd0;
      act_range_retry_reg <= RST_RANGE_RETRY;
      bank_sel_reg        <= 1'b0;
      swap_reg            <= 1'b0;
    end else begin
      swap_reg <= swap_now;
      if (swap_now) begin
        act_cutoff_reg      <= sh_cutoff_reg;
        act_deadline_reg    <= sh_deadline_reg;
        act_poll_reg        <= sh_poll_reg;
        act_stale_reg       <= sh_stale_reg;
        act_qw_reg          <= sh_qw_reg;
        act_eqd_max_reg     <= sh_eqd_max_reg;
        act_resp_time_reg   <= sh_resp_time_reg;
        act_profiles_reg    <= sh_profiles_reg;
        act_pinned_reg      <= sh_pinned_reg;
        act_abort_lead_reg  <= chk_abort_lead;
        act_ovh_max_reg     <= chk_ovh_max;
        act_pin_order_reg   <= chk_pin_order;
        act_pin_count_reg   <= chk_pin_count;
        act_onu_changed_reg <= onu_diff_reg;
        act_pin_onu_reg     <= chk_pin_onu;
        act_pin_prof_reg    <= chk_pin_prof;
        act_disc_period_reg <= sh_disc_period_reg;
        act_disc_spread_reg <= sh_disc_spread_reg;
        act_range_retry_reg <= sh_range_retry_reg;
        bank_sel_reg        <= !bank_sel_reg;
      end
    end
  end

  // COMMIT
  reg [1:0] cm_state_reg;
  reg [3:0] refuse_reason_reg;
  reg [9:0] refuse_index_reg;
  wire chk_busy;
  wire chk_done;
  wire chk_pass;
  wire [3:0] chk_reason;
  wire [9:0] chk_index;
  wire sla_copy_busy;
  wire onu_copy_busy;
  wire commit_start = reg_wr && (acc_word_reg == A_CTRL) && acc_wdata_reg[0] &&
      (cm_state_reg == CM_IDLE);

  assign commit_pending = (cm_state_reg != CM_IDLE);
  assign swap_now = (cm_state_reg == CM_WAIT) && tb_sf_start;

  // Swap waiting, now and in the next cycle, for the cutoff hold of pk_tbase
  assign cfg_swap_wait = (cm_state_reg == CM_WAIT);
  assign cfg_swap_wait_next = ((cm_state_reg == CM_CHECK) && chk_done && chk_pass) ||
      ((cm_state_reg == CM_WAIT) && !swap_now);

  always @(posedge clk) begin
    if (rst) begin
      cm_state_reg      <= CM_IDLE;
      refuse_reason_reg <= `PK_RSN_NONE;
      refuse_index_reg  <= 10'd0;
    end else begin
      case (cm_state_reg)
        CM_IDLE: begin
          if (commit_start) cm_state_reg <= CM_CHECK;
        end
        CM_CHECK: begin
          if (chk_done && chk_pass) cm_state_reg <= CM_WAIT;
          else if (chk_done) begin
            cm_state_reg      <= CM_IDLE;
            refuse_reason_reg <= chk_reason;
            refuse_index_reg  <= chk_index;
          end
        end
        CM_WAIT: begin
          if (swap_now) cm_state_reg <= CM_COPY;
        end
        default: begin
          if (!swap_reg && !sla_copy_busy && !onu_copy_busy) cm_state_reg <= CM_IDLE;
        end
      endcase
    end
  end

  pk_csr_check u_check (
      .clk         (clk),
      .rst         (rst),
      .start       (commit_start),
      .profiles    (sh_profiles_reg),
      .pinned      (sh_pinned_reg),
      .cutoff      (sh_cutoff_reg),
      .deadline    (sh_deadline_reg),
      .t_eq        (sh_t_eq_reg),
      .tx_latency  (sh_tx_latency_reg),
      .qw_allow    (sh_qw_reg),
      .eqd_max     (sh_eqd_max_reg),
      .resp_time   (sh_resp_time_reg),
      .poll_limit  (sh_poll_reg[15:8]),
      .poll_words  (sh_poll_reg[31:16]),
      .onu_rd_en   (chk_onu_rd_en),
      .onu_rd_addr (chk_onu_rd_addr),
      .onu_rd_valid(onu_sh_rd_valid),
      .onu_rd_data (onu_sh_rd_data),
      .sla_rd_en   (chk_sla_rd_en),
      .sla_rd_addr (chk_sla_rd_addr),
      .sla_rd_valid(sla_sh_rd_valid),
      .sla_rd_data (sla_sh_rd_data),
      .busy        (chk_busy),
      .done        (chk_done),
      .pass        (chk_pass),
      .reason      (chk_reason),
      .index       (chk_index),
      .pin_order   (chk_pin_order),
      .pin_count   (chk_pin_count),
      .pin_onu     (chk_pin_onu),
      .pin_prof    (chk_pin_prof),
      .ovh_max     (chk_ovh_max),
      .abort_lead  (chk_abort_lead)
  );

  // TABLE WINDOW
  reg [2:0] win_state_reg;
  reg [2:0] win_table_reg;
  reg [9:0] win_index_reg;
  reg win_write_reg;
  reg [127:0] tbl_data_reg;
  reg [31:0] tbl_cmd_reg;
  reg dbg_req_reg;


  wire win_sh = (win_state_reg == W_SH) && !chk_busy;
  wire sla_sh_en = chk_busy ? chk_sla_rd_en : (win_sh && (win_table_reg == 3'd0));
  wire onu_sh_en = chk_busy ? chk_onu_rd_en : (win_sh && (win_table_reg == 3'd1));
  wire sla_win_rd = (win_state_reg == W_ACT) && (win_table_reg == 3'd2);
  wire onu_win_rd = (win_state_reg == W_ACT) && (win_table_reg != 3'd2);
  wire [1:0] onu_new_mode = tbl_data_reg[`PK_ONU_MODE];
  wire [21:0] onu_new_preset = tbl_data_reg[`PK_ONU_PRESET];
  wire onu_changed = (onu_new_mode != onu_rd_data[`PK_ONU_MODE]) ||
      ((onu_new_mode == `PK_MODE_PRESET) && (onu_new_preset != onu_rd_data[`PK_ONU_PRESET]));

  always @(posedge clk) begin
    if (rst) begin
      win_state_reg <= W_IDLE;
      win_table_reg <= 3'd0;
      win_index_reg <= 10'd0;
      win_write_reg <= 1'b0;
      dbg_req_reg   <= 1'b0;
      onu_diff_reg  <= {`PK_NUM_ONU{1'b0}};
    end else begin
      if (swap_now) onu_diff_reg <= {`PK_NUM_ONU{1'b0}};
      case (win_state_reg)
        W_IDLE: begin
          if (cmd_go) begin
            win_table_reg <= cmd_table;
            win_index_reg <= cmd_index;
            win_write_reg <= cmd_write;
            if (cmd_table == 3'd0) win_state_reg <= W_SH;
            else if (cmd_table == 3'd1) win_state_reg <= cmd_write ? W_ACT : W_SH;
            else if (cmd_table[2:1] == 2'b01) win_state_reg <= W_ACT;
            else begin
              win_state_reg <= W_DBG;
              dbg_req_reg   <= 1'b1;
            end
          end
        end
        W_ACT: begin
          if (sla_win_gnt || onu_win_gnt) win_state_reg <= W_ACT_WAIT;
        end
        W_ACT_WAIT: begin
          if (sla_win_valid) win_state_reg <= W_DONE;
          else if (onu_win_valid && win_write_reg) begin
            onu_diff_reg[win_index_reg[7:0]] <= onu_changed;
            win_state_reg <= W_SH;
          end else if (onu_win_valid) win_state_reg <= W_DONE;
        end
        W_SH: begin
          if (win_write_reg && (sla_sh_gnt || onu_sh_gnt)) win_state_reg <= W_DONE;
          else if (sla_sh_gnt || onu_sh_gnt) win_state_reg <= W_SH_WAIT;
        end
        W_SH_WAIT: begin
          if (sla_sh_rd_valid || onu_sh_rd_valid) win_state_reg <= W_DONE;
        end
        W_DBG: begin
          if (dbg_ack) begin
            dbg_req_reg   <= 1'b0;
            win_state_reg <= W_DONE;
          end
        end
        default: win_state_reg <= W_IDLE;
      endcase
    end
  end

  // Staging registers: firmware writes, or the result of a read command.
  always @(posedge clk) begin
    if (rst) begin
      tbl_data_reg <= 128'd0;
      tbl_cmd_reg  <= 32'd0;
    end else begin
      if (reg_wr && is_tbl_data) tbl_data_reg[acc_word_reg[1:0]*32+:32] <= acc_wdata_reg;
      if (cmd_go) tbl_cmd_reg <= acc_wdata_reg;
      if ((win_state_reg == W_ACT_WAIT) && sla_win_valid) tbl_data_reg <= sla_rd_data;
      if ((win_state_reg == W_ACT_WAIT) && onu_win_valid && !win_write_reg) begin
        tbl_data_reg <= {64'd0, onu_rd_data};
      end
      if ((win_state_reg == W_SH_WAIT) && sla_sh_rd_valid) tbl_data_reg <= sla_sh_rd_data;
      if ((win_state_reg == W_SH_WAIT) && onu_sh_rd_valid) tbl_data_reg <= {64'd0, onu_sh_rd_data};
      if ((win_state_reg == W_DBG) && dbg_ack) begin
        tbl_data_reg <= win_table_reg[0] ? {64'd0, dbg_rdata[63:0]} : dbg_rdata;
      end
    end
  end

  assign dbg_req  = dbg_req_reg;
  assign dbg_sel  = win_table_reg[0];
  assign dbg_addr = win_index_reg;

  // TABLE BANKS
  wire sla_sweep_done;
  wire onu_sweep_done;

  pk_csr_bank #(
      .DEPTH(`PK_NUM_ALLOC),
      .WIDTH(128),
      .AW   (`PK_ALLOC_W)
  ) u_sla_bank (
      .clk         (clk),
      .rst         (rst),
      .bank_sel    (bank_sel_reg),
      .sweep_done  (sla_sweep_done),
      .copy_start  (swap_reg),
      .copy_busy   (sla_copy_busy),
      .dba_rd_en   (dba_sla_rd_en),
      .dba_rd_addr (dba_sla_rd_addr),
      .win_rd_en   (sla_win_rd),
      .win_rd_addr (win_index_reg),
      .win_rd_gnt  (sla_win_gnt),
      .cl_rd_en    (rpt_sla_rd_en),
      .cl_rd_addr  (rpt_sla_rd_addr),
      .cl_rd_gnt   (rpt_sla_rd_gnt),
      .rd_valid_dba(sla_rd_valid_dba),
      .rd_valid_win(sla_win_valid),
      .rd_valid_cl (sla_rd_valid_rpt),
      .rd_data     (sla_rd_data),
      .sh_en       (sla_sh_en),
      .sh_we       (!chk_busy && win_write_reg),
      .sh_addr     (chk_busy ? chk_sla_rd_addr : win_index_reg),
      .sh_wr_data  (tbl_data_reg),
      .sh_gnt      (sla_sh_gnt),
      .sh_rd_valid (sla_sh_rd_valid),
      .sh_rd_data  (sla_sh_rd_data)
  );

  pk_csr_bank #(
      .DEPTH(`PK_NUM_ONU),
      .WIDTH(64),
      .AW   (`PK_ONU_W)
  ) u_onu_bank (
      .clk         (clk),
      .rst         (rst),
      .bank_sel    (bank_sel_reg),
      .sweep_done  (onu_sweep_done),
      .copy_start  (swap_reg),
      .copy_busy   (onu_copy_busy),
      .dba_rd_en   (dba_onu_rd_en),
      .dba_rd_addr (dba_onu_rd_addr),
      .win_rd_en   (onu_win_rd),
      .win_rd_addr (win_index_reg[7:0]),
      .win_rd_gnt  (onu_win_gnt),
      .cl_rd_en    (range_onu_rd_en),
      .cl_rd_addr  (range_onu_rd_addr),
      .cl_rd_gnt   (range_onu_rd_gnt),
      .rd_valid_dba(onu_rd_valid_dba),
      .rd_valid_win(onu_win_valid),
      .rd_valid_cl (onu_rd_valid_range),
      .rd_data     (onu_rd_data),
      .sh_en       (onu_sh_en),
      .sh_we       (!chk_busy && win_write_reg),
      .sh_addr     (chk_busy ? chk_onu_rd_addr : win_index_reg[7:0]),
      .sh_wr_data  (tbl_data_reg[63:0]),
      .sh_gnt      (onu_sh_gnt),
      .sh_rd_valid (onu_sh_rd_valid),
      .sh_rd_data  (onu_sh_rd_data)
  );

  always @(posedge clk) begin
    if (rst) sys_ready_reg <= 1'b0;
    else sys_ready_reg <= (&unit_init_done) && sla_sweep_done && onu_sweep_done;
  end

  // IMMEDIATE CONFIGURATION
  reg [15:0] drift_window_reg;
  reg [19:0] drift_thresh_reg;
  reg [7:0] miss_limit_reg;
  reg disc_now_reg;

  always @(posedge clk) begin
    if (rst) begin
      drift_window_reg <= RST_DRIFT_WINDOW;
      drift_thresh_reg <= RST_DRIFT_THRESH;
      miss_limit_reg   <= RST_MISS_LIMIT;
      disc_now_reg     <= 1'b0;
    end else begin
      disc_now_reg <= reg_wr && (acc_word_reg == A_RANGE_CMD) && acc_wdata_reg[0];
      if (reg_wr && (acc_word_reg == A_DRIFT_WINDOW)) drift_window_reg <= acc_wdata_reg[15:0];
      if (reg_wr && (acc_word_reg == A_DRIFT_THRESH)) drift_thresh_reg <= acc_wdata_reg[19:0];
      if (reg_wr && (acc_word_reg == A_MISS_LIMIT)) miss_limit_reg <= acc_wdata_reg[7:0];
    end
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
      .ev_refused       (chk_done && !chk_pass && (cm_state_reg == CM_CHECK)),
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
      A_CTRL: rd_value = {31'd0, commit_pending};
      A_STATUS:
      rd_value = {27'd0, dba_busy, bank_sel_reg, commit_pending, sys_ready_reg, tb_locked};
      A_REFUSE: rd_value = {6'd0, refuse_index_reg, 12'd0, refuse_reason_reg};
      A_TIME_FRAME: rd_value = tb_frame;
      A_TIME_WORD: rd_value = {15'd0, tb_snap_word};
      A_TIME_CYCLE: rd_value = {15'd0, tb_snap_fcyc};
      A_CUTOFF: rd_value = {15'd0, sh_cutoff_reg};
      A_DEADLINE: rd_value = {15'd0, sh_deadline_reg};
      A_POLL: rd_value = sh_poll_reg;
      A_STALE: rd_value = {24'd0, sh_stale_reg};
      A_QW_ALLOW: rd_value = {15'd0, sh_qw_reg};
      A_T_EQ: rd_value = {15'd0, sh_t_eq_reg};
      A_TX_LATENCY: rd_value = {16'd0, sh_tx_latency_reg};
      A_EQD_MAX: rd_value = {10'd0, sh_eqd_max_reg};
      A_RESP_TIME: rd_value = {16'd0, sh_resp_time_reg};
      A_DISC_PERIOD: rd_value = {16'd0, sh_disc_period_reg};
      A_DISC_SPREAD: rd_value = {15'd0, sh_disc_spread_reg};
      A_RANGE_RETRY: rd_value = {28'd0, sh_range_retry_reg};
      A_DRIFT_WINDOW: rd_value = {16'd0, drift_window_reg};
      A_DRIFT_THRESH: rd_value = {12'd0, drift_thresh_reg};
      A_MISS_LIMIT: rd_value = {24'd0, miss_limit_reg};
      A_TBL_CMD: rd_value = tbl_cmd_reg;
      A_STAT_INDEX: rd_value = {15'd0, stat_sel_reg, 6'd0, stat_index_reg};
      A_STAT_HI: rd_value = {16'd0, stat_hi_reg};
      A_STAT_STATUS: rd_value = {31'd0, stat_busy && (STAT_EN != 0)};
      A_DISC_LOG: rd_value = disc_log_valid ? {1'b1, 9'd0, disc_log_data} : 32'd0;
      A_DISC_LEVEL: rd_value = {26'd0, disc_log_level};
      default: begin
        if (ev_rd_hit) rd_value = ev_rd_value;
        else if (is_profile) rd_value = sh_profiles_reg[acc_word_reg[2:0]*32+:32];
        else if (is_pinned) rd_value = sh_pinned_reg[acc_word_reg[5:0]*32+:32];
        else if (is_tbl_data) rd_value = tbl_data_reg[acc_word_reg[1:0]*32+:32];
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
          if (win_state_reg == W_DONE) exec_state_reg <= E_RESP;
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
  assign sys_ready        = sys_ready_reg;
  assign snap_req         = snap_req_reg;
  assign cfg_cutoff       = act_cutoff_reg;
  assign cfg_deadline     = act_deadline_reg;
  assign cfg_poll_period  = act_poll_reg[7:0];
  assign cfg_poll_limit   = act_poll_reg[15:8];
  assign cfg_poll_words   = act_poll_reg[31:16];
  assign cfg_stale_frames = act_stale_reg;
  assign cfg_qw_allow     = act_qw_reg;
  assign cfg_abort_lead   = act_abort_lead_reg;
  assign cfg_eqd_max      = act_eqd_max_reg;
  assign cfg_resp_time    = act_resp_time_reg;
  assign cfg_profiles     = act_profiles_reg;
  assign cfg_ovh_max      = act_ovh_max_reg;
  assign cfg_pinned       = act_pinned_reg;
  assign cfg_pin_order    = act_pin_order_reg;
  assign cfg_pin_count    = act_pin_count_reg;
  assign cfg_swap         = swap_reg;
  assign cfg_cutoff_new   = sh_cutoff_reg;
  assign cfg_onu_changed  = act_onu_changed_reg;
  assign cfg_pin_onu      = act_pin_onu_reg;
  assign cfg_pin_prof     = act_pin_prof_reg;
  assign cfg_disc_period  = act_disc_period_reg;
  assign cfg_disc_spread  = act_disc_spread_reg;
  assign cfg_range_retry  = act_range_retry_reg;
  assign disc_now         = disc_now_reg;
  assign cfg_drift_window = drift_window_reg;
  assign cfg_drift_thresh = drift_thresh_reg[15:0];
  assign cfg_drift_shift  = drift_thresh_reg[19:16];
  assign cfg_miss_limit   = miss_limit_reg;
  assign disc_log_pop     = disc_log_pop_reg;
  assign stat_req         = stat_req_reg;
  assign stat_op          = stat_op_reg;
  assign stat_index       = stat_req_index_reg;
  assign stat_sel         = stat_sel_reg;

endmodule
