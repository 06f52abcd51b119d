// Bit synchronizer.
module pk_sync_bit #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst,
    input  wire d,
    output wire q
);

  (* async_reg = "true" *) reg [STAGES-1:0] sync_reg;

  generate
    if (STAGES > 1) begin : g_chain
      always @(posedge clk) begin
        if (rst) sync_reg <= {STAGES{1'b0}};
        else sync_reg <= {sync_reg[STAGES-2:0], d};
      end
    end else begin : g_one
      always @(posedge clk) begin
        if (rst) sync_reg <= 1'b0;
        else sync_reg <= d;
      end
    end
  endgenerate

  assign q = sync_reg[STAGES-1];

endmodule
