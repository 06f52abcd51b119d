// Flags, interrupt enables, event counters and the last-event registers.
`include "pk_defs.vh"

module pk_csr_event #(
    parameter ROGUE_EN = 1
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  reg_wr,
    input  wire [           9:0] reg_word,
    /* verilator lint_off UNUSEDSIGNAL */  // flags use the low bits only
    input  wire [          31:0] reg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  rd_hit,
    output wire [          31:0] rd_value,
    output wire                  irq_level,
    input  wire                  tb_locked,
    input  wire                  tb_missing,
    input  wire                  tb_slip,
    input  wire                  ev_refused,
    input  wire                  ev_shadow_wr,
    input  wire                  ev_swapped,
    input  wire                  ev_deadline,
    input  wire                  ev_pin_drop,
    input  wire                  ev_rpt_accepted,
    input  wire [`PK_DROP_N-1:0] ev_rpt_drop,
    input  wire                  ev_stale,
    input  wire                  ev_map_sent,
    input  wire                  ev_map_abort,
    input  wire                  ev_cut,
    input  wire                  ev_brx_late,
    input  wire                  ev_ntc_accepted,
    input  wire [           6:0] ev_ntc_miss,
    input  wire                  ev_range_fail,
    input  wire [ `PK_ONU_W-1:0] range_fail_onu,
    input  wire                  ev_ranged,
    input  wire                  ev_disc_ovf,
    input  wire                  ev_mon_unmatched,
    input  wire                  ev_mon_missing,
    input  wire                  ev_mon_suspend,
    input  wire [ `PK_ONU_W-1:0] mon_suspend_onu,
    input  wire [           1:0] mon_suspend_cause,
    input  wire [           1:0] ev_rogue,
    input  wire [          31:0] rogue_frame_count
);

  reg [31:0] rd_value_mux;

  assign rd_value = rd_value_mux;

  localparam NUM_FLAGS = `PK_FL_N;
  localparam NUM_COUNTERS = 32;
  localparam INC_W = 4;  // NOTICE_MISS can step by up to 8

  localparam [9:0] A_FLAGS = 10'h008;
  localparam [9:0] A_IRQ_EN = 10'h009;
  localparam [9:0] A_MON_ONU = 10'h0D4;
  localparam [9:0] A_RANGE_ONU = 10'h0D5;

  // Counter numbers: 0 to 15 at 0x040, 16 to 31 at 0x0C0
  localparam C_NOTICE_MISS = 15;
  localparam C_NTC_ACCEPTED = 16;
  localparam C_NTC_MISS = 17;
  localparam C_NTC_QW_DROP = 24;
  localparam C_RANGE_FAIL = 25;
  localparam C_DISC_OVF = 26;
  localparam C_MON_UNMATCHED = 27;
  localparam C_MON_MISSING = 28;
  localparam C_MON_SUSPEND = 29;
  localparam C_ROGUE_TOTAL = 30;

  wire [1:0] rogue_words = (ROGUE_EN != 0) ? ev_rogue : 2'd0;
  wire [31:0] rogue_frame = (ROGUE_EN != 0) ? rogue_frame_count : 32'd0;

  // NOTICE MISS CAUSES
  // Every cause of the cycle counts, so NOTICE_MISS equals the sum of the cause counters.
  wire [7:0] miss_causes = {ev_pin_drop, ev_ntc_miss};
  reg [INC_W-1:0] miss_sum;
  integer i;

  always @(*) begin
    miss_sum = {INC_W{1'b0}};
    for (i = 0; i < 8; i = i + 1) miss_sum = miss_sum + {{(INC_W - 1) {1'b0}}, miss_causes[i]};
  end

  // EVENT STAGE
  reg [(NUM_COUNTERS-1)*INC_W-1:0] cnt_inc_reg;
  reg [NUM_FLAGS-1:0] flag_ev_reg;
  reg locked_reg;

  always @(posedge clk) begin
    if (rst) begin
      cnt_inc_reg <= {(NUM_COUNTERS - 1) * INC_W{1'b0}};
      flag_ev_reg <= {NUM_FLAGS{1'b0}};
      locked_reg  <= 1'b0;
    end else begin
      locked_reg <= tb_locked;
      cnt_inc_reg <= {(NUM_COUNTERS - 1) * INC_W{1'b0}};
      cnt_inc_reg[0*INC_W+:INC_W] <= {3'd0, ev_rpt_accepted};
      cnt_inc_reg[1*INC_W+:INC_W] <= {3'd0, ev_rpt_drop[`PK_DROP_RANGE]};
      cnt_inc_reg[2*INC_W+:INC_W] <= {3'd0, ev_rpt_drop[`PK_DROP_DISABLED]};
      cnt_inc_reg[3*INC_W+:INC_W] <= {3'd0, ev_rpt_drop[`PK_DROP_ONU]};
      cnt_inc_reg[4*INC_W+:INC_W] <= {3'd0, ev_rpt_drop[`PK_DROP_INACTIVE]};
      cnt_inc_reg[5*INC_W+:INC_W] <= {3'd0, ev_rpt_drop[`PK_DROP_RSVD]};
      cnt_inc_reg[6*INC_W+:INC_W] <= {3'd0, ev_rpt_drop[`PK_DROP_TAG]};
      cnt_inc_reg[7*INC_W+:INC_W] <= {3'd0, ev_stale};
      cnt_inc_reg[8*INC_W+:INC_W] <= {3'd0, ev_map_sent};
      cnt_inc_reg[9*INC_W+:INC_W] <= {3'd0, ev_map_abort};
      cnt_inc_reg[10*INC_W+:INC_W] <= {3'd0, ev_deadline};
      cnt_inc_reg[11*INC_W+:INC_W] <= {3'd0, tb_missing};
      cnt_inc_reg[12*INC_W+:INC_W] <= {3'd0, tb_slip};
      cnt_inc_reg[13*INC_W+:INC_W] <= {3'd0, ev_cut};
      cnt_inc_reg[14*INC_W+:INC_W] <= {3'd0, ev_brx_late};
      cnt_inc_reg[C_NOTICE_MISS*INC_W+:INC_W] <= miss_sum;
      cnt_inc_reg[C_NTC_ACCEPTED*INC_W+:INC_W] <= {3'd0, ev_ntc_accepted};
      for (i = 0; i < 7; i = i + 1) begin
        cnt_inc_reg[(C_NTC_MISS+i)*INC_W+:INC_W] <= {3'd0, ev_ntc_miss[i]};
      end
      cnt_inc_reg[C_NTC_QW_DROP*INC_W+:INC_W] <= {3'd0, ev_pin_drop};
      cnt_inc_reg[C_RANGE_FAIL*INC_W+:INC_W] <= {3'd0, ev_range_fail};
      cnt_inc_reg[C_DISC_OVF*INC_W+:INC_W] <= {3'd0, ev_disc_ovf};
      cnt_inc_reg[C_MON_UNMATCHED*INC_W+:INC_W] <= {3'd0, ev_mon_unmatched};
      cnt_inc_reg[C_MON_MISSING*INC_W+:INC_W] <= {3'd0, ev_mon_missing};
      cnt_inc_reg[C_MON_SUSPEND*INC_W+:INC_W] <= {3'd0, ev_mon_suspend};
      cnt_inc_reg[C_ROGUE_TOTAL*INC_W+:INC_W] <= {2'd0, rogue_words};

      flag_ev_reg <= {NUM_FLAGS{1'b0}};
      flag_ev_reg[`PK_FL_MISSING] <= tb_missing;
      flag_ev_reg[`PK_FL_SLIP] <= tb_slip;
      flag_ev_reg[`PK_FL_DEADLINE] <= ev_deadline;
      flag_ev_reg[`PK_FL_ABORT] <= ev_map_abort;
      flag_ev_reg[`PK_FL_REFUSED] <= ev_refused;
      flag_ev_reg[`PK_FL_SHADOW_WR] <= ev_shadow_wr;
      flag_ev_reg[`PK_FL_RPT_DROP] <= |ev_rpt_drop;
      flag_ev_reg[`PK_FL_STALE] <= ev_stale;
      flag_ev_reg[`PK_FL_SWAPPED] <= ev_swapped;
      flag_ev_reg[`PK_FL_LOCK] <= tb_locked && !locked_reg;
      flag_ev_reg[`PK_FL_RANGE_FAIL] <= ev_range_fail;
      flag_ev_reg[`PK_FL_SUSPEND] <= ev_mon_suspend;
      flag_ev_reg[`PK_FL_NOTICE_MISS] <= |miss_causes;
      flag_ev_reg[`PK_FL_ROGUE] <= |rogue_words;
      flag_ev_reg[`PK_FL_BRX_LATE] <= ev_brx_late;
      flag_ev_reg[`PK_FL_DISC_OVF] <= ev_disc_ovf;
      flag_ev_reg[`PK_FL_RANGED] <= ev_ranged;
      flag_ev_reg[`PK_FL_UNMATCHED] <= ev_mon_unmatched;
      flag_ev_reg[`PK_FL_MISS_BURST] <= ev_mon_missing;
    end
  end

  // FLAGS
  reg [NUM_FLAGS-1:0] flags_reg;
  reg [NUM_FLAGS-1:0] irq_en_reg;
  reg irq_level_reg;
  wire [NUM_FLAGS-1:0] flags_clear =
      (reg_wr && (reg_word == A_FLAGS)) ? reg_wdata[NUM_FLAGS-1:0] : {NUM_FLAGS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      flags_reg     <= {NUM_FLAGS{1'b0}};
      irq_en_reg    <= {NUM_FLAGS{1'b0}};
      irq_level_reg <= 1'b0;
    end else begin
      flags_reg <= (flags_reg & ~flags_clear) | flag_ev_reg;
      if (reg_wr && (reg_word == A_IRQ_EN)) irq_en_reg <= reg_wdata[NUM_FLAGS-1:0];
      irq_level_reg <= |(flags_reg & irq_en_reg);
    end
  end

  // LAST EVENT
  reg [`PK_ONU_W+1:0] mon_onu_reg;
  reg [`PK_ONU_W-1:0] range_onu_reg;

  always @(posedge clk) begin
    if (rst) begin
      mon_onu_reg   <= {(`PK_ONU_W + 2) {1'b0}};
      range_onu_reg <= {`PK_ONU_W{1'b0}};
    end else begin
      if (ev_mon_suspend) mon_onu_reg <= {mon_suspend_cause, mon_suspend_onu};
      if (ev_range_fail) range_onu_reg <= range_fail_onu;
    end
  end

  // COUNTERS
  // Counters 0x040 to 0x07C sit at words 0x010 to 0x01F, the newer ones at 0x030 to 0x03F.
  wire is_counter = (reg_word[9:6] == 4'h0) && reg_word[4];
  wire [4:0] cnt_sel = {reg_word[5], reg_word[3:0]};
  reg [(NUM_COUNTERS-1)*32-1:0] cnt_reg;

  genvar c;
  generate
    for (c = 0; c < NUM_COUNTERS - 1; c = c + 1) begin : g_cnt
      wire clear = reg_wr && is_counter && (cnt_sel == c);
      wire [INC_W-1:0] inc = cnt_inc_reg[c*INC_W+:INC_W];
      wire [32:0] sum = {1'b0, cnt_reg[c*32+:32]} + {{(33 - INC_W) {1'b0}}, inc};

      always @(posedge clk) begin
        if (rst) cnt_reg[c*32+:32] <= 32'd0;
        else if (clear) cnt_reg[c*32+:32] <= {{(32 - INC_W) {1'b0}}, inc};
        else if (sum[32]) cnt_reg[c*32+:32] <= 32'hFFFF_FFFF;
        else cnt_reg[c*32+:32] <= sum[31:0];
      end
    end
  endgenerate

  // ROGUE_FRAME is pk_mon's own register, read through here and not cleared by a write.
  wire [NUM_COUNTERS*32-1:0] cnt_view = {rogue_frame, cnt_reg};

  // READ MUX
  assign rd_hit = is_counter || (reg_word == A_FLAGS) || (reg_word == A_IRQ_EN) ||
      (reg_word == A_MON_ONU) || (reg_word == A_RANGE_ONU);

  always @(*) begin
    rd_value_mux = 32'd0;
    case (reg_word)
      A_FLAGS: rd_value_mux[NUM_FLAGS-1:0] = flags_reg;
      A_IRQ_EN: rd_value_mux[NUM_FLAGS-1:0] = irq_en_reg;
      A_MON_ONU: rd_value_mux[`PK_ONU_W+1:0] = mon_onu_reg;
      A_RANGE_ONU: rd_value_mux[`PK_ONU_W-1:0] = range_onu_reg;
      default: begin
        if (is_counter) rd_value_mux = cnt_view[cnt_sel*32+:32];
      end
    endcase
  end

  assign irq_level = irq_level_reg;

endmodule
