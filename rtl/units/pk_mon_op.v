// Modify step of the monitor op on an ONU context entry.
`include "pk_defs.vh"

module pk_mon_op (
    input  wire [63:0] entry,
    input  wire [63:0] arg,
    output reg  [63:0] result
);

  wire        [ 2:0] shift = arg[`PK_MON_SHIFT];
  wire               sample = arg[`PK_MON_SAMPLE] & ~entry[`PK_OCX_HELD];
  wire        [15:0] sum = entry[`PK_OCX_DRIFT] + arg[`PK_MON_ERR];
  wire        [ 7:0] count = entry[`PK_OCX_COUNT] + 8'd1;
  wire        [ 7:0] block_size = 8'd1 << shift;
  wire               block_done = sample & (count == block_size);
  wire signed [15:0] mean = $signed(sum) >>> shift;
  wire        [ 7:0] miss = entry[`PK_OCX_MISS];
  wire               miss_full = &miss;

  always @(*) begin
    result = entry;
    result[`PK_OCX_BLOCK] = block_done;

    // DRIFT BLOCK
    // A closed block leaves its mean in the sum and holds the entry until the
    // monitor either queues a correction or resets it.
    if (sample) begin
      result[`PK_OCX_DRIFT] = block_done ? mean : sum;
      result[`PK_OCX_COUNT] = block_done ? 8'd0 : count;
      result[`PK_OCX_HELD]  = block_done;
    end

    // MISSING RUN
    if (arg[`PK_MON_MISS_INC] && !miss_full) result[`PK_OCX_MISS] = miss + 8'd1;
    if (arg[`PK_MON_MISS_CLR]) result[`PK_OCX_MISS] = 8'd0;

    if (arg[`PK_MON_RESET]) begin
      result[`PK_OCX_DRIFT] = 16'd0;
      result[`PK_OCX_COUNT] = 8'd0;
      result[`PK_OCX_HELD]  = 1'b0;
    end
  end

  wire unused_ok = ^{arg[63:28], arg[23:19]};

endmodule
