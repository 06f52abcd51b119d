// Shadow and active configuration, the commit sequence and the immediate registers.
`include "pk_defs.vh"

module pk_csr_config (
    input  wire                                clk,
    input  wire                                rst,
    input  wire                                reg_wr,
    input  wire [                         9:0] reg_word,
    input  wire [             `PK_AXIL_DW-1:0] reg_wdata,
    output wire                                reg_shadow,
    output wire                                rd_hit,
    output wire [                        31:0] rd_value,
    input  wire                                tb_sf_start,
    output wire                                commit_pending,
    output wire                                refused,
    output wire                                swap_now,
    output wire                                swap,
    output wire                                bank_sel,
    input  wire                                run_bank,
    input  wire                                sla_copy_busy,
    input  wire                                onu_copy_busy,
    input  wire [             `PK_NUM_ONU-1:0] onu_diff,
    output wire                                chk_busy,
    output wire                                chk_onu_rd_en,
    output wire [                         7:0] chk_onu_rd_addr,
    input  wire                                onu_sh_rd_valid,
    input  wire [                        63:0] onu_sh_rd_data,
    output wire                                chk_sla_rd_en,
    output wire [                         9:0] chk_sla_rd_addr,
    input  wire                                sla_sh_rd_valid,
    input  wire [                       127:0] sla_sh_rd_data,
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
    output wire                                cfg_swap_wait,
    output wire                                cfg_swap_wait_next,
    output wire [              `PK_FCYC_W-1:0] cfg_cutoff_new,
    output wire [             `PK_NUM_ONU-1:0] cfg_onu_changed,
    output wire [                        15:0] cfg_disc_period,
    output wire [                        16:0] cfg_disc_spread,
    output wire [                         3:0] cfg_range_retry,
    output wire                                disc_now,
    output wire [                        15:0] cfg_drift_window,
    output wire [                        15:0] cfg_drift_thresh,
    output wire [                         3:0] cfg_drift_shift,
    output wire [                         7:0] cfg_miss_limit
);

  // Word addresses
  localparam [9:0] A_CTRL = 10'h004;
  localparam [9:0] A_REFUSE = 10'h006;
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

  localparam [31:0] PROF_A_MASK = 32'hFFFF_FFFF;
  localparam [31:0] PROF_B_MASK = 32'h0000_FFFF;
  localparam [31:0] PIN_A_MASK = 32'h8001_FFFF;
  localparam [31:0] PIN_B_MASK = 32'h3FF1_FFFF;

  localparam integer PINS = `PK_NUM_PINNED;
  localparam integer PIN_BITS = PINS * 64;
  localparam integer PIN_LAST_INDEX = PINS - 1;
  localparam [4:0] PIN_LAST = PIN_LAST_INDEX[4:0];

  localparam [1:0] CM_IDLE = 2'd0;
  localparam [1:0] CM_CHECK = 2'd1;
  localparam [1:0] CM_WAIT = 2'd2;
  localparam [1:0] CM_COPY = 2'd3;

  // Address groups
  wire is_global = (reg_word >= A_CUTOFF) && (reg_word <= A_RANGE_RETRY);
  wire is_profile = (reg_word[9:3] == 7'h08);
  wire is_pinned = (reg_word[9:6] == 4'h2);

  assign reg_shadow = is_global || is_profile || is_pinned;

  // Slots missing from a reduced build read 0 and ignore writes.
  wire pin_present;

  generate
    if (PINS < 32) begin : g_pin_few
      assign pin_present = (reg_word[5:1] <= PIN_LAST);
    end else begin : g_pin_all
      assign pin_present = 1'b1;
    end
  endgenerate

  // SHADOW GLOBALS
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
  reg [PIN_BITS-1:0] sh_pinned_reg;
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
      sh_pinned_reg      <= {PIN_BITS{1'b0}};
      sh_disc_period_reg <= 16'd0;
      sh_disc_spread_reg <= 17'd0;
      sh_range_retry_reg <= RST_RANGE_RETRY;
    end else if (reg_wr) begin
      case (reg_word)
        A_CUTOFF: sh_cutoff_reg <= reg_wdata[16:0];
        A_DEADLINE: sh_deadline_reg <= reg_wdata[16:0];
        A_POLL: sh_poll_reg <= reg_wdata;
        A_STALE: sh_stale_reg <= reg_wdata[7:0];
        A_QW_ALLOW: sh_qw_reg <= reg_wdata[16:0];
        A_T_EQ: sh_t_eq_reg <= reg_wdata[16:0];
        A_TX_LATENCY: sh_tx_latency_reg <= reg_wdata[15:0];
        A_EQD_MAX: sh_eqd_max_reg <= reg_wdata[21:0];
        A_RESP_TIME: sh_resp_time_reg <= reg_wdata[15:0];
        A_DISC_PERIOD: sh_disc_period_reg <= reg_wdata[15:0];
        A_DISC_SPREAD: sh_disc_spread_reg <= reg_wdata[16:0];
        A_RANGE_RETRY: sh_range_retry_reg <= reg_wdata[3:0];
        default: begin
        end
      endcase
      if (is_profile) begin
        if (reg_word[0]) sh_profiles_reg[reg_word[2:1]*64+32+:32] <= reg_wdata & PROF_B_MASK;
        else sh_profiles_reg[reg_word[2:1]*64+:32] <= reg_wdata & PROF_A_MASK;
      end
      if (is_pinned && pin_present) begin
        if (reg_word[0]) sh_pinned_reg[reg_word[5:1]*64+32+:32] <= reg_wdata & PIN_B_MASK;
        else sh_pinned_reg[reg_word[5:1]*64+:32] <= reg_wdata & PIN_A_MASK;
      end
    end
  end

  // ACTIVE GLOBALS
  reg [16:0] act_cutoff_reg;
  reg [16:0] act_deadline_reg;
  reg [31:0] act_poll_reg;
  reg [7:0] act_stale_reg;
  reg [16:0] act_qw_reg;
  reg [21:0] act_eqd_max_reg;
  reg [15:0] act_resp_time_reg;
  reg [255:0] act_profiles_reg;
  reg [PIN_BITS-1:0] act_pinned_reg;
  reg [17:0] act_abort_lead_reg;
  reg [9:0] act_ovh_max_reg;
  reg [PINS*`PK_PIN_W-1:0] act_pin_order_reg;
  reg [5:0] act_pin_count_reg;
  reg [`PK_NUM_ONU-1:0] act_onu_changed_reg;
  reg [PINS*`PK_ONU_W-1:0] act_pin_onu_reg;
  reg [PINS*2-1:0] act_pin_prof_reg;
  reg [15:0] act_disc_period_reg;
  reg [16:0] act_disc_spread_reg;
  reg [3:0] act_range_retry_reg;
  reg bank_sel_reg;
  reg swap_reg;
  reg [31:0] old_poll_reg;
  reg [7:0] old_stale_reg;
  reg [255:0] old_profiles_reg;
  reg [9:0] old_ovh_max_reg;

  wire [17:0] chk_abort_lead;
  wire [9:0] chk_ovh_max;
  wire [PINS*`PK_PIN_W-1:0] chk_pin_order;
  wire [5:0] chk_pin_count;
  wire [PINS*`PK_ONU_W-1:0] chk_pin_onu;
  wire [PINS*2-1:0] chk_pin_prof;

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
      act_pinned_reg      <= {PIN_BITS{1'b0}};
      act_abort_lead_reg  <= RST_ABORT_LEAD;
      act_ovh_max_reg     <= RST_OVH_MAX;
      act_pin_order_reg   <= {PINS * `PK_PIN_W{1'b0}};
      act_pin_count_reg   <= 6'd0;
      act_onu_changed_reg <= {`PK_NUM_ONU{1'b0}};
      act_pin_onu_reg     <= {PINS * `PK_ONU_W{1'b0}};
      act_pin_prof_reg    <= {PINS * 2{1'b0}};
      act_disc_period_reg <= 16'd0;
      act_disc_spread_reg <= 17'd0;
      act_range_retry_reg <= RST_RANGE_RETRY;
      bank_sel_reg        <= 1'b0;
      swap_reg            <= 1'b0;
      old_poll_reg        <= RST_POLL;
      old_stale_reg       <= RST_STALE;
      old_profiles_reg    <= {4{RST_PROFILE}};
      old_ovh_max_reg     <= RST_OVH_MAX;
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
        act_onu_changed_reg <= onu_diff;
        act_pin_onu_reg     <= chk_pin_onu;
        act_pin_prof_reg    <= chk_pin_prof;
        act_disc_period_reg <= sh_disc_period_reg;
        act_disc_spread_reg <= sh_disc_spread_reg;
        act_range_retry_reg <= sh_range_retry_reg;
        bank_sel_reg        <= !bank_sel_reg;
        old_poll_reg        <= act_poll_reg;
        old_stale_reg       <= act_stale_reg;
        old_profiles_reg    <= act_profiles_reg;
        old_ovh_max_reg     <= act_ovh_max_reg;
      end
    end
  end

  // COMMIT
  reg [1:0] cm_state_reg;
  reg [3:0] refuse_reason_reg;
  reg [9:0] refuse_index_reg;
  wire chk_done;
  wire chk_pass;
  wire [3:0] chk_reason;
  wire [9:0] chk_index;
  wire commit_start = reg_wr && (reg_word == A_CTRL) && reg_wdata[0] && (cm_state_reg == CM_IDLE);

  assign commit_pending = (cm_state_reg != CM_IDLE);
  assign swap_now = (cm_state_reg == CM_WAIT) && tb_sf_start;
  assign refused = chk_done && !chk_pass && (cm_state_reg == CM_CHECK);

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
      disc_now_reg <= reg_wr && (reg_word == A_RANGE_CMD) && reg_wdata[0];
      if (reg_wr && (reg_word == A_DRIFT_WINDOW)) drift_window_reg <= reg_wdata[15:0];
      if (reg_wr && (reg_word == A_DRIFT_THRESH)) drift_thresh_reg <= reg_wdata[19:0];
      if (reg_wr && (reg_word == A_MISS_LIMIT)) miss_limit_reg <= reg_wdata[7:0];
    end
  end

  // READ MUX
  // Words 0x020 to 0x02F all answer here. RANGE_CMD reads 0.
  reg [31:0] rd_value_mux;

  assign rd_hit = (reg_word == A_CTRL) || (reg_word == A_REFUSE) || (reg_word[9:4] == 6'h02) ||
      is_profile || is_pinned;
  assign rd_value = rd_value_mux;

  always @(*) begin
    rd_value_mux = 32'd0;
    case (reg_word)
      A_CTRL: rd_value_mux = {31'd0, commit_pending};
      A_REFUSE: rd_value_mux = {6'd0, refuse_index_reg, 12'd0, refuse_reason_reg};
      A_CUTOFF: rd_value_mux = {15'd0, sh_cutoff_reg};
      A_DEADLINE: rd_value_mux = {15'd0, sh_deadline_reg};
      A_POLL: rd_value_mux = sh_poll_reg;
      A_STALE: rd_value_mux = {24'd0, sh_stale_reg};
      A_QW_ALLOW: rd_value_mux = {15'd0, sh_qw_reg};
      A_T_EQ: rd_value_mux = {15'd0, sh_t_eq_reg};
      A_TX_LATENCY: rd_value_mux = {16'd0, sh_tx_latency_reg};
      A_EQD_MAX: rd_value_mux = {10'd0, sh_eqd_max_reg};
      A_RESP_TIME: rd_value_mux = {16'd0, sh_resp_time_reg};
      A_DISC_PERIOD: rd_value_mux = {16'd0, sh_disc_period_reg};
      A_DISC_SPREAD: rd_value_mux = {15'd0, sh_disc_spread_reg};
      A_RANGE_RETRY: rd_value_mux = {28'd0, sh_range_retry_reg};
      A_DRIFT_WINDOW: rd_value_mux = {16'd0, drift_window_reg};
      A_DRIFT_THRESH: rd_value_mux = {12'd0, drift_thresh_reg};
      A_MISS_LIMIT: rd_value_mux = {24'd0, miss_limit_reg};
      default: begin
        if (is_profile) rd_value_mux = sh_profiles_reg[reg_word[2:0]*32+:32];
        else if (is_pinned && pin_present) rd_value_mux = sh_pinned_reg[reg_word[5:0]*32+:32];
      end
    endcase
  end

  // RUN VALUES
  // A run that took its cutoff before the last swap plans to its end with the
  // values active at that cutoff. No later swap can come before it ends,
  // because copy-back and with it the commit wait for that run.
  wire run_old = (run_bank != bank_sel_reg);
  wire [31:0] run_poll = run_old ? old_poll_reg : act_poll_reg;

  // OUTPUTS
  assign swap             = swap_reg;
  assign bank_sel         = bank_sel_reg;
  assign cfg_cutoff       = act_cutoff_reg;
  assign cfg_deadline     = act_deadline_reg;
  assign run_poll_period  = run_poll[7:0];
  assign run_poll_limit   = run_poll[15:8];
  assign run_poll_words   = run_poll[31:16];
  assign run_stale_frames = run_old ? old_stale_reg : act_stale_reg;
  assign cfg_qw_allow     = act_qw_reg;
  assign cfg_abort_lead   = act_abort_lead_reg;
  assign cfg_eqd_max      = act_eqd_max_reg;
  assign cfg_resp_time    = act_resp_time_reg;
  assign cfg_prof0        = act_profiles_reg[`PK_PRF_W-1:0];
  assign run_profiles     = run_old ? old_profiles_reg : act_profiles_reg;
  assign run_ovh_max      = run_old ? old_ovh_max_reg : act_ovh_max_reg;
  assign cfg_pinned       = act_pinned_reg;
  assign cfg_pin_order    = act_pin_order_reg;
  assign cfg_pin_count    = act_pin_count_reg;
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

endmodule
