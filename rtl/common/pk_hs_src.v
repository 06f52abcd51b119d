// Source half of the four-phase request and acknowledge crossing.

// The payload changes only while the source is ready and the response is
// sampled only in the done cycle, so neither side may reset those data registers.
module pk_hs_src #(
    parameter STAGES = 2,
    parameter RT_CYCLES = 8  // source cycles of a full round trip to a 200 MHz or faster destination
) (
    input  wire clk,
    input  wire rst,
    input  wire start,
    input  wire ack_async,
    input  wire busy_async,
    output wire ready,
    output wire req,
    output wire done
);

  localparam integer RTW = $clog2(RT_CYCLES + 2);
  localparam [RTW-1:0] RT_END = RT_CYCLES;

  localparam [1:0] S_WAIT = 2'd0;  // after reset: round trip, then busy low
  localparam [1:0] S_IDLE = 2'd1;  // ready
  localparam [1:0] S_REQ = 2'd2;  // req high, waiting for ack high
  localparam [1:0] S_ACK = 2'd3;  // req low, waiting for ack low

  wire ack_s;
  wire busy_s;

  pk_sync_bit #(
      .STAGES(STAGES)
  ) u_sync_ack (
      .clk(clk),
      .rst(rst),
      .d  (ack_async),
      .q  (ack_s)
  );

  pk_sync_bit #(
      .STAGES(STAGES)
  ) u_sync_busy (
      .clk(clk),
      .rst(rst),
      .d  (busy_async),
      .q  (busy_s)
  );

  reg [    1:0] state_reg;
  reg           req_reg;
  reg [RTW-1:0] wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_WAIT;
      req_reg   <= 1'b0;
      wait_reg  <= {RTW{1'b0}};
    end else begin
      case (state_reg)
        S_WAIT: begin
          if (wait_reg != RT_END) wait_reg <= wait_reg + 1'b1;
          else if (!busy_s && !ack_s) state_reg <= S_IDLE;
        end
        S_IDLE: begin
          if (start) begin
            state_reg <= S_REQ;
            req_reg   <= 1'b1;
          end
        end
        S_REQ: begin
          if (ack_s) begin
            state_reg <= S_ACK;
            req_reg   <= 1'b0;
          end
        end
        default: begin
          if (!ack_s) state_reg <= S_IDLE;
        end
      endcase
    end
  end

  // ready and done are low in a reset cycle (the state is being reset).
  assign ready = !rst && (state_reg == S_IDLE);
  assign req   = req_reg;
  assign done  = !rst && (state_reg == S_REQ) && ack_s;

endmodule
