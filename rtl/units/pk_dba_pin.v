// Pinned grants of the planned frame, looked up by allocation for the DBA passes.
`include "pk_defs.vh"

module pk_dba_pin (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   clear,
    input  wire                   load_valid,
    input  wire [`PK_ALLOC_W-1:0] load_alloc,
    input  wire [`PK_GRANT_W-1:0] load_words,
    input  wire [`PK_ALLOC_W-1:0] lookup_alloc,
    output wire [`PK_GRANT_W-1:0] lookup_words
);

  // TABLE
  reg [`PK_NUM_PINNED-1:0] used_reg;
  reg [`PK_PIN_W-1:0] fill_reg;
  reg [`PK_ALLOC_W-1:0] alloc_reg[0:`PK_NUM_PINNED-1];
  reg [`PK_GRANT_W-1:0] words_reg[0:`PK_NUM_PINNED-1];

  // MATCH
  // Loads come before the passes, so they share the comparators with the
  // lookups. A load that meets its allocation in the table, or in the load
  // one cycle ahead of it, is added to that entry, because two slots owned by
  // one allocation can both give it a grant in a frame.
  reg [`PK_NUM_PINNED-1:0] hit_reg;
  reg load_valid_reg;
  reg [`PK_ALLOC_W-1:0] load_alloc_reg;
  reg [`PK_GRANT_W-1:0] load_words_reg;

  wire [`PK_ALLOC_W-1:0] match_alloc = load_valid ? load_alloc : lookup_alloc;
  wire load_merge = (hit_reg != {`PK_NUM_PINNED{1'b0}});
  wire [`PK_NUM_PINNED-1:0] fill_onehot = {{(`PK_NUM_PINNED - 1) {1'b0}}, 1'b1} << fill_reg;
  wire [`PK_NUM_PINNED-1:0] load_target = load_merge ? hit_reg : fill_onehot;
  wire load_ahead = load_valid_reg && (load_alloc_reg == load_alloc);

  integer i;
  always @(posedge clk) begin
    for (i = 0; i < `PK_NUM_PINNED; i = i + 1) begin
      hit_reg[i] <= (used_reg[i] && (alloc_reg[i] == match_alloc)) ||
                    (load_valid && load_ahead && load_target[i]);
    end
  end

  always @(posedge clk) begin
    if (rst || clear) load_valid_reg <= 1'b0;
    else load_valid_reg <= load_valid;
  end

  always @(posedge clk) begin
    load_alloc_reg <= load_alloc;
    load_words_reg <= load_words;
  end

  // Words of the matched entry
  reg [`PK_GRANT_W-1:0] hit_words;

  integer j;
  always @(*) begin
    hit_words = {`PK_GRANT_W{1'b0}};
    for (j = 0; j < `PK_NUM_PINNED; j = j + 1) begin
      hit_words = hit_words | (hit_reg[j] ? words_reg[j] : {`PK_GRANT_W{1'b0}});
    end
  end

  // LOAD
  // The words of one frame never reach 2^17, so the sum does not wrap.
  wire append = load_valid_reg && !load_merge && !used_reg[fill_reg];
  wire load_write = append || (load_valid_reg && load_merge);
  wire [`PK_GRANT_W-1:0] merged_words = hit_words + load_words_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      used_reg <= {`PK_NUM_PINNED{1'b0}};
      fill_reg <= {`PK_PIN_W{1'b0}};
    end else if (append) begin
      used_reg[fill_reg] <= 1'b1;
      fill_reg <= fill_reg + 1'b1;
    end
  end

  integer k;
  always @(posedge clk) begin
    for (k = 0; k < `PK_NUM_PINNED; k = k + 1) begin
      if (load_write && load_target[k]) begin
        alloc_reg[k] <= load_alloc_reg;
        words_reg[k] <= load_merge ? merged_words : load_words_reg;
      end
    end
  end

  // LOOKUP
  reg [`PK_GRANT_W-1:0] words_out_reg;

  always @(posedge clk) begin
    words_out_reg <= hit_words;
  end

  assign lookup_words = words_out_reg;

endmodule
