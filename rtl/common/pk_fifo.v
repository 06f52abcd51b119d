// Synchronous show-ahead FIFO.
module pk_fifo #(
    parameter DEPTH = 512,
    parameter WIDTH = 64
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       in_valid,
    input  wire [          WIDTH-1:0] in_data,
    output wire                       in_ready,
    output wire                       out_valid,
    output wire [          WIDTH-1:0] out_data,
    input  wire                       out_ready,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer CW = $clog2(DEPTH + 1);
  localparam integer PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer FLOP_BITS = 4096;  // largest flop array the flow takes
  localparam integer RAM_BITS = 512;
  localparam integer RAM_DEPTH = 32;

  // Form by area. At 32 words or more and above 512 bits, one or a few ASAP7
  // register files plus the prefetch buffer take less area, macro halo
  // included, than the flop array with its write enables and read mux.
  localparam USE_RAM = ((DEPTH * WIDTH) > FLOP_BITS) ||
      ((DEPTH >= RAM_DEPTH) && ((DEPTH * WIDTH) > RAM_BITS));

  localparam integer LAST_I = DEPTH - 1;
  localparam [CW-1:0] FULL = DEPTH[CW-1:0];
  localparam [PW-1:0] LAST = LAST_I[PW-1:0];

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  reg [CW-1:0] count_reg;

  always @(posedge clk) begin
    if (rst) count_reg <= {CW{1'b0}};
    else if (push && !pop) count_reg <= count_reg + 1'b1;
    else if (pop && !push) count_reg <= count_reg - 1'b1;
  end

  assign count    = count_reg;
  assign in_ready = (count_reg != FULL);

  generate
    if (!USE_RAM) begin : g_flop
      reg [WIDTH-1:0] mem_reg [0:DEPTH-1];
      reg [PW-1:0]    wr_ptr_reg;
      reg [PW-1:0]    rd_ptr_reg;

      always @(posedge clk) begin
        if (rst) begin
          wr_ptr_reg <= {PW{1'b0}};
          rd_ptr_reg <= {PW{1'b0}};
        end else begin
          if (push) wr_ptr_reg <= (wr_ptr_reg == LAST) ? {PW{1'b0}} : wr_ptr_reg + 1'b1;
          if (pop) rd_ptr_reg <= (rd_ptr_reg == LAST) ? {PW{1'b0}} : rd_ptr_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (push) mem_reg[wr_ptr_reg] <= in_data;
      end

      assign out_valid = (count_reg != {CW{1'b0}});
      assign out_data  = mem_reg[rd_ptr_reg];
    end else begin : g_ram
      // RAM side
      reg [PW-1:0] wr_ptr_reg;
      reg [PW-1:0] rd_ptr_reg;
      reg [CW-1:0] ram_count_reg;  // words in the RAM not yet read
      reg rd_stage1_reg;  // read issued last cycle
      reg rd_stage2_reg;  // read data on ram_rd_data this cycle
      reg [1:0] rd_slot1_reg;
      reg [1:0] rd_slot2_reg;
      wire [WIDTH-1:0] ram_rd_data;

      // Prefetch buffer, 4 slots
      reg [WIDTH-1:0] prefetch_reg[0:3];
      reg [3:0] slot_full_reg;
      reg [1:0] slot_alloc_ptr_reg;
      reg [1:0] prefetch_rd_ptr_reg;
      reg [2:0] slot_used_reg;  // full slots plus slots of reads in flight

      // A slot is taken when its read is issued, so a word pushed into an
      // empty RAM goes straight to the buffer behind the reads in flight. The
      // 4 slots cover the 3 cycles from a read to its word, so the head word
      // is always in the buffer and out_valid follows count exactly.
      wire slot_free = (slot_used_reg != 3'd4);
      wire ram_empty = (ram_count_reg == {CW{1'b0}});
      wire bypass = push && ram_empty && slot_free;
      // RAM enables are low in a reset cycle (clean for the RAM checker).
      wire ram_wr = !rst && push && !bypass;
      wire ram_rd = !rst && !ram_empty && slot_free;
      wire take_slot = bypass || ram_rd;

      pk_ram_1r1w #(
          .DEPTH    (DEPTH),
          .WIDTH    (WIDTH),
          .FLOP_BITS(0)
      ) u_ram (
          .clk    (clk),
          .wr_en  (ram_wr),
          .wr_addr(wr_ptr_reg),
          .wr_data(in_data),
          .rd_en  (ram_rd),
          .rd_addr(rd_ptr_reg),
          .rd_data(ram_rd_data)
      );

      always @(posedge clk) begin
        if (rst) begin
          wr_ptr_reg          <= {PW{1'b0}};
          rd_ptr_reg          <= {PW{1'b0}};
          ram_count_reg       <= {CW{1'b0}};
          rd_stage1_reg       <= 1'b0;
          rd_stage2_reg       <= 1'b0;
          rd_slot1_reg        <= 2'd0;
          rd_slot2_reg        <= 2'd0;
          slot_full_reg       <= 4'd0;
          slot_alloc_ptr_reg  <= 2'd0;
          prefetch_rd_ptr_reg <= 2'd0;
          slot_used_reg       <= 3'd0;
        end else begin
          if (ram_wr) wr_ptr_reg <= (wr_ptr_reg == LAST) ? {PW{1'b0}} : wr_ptr_reg + 1'b1;
          if (ram_rd) rd_ptr_reg <= (rd_ptr_reg == LAST) ? {PW{1'b0}} : rd_ptr_reg + 1'b1;
          if (ram_wr && !ram_rd) ram_count_reg <= ram_count_reg + 1'b1;
          else if (ram_rd && !ram_wr) ram_count_reg <= ram_count_reg - 1'b1;

          rd_stage1_reg <= ram_rd;
          rd_stage2_reg <= rd_stage1_reg;
          rd_slot1_reg  <= slot_alloc_ptr_reg;
          rd_slot2_reg  <= rd_slot1_reg;

          if (take_slot) slot_alloc_ptr_reg <= slot_alloc_ptr_reg + 1'b1;
          if (pop) prefetch_rd_ptr_reg <= prefetch_rd_ptr_reg + 1'b1;
          if (take_slot && !pop) slot_used_reg <= slot_used_reg + 1'b1;
          else if (pop && !take_slot) slot_used_reg <= slot_used_reg - 1'b1;

          // Fill and empty slots, never the same one in a cycle
          if (bypass) slot_full_reg[slot_alloc_ptr_reg] <= 1'b1;
          if (rd_stage2_reg) slot_full_reg[rd_slot2_reg] <= 1'b1;
          if (pop) slot_full_reg[prefetch_rd_ptr_reg] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (bypass) prefetch_reg[slot_alloc_ptr_reg] <= in_data;
        if (rd_stage2_reg) prefetch_reg[rd_slot2_reg] <= ram_rd_data;
      end

      assign out_valid = slot_full_reg[prefetch_rd_ptr_reg];
      assign out_data  = prefetch_reg[prefetch_rd_ptr_reg];
    end
  endgenerate

endmodule
