// ONU state from the table modes, grant enables and the EqD update queue.
`include "pk_defs.vh"

module pk_range (
    input  wire                   clk,
    input  wire                   rst,
    output wire                   range_init_done,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   tb_cutoff,
    input  wire                   cfg_swap,
    input  wire [`PK_NUM_ONU-1:0] cfg_onu_changed,
    output wire                   onu_rd_en,
    output wire [  `PK_ONU_W-1:0] onu_rd_addr,
    input  wire                   onu_rd_gnt,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   onu_rd_valid,
    input  wire [           63:0] onu_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   ctx_op_valid,
    input  wire                   ctx_op_ready,
    output wire [  `PK_ONU_W-1:0] ctx_op_addr,
    output wire [   `PK_OP_W-1:0] ctx_op_code,
    output wire [           63:0] ctx_op_arg,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   ctx_op_rvalid,
    input  wire [           63:0] ctx_op_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`PK_NUM_ONU-1:0] onu_active,
    output wire [`PK_NUM_ONU-1:0] grant_en,
    output wire                   eqd_valid,
    input  wire                   eqd_ready,
    output wire [  `PK_ONU_W-1:0] eqd_onu,
    output wire [  `PK_EQD_W-1:0] eqd_value,
    input  wire                   map_open,
    input  wire [  `PK_TAG_W-1:0] map_tag,
    input  wire                   done_valid,
    input  wire [  `PK_TAG_W-1:0] done_tag,
    input  wire                   done_aborted
);

  localparam N = `PK_NUM_ONU;
  localparam OW = `PK_ONU_W;
  localparam EW = `PK_EQD_W;
  localparam OPQ_DEPTH = 16;
  localparam OPQ_W = OW + `PK_OP_W + 3 + EW;  // ONU, code, state, EqD
  localparam SLOTS = 4;  // maps awaiting their done, by tag modulo 4
  localparam SLOT_LEN = `PK_MAX_EQD_UPD;
  localparam BUF_DEPTH = 4;

  integer           i;

  // ONU STATE VECTORS
  reg     [  N-1:0] active_reg;
  reg     [  N-1:0] grant_en_reg;
  reg     [  N-1:0] changed_reg;  // swapped in and not yet read
  reg     [  N-1:0] want_reg;  // update waiting to be sent
  reg     [  N-1:0] queued_reg;  // ONU number in the queue or the output buffer
  reg     [  N-1:0] sent_reg;  // update out in a map, awaiting its done
  reg     [3*N-1:0] sent_tag_reg;  // tag of that map
  reg               init_done_reg;

  // TABLE READS
  reg               rd_req_reg;
  reg     [ OW-1:0] rd_addr_reg;
  reg     [ OW-1:0] scan_reg;
  reg               r1_valid_reg;
  reg               r2_valid_reg;
  reg               r3_valid_reg;
  reg     [ OW-1:0] r1_onu_reg;
  reg     [ OW-1:0] r2_onu_reg;
  reg     [ OW-1:0] r3_onu_reg;

  wire    [    4:0] opq_count;
  wire    [    5:0] ops_ahead = opq_count + r1_valid_reg + r2_valid_reg + r3_valid_reg + rd_req_reg;
  wire              rd_slot_free = !rd_req_reg || onu_rd_gnt;
  wire              scan_hit = changed_reg[scan_reg];
  wire              rd_load = rd_slot_free && scan_hit && (ops_ahead < 6'd8);
  wire              scan_step = rd_slot_free && (!scan_hit || rd_load);

  always @(posedge clk) begin
    if (rst) begin
      rd_req_reg   <= 1'b0;
      scan_reg     <= {OW{1'b0}};
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
      r3_valid_reg <= 1'b0;
    end else begin
      if (rd_load) rd_req_reg <= 1'b1;
      else if (onu_rd_gnt) rd_req_reg <= 1'b0;
      if (cfg_swap) scan_reg <= {OW{1'b0}};
      else if (scan_step) scan_reg <= scan_reg + 1'b1;
      r1_valid_reg <= rd_req_reg && onu_rd_gnt;
      r2_valid_reg <= r1_valid_reg;
      r3_valid_reg <= r2_valid_reg;
    end
    if (rd_load) rd_addr_reg <= scan_reg;
    r1_onu_reg <= rd_addr_reg;
    r2_onu_reg <= r1_onu_reg;
    r3_onu_reg <= r2_onu_reg;
  end

  assign onu_rd_en   = rd_req_reg;
  assign onu_rd_addr = rd_addr_reg;

  // NEW TABLE ENTRY
  wire [   1:0] new_mode = onu_rd_data[`PK_ONU_MODE];
  wire [EW-1:0] new_preset = onu_rd_data[`PK_ONU_PRESET];
  wire          resp = r3_valid_reg;
  wire [OW-1:0] resp_onu = r3_onu_reg;
  wire          resp_preset = resp && (new_mode == `PK_MODE_PRESET);

  reg  [   2:0] resp_state;
  always @(*) begin
    case (new_mode)
      `PK_MODE_RANGE:  resp_state = `PK_OST_UNRANGED;
      `PK_MODE_PRESET: resp_state = `PK_OST_EQD_PEND;
      default:         resp_state = `PK_OST_OFF;
    endcase
  end

  // EQD VALUES
  wire          val_rd_en;
  wire [OW-1:0] val_rd_addr;
  wire [EW-1:0] val_rd_data;

  pk_ram_1r1w #(
      .DEPTH(N),
      .WIDTH(EW)
  ) u_values (
      .clk    (clk),
      .wr_en  (resp_preset),
      .wr_addr(resp_onu),
      .wr_data(new_preset),
      .rd_en  (val_rd_en),
      .rd_addr(val_rd_addr),
      .rd_data(val_rd_data)
  );

  // UPDATE QUEUE
  wire          q_push;
  wire [OW-1:0] q_push_onu;
  wire          q_valid;
  wire [OW-1:0] q_onu;
  wire          q_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire          q_in_ready;
  wire [   8:0] q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  pk_fifo #(
      .DEPTH(N),
      .WIDTH(OW)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (q_push),
      .in_data  (q_push_onu),
      .in_ready (q_in_ready),
      .out_valid(q_valid),
      .out_data (q_onu),
      .out_ready(q_pop),
      .count    (q_count)
  );

  // FETCH OF THE VALUE
  reg           f1_valid_reg;
  reg           f2_valid_reg;
  reg  [OW-1:0] f1_onu_reg;
  reg  [OW-1:0] f2_onu_reg;
  reg           f1_fwd_reg;
  reg           f2_fwd_reg;
  reg  [EW-1:0] f1_val_reg;
  reg  [EW-1:0] f2_val_reg;

  reg  [OW-1:0] buf_onu_reg                                             [0:BUF_DEPTH-1];
  reg  [EW-1:0] buf_val_reg                                             [0:BUF_DEPTH-1];
  reg  [   1:0] buf_rd_reg;
  reg  [   1:0] buf_wr_reg;
  reg  [   2:0] buf_count_reg;

  wire [   2:0] buf_ahead = buf_count_reg + f1_valid_reg + f2_valid_reg;
  assign q_pop = q_valid && (buf_ahead < BUF_DEPTH);
  wire fetch = q_pop && want_reg[q_onu];
  wire fetch_drop = q_pop && !want_reg[q_onu];

  assign val_rd_en   = fetch;
  assign val_rd_addr = q_onu;

  // The value RAM is not read-through, so every write after the read is
  // carried along with the fetch.
  wire f1_hit = resp_preset && (resp_onu == f1_onu_reg);
  wire f2_hit = resp_preset && (resp_onu == f2_onu_reg);
  wire [EW-1:0] f2_value = f2_hit ? new_preset : (f2_fwd_reg ? f2_val_reg : val_rd_data);

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= fetch;
      f2_valid_reg <= f1_valid_reg;
    end
    f1_onu_reg <= q_onu;
    f1_fwd_reg <= resp_preset && (resp_onu == q_onu);
    f1_val_reg <= new_preset;
    f2_onu_reg <= f1_onu_reg;
    f2_fwd_reg <= f1_hit || f1_fwd_reg;
    f2_val_reg <= f1_hit ? new_preset : f1_val_reg;
  end

  // OUTPUT BUFFER
  wire [OW-1:0] head_onu = buf_onu_reg[buf_rd_reg];
  wire          head_here = buf_count_reg != 3'd0;
  wire          head_want = want_reg[head_onu];
  wire          send = head_here && head_want && !map_open && eqd_ready;
  wire          head_leave = head_here && (!head_want || (!map_open && eqd_ready));

  always @(posedge clk) begin
    if (rst) begin
      buf_rd_reg    <= 2'd0;
      buf_wr_reg    <= 2'd0;
      buf_count_reg <= 3'd0;
    end else begin
      if (f2_valid_reg) buf_wr_reg <= buf_wr_reg + 1'b1;
      if (head_leave) buf_rd_reg <= buf_rd_reg + 1'b1;
      if (f2_valid_reg && !head_leave) buf_count_reg <= buf_count_reg + 1'b1;
      else if (head_leave && !f2_valid_reg) buf_count_reg <= buf_count_reg - 1'b1;
    end
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      if (resp_preset && (buf_onu_reg[i] == resp_onu)) buf_val_reg[i] <= new_preset;
    end
    if (f2_valid_reg) begin
      buf_onu_reg[buf_wr_reg] <= f2_onu_reg;
      buf_val_reg[buf_wr_reg] <= f2_value;
    end
  end

  assign eqd_valid = head_here && head_want && !map_open;
  assign eqd_onu   = head_onu;
  assign eqd_value = buf_val_reg[buf_rd_reg];

  // MAP RECORD OF SENT UPDATES
  reg  [                  1:0] map_slot_reg;
  reg  [          SLOTS*4-1:0] slot_count_reg;
  reg  [          SLOTS*3-1:0] slot_tag_reg;
  reg  [SLOTS*SLOT_LEN*OW-1:0] slot_onu_reg;

  wire [                  3:0] cur_count = slot_count_reg[map_slot_reg*4+:4];

  always @(posedge clk) begin
    if (rst) begin
      map_slot_reg   <= 2'd0;
      slot_count_reg <= {SLOTS * 4{1'b0}};
      slot_tag_reg   <= {SLOTS * 3{1'b0}};
    end else if (map_open) begin
      map_slot_reg                      <= map_tag[1:0];
      slot_count_reg[map_tag[1:0]*4+:4] <= 4'd0;
      slot_tag_reg[map_tag[1:0]*3+:3]   <= map_tag;
    end else if (send && (cur_count < SLOT_LEN)) begin
      slot_count_reg[map_slot_reg*4+:4] <= cur_count + 1'b1;
    end
    if (!map_open && send && (cur_count < SLOT_LEN)) begin
      slot_onu_reg[(map_slot_reg*SLOT_LEN+cur_count[2:0])*OW+:OW] <= head_onu;
    end
  end

  // DONE WALK
  reg [SLOTS-1:0] done_pend_reg;
  reg [SLOTS-1:0] done_abort_reg;
  reg walk_reg;
  reg [1:0] walk_slot_reg;
  reg [3:0] walk_idx_reg;
  reg walk_abort_reg;

  wire [      1:0] pick_slot = done_pend_reg[0] ? 2'd0 :
      (done_pend_reg[1] ? 2'd1 : (done_pend_reg[2] ? 2'd2 : 2'd3));

  wire [OW-1:0] walk_onu = slot_onu_reg[(walk_slot_reg*SLOT_LEN+walk_idx_reg[2:0])*OW+:OW];
  wire [2:0] walk_tag = slot_tag_reg[walk_slot_reg*3+:3];
  wire walk_more = walk_idx_reg < slot_count_reg[walk_slot_reg*4+:4];
  wire walk_go = walk_reg && !resp && (opq_count < 5'd12);
  wire walk_hit = walk_go && walk_more && sent_reg[walk_onu] &&
      (sent_tag_reg[walk_onu*3+:3] == walk_tag);
  wire walk_serve = walk_hit && !walk_abort_reg && !want_reg[walk_onu];
  wire walk_requeue = walk_hit && walk_abort_reg && !want_reg[walk_onu];

  always @(posedge clk) begin
    if (rst) begin
      done_pend_reg  <= {SLOTS{1'b0}};
      done_abort_reg <= {SLOTS{1'b0}};
      walk_reg       <= 1'b0;
      walk_slot_reg  <= 2'd0;
      walk_idx_reg   <= 4'd0;
      walk_abort_reg <= 1'b0;
    end else begin
      if (!walk_reg && (done_pend_reg != {SLOTS{1'b0}})) begin
        walk_reg                 <= 1'b1;
        walk_slot_reg            <= pick_slot;
        walk_idx_reg             <= 4'd0;
        walk_abort_reg           <= done_abort_reg[pick_slot];
        done_pend_reg[pick_slot] <= 1'b0;
      end else if (walk_go) begin
        if (walk_more) walk_idx_reg <= walk_idx_reg + 1'b1;
        else walk_reg <= 1'b0;
      end
      if (done_valid && (slot_tag_reg[done_tag[1:0]*3+:3] == done_tag)) begin
        done_pend_reg[done_tag[1:0]]  <= 1'b1;
        done_abort_reg[done_tag[1:0]] <= done_aborted;
      end
    end
  end

  // QUEUE PUSH
  wire resp_leaving = (head_leave && (head_onu == resp_onu)) || (fetch_drop && (q_onu == resp_onu));
  wire walk_leaving = (head_leave && (head_onu == walk_onu)) || (fetch_drop && (q_onu == walk_onu));
  wire resp_push = resp_preset && (!queued_reg[resp_onu] || resp_leaving);
  wire walk_push = walk_requeue && (!queued_reg[walk_onu] || walk_leaving);

  assign q_push     = resp_push || walk_push;
  assign q_push_onu = resp_push ? resp_onu : walk_onu;

  // STATE UPDATES
  // Statement order sets the winner when two events meet on one ONU. The swap
  // comes last because it cancels whatever the others started.
  reg [  N-1:0] active_next;
  reg [  N-1:0] changed_next;
  reg [  N-1:0] want_next;
  reg [  N-1:0] queued_next;
  reg [  N-1:0] sent_next;
  reg [3*N-1:0] sent_tag_next;

  always @(*) begin
    active_next   = active_reg;
    changed_next  = changed_reg;
    want_next     = want_reg;
    queued_next   = queued_reg;
    sent_next     = sent_reg;
    sent_tag_next = sent_tag_reg;

    if (rd_load) changed_next[scan_reg] = 1'b0;

    if (head_leave) queued_next[head_onu] = 1'b0;
    if (fetch_drop) queued_next[q_onu] = 1'b0;
    if (q_push) queued_next[q_push_onu] = 1'b1;

    if (walk_hit) sent_next[walk_onu] = 1'b0;
    if (walk_serve) active_next[walk_onu] = 1'b1;
    if (walk_requeue) want_next[walk_onu] = 1'b1;

    if (send) begin
      want_next[head_onu]          = 1'b0;
      sent_next[head_onu]          = 1'b1;
      sent_tag_next[head_onu*3+:3] = slot_tag_reg[map_slot_reg*3+:3];
    end

    if (resp_preset) want_next[resp_onu] = 1'b1;

    if (cfg_swap) begin
      changed_next = changed_next | cfg_onu_changed;
      active_next  = active_next & ~cfg_onu_changed;
      want_next    = want_next & ~cfg_onu_changed;
      sent_next    = sent_next & ~cfg_onu_changed;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      active_reg    <= {N{1'b0}};
      grant_en_reg  <= {N{1'b0}};
      changed_reg   <= {N{1'b0}};
      want_reg      <= {N{1'b0}};
      queued_reg    <= {N{1'b0}};
      sent_reg      <= {N{1'b0}};
      sent_tag_reg  <= {3 * N{1'b0}};
      init_done_reg <= 1'b0;
    end else begin
      active_reg    <= active_next;
      changed_reg   <= changed_next;
      want_reg      <= want_next;
      queued_reg    <= queued_next;
      sent_reg      <= sent_next;
      sent_tag_reg  <= sent_tag_next;
      init_done_reg <= 1'b1;
      if (tb_cutoff) grant_en_reg <= active_reg;
    end
  end

  assign onu_active      = active_reg;
  assign grant_en        = grant_en_reg;
  assign range_init_done = init_done_reg;

  // CONTEXT OPS
  wire op_push = resp || walk_serve;
  wire [OPQ_W-1:0] op_in = resp ?
      {resp_onu, (resp_preset ? `PK_OP_WRITE : `PK_OP_SET_STATE), resp_state, new_preset} :
      {walk_onu, `PK_OP_SET_STATE, `PK_OST_SERVICE, {EW{1'b0}}};
  wire [OPQ_W-1:0] op_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire opq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  pk_fifo #(
      .DEPTH(OPQ_DEPTH),
      .WIDTH(OPQ_W)
  ) u_opq (
      .clk      (clk),
      .rst      (rst),
      .in_valid (op_push),
      .in_data  (op_in),
      .in_ready (opq_in_ready),
      .out_valid(ctx_op_valid),
      .out_data (op_out),
      .out_ready(ctx_op_ready),
      .count    (opq_count)
  );

  wire [2:0] op_state = op_out[EW+:3];
  wire [EW-1:0] op_eqd = op_out[EW-1:0];

  assign ctx_op_addr = op_out[OPQ_W-1-:OW];
  assign ctx_op_code = op_out[EW+3+:`PK_OP_W];

  // A preset entry is written whole, so the monitor fields start again from zero.
  reg [63:0] op_arg;

  always @(*) begin
    op_arg = 64'd0;
    if (ctx_op_code == `PK_OP_WRITE) begin
      op_arg[`PK_OCX_STATE] = op_state;
      op_arg[`PK_OCX_EQD]   = op_eqd;
    end else begin
      op_arg[2:0] = op_state;
    end
  end

  assign ctx_op_arg = op_arg;

endmodule
