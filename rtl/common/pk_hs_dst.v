// Destination half of the four-phase request and acknowledge crossing.
module pk_hs_dst #(
    parameter STAGES    = 2,
    parameter RT_CYCLES = 16  // destination cycles before a request is taken again after reset
) (
    input  wire clk,
    input  wire rst,
    input  wire req_async,
    input  wire finish,
    output wire take,
    output wire ack,
    output wire busy
);

  localparam integer RTW = $clog2(RT_CYCLES + 2);
  localparam [RTW-1:0] RT_END = RT_CYCLES;

  localparam [1:0] D_GUARD = 2'd0;  // after reset: no take for RT_CYCLES
  localparam [1:0] D_IDLE = 2'd1;  // waiting for req high
  localparam [1:0] D_WORK = 2'd2;  // taken, waiting for finish
  localparam [1:0] D_ACK = 2'd3;  // ack high, waiting for req low

  wire req_s;

  pk_sync_bit #(
      .STAGES(STAGES)
  ) u_sync_req (
      .clk(clk),
      .rst(rst),
      .d  (req_async),
      .q  (req_s)
  );

  reg [    1:0] state_reg;
  reg           ack_reg;
  reg           busy_reg;
  reg [RTW-1:0] wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= D_GUARD;
      ack_reg   <= 1'b0;
      busy_reg  <= 1'b0;
      wait_reg  <= {RTW{1'b0}};
    end else begin
      case (state_reg)
        D_GUARD: begin
          if (wait_reg != RT_END) wait_reg <= wait_reg + 1'b1;
          else state_reg <= D_IDLE;
        end
        D_IDLE: begin
          if (req_s) begin
            state_reg <= finish ? D_ACK : D_WORK;
            ack_reg   <= finish;
            busy_reg  <= 1'b1;
          end
        end
        D_WORK: begin
          if (finish) begin
            state_reg <= D_ACK;
            ack_reg   <= 1'b1;
          end
        end
        default: begin
          if (!req_s) begin
            state_reg <= D_IDLE;
            ack_reg   <= 1'b0;
            busy_reg  <= 1'b0;
          end
        end
      endcase
    end
  end

  // No take in a reset cycle (the state is being reset).
  assign take = !rst && (state_reg == D_IDLE) && req_s;
  assign ack  = ack_reg;
  assign busy = busy_reg;

endmodule
