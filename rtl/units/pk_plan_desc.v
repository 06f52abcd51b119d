// Burst descriptor with the strobe words resolved from the burst start.
`include "pk_defs.vh"

module pk_plan_desc (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [            35:0] prof_gp,
    input  wire [            31:0] prof_reset_lead,
    input  wire [            31:0] prof_open_lead,
    input  wire [            31:0] prof_close_lag,
    input  wire                    in_valid,
    input  wire [  `PK_WORD_W-1:0] in_start,
    input  wire [  `PK_PROF_W-1:0] in_prof,
    input  wire [   `PK_ONU_W-1:0] in_onu,
    input  wire [`PK_BD_OFS_W-1:0] in_close_start,
    input  wire [             1:0] in_kind,
    input  wire                    in_head,
    input  wire                    in_tail,
    input  wire [             9:0] in_first,
    input  wire [             4:0] in_count,
    input  wire [`PK_BD_OFS_W-1:0] in_last,
    output wire                    out_valid,
    output wire [ `PK_BURST_W-1:0] out_data
);

  reg out_valid_reg;
  reg [`PK_BURST_W-1:0] out_data_reg;

  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;

  reg                     d_valid_reg;
  reg  [            17:0] d_word_reg;
  reg  [            17:0] d_close_word_reg;
  reg  [  `PK_PROF_W-1:0] d_prof_reg;
  reg  [   `PK_ONU_W-1:0] d_onu_reg;
  reg  [             7:0] d_reset_lead_reg;
  reg  [             7:0] d_open_lead_reg;
  reg  [             7:0] d_close_lag_reg;
  reg  [             1:0] d_kind_reg;
  reg                     d_head_reg;
  reg                     d_tail_reg;
  reg  [             9:0] d_first_reg;
  reg  [             4:0] d_count_reg;
  reg  [`PK_BD_OFS_W-1:0] d_last_reg;

  wire [             7:0] reset_lead_sel = prof_reset_lead[in_prof*8+:8];
  wire [             7:0] open_lead_sel = prof_open_lead[in_prof*8+:8];
  wire [             7:0] close_lag_sel = prof_close_lag[in_prof*8+:8];
  wire [             8:0] gp_sel = prof_gp[in_prof*9+:9];

  // DELIMITER WORD
  always @(posedge clk) begin
    if (rst) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= in_valid;
    end
  end

  // A window closes its lock window after the delimiter of the last burst
  // that fits in it, so the close has its own base.
  always @(posedge clk) begin
    if (in_valid) begin
      d_word_reg <= {1'b0, in_start} + {9'd0, gp_sel};
      d_close_word_reg <= in_close_start + {9'd0, gp_sel};
      d_prof_reg <= in_prof;
      d_onu_reg <= in_onu;
      d_reset_lead_reg <= reset_lead_sel;
      d_open_lead_reg <= open_lead_sel;
      d_close_lag_reg <= close_lag_sel;
      d_kind_reg <= in_kind;
      d_head_reg <= in_head;
      d_tail_reg <= in_tail;
      d_first_reg <= in_first;
      d_count_reg <= in_count;
      d_last_reg <= in_last;
    end
  end

  // STROBE WORDS
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= d_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (d_valid_reg) begin
      out_data_reg <= {
        d_last_reg,
        d_kind_reg,
        d_count_reg,
        d_first_reg,
        d_word_reg,
        d_onu_reg,
        d_prof_reg,
        d_tail_reg ? d_close_word_reg + {10'd0, d_close_lag_reg} : `PK_BD_NONE,
        d_head_reg ? d_word_reg - {10'd0, d_open_lead_reg} : `PK_BD_NONE,
        d_head_reg ? d_word_reg - {10'd0, d_reset_lead_reg} : `PK_BD_NONE
      };
    end
  end

endmodule
