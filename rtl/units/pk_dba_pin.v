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

  always @(posedge clk) begin
    if (rst || clear) begin
      used_reg <= {`PK_NUM_PINNED{1'b0}};
      fill_reg <= {`PK_PIN_W{1'b0}};
    end else if (load_valid && !used_reg[fill_reg]) begin
      used_reg[fill_reg] <= 1'b1;
      fill_reg <= fill_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load_valid && !used_reg[fill_reg]) begin
      alloc_reg[fill_reg] <= load_alloc;
      words_reg[fill_reg] <= load_words;
    end
  end

  // LOOKUP
  // An allocation owns at most one pinned grant per frame, so the hits are
  // merged with an OR.
  reg [`PK_NUM_PINNED-1:0] hit_reg;
  reg [`PK_GRANT_W-1:0] hit_words;

  integer i;
  always @(posedge clk) begin
    for (i = 0; i < `PK_NUM_PINNED; i = i + 1) begin
      hit_reg[i] <= used_reg[i] && (alloc_reg[i] == lookup_alloc);
    end
  end

  integer j;
  always @(*) begin
    hit_words = {`PK_GRANT_W{1'b0}};
    for (j = 0; j < `PK_NUM_PINNED; j = j + 1) begin
      hit_words = hit_words | (hit_reg[j] ? words_reg[j] : {`PK_GRANT_W{1'b0}});
    end
  end

  reg [`PK_GRANT_W-1:0] words_out_reg;

  always @(posedge clk) begin
    words_out_reg <= hit_words;
  end

  assign lookup_words = words_out_reg;

endmodule
