// pk_sync_bit: synchronizer of one asynchronous level into the clk domain.
// STAGES flops (at least 2 for CDC; 1 is accepted for tests only), reset 0.
// d must come straight from a flop of the other domain (no logic before it).
// The flops carry async_reg for placement next to each other and for CDC
// tools; constrain the path into stage 0 as a false path or max-delay.
module pk_sync_bit #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst,
    input  wire d,
    output wire q
);

    (* async_reg = "true" *) reg [STAGES-1:0] sync_q;

    generate
        if (STAGES > 1) begin : g_chain
            always @(posedge clk) begin
                if (rst) sync_q <= {STAGES{1'b0}};
                else sync_q <= {sync_q[STAGES-2:0], d};
            end
        end else begin : g_one
            always @(posedge clk) begin
                if (rst) sync_q <= 1'b0;
                else sync_q <= d;
            end
        end
    endgenerate

    assign q = sync_q[STAGES-1];

endmodule
