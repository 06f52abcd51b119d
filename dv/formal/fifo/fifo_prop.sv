module fifo_prop #(
    parameter DEPTH = 4,
    parameter WIDTH = 4
) (
    input wire             clk,
    input wire             rst,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_ready,
    input wire             pick
);
  localparam integer CW = $clog2(DEPTH + 1);
  localparam integer PW = $clog2(DEPTH);

  wire             in_ready;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;
  wire [   CW-1:0] count;

  pk_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in_valid),
      .in_data  (in_data),
      .in_ready (in_ready),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_ready(out_ready),
      .count    (count)
  );

  // REFERENCE COUNT
  reg  [CW-1:0] ref_count_reg;
  wire          ref_push = in_valid && (ref_count_reg != DEPTH);
  wire          ref_pop = out_ready && (ref_count_reg != 0);

  always @(posedge clk) begin
    if (rst) ref_count_reg <= {CW{1'b0}};
    else ref_count_reg <= ref_count_reg + ref_push - ref_pop;
  end

  // MARKED WORD
  // Bit 0 of every word is low except in one push, chosen freely. The word
  // must leave exactly when the words ahead of it have left, and no other
  // word at the head may carry the mark. With WORD_DATA the marked word must
  // also leave with every bit it was pushed with.
  reg              track_reg;
  reg  [   CW-1:0] ahead_reg;
  reg  [WIDTH-1:0] track_data_reg;
  wire             mark = ref_push && !track_reg && pick;

  always @(posedge clk) begin
    if (rst) begin
      track_reg <= 1'b0;
      ahead_reg <= {CW{1'b0}};
    end else if (mark) begin
      track_reg      <= 1'b1;
      ahead_reg      <= ref_count_reg - ref_pop;
      track_data_reg <= in_data;
    end else if (track_reg && ref_pop) begin
      if (ahead_reg == 0) track_reg <= 1'b0;
      else ahead_reg <= ahead_reg - 1'b1;
    end
  end

`ifdef RAM_FORM
  // RAM FORM INVARIANTS
  // Where each word of the FIFO order sits: the slots from the read pointer
  // (full, or with their read in flight) and then the RAM from its read
  // pointer. While the RAM holds words, three or four slots are taken, so a
  // read is two slots behind the head when issued and the head slot is
  // never waiting for its word. These make the proof inductive.
  wire [PW-1:0] ram_rd_ptr = dut.g_ram.rd_ptr_reg;
  wire [CW-1:0] ram_count = dut.g_ram.ram_count_reg;
  wire [2:0] slot_used = dut.g_ram.slot_used_reg;
  wire [1:0] slot_head = dut.g_ram.prefetch_rd_ptr_reg;
  wire       stage1 = dut.g_ram.rd_stage1_reg;
  wire       stage2 = dut.g_ram.rd_stage2_reg;
  wire [1:0] slot1 = dut.g_ram.rd_slot1_reg;
  wire [1:0] slot2 = dut.g_ram.rd_slot2_reg;
  wire       tile_bit = dut.g_ram.u_ram.g_tile.g_row[0].g_col[0].u_tile.g_32x46.u_macro.rdata_out[0];
  wire       ram_out_bit = dut.g_ram.ram_rd_data[0];
`ifdef WORD_DATA
  // The word fills the low bits of the one tile column.
  wire [WIDTH-1:0] tile_word =
      dut.g_ram.u_ram.g_tile.g_row[0].g_col[0].u_tile.g_32x46.u_macro.rdata_out[WIDTH-1:0];
  wire [WIDTH-1:0] ram_out_word = dut.g_ram.ram_rd_data;
`endif
  integer    k;
  reg  [1:0] slot;
  reg  [PW-1:0] offset;
  reg        flight;

  // The invariants and the properties are checked as one assertion, so the
  // induction step assumes all of them together.
  reg        layout_ok;

  always @(*) begin
    layout_ok = (ref_count_reg <= DEPTH) && (ram_count <= DEPTH) && (slot_used <= 3'd4) &&
        (ref_count_reg == ram_count + slot_used) &&
        (dut.g_ram.wr_ptr_reg == ram_rd_ptr + ram_count[PW-1:0]) &&
        (dut.g_ram.slot_alloc_ptr_reg == slot_head + slot_used[1:0]) &&
        (dut.g_ram.u_ram.g_tile.rd_valid_reg == stage1) &&
        (!stage1 || (dut.g_ram.u_ram.g_tile.rd_row_reg == 1'b0)) &&
        (!(stage1 && stage2) || (slot1 == slot2 + 2'd1)) &&
        ((ram_count == 0) || (slot_used >= 3'd3)) &&
        (!stage1 || ((slot1 - slot_head) >= 2'd2)) && (!stage2 || ((slot2 - slot_head) >= 2'd1));
    for (k = 0; k < 4; k = k + 1) begin
      slot = slot_head + k;
      flight = (stage1 && (slot1 == slot)) || (stage2 && (slot2 == slot));
      if (k >= slot_used) begin
        layout_ok = layout_ok && !flight && !dut.g_ram.slot_full_reg[slot];
      end else if (!flight) begin
        layout_ok = layout_ok && dut.g_ram.slot_full_reg[slot] &&
            (dut.g_ram.prefetch_reg[slot][0] == (track_reg && (ahead_reg == k)));
      end else begin
        layout_ok = layout_ok && !dut.g_ram.slot_full_reg[slot];
      end
      if ((k < slot_used) && stage1 && (slot1 == slot))
        layout_ok = layout_ok && (tile_bit == (track_reg && (ahead_reg == k)));
      if ((k < slot_used) && stage2 && (slot2 == slot))
        layout_ok = layout_ok && (ram_out_bit == (track_reg && (ahead_reg == k)));
`ifdef WORD_DATA
      if ((k < slot_used) && track_reg && (ahead_reg == k)) begin
        if (!flight) layout_ok = layout_ok && (dut.g_ram.prefetch_reg[slot] == track_data_reg);
        if (stage1 && (slot1 == slot)) layout_ok = layout_ok && (tile_word == track_data_reg);
        if (stage2 && (slot2 == slot)) layout_ok = layout_ok && (ram_out_word == track_data_reg);
      end
`endif
    end
    for (k = 0; k < DEPTH; k = k + 1) begin
      offset = k - ram_rd_ptr;
      if (offset < ram_count)
        layout_ok = layout_ok &&
            (dut.g_ram.u_ram.g_tile.g_row[0].g_col[0].u_tile.g_32x46.u_macro.mem_reg[k][0] ==
             (track_reg && (ahead_reg == slot_used + offset)));
`ifdef WORD_DATA
      if ((offset < ram_count) && track_reg && (ahead_reg == slot_used + offset))
        layout_ok = layout_ok &&
            (dut.g_ram.u_ram.g_tile.g_row[0].g_col[0].u_tile.g_32x46.u_macro.mem_reg[k][WIDTH-1:0] ==
             track_data_reg);
`endif
    end
  end

  // The marked word read out of the tile, for the cover
  reg via_tile_reg;

  always @(posedge clk) begin
    if (rst) via_tile_reg <= 1'b0;
    else if (stage1 && tile_bit && track_reg) via_tile_reg <= 1'b1;
  end

  wire via_tile_out = via_tile_reg && out_valid && out_ready && out_data[0];
`else
  wire layout_ok = 1'b1;
  wire via_tile_out = 1'b0;
`endif

  // PROPERTIES
  reg  started_reg = 1'b0;
  wire fifo_ok = (count == ref_count_reg) && (in_ready == (ref_count_reg != DEPTH)) &&
      (out_valid == (ref_count_reg != 0)) && (!track_reg || (ahead_reg < ref_count_reg)) &&
      (!out_valid || (out_data[0] == (track_reg && (ahead_reg == 0))));
`ifdef WORD_DATA
  wire data_ok = !(track_reg && (ahead_reg == 0)) || (out_data == track_data_reg);
`else
  wire data_ok = 1'b1;
`endif

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (rst);
    assume (in_data[0] == mark);
    if (started_reg && !rst) assert (fifo_ok && data_ok && layout_ok);
    if (started_reg && !rst) cover (via_tile_out);
  end
endmodule
