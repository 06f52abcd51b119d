`include "pk_defs.vh"

module csr_event_prop (
    input wire                  clk,
    input wire                  rst,
    input wire                  reg_wr,
    input wire [           9:0] reg_word,
    input wire [          31:0] reg_wdata,
    input wire                  tb_locked,
    input wire                  tb_missing,
    input wire                  tb_slip,
    input wire                  ev_refused,
    input wire                  ev_shadow_wr,
    input wire                  ev_swapped,
    input wire                  ev_deadline,
    input wire                  ev_pin_drop,
    input wire                  ev_rpt_accepted,
    input wire [`PK_DROP_N-1:0] ev_rpt_drop,
    input wire                  ev_stale,
    input wire                  ev_map_sent,
    input wire                  ev_map_abort,
    input wire                  ev_cut,
    input wire                  ev_brx_late,
    input wire                  ev_ntc_accepted,
    input wire [           6:0] ev_ntc_miss,
    input wire                  ev_range_fail,
    input wire [ `PK_ONU_W-1:0] range_fail_onu,
    input wire                  ev_ranged,
    input wire                  ev_disc_ovf,
    input wire                  ev_mon_unmatched,
    input wire                  ev_mon_missing,
    input wire                  ev_mon_suspend,
    input wire [ `PK_ONU_W-1:0] mon_suspend_onu,
    input wire [           1:0] mon_suspend_cause,
    input wire [           1:0] ev_rogue,
    input wire [          31:0] rogue_frame_count
);
  localparam [9:0] A_FLAGS = 10'h008;
  localparam [9:0] A_REPORTS = 10'h010;  // counter 0
  localparam [9:0] A_NOTICE_MISS = 10'h01F;  // counter 15
  localparam [9:0] A_NTC_LATE = 10'h031;  // counter 17

  wire        rd_hit;
  wire [31:0] rd_value;
  wire        irq_level;

  pk_csr_event #(
      .ROGUE_EN(1)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .reg_wr           (reg_wr),
      .reg_word         (reg_word),
      .reg_wdata        (reg_wdata),
      .rd_hit           (rd_hit),
      .rd_value         (rd_value),
      .irq_level        (irq_level),
      .tb_locked        (tb_locked),
      .tb_missing       (tb_missing),
      .tb_slip          (tb_slip),
      .ev_refused       (ev_refused),
      .ev_shadow_wr     (ev_shadow_wr),
      .ev_swapped       (ev_swapped),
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

  // EVENTS OF THE LAST CYCLE
  // An event reaches its flag and counter two edges after its input.
  reg [`PK_FL_N-1:0] flag_ev;
  reg [`PK_FL_N-1:0] flag_ev_reg;
  reg [3:0] miss_count;
  reg [3:0] report_inc_reg;
  reg [3:0] miss_inc_reg;
  reg [3:0] late_inc_reg;
  reg locked_reg;
  integer i;

  always @(*) begin
    flag_ev = {`PK_FL_N{1'b0}};
    flag_ev[`PK_FL_MISSING] = tb_missing;
    flag_ev[`PK_FL_SLIP] = tb_slip;
    flag_ev[`PK_FL_DEADLINE] = ev_deadline;
    flag_ev[`PK_FL_ABORT] = ev_map_abort;
    flag_ev[`PK_FL_REFUSED] = ev_refused;
    flag_ev[`PK_FL_SHADOW_WR] = ev_shadow_wr;
    flag_ev[`PK_FL_RPT_DROP] = ev_rpt_drop != 0;
    flag_ev[`PK_FL_STALE] = ev_stale;
    flag_ev[`PK_FL_SWAPPED] = ev_swapped;
    flag_ev[`PK_FL_LOCK] = tb_locked && !locked_reg;
    flag_ev[`PK_FL_RANGE_FAIL] = ev_range_fail;
    flag_ev[`PK_FL_SUSPEND] = ev_mon_suspend;
    flag_ev[`PK_FL_NOTICE_MISS] = ev_pin_drop || (ev_ntc_miss != 0);
    flag_ev[`PK_FL_ROGUE] = ev_rogue != 0;
    flag_ev[`PK_FL_BRX_LATE] = ev_brx_late;
    flag_ev[`PK_FL_DISC_OVF] = ev_disc_ovf;
    flag_ev[`PK_FL_RANGED] = ev_ranged;
    flag_ev[`PK_FL_UNMATCHED] = ev_mon_unmatched;
    flag_ev[`PK_FL_MISS_BURST] = ev_mon_missing;

    miss_count = ev_pin_drop;
    for (i = 0; i < 7; i = i + 1) miss_count = miss_count + ev_ntc_miss[i];
  end

  always @(posedge clk) begin
    if (rst) begin
      flag_ev_reg    <= {`PK_FL_N{1'b0}};
      report_inc_reg <= 4'd0;
      miss_inc_reg   <= 4'd0;
      late_inc_reg   <= 4'd0;
      locked_reg     <= 1'b0;
    end else begin
      flag_ev_reg    <= flag_ev;
      report_inc_reg <= ev_rpt_accepted;
      miss_inc_reg   <= miss_count;
      late_inc_reg   <= ev_ntc_miss[0];
      locked_reg     <= tb_locked;
    end
  end

  // NEXT VALUE OF THE WORD READ
  // A write of ones clears flags, an event of the same cycle sets its flag
  // again, a counter write leaves only the increment of that cycle, and a
  // counter stops at all ones.
  reg  [31:0] expect_reg;
  reg  [ 9:0] expect_word_reg;
  reg         expect_valid_reg;
  wire        write_here = reg_wr && !rst;
  reg  [ 3:0] inc;
  reg  [32:0] sum;
  reg  [31:0] next_value;

  always @(*) begin
    case (reg_word)
      A_REPORTS: inc = report_inc_reg;
      A_NOTICE_MISS: inc = miss_inc_reg;
      default: inc = late_inc_reg;
    endcase
    sum = rd_value + inc;
    if (reg_word == A_FLAGS) begin
      next_value = (rd_value & ~(write_here ? reg_wdata : 32'd0)) | flag_ev_reg;
    end else if (write_here) begin
      next_value = inc;
    end else begin
      next_value = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
    end
  end

  always @(posedge clk) begin
    expect_valid_reg <= !rst && ((reg_word == A_FLAGS) || (reg_word == A_REPORTS) ||
                                 (reg_word == A_NOTICE_MISS) || (reg_word == A_NTC_LATE));
    expect_word_reg <= reg_word;
    expect_reg <= next_value;
  end

  // PROPERTIES
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (rst);
    if (started_reg && !rst && expect_valid_reg && (reg_word == expect_word_reg)) begin
      assert (rd_value == expect_reg);
    end
    if (started_reg && !rst && (reg_word == A_FLAGS)) assert (rd_value[31:`PK_FL_N] == 0);
  end
endmodule
