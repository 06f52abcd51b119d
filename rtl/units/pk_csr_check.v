// Commit check of the shadow bank, with the sequence of its passes and the verdict.
`include "pk_defs.vh"

module pk_csr_check (
    input  wire                                clk,
    input  wire                                rst,
    input  wire                                start,
    input  wire [                       255:0] profiles,
    input  wire [       `PK_NUM_PINNED*64-1:0] pinned,
    input  wire [              `PK_FCYC_W-1:0] cutoff,
    input  wire [              `PK_FCYC_W-1:0] deadline,
    input  wire [              `PK_WORD_W-1:0] t_eq,
    input  wire [                        15:0] tx_latency,
    input  wire [              `PK_WORD_W-1:0] qw_allow,
    input  wire [               `PK_EQD_W-1:0] eqd_max,
    input  wire [                        15:0] resp_time,
    input  wire [                         7:0] poll_limit,
    input  wire [                        15:0] poll_words,
    output wire                                onu_rd_en,
    output wire [               `PK_ONU_W-1:0] onu_rd_addr,
    input  wire                                onu_rd_valid,
    input  wire [                        63:0] onu_rd_data,
    output wire                                sla_rd_en,
    output wire [             `PK_ALLOC_W-1:0] sla_rd_addr,
    input  wire                                sla_rd_valid,
    input  wire [                       127:0] sla_rd_data,
    output wire                                busy,
    output wire                                done,
    output wire                                pass,
    output wire [                         3:0] reason,
    output wire [             `PK_ALLOC_W-1:0] index,
    output wire [`PK_NUM_PINNED*`PK_PIN_W-1:0] pin_order,
    output wire [                         5:0] pin_count,
    output wire [`PK_NUM_PINNED*`PK_ONU_W-1:0] pin_onu,
    output wire [        `PK_NUM_PINNED*2-1:0] pin_prof,
    output wire [                         9:0] ovh_max,
    output wire [                        17:0] abort_lead
);

  localparam [4:0] C_IDLE = 5'd0;
  localparam [4:0] C_PRF0 = 5'd1;
  localparam [4:0] C_PRF1 = 5'd2;
  localparam [4:0] C_PRF2 = 5'd3;
  localparam [4:0] C_PRF3 = 5'd4;
  localparam [4:0] C_ONU = 5'd5;
  localparam [4:0] C_SLA = 5'd6;
  localparam [4:0] C_PIN = 5'd7;
  localparam [4:0] C_SORT = 5'd8;
  localparam [4:0] C_OVL = 5'd9;
  localparam [4:0] C_TIME0 = 5'd10;
  localparam [4:0] C_TIME1 = 5'd11;
  localparam [4:0] C_TIME2 = 5'd12;
  localparam [4:0] C_SUM0 = 5'd13;
  localparam [4:0] C_SUM1 = 5'd14;
  localparam [4:0] C_SUM2 = 5'd15;
  localparam [4:0] C_SUM3 = 5'd16;
  localparam [4:0] C_SUM4 = 5'd17;
  localparam [4:0] C_END = 5'd18;

  localparam [3:0] DRAIN = 4'd8;  // covers the read latency and the data pipelines
  localparam [3:0] OVL_DRAIN = 4'd2;

  // The slot passes end on the bit above the slot number, so the slot count is a power of two.
  localparam integer PIN_AW = $clog2(`PK_NUM_PINNED);
  localparam integer PIN_LAST_INDEX = `PK_NUM_PINNED - 1;
  localparam [4:0] PIN_LAST = PIN_LAST_INDEX[4:0];

  reg [4:0] state_reg;
  reg [10:0] issue_reg;  // read address, then step counter
  reg [3:0] drain_reg;

  // RULE BLOCK STEPS
  wire [3:0] prf_step = {
    state_reg == C_PRF3, state_reg == C_PRF2, state_reg == C_PRF1, state_reg == C_PRF0
  };
  wire [2:0] time_step = {state_reg == C_TIME2, state_reg == C_TIME1, state_reg == C_TIME0};
  wire [4:0] sum_step = {
    state_reg == C_SUM4,
    state_reg == C_SUM3,
    state_reg == C_SUM2,
    state_reg == C_SUM1,
    state_reg == C_SUM0
  };

  // READ ISSUE
  assign onu_rd_en   = (state_reg == C_ONU) && (issue_reg < 11'd256);
  assign onu_rd_addr = issue_reg[`PK_ONU_W-1:0];
  assign sla_rd_en   = (state_reg == C_SLA) && !issue_reg[10];
  assign sla_rd_addr = issue_reg[`PK_ALLOC_W-1:0];

  // PROFILE RULES
  wire [39:0] overhead;
  wire prf_fail;
  wire [1:0] prf_index;
  wire mon_fail;

  pk_csr_check_profile u_profile (
      .clk      (clk),
      .rst      (rst),
      .start    (start),
      .step     (prf_step),
      .profiles (profiles),
      .overhead (overhead),
      .ovh_max  (ovh_max),
      .prf_fail (prf_fail),
      .prf_index(prf_index),
      .mon_fail (mon_fail)
  );

  // TABLE RULES
  wire mode_fail;
  wire [`PK_ONU_W-1:0] mode_index;
  wire range_fail;
  wire [`PK_ONU_W-1:0] range_index;
  wire aonu_fail;
  wire [`PK_ALLOC_W-1:0] aonu_index;
  wire rate_fail;
  wire [`PK_ALLOC_W-1:0] rate_index;
  wire ranging_seen;
  wire [`PK_ONU_W-1:0] ranging_index;
  wire [31:0] acc_rate;
  wire [31:0] acc_ovh;
  wire [10:0] rec_count;
  wire entry_valid;
  wire [`PK_ALLOC_W-1:0] entry_alloc;
  wire entry_en;
  wire [`PK_ONU_W-1:0] entry_onu;
  wire [1:0] entry_prof;

  pk_csr_check_table u_table (
      .clk          (clk),
      .rst          (rst),
      .start        (start),
      .onu_pass     (state_reg == C_ONU),
      .sla_pass     (state_reg == C_SLA),
      .overhead     (overhead),
      .onu_rd_valid (onu_rd_valid),
      .onu_rd_data  (onu_rd_data),
      .sla_rd_en    (sla_rd_en),
      .sla_rd_addr  (sla_rd_addr),
      .sla_rd_valid (sla_rd_valid),
      .sla_rd_data  (sla_rd_data),
      .mode_fail    (mode_fail),
      .mode_index   (mode_index),
      .range_fail   (range_fail),
      .range_index  (range_index),
      .aonu_fail    (aonu_fail),
      .aonu_index   (aonu_index),
      .rate_fail    (rate_fail),
      .rate_index   (rate_index),
      .ranging_seen (ranging_seen),
      .ranging_index(ranging_index),
      .acc_rate     (acc_rate),
      .acc_ovh      (acc_ovh),
      .rec_count    (rec_count),
      .entry_valid  (entry_valid),
      .entry_alloc  (entry_alloc),
      .entry_en     (entry_en),
      .entry_onu    (entry_onu),
      .entry_prof   (entry_prof)
  );

  // PINNED SLOT RULES
  wire [31:0] acc_pin;
  wire pfr_fail;
  wire [4:0] pfr_index;
  wire ovl_fail;
  wire [4:0] ovl_index;

  pk_csr_check_pin u_pin (
      .clk        (clk),
      .rst        (rst),
      .start      (start),
      .pin_pass   (state_reg == C_PIN),
      .sort_pass  (state_reg == C_SORT),
      .ovl_pass   (state_reg == C_OVL),
      .issue      (issue_reg[5:0]),
      .pinned     (pinned),
      .overhead   (overhead),
      .entry_valid(entry_valid),
      .entry_alloc(entry_alloc),
      .entry_en   (entry_en),
      .entry_onu  (entry_onu),
      .entry_prof (entry_prof),
      .pin_order  (pin_order),
      .pin_count  (pin_count),
      .pin_onu    (pin_onu),
      .pin_prof   (pin_prof),
      .acc_pin    (acc_pin),
      .pfr_fail   (pfr_fail),
      .pfr_index  (pfr_index),
      .ovl_fail   (ovl_fail),
      .ovl_index  (ovl_index)
  );

  // BUDGET RULES
  wire sum_loops_done;
  wire tl_fail;
  wire rf_fail;
  wire adm_fail;
  wire rec_fail;

  pk_csr_check_budget u_budget (
      .clk           (clk),
      .rst           (rst),
      .start         (start),
      .time_step     (time_step),
      .sum_step      (sum_step),
      .cutoff        (cutoff),
      .deadline      (deadline),
      .t_eq          (t_eq),
      .tx_latency    (tx_latency),
      .qw_allow      (qw_allow),
      .eqd_max       (eqd_max),
      .resp_time     (resp_time),
      .poll_limit    (poll_limit),
      .poll_words    (poll_words),
      .ranging_ovh   (overhead[9:0]),
      .ovh_max       (ovh_max),
      .ranging_seen  (ranging_seen),
      .pin_count     (pin_count),
      .acc_pin       (acc_pin),
      .acc_rate      (acc_rate),
      .acc_ovh       (acc_ovh),
      .rec_count     (rec_count),
      .sum_loops_done(sum_loops_done),
      .tl_fail       (tl_fail),
      .rf_fail       (rf_fail),
      .adm_fail      (adm_fail),
      .rec_fail      (rec_fail),
      .abort_lead    (abort_lead)
  );

  // SEQUENCE

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= C_IDLE;
      issue_reg <= 11'd0;
      drain_reg <= 4'd0;
    end else begin
      case (state_reg)
        C_IDLE: begin
          if (start) state_reg <= C_PRF0;
        end
        C_PRF0:  state_reg <= C_PRF1;
        C_PRF1:  state_reg <= C_PRF2;
        C_PRF2:  state_reg <= C_PRF3;
        C_PRF3: begin
          state_reg <= C_ONU;
          issue_reg <= 11'd0;
          drain_reg <= 4'd0;
        end
        C_ONU: begin
          if (issue_reg < 11'd256) issue_reg <= issue_reg + 1'b1;
          else if (drain_reg != DRAIN) drain_reg <= drain_reg + 1'b1;
          else begin
            state_reg <= C_SLA;
            issue_reg <= 11'd0;
            drain_reg <= 4'd0;
          end
        end
        C_SLA: begin
          if (!issue_reg[10]) issue_reg <= issue_reg + 1'b1;
          else if (drain_reg != DRAIN) drain_reg <= drain_reg + 1'b1;
          else begin
            state_reg <= C_PIN;
            issue_reg <= 11'd0;
            drain_reg <= 4'd0;
          end
        end
        C_PIN: begin
          if (!issue_reg[PIN_AW]) issue_reg <= issue_reg + 1'b1;
          else if (drain_reg != 4'd3) drain_reg <= drain_reg + 1'b1;
          else begin
            state_reg <= C_SORT;
            issue_reg <= 11'd0;
          end
        end
        C_SORT: begin
          issue_reg <= issue_reg + 1'b1;
          drain_reg <= 4'd0;
          if (issue_reg[4:0] == PIN_LAST) begin
            state_reg <= C_OVL;
            issue_reg <= 11'd0;
          end
        end
        C_OVL: begin
          if (!issue_reg[PIN_AW]) issue_reg <= issue_reg + 1'b1;
          else if (drain_reg != OVL_DRAIN) drain_reg <= drain_reg + 1'b1;
          else state_reg <= C_TIME0;
        end
        C_TIME0: state_reg <= C_TIME1;
        C_TIME1: state_reg <= C_TIME2;
        C_TIME2: state_reg <= C_SUM0;
        C_SUM0: begin
          if (sum_loops_done) state_reg <= C_SUM1;
        end
        C_SUM1:  state_reg <= C_SUM2;
        C_SUM2:  state_reg <= C_SUM3;
        C_SUM3:  state_reg <= C_SUM4;
        C_SUM4:  state_reg <= C_END;
        default: state_reg <= C_IDLE;
      endcase
    end
  end

  // VERDICT
  reg       pass_reg;
  reg [3:0] reason_reg;
  reg [9:0] index_reg;
  reg       done_reg;
  reg [3:0] verdict;

  always @(*) begin
    verdict = `PK_RSN_NONE;
    if (mode_fail) verdict = `PK_RSN_MODE;
    else if (range_fail) verdict = `PK_RSN_ALLOC_RANGE;
    else if (aonu_fail) verdict = `PK_RSN_ALLOC_ONU;
    else if (rate_fail) verdict = `PK_RSN_RATE;
    else if (prf_fail) verdict = `PK_RSN_PROFILE;
    else if (mon_fail) verdict = `PK_RSN_MONITOR;
    else if (pfr_fail) verdict = `PK_RSN_PIN_FRAME;
    else if (ovl_fail) verdict = `PK_RSN_PIN_OVERLAP;
    else if (tl_fail) verdict = `PK_RSN_TIMELINE;
    else if (adm_fail) verdict = `PK_RSN_ADMISSION;
    else if (rec_fail) verdict = `PK_RSN_RECORDS;
    else if (rf_fail) verdict = `PK_RSN_RANGE_FIT;
  end

  always @(posedge clk) begin
    if (rst) begin
      done_reg   <= 1'b0;
      pass_reg   <= 1'b0;
      reason_reg <= `PK_RSN_NONE;
      index_reg  <= 10'd0;
    end else begin
      done_reg <= (state_reg == C_END);
      if (state_reg == C_END) begin
        pass_reg   <= (verdict == `PK_RSN_NONE);
        reason_reg <= verdict;
        if (mode_fail) index_reg <= {2'b00, mode_index};
        else if (range_fail) index_reg <= {2'b00, range_index};
        else if (aonu_fail) index_reg <= aonu_index;
        else if (rate_fail) index_reg <= rate_index;
        else if (prf_fail) index_reg <= {8'd0, prf_index};
        else if (mon_fail) index_reg <= 10'd0;
        else if (pfr_fail) index_reg <= {5'd0, pfr_index};
        else if (ovl_fail) index_reg <= {5'd0, ovl_index};
        else if (!tl_fail && !adm_fail && !rec_fail && rf_fail) index_reg <= {2'b00, ranging_index};
        else index_reg <= 10'd0;
      end
    end
  end

  // RESULTS
  assign busy   = (state_reg != C_IDLE) || done_reg;
  assign done   = done_reg;
  assign pass   = pass_reg;
  assign reason = reason_reg;
  assign index  = index_reg;

endmodule
