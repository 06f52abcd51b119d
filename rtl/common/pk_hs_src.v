// pk_hs_src: source side of a four-phase request/acknowledge clock crossing
// with a busy level (pairs with pk_hs_dst in the other clock domain).
//
// Four phases: req up, ack up, req down, ack down. start (one-cycle pulse,
// only while ready is high) raises req; done pulses for one cycle when the
// synchronized ack is seen high, and req drops on the next edge; ready comes
// back only after ack has been seen low again.
//
// Payload: the request payload registers (outside this cell) are loaded with
// start and must not change while req is high or ready is low; the
// destination samples them only on take. The destination holds its response
// registers stable while ack is high; the source samples them only in the
// done cycle. Neither side should reset those data registers.
//
// Reset of this side alone (at any time, even mid-transfer): req drops and no
// start is accepted until, RT_CYCLES cycles after rst is released (a full
// synchronizer round trip), the synchronized busy and ack levels are both seen
// low. The destination then is idle and has seen req low, so a stale ack of
// an aborted transfer can never complete a new one.
//
// RT_CYCLES (source clocks) must cover (STAGES+1) destination clocks plus
// STAGES+1 source clocks plus a cycle of margin; 8 covers a 200 MHz source
// with a destination of 200 MHz or faster (e.g. 533.33 MHz).
// req must reach the destination straight from its flop (it is one here).
module pk_hs_src #(
    parameter STAGES    = 2,
    parameter RT_CYCLES = 8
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

    localparam integer RTW = $clog2(RT_CYCLES + 1);
    localparam [RTW-1:0] RT_END = RT_CYCLES;

    localparam [1:0] S_WAIT = 2'd0;  // after reset: round trip, then busy low
    localparam [1:0] S_IDLE = 2'd1;  // ready
    localparam [1:0] S_REQ  = 2'd2;  // req high, waiting for ack high
    localparam [1:0] S_ACK  = 2'd3;  // req low, waiting for ack low

    wire ack_s;
    wire busy_s;

    pk_sync_bit #(.STAGES(STAGES)) u_sync_ack (
        .clk (clk),
        .rst (rst),
        .d   (ack_async),
        .q   (ack_s)
    );

    pk_sync_bit #(.STAGES(STAGES)) u_sync_busy (
        .clk (clk),
        .rst (rst),
        .d   (busy_async),
        .q   (busy_s)
    );

    reg [1:0]     state_q;
    reg           req_q;
    reg [RTW-1:0] wait_q;

    always @(posedge clk) begin
        if (rst) begin
            state_q <= S_WAIT;
            req_q   <= 1'b0;
            wait_q  <= {RTW{1'b0}};
        end else begin
            case (state_q)
                S_WAIT: begin
                    if (wait_q != RT_END) wait_q <= wait_q + 1'b1;
                    else if (!busy_s && !ack_s) state_q <= S_IDLE;
                end
                S_IDLE: begin
                    if (start) begin
                        state_q <= S_REQ;
                        req_q   <= 1'b1;
                    end
                end
                S_REQ: begin
                    if (ack_s) begin
                        state_q <= S_ACK;
                        req_q   <= 1'b0;
                    end
                end
                default: begin
                    if (!ack_s) state_q <= S_IDLE;
                end
            endcase
        end
    end

    assign ready = (state_q == S_IDLE);
    assign req   = req_q;
    assign done  = (state_q == S_REQ) && ack_s;

endmodule
