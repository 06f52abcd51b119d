// Restoring divider for the surplus share, one quotient bit per cycle.
`include "pk_defs.vh"

module pk_dba_div (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   start,
    input  wire [ `PK_WORD_W-1:0] numer,
    input  wire [ `PK_WSUM_W-1:0] denom,
    output wire                   done,
    output wire [`PK_SHARE_W-1:0] quot
);

  localparam integer STEPS = `PK_SHARE_W;
  localparam integer REM_W = `PK_WSUM_W;
  localparam [5:0] LAST_STEP = STEPS[5:0] - 6'd1;

  reg  [`PK_SHARE_W-1:0] dividend_reg;
  reg  [ `PK_WSUM_W-1:0] denom_reg;
  reg  [      REM_W-1:0] rem_reg;
  reg  [            5:0] step_reg;
  reg                    busy_reg;
  reg                    done_reg;
  reg  [`PK_SHARE_W-1:0] quot_reg;

  wire [        REM_W:0] rem_shift = {rem_reg, dividend_reg[`PK_SHARE_W-1]};
  wire [      REM_W+1:0] rem_diff = {1'b0, rem_shift} - {2'b00, denom_reg};
  wire                   fits = !rem_diff[REM_W+1];

  assign done = done_reg;
  assign quot = quot_reg;

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      step_reg <= 6'd0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg <= 1'b1;
        step_reg <= 6'd0;
      end else if (busy_reg) begin
        step_reg <= step_reg + 6'd1;
        if (step_reg == LAST_STEP) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    if (start) begin
      dividend_reg <= {numer, {(`PK_SHARE_W - `PK_WORD_W) {1'b0}}};
      denom_reg    <= denom;
      rem_reg      <= {REM_W{1'b0}};
      quot_reg     <= {`PK_SHARE_W{1'b0}};
    end else if (busy_reg) begin
      dividend_reg <= {dividend_reg[`PK_SHARE_W-2:0], 1'b0};
      rem_reg      <= fits ? rem_diff[REM_W-1:0] : rem_shift[REM_W-1:0];
      quot_reg     <= {quot_reg[`PK_SHARE_W-2:0], fits};
    end
  end

endmodule
