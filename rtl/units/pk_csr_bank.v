// Shadow and active banks of one configuration table with its sweep, copy-back and read ports.
`include "pk_defs.vh"

module pk_csr_bank #(
    parameter DEPTH = 1024,
    parameter WIDTH = 128,
    parameter AW    = 10
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             bank_sel,      // physical bank holding the active table
    input  wire             run_bank,      // physical bank the DBA run reads
    input  wire             bank_hold,     // a run or kept cutoff still reads the other bank
    output wire             sweep_done,
    input  wire             copy_start,
    output wire             copy_busy,
    input  wire             dba_rd_en,
    input  wire [   AW-1:0] dba_rd_addr,
    input  wire             win_rd_en,
    input  wire [   AW-1:0] win_rd_addr,
    output wire             win_rd_gnt,
    input  wire             cl_rd_en,
    input  wire [   AW-1:0] cl_rd_addr,
    output wire             cl_rd_gnt,
    output wire             rd_valid_dba,
    output wire             rd_valid_win,
    output wire             rd_valid_cl,
    output wire [WIDTH-1:0] rd_data,
    input  wire             sh_en,
    input  wire             sh_we,
    input  wire [   AW-1:0] sh_addr,
    input  wire [WIDTH-1:0] sh_wr_data,
    output wire             sh_gnt,
    output wire             sh_rd_valid,
    output wire [WIDTH-1:0] sh_rd_data
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [AW-1:0] LAST = LAST_INDEX[AW-1:0];

  // SWEEP
  reg          sweep_busy_reg;
  reg [AW-1:0] sweep_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_busy_reg <= 1'b1;
      sweep_addr_reg <= {AW{1'b0}};
    end else if (sweep_busy_reg) begin
      sweep_busy_reg <= (sweep_addr_reg != LAST);
      sweep_addr_reg <= sweep_addr_reg + 1'b1;
    end
  end

  assign sweep_done = !sweep_busy_reg;

  // COPY-BACK READS
  // Copy-back writes the bank that was active before the swap, so it waits
  // while a run that took its cutoff before the swap still reads that bank.
  reg           copy_wait_reg;
  reg           copy_rd_busy_reg;
  reg  [AW-1:0] copy_addr_reg;
  reg           copy_v1_reg;
  reg           copy_v2_reg;
  reg  [AW-1:0] copy_a1_reg;
  reg  [AW-1:0] copy_a2_reg;

  // The DBA port is always served, so copy-back reads wait for its idle cycles.
  wire          copy_rd = copy_rd_busy_reg && !dba_rd_en;

  always @(posedge clk) begin
    if (rst) begin
      copy_wait_reg    <= 1'b0;
      copy_rd_busy_reg <= 1'b0;
      copy_addr_reg    <= {AW{1'b0}};
      copy_v1_reg      <= 1'b0;
      copy_v2_reg      <= 1'b0;
    end else begin
      if (copy_start) begin
        copy_wait_reg <= 1'b1;
      end else if (copy_wait_reg && !bank_hold) begin
        copy_wait_reg    <= 1'b0;
        copy_rd_busy_reg <= 1'b1;
        copy_addr_reg    <= {AW{1'b0}};
      end else if (copy_rd) begin
        copy_rd_busy_reg <= (copy_addr_reg != LAST);
        copy_addr_reg    <= copy_addr_reg + 1'b1;
      end
      copy_v1_reg <= copy_rd;
      copy_v2_reg <= copy_v1_reg;
    end
  end

  always @(posedge clk) begin
    copy_a1_reg <= copy_addr_reg;
    copy_a2_reg <= copy_a1_reg;
  end

  assign copy_busy = copy_wait_reg || copy_rd_busy_reg || copy_v1_reg || copy_v2_reg;

  // ACTIVE PORT ARBITRATION
  // A DBA read of the bank before the swap goes to the shadow port, which
  // takes no shadow access while the commit waits for copy-back.
  wire dba_old = dba_rd_en && (run_bank != bank_sel);
  wire dba_act = dba_rd_en && (run_bank == bank_sel);

  assign win_rd_gnt = win_rd_en && !dba_rd_en && !copy_rd_busy_reg;
  assign cl_rd_gnt  = cl_rd_en && !dba_rd_en && !copy_rd_busy_reg && !win_rd_en;

  wire          act_en = dba_act || copy_rd || win_rd_gnt || cl_rd_gnt;
  reg  [AW-1:0] act_addr;

  always @(*) begin
    if (dba_act) act_addr = dba_rd_addr;
    else if (copy_rd) act_addr = copy_addr_reg;
    else if (win_rd_gnt) act_addr = win_rd_addr;
    else act_addr = cl_rd_addr;
  end

  // SHADOW PORT ARBITRATION
  wire copy_wr = copy_v2_reg;
  assign sh_gnt = sh_en && !sweep_busy_reg && !copy_wr && !dba_old;

  // RAM PAIR
  wire [2*WIDTH-1:0] ram_rd_flat;
  wire [  WIDTH-1:0] act_rd_data = bank_sel ? ram_rd_flat[WIDTH+:WIDTH] : ram_rd_flat[0+:WIDTH];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire             is_active = (bank_sel == b);
      reg              ram_en;
      reg              ram_we;
      reg  [   AW-1:0] ram_addr;
      reg  [WIDTH-1:0] ram_wr_data;

      always @(*) begin
        if (sweep_busy_reg) begin
          ram_en      = 1'b1;
          ram_we      = 1'b1;
          ram_addr    = sweep_addr_reg;
          ram_wr_data = {WIDTH{1'b0}};
        end else if (dba_old && !is_active) begin
          ram_en      = 1'b1;
          ram_we      = 1'b0;
          ram_addr    = dba_rd_addr;
          ram_wr_data = {WIDTH{1'b0}};
        end else if (is_active) begin
          ram_en      = act_en;
          ram_we      = 1'b0;
          ram_addr    = act_addr;
          ram_wr_data = {WIDTH{1'b0}};
        end else if (copy_wr) begin
          ram_en      = 1'b1;
          ram_we      = 1'b1;
          ram_addr    = copy_a2_reg;
          ram_wr_data = act_rd_data;
        end else begin
          ram_en      = sh_gnt;
          ram_we      = sh_we;
          ram_addr    = sh_addr;
          ram_wr_data = sh_wr_data;
        end
      end

      pk_ram_1p #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .en     (ram_en),
          .we     (ram_we),
          .addr   (ram_addr),
          .wr_data(ram_wr_data),
          .rd_data(ram_rd_flat[b*WIDTH+:WIDTH])
      );
    end
  endgenerate

  // ACTIVE READ PIPELINE
  reg [      2:0] act_v1_reg;  // dba, window, client
  reg [      2:0] act_v2_reg;
  reg [      2:0] act_v3_reg;
  reg             act_b1_reg;
  reg             act_b2_reg;
  reg [WIDTH-1:0] act_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      act_v1_reg <= 3'b000;
      act_v2_reg <= 3'b000;
      act_v3_reg <= 3'b000;
    end else begin
      act_v1_reg <= {cl_rd_gnt, win_rd_gnt, dba_rd_en};
      act_v2_reg <= act_v1_reg;
      act_v3_reg <= act_v2_reg;
    end
  end

  always @(posedge clk) begin
    act_b1_reg <= dba_rd_en ? run_bank : bank_sel;
    act_b2_reg <= act_b1_reg;
    if (|act_v2_reg) act_data_reg <= act_b2_reg ? ram_rd_flat[WIDTH+:WIDTH] : ram_rd_flat[0+:WIDTH];
  end

  assign rd_valid_dba = act_v3_reg[0];
  assign rd_valid_win = act_v3_reg[1];
  assign rd_valid_cl  = act_v3_reg[2];
  assign rd_data      = act_data_reg;

  // SHADOW READ PIPELINE
  reg             sh_v1_reg;
  reg             sh_v2_reg;
  reg             sh_v3_reg;
  reg             sh_b1_reg;
  reg             sh_b2_reg;
  reg [WIDTH-1:0] sh_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      sh_v1_reg <= 1'b0;
      sh_v2_reg <= 1'b0;
      sh_v3_reg <= 1'b0;
    end else begin
      sh_v1_reg <= sh_gnt && !sh_we;
      sh_v2_reg <= sh_v1_reg;
      sh_v3_reg <= sh_v2_reg;
    end
  end

  always @(posedge clk) begin
    sh_b1_reg <= !bank_sel;
    sh_b2_reg <= sh_b1_reg;
    if (sh_v2_reg) sh_data_reg <= sh_b2_reg ? ram_rd_flat[WIDTH+:WIDTH] : ram_rd_flat[0+:WIDTH];
  end

  assign sh_rd_valid = sh_v3_reg;
  assign sh_rd_data  = sh_data_reg;

endmodule
