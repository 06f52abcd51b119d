// pk_hs_dst: destination side of the four-phase request/acknowledge crossing
// with a busy level (pairs with pk_hs_src in the other clock domain).
//
// take pulses for one cycle when the synchronized req is seen high while idle
// (req up); the source payload is stable from then until ack is seen high and
// is sampled only on take. finish (one-cycle pulse, in the take cycle or
// later) says the work is complete and the response registers (outside this
// cell) are loaded: ack rises (ack up). The response must stay stable while
// ack is high; the source samples it only on its done. ack drops when the
// synchronized req is seen low (req down, ack down) and the cell is idle
// again. busy is high from take until ack drops (taken and not finished, or
// ack high).
//
// Reset of this side alone: ack and busy drop, any work in progress is
// abandoned, and no take happens for RT_CYCLES cycles, so that a source that
// still saw the old ack has time to finish (it samples the old response,
// which must not be reset) and drop req. A source still holding req after
// that gets its request taken again and completed once.
//
// RT_CYCLES (destination clocks) must cover (STAGES+2) source clocks plus
// STAGES+1 destination clocks plus margin; 16 covers a 533.33 MHz destination
// with a source of 200 MHz or faster.
// ack and busy reach the source straight from their flops.
module pk_hs_dst #(
    parameter STAGES    = 2,
    parameter RT_CYCLES = 16
) (
    input  wire clk,
    input  wire rst,
    input  wire req_async,
    input  wire finish,
    output wire take,
    output wire ack,
    output wire busy
);

    localparam integer RTW = $clog2(RT_CYCLES + 1);
    localparam [RTW-1:0] RT_END = RT_CYCLES;

    localparam [1:0] D_GUARD = 2'd0;  // after reset: no take for RT_CYCLES
    localparam [1:0] D_IDLE  = 2'd1;  // waiting for req high
    localparam [1:0] D_WORK  = 2'd2;  // taken, waiting for finish
    localparam [1:0] D_ACK   = 2'd3;  // ack high, waiting for req low

    wire req_s;

    pk_sync_bit #(.STAGES(STAGES)) u_sync_req (
        .clk (clk),
        .rst (rst),
        .d   (req_async),
        .q   (req_s)
    );

    reg [1:0]     state_q;
    reg           ack_q;
    reg           busy_q;
    reg [RTW-1:0] wait_q;

    always @(posedge clk) begin
        if (rst) begin
            state_q <= D_GUARD;
            ack_q   <= 1'b0;
            busy_q  <= 1'b0;
            wait_q  <= {RTW{1'b0}};
        end else begin
            case (state_q)
                D_GUARD: begin
                    if (wait_q != RT_END) wait_q <= wait_q + 1'b1;
                    else state_q <= D_IDLE;
                end
                D_IDLE: begin
                    if (req_s) begin
                        state_q <= finish ? D_ACK : D_WORK;
                        ack_q   <= finish;
                        busy_q  <= 1'b1;
                    end
                end
                D_WORK: begin
                    if (finish) begin
                        state_q <= D_ACK;
                        ack_q   <= 1'b1;
                    end
                end
                default: begin
                    if (!req_s) begin
                        state_q <= D_IDLE;
                        ack_q   <= 1'b0;
                        busy_q  <= 1'b0;
                    end
                end
            endcase
        end
    end

    assign take = (state_q == D_IDLE) && req_s;
    assign ack  = ack_q;
    assign busy = busy_q;

endmodule
