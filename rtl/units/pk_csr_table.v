// Table window of the register block and the SLA and ONU table banks.
`include "pk_defs.vh"

module pk_csr_table (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   reg_wr,
    input  wire [            9:0] reg_word,
    input  wire [`PK_AXIL_DW-1:0] reg_wdata,
    output wire                   rd_hit,
    output wire [           31:0] rd_value,
    input  wire                   cmd_go,
    input  wire [            2:0] cmd_table,
    input  wire [            9:0] cmd_index,
    input  wire                   cmd_write,
    output wire                   win_done,
    input  wire                   bank_sel,
    input  wire                   run_bank,
    input  wire                   bank_hold,
    input  wire                   swap,
    input  wire                   swap_now,
    output wire                   sla_copy_busy,
    output wire                   onu_copy_busy,
    output wire [`PK_NUM_ONU-1:0] onu_diff,
    output wire                   moved_wr_en,
    output wire [  `PK_ALLOC_W:0] moved_wr_addr,
    output wire                   moved_wr_data,
    output wire [`PK_NUM_ONU-1:0] block_moved,
    output wire                   sweep_done,
    input  wire                   chk_busy,
    input  wire                   chk_onu_rd_en,
    input  wire [            7:0] chk_onu_rd_addr,
    output wire                   onu_sh_rd_valid,
    output wire [           63:0] onu_sh_rd_data,
    input  wire                   chk_sla_rd_en,
    input  wire [            9:0] chk_sla_rd_addr,
    output wire                   sla_sh_rd_valid,
    output wire [          127:0] sla_sh_rd_data,
    input  wire                   dba_sla_rd_en,
    input  wire [`PK_ALLOC_W-1:0] dba_sla_rd_addr,
    input  wire                   rpt_sla_rd_en,
    input  wire [`PK_ALLOC_W-1:0] rpt_sla_rd_addr,
    output wire                   rpt_sla_rd_gnt,
    output wire                   sla_rd_valid_dba,
    output wire                   sla_rd_valid_rpt,
    output wire [          127:0] sla_rd_data,
    input  wire                   dba_onu_rd_en,
    input  wire [  `PK_ONU_W-1:0] dba_onu_rd_addr,
    input  wire                   range_onu_rd_en,
    input  wire [  `PK_ONU_W-1:0] range_onu_rd_addr,
    output wire                   range_onu_rd_gnt,
    output wire                   onu_rd_valid_dba,
    output wire                   onu_rd_valid_range,
    output wire [           63:0] onu_rd_data,
    output wire                   dbg_req,
    output wire                   dbg_sel,
    output wire [`PK_ALLOC_W-1:0] dbg_addr,
    input  wire                   dbg_ack,
    input  wire [          127:0] dbg_rdata
);

  localparam [9:0] A_TBL_CMD = 10'h0C0;

  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_ACT = 3'd1;
  localparam [2:0] W_ACT_WAIT = 3'd2;
  localparam [2:0] W_SH = 3'd3;
  localparam [2:0] W_SH_WAIT = 3'd4;
  localparam [2:0] W_DBG = 3'd5;
  localparam [2:0] W_DONE = 3'd6;

  // BANK PORTS
  wire sla_sh_gnt;
  wire onu_sh_gnt;
  wire sla_win_gnt;
  wire onu_win_gnt;
  wire sla_win_valid;
  wire onu_win_valid;

  // TABLE WINDOW
  reg [2:0] win_state_reg;
  reg [2:0] win_table_reg;
  reg [9:0] win_index_reg;
  reg win_write_reg;
  reg [127:0] tbl_data_reg;
  reg [31:0] tbl_cmd_reg;
  reg dbg_req_reg;
  reg [`PK_NUM_ONU-1:0] onu_diff_reg;  // shadow ONU entry differs from the active one in MODE or PRESET
  reg [`PK_NUM_ONU-1:0] block_diff_reg;  // shadow ONU entry differs in FIRST or COUNT
  reg [`PK_NUM_ONU-1:0] block_moved_reg;  // block_diff_reg at the last swap

  wire is_tbl_data = (reg_word[9:2] == 8'h31);
  wire win_sh = (win_state_reg == W_SH) && !chk_busy;
  wire win_sh_gnt = win_sh && (sla_sh_gnt || onu_sh_gnt);

  // The commit check reads through the same shadow ports and read pipeline, so the window
  // tracks its own read and takes the data only in the cycle that read returns.
  reg [2:0] win_sh_pipe_reg;
  wire win_sh_valid = win_sh_pipe_reg[2];

  always @(posedge clk) begin
    if (rst) win_sh_pipe_reg <= 3'd0;
    else win_sh_pipe_reg <= {win_sh_pipe_reg[1:0], win_sh_gnt && !win_write_reg};
  end

  wire sla_sh_en = chk_busy ? chk_sla_rd_en : (win_sh && (win_table_reg == 3'd0));
  wire onu_sh_en = chk_busy ? chk_onu_rd_en : (win_sh && (win_table_reg == 3'd1));
  wire sla_win_rd = (win_state_reg == W_ACT) && !win_table_reg[0];
  wire onu_win_rd = (win_state_reg == W_ACT) && win_table_reg[0];
  wire [1:0] onu_new_mode = tbl_data_reg[`PK_ONU_MODE];
  wire [21:0] onu_new_preset = tbl_data_reg[`PK_ONU_PRESET];
  wire onu_changed = (onu_new_mode != onu_rd_data[`PK_ONU_MODE]) ||
      ((onu_new_mode == `PK_MODE_PRESET) && (onu_new_preset != onu_rd_data[`PK_ONU_PRESET]));
  wire block_changed = (tbl_data_reg[`PK_ONU_FIRST] != onu_rd_data[`PK_ONU_FIRST]) ||
      (tbl_data_reg[`PK_ONU_COUNT] != onu_rd_data[`PK_ONU_COUNT]);
  wire sla_moved = !(tbl_data_reg[`PK_SLA_EN] && sla_rd_data[`PK_SLA_EN] &&
      (tbl_data_reg[`PK_SLA_ONU] == sla_rd_data[`PK_SLA_ONU]));

  always @(posedge clk) begin
    if (rst) begin
      win_state_reg <= W_IDLE;
      win_table_reg <= 3'd0;
      win_index_reg <= 10'd0;
      win_write_reg <= 1'b0;
      dbg_req_reg <= 1'b0;
      onu_diff_reg <= {`PK_NUM_ONU{1'b0}};
      block_diff_reg <= {`PK_NUM_ONU{1'b0}};
      block_moved_reg <= {`PK_NUM_ONU{1'b0}};
    end else begin
      if (swap_now) begin
        onu_diff_reg    <= {`PK_NUM_ONU{1'b0}};
        block_diff_reg  <= {`PK_NUM_ONU{1'b0}};
        block_moved_reg <= block_diff_reg;
      end
      case (win_state_reg)
        W_IDLE: begin
          if (cmd_go) begin
            win_table_reg <= cmd_table;
            win_index_reg <= cmd_index;
            win_write_reg <= cmd_write;
            if (cmd_table[2:1] == 2'b00) win_state_reg <= cmd_write ? W_ACT : W_SH;
            else if (cmd_table[2:1] == 2'b01) win_state_reg <= W_ACT;
            else begin
              win_state_reg <= W_DBG;
              dbg_req_reg   <= 1'b1;
            end
          end
        end
        W_ACT: begin
          if (sla_win_gnt || onu_win_gnt) win_state_reg <= W_ACT_WAIT;
        end
        W_ACT_WAIT: begin
          if (sla_win_valid && win_write_reg) win_state_reg <= W_SH;
          else if (sla_win_valid) win_state_reg <= W_DONE;
          else if (onu_win_valid && win_write_reg) begin
            onu_diff_reg[win_index_reg[7:0]] <= onu_changed;
            block_diff_reg[win_index_reg[7:0]] <= block_changed;
            win_state_reg <= W_SH;
          end else if (onu_win_valid) win_state_reg <= W_DONE;
        end
        W_SH: begin
          if (win_sh_gnt) win_state_reg <= win_write_reg ? W_DONE : W_SH_WAIT;
        end
        W_SH_WAIT: begin
          if (win_sh_valid) win_state_reg <= W_DONE;
        end
        W_DBG: begin
          if (dbg_ack) begin
            dbg_req_reg   <= 1'b0;
            win_state_reg <= W_DONE;
          end
        end
        default: win_state_reg <= W_IDLE;
      endcase
    end
  end

  // Staging registers: firmware writes, or the result of a read command.
  always @(posedge clk) begin
    if (rst) begin
      tbl_data_reg <= 128'd0;
      tbl_cmd_reg  <= 32'd0;
    end else begin
      if (reg_wr && is_tbl_data) tbl_data_reg[reg_word[1:0]*32+:32] <= reg_wdata;
      if (cmd_go) tbl_cmd_reg <= {cmd_write, 12'd0, cmd_table, 6'd0, cmd_index};
      if ((win_state_reg == W_ACT_WAIT) && sla_win_valid && !win_write_reg) begin
        tbl_data_reg <= sla_rd_data;
      end
      if ((win_state_reg == W_ACT_WAIT) && onu_win_valid && !win_write_reg) begin
        tbl_data_reg <= {64'd0, onu_rd_data};
      end
      if ((win_state_reg == W_SH_WAIT) && win_sh_valid) begin
        tbl_data_reg <= win_table_reg[0] ? {64'd0, onu_sh_rd_data} : sla_sh_rd_data;
      end
      if ((win_state_reg == W_DBG) && dbg_ack) begin
        tbl_data_reg <= win_table_reg[0] ? {64'd0, dbg_rdata[63:0]} : dbg_rdata;
      end
    end
  end

  // MOVED ALLOCATIONS
  // The moved bits have one bank per swap, picked like the table banks. A shadow SLA write sets or
  // clears its allocation's bit in the bank of the next swap. That bank is swept to zero after
  // reset and after each swap, beside the table sweep and copy-back, which keep the window off
  // the SLA tables until the sweep has ended.
  localparam integer LAST_INDEX = `PK_NUM_ALLOC - 1;
  localparam [`PK_ALLOC_W-1:0] LAST_ALLOC = LAST_INDEX[`PK_ALLOC_W-1:0];

  reg moved_clear_reg;
  reg [`PK_ALLOC_W-1:0] moved_clear_addr_reg;
  reg moved_wr_en_reg;
  reg [`PK_ALLOC_W:0] moved_wr_addr_reg;
  reg moved_wr_data_reg;

  wire sla_win_write = (win_state_reg == W_ACT_WAIT) && sla_win_valid && win_write_reg;

  always @(posedge clk) begin
    if (rst) begin
      moved_clear_reg      <= 1'b1;
      moved_clear_addr_reg <= {`PK_ALLOC_W{1'b0}};
      moved_wr_en_reg      <= 1'b0;
    end else begin
      if (swap) begin
        moved_clear_reg      <= 1'b1;
        moved_clear_addr_reg <= {`PK_ALLOC_W{1'b0}};
      end else if (moved_clear_reg) begin
        moved_clear_reg      <= (moved_clear_addr_reg != LAST_ALLOC);
        moved_clear_addr_reg <= moved_clear_addr_reg + 1'b1;
      end
      moved_wr_en_reg <= moved_clear_reg || sla_win_write;
    end
    moved_wr_addr_reg <= {!bank_sel, moved_clear_reg ? moved_clear_addr_reg : win_index_reg};
    moved_wr_data_reg <= !moved_clear_reg && sla_moved;
  end

  assign moved_wr_en = moved_wr_en_reg;
  assign moved_wr_addr = moved_wr_addr_reg;
  assign moved_wr_data = moved_wr_data_reg;

  assign win_done = (win_state_reg == W_DONE);
  assign onu_diff = onu_diff_reg;
  assign block_moved = block_moved_reg;
  assign dbg_req = dbg_req_reg;
  assign dbg_sel = win_table_reg[0];
  assign dbg_addr = win_index_reg;

  assign rd_hit = (reg_word == A_TBL_CMD) || is_tbl_data;
  assign rd_value = is_tbl_data ? tbl_data_reg[reg_word[1:0]*32+:32] : tbl_cmd_reg;

  // TABLE BANKS
  wire sla_sweep_done;
  wire onu_sweep_done;

  assign sweep_done = sla_sweep_done && onu_sweep_done;

  pk_csr_bank #(
      .DEPTH(`PK_NUM_ALLOC),
      .WIDTH(128),
      .AW   (`PK_ALLOC_W)
  ) u_sla_bank (
      .clk         (clk),
      .rst         (rst),
      .bank_sel    (bank_sel),
      .run_bank    (run_bank),
      .bank_hold   (bank_hold),
      .sweep_done  (sla_sweep_done),
      .copy_start  (swap),
      .copy_busy   (sla_copy_busy),
      .dba_rd_en   (dba_sla_rd_en),
      .dba_rd_addr (dba_sla_rd_addr),
      .win_rd_en   (sla_win_rd),
      .win_rd_addr (win_index_reg),
      .win_rd_gnt  (sla_win_gnt),
      .cl_rd_en    (rpt_sla_rd_en),
      .cl_rd_addr  (rpt_sla_rd_addr),
      .cl_rd_gnt   (rpt_sla_rd_gnt),
      .rd_valid_dba(sla_rd_valid_dba),
      .rd_valid_win(sla_win_valid),
      .rd_valid_cl (sla_rd_valid_rpt),
      .rd_data     (sla_rd_data),
      .sh_en       (sla_sh_en),
      .sh_we       (!chk_busy && win_write_reg),
      .sh_addr     (chk_busy ? chk_sla_rd_addr : win_index_reg),
      .sh_wr_data  (tbl_data_reg),
      .sh_gnt      (sla_sh_gnt),
      .sh_rd_valid (sla_sh_rd_valid),
      .sh_rd_data  (sla_sh_rd_data)
  );

  pk_csr_bank #(
      .DEPTH(`PK_NUM_ONU),
      .WIDTH(64),
      .AW   (`PK_ONU_W)
  ) u_onu_bank (
      .clk         (clk),
      .rst         (rst),
      .bank_sel    (bank_sel),
      .run_bank    (run_bank),
      .bank_hold   (bank_hold),
      .sweep_done  (onu_sweep_done),
      .copy_start  (swap),
      .copy_busy   (onu_copy_busy),
      .dba_rd_en   (dba_onu_rd_en),
      .dba_rd_addr (dba_onu_rd_addr),
      .win_rd_en   (onu_win_rd),
      .win_rd_addr (win_index_reg[7:0]),
      .win_rd_gnt  (onu_win_gnt),
      .cl_rd_en    (range_onu_rd_en),
      .cl_rd_addr  (range_onu_rd_addr),
      .cl_rd_gnt   (range_onu_rd_gnt),
      .rd_valid_dba(onu_rd_valid_dba),
      .rd_valid_win(onu_win_valid),
      .rd_valid_cl (onu_rd_valid_range),
      .rd_data     (onu_rd_data),
      .sh_en       (onu_sh_en),
      .sh_we       (!chk_busy && win_write_reg),
      .sh_addr     (chk_busy ? chk_onu_rd_addr : win_index_reg[7:0]),
      .sh_wr_data  (tbl_data_reg[63:0]),
      .sh_gnt      (onu_sh_gnt),
      .sh_rd_valid (onu_sh_rd_valid),
      .sh_rd_data  (onu_sh_rd_data)
  );

endmodule
