// Random client, DBA and debug traffic on pk_ctx against reference arrays.
`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_ctx;

  localparam int CYCLES = 80000;
  localparam int WATCHDOG = 200000;
  localparam int HOT = 6;  // entries that see most of the traffic
  localparam logic [63:0] OCX_LISTED = 64'hFFFF_FFFF_873F_FFFF;  // fields of the ONU context entry

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                   rst = 1'b1;
  logic                   ctx_init_done;
  logic                   rpt_op_valid = 1'b0;
  logic                   rpt_op_ready;
  logic [`PK_ALLOC_W-1:0] rpt_op_addr = '0;
  logic [   `PK_OP_W-1:0] rpt_op_code = '0;
  logic [           63:0] rpt_op_arg = '0;
  logic [`PK_FRAME_W-1:0] tb_frame = '0;
  logic                   dba_active = 1'b0;
  logic                   dba_gap = 1'b0;
  logic                   dba_rd_en = 1'b0;
  logic [`PK_ALLOC_W-1:0] dba_rd_addr = '0;
  logic [          127:0] dba_rd_data;
  logic                   dba_wr_en = 1'b0;
  logic [`PK_ALLOC_W-1:0] dba_wr_addr = '0;
  logic [          127:0] dba_wr_data = '0;
  logic                   onu_op_valid = 1'b0;
  logic                   onu_op_ready;
  logic [  `PK_ONU_W-1:0] onu_op_addr = '0;
  logic [   `PK_OP_W-1:0] onu_op_code = '0;
  logic [           63:0] onu_op_arg = '0;
  logic                   onu_op_rvalid;
  logic [           63:0] onu_op_rdata;
  logic                   dbg_req = 1'b0;
  logic                   dbg_sel = 1'b0;
  logic [`PK_ALLOC_W-1:0] dbg_addr = '0;
  logic                   dbg_ack;
  logic [          127:0] dbg_rdata;

  pk_ctx dut (
      .clk          (clk),
      .rst          (rst),
      .ctx_init_done(ctx_init_done),
      .rpt_op_valid (rpt_op_valid),
      .rpt_op_ready (rpt_op_ready),
      .rpt_op_addr  (rpt_op_addr),
      .rpt_op_code  (rpt_op_code),
      .rpt_op_arg   (rpt_op_arg),
      .tb_frame     (tb_frame),
      .dba_active   (dba_active),
      .dba_gap      (dba_gap),
      .dba_rd_en    (dba_rd_en),
      .dba_rd_addr  (dba_rd_addr),
      .dba_rd_data  (dba_rd_data),
      .dba_wr_en    (dba_wr_en),
      .dba_wr_addr  (dba_wr_addr),
      .dba_wr_data  (dba_wr_data),
      .onu_op_valid (onu_op_valid),
      .onu_op_ready (onu_op_ready),
      .onu_op_addr  (onu_op_addr),
      .onu_op_code  (onu_op_code),
      .onu_op_arg   (onu_op_arg),
      .onu_op_rvalid(onu_op_rvalid),
      .onu_op_rdata (onu_op_rdata),
      .dbg_req      (dbg_req),
      .dbg_sel      (dbg_sel),
      .dbg_addr     (dbg_addr),
      .dbg_ack      (dbg_ack),
      .dbg_rdata    (dbg_rdata)
  );

  // REFERENCE MODEL
  logic [127:0] acx_ref[`PK_NUM_ALLOC];
  logic [ 63:0] ocx_ref[  `PK_NUM_ONU];

  int unsigned n_hist_held = 0;  // reports that took grants off their occupancy

  function automatic logic [127:0] report_apply(logic [127:0] entry, logic [63:0] arg);
    int unsigned held;
    int signed diff;
    logic [19:0] hist;
    held = 0;
    for (int i = 0; i < 3; i++) begin
      hist = entry[56+20*i+:20];
      if (arg[48+i] && hist[19:17] == arg[51+3*i+:3]) held += hist[16:0];
    end
    if (held != 0) n_hist_held++;
    diff = int'(arg[23:0]) - int'(held);
    entry[23:0] = (diff < 0) ? 24'd0 : 24'(diff);
    entry[39:24] = arg[47:32];
    return entry;
  endfunction

  // Monitor op: DRIFT 47:32, MISS 55:48, COUNT 63:56, HELD 31, BLOCK 30
  function automatic logic [63:0] mon_apply(logic [63:0] entry, logic [63:0] arg);
    logic [63:0] result;
    logic [15:0] sum;
    logic [ 7:0] count;
    result = entry;
    result[30] = 1'b0;
    if (arg[24] && !entry[31]) begin
      sum   = entry[47:32] + arg[15:0];
      count = entry[63:56] + 8'd1;
      if (count == 8'd1 << arg[18:16]) begin
        result[47:32] = $signed(sum) >>> arg[18:16];
        result[63:56] = 8'd0;
        result[31] = 1'b1;
        result[30] = 1'b1;
      end else begin
        result[47:32] = sum;
        result[63:56] = count;
      end
    end
    if (arg[25] && entry[55:48] != 8'hFF) result[55:48] = entry[55:48] + 8'd1;
    if (arg[26]) result[55:48] = 8'd0;
    if (arg[27]) begin
      result[47:32] = 16'd0;
      result[63:56] = 8'd0;
      result[31] = 1'b0;
    end
    return result;
  endfunction

  function automatic logic [63:0] onu_apply(logic [63:0] entry, logic [2:0] code, logic [63:0] arg);
    case (code)
      `PK_OP_WRITE:     entry = arg;
      `PK_OP_SET_EQD:   entry[21:0] = arg[21:0];
      `PK_OP_SET_STATE: entry[26:24] = arg[2:0];
      `PK_OP_ADD_DRIFT: entry[47:32] = entry[47:32] + arg[15:0];
      `PK_OP_MON:       entry = mon_apply(entry, arg);
      default:          ;
    endcase
    return entry;
  endfunction

  task automatic ref_clear();
    foreach (acx_ref[i]) acx_ref[i] = '0;
    foreach (ocx_ref[i]) ocx_ref[i] = '0;
  endtask

  // CHECK HELPERS
  int unsigned cyc = 0;
  int unsigned n_rpt = 0, n_onu = 0, n_dbg = 0, n_dba_rd = 0, n_dba_wr = 0, n_fwd = 0;

  task automatic fail(string msg);
    $display("FAIL ctx: %s at cycle %0d", msg, cyc);
    $fatal(1);
  endtask

  function automatic logic [127:0] rnd128();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [127:0] rnd_acx_entry();
    logic [127:0] e;
    e = rnd128();
    // small grants now and then so that clamping and exact sums both occur
    for (int i = 0; i < 3; i++)
    if ($urandom_range(0, 1)) e[56+20*i+:17] = 17'($urandom_range(0, 300));
    if ($urandom_range(0, 1)) e[23:0] = 24'($urandom_range(0, 1000));
    return e;
  endfunction

  logic [`PK_ALLOC_W-1:0] hot_acx[HOT];
  logic [  `PK_ONU_W-1:0] hot_ocx[HOT];

  function automatic logic [`PK_ALLOC_W-1:0] pick_acx();
    return ($urandom_range(0, 3) != 0) ? hot_acx[$urandom_range(0, HOT-1)] : `PK_ALLOC_W'($urandom);
  endfunction

  function automatic logic [`PK_ONU_W-1:0] pick_ocx();
    return ($urandom_range(0, 3) != 0) ? hot_ocx[$urandom_range(0, HOT-1)] : `PK_ONU_W'($urandom);
  endfunction

  // TRAFFIC STATE
  bit rpt_en = 0, onu_en = 0, dbg_en = 0, dba_en = 0;
  bit dbg_out = 0, dbg_sel_q = 0, dbg_have_exp = 0;
  logic [`PK_ALLOC_W-1:0] dbg_addr_q;
  logic [127:0] dbg_exp;
  int unsigned dbg_wait = 0;
  int unsigned dbg_idle = 0;  // the request is dropped only after the ack

  logic [63:0] onu_exp_q[$];
  typedef struct {
    logic [`PK_ONU_W-1:0] addr;
    logic [`PK_OP_W-1:0]  code;
    logic [63:0]          arg;
  } onu_op_t;
  onu_op_t onu_directed[$];
  logic [`PK_ONU_W-1:0] last_onu_addr;
  logic [`PK_ALLOC_W-1:0] last_rpt_addr;
  bit last_rpt_v = 0, last_onu_v = 0;
  bit rpt_next_v = 0, onu_next_v = 0;  // ops driven for the coming cycle
  logic [`PK_ALLOC_W-1:0] rpt_next_a;
  logic [  `PK_ONU_W-1:0] onu_next_a;

  // DBA model: passes over distinct entries, each read once and written back
  typedef struct {
    int unsigned due;
    logic [`PK_ALLOC_W-1:0] addr;
  } acc_t;
  logic [`PK_ALLOC_W-1:0] pass_list[$];
  acc_t rd_pend[$];
  acc_t wr_pend[$];
  int unsigned gap_left = 0;
  int unsigned passes_left = 0;
  bit run_on = 0;
  bit run_wait = 0;  // reports drain before the run starts
  int unsigned since_rpt = 0;

  task automatic start_pass();
    bit used[`PK_NUM_ALLOC];
    int n;
    logic [`PK_ALLOC_W-1:0] a;
    n = $urandom_range(1, 48);
    pass_list.delete();
    for (int i = 0; i < n; i++) begin
      a = pick_acx();
      if (!used[a]) begin
        used[a] = 1;
        pass_list.push_back(a);
      end
    end
  endtask

  // PER-CYCLE AGENTS
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) fail("watchdog");

    if (!rst) begin
      // Acceptance of client ops
      if (rpt_op_valid && rpt_op_ready) begin
        if (!ctx_init_done) fail("report op taken before the sweep ended");
        if (dba_active) fail("report op taken while the DBA is active");
        acx_ref[rpt_op_addr] = report_apply(acx_ref[rpt_op_addr], rpt_op_arg);
        if (last_rpt_v && last_rpt_addr == rpt_op_addr) n_fwd++;
        last_rpt_v = 1;
        last_rpt_addr = rpt_op_addr;
        since_rpt = 0;
        n_rpt++;
      end else begin
        last_rpt_v = 0;
        since_rpt++;
      end
      if (onu_op_valid && onu_op_ready) begin
        if (!ctx_init_done) fail("ONU op taken before the sweep ended");
        ocx_ref[onu_op_addr] = onu_apply(ocx_ref[onu_op_addr], onu_op_code, onu_op_arg);
        onu_exp_q.push_back(ocx_ref[onu_op_addr]);
        if (last_onu_v && last_onu_addr == onu_op_addr) n_fwd++;
        last_onu_v = 1;
        last_onu_addr = onu_op_addr;
      end else last_onu_v = 0;

      // ONU op results, in op order
      if (onu_op_rvalid) begin
        if (onu_exp_q.size() == 0) fail("ONU result without an op");
        if (onu_op_rdata !== onu_exp_q[0])
          fail($sformatf("ONU result %h, expected %h", onu_op_rdata, onu_exp_q[0]));
        void'(onu_exp_q.pop_front());
        n_onu++;
      end

      // Debug answer; an allocation read takes its value when the DBA lets it in, and an
      // ONU read shows only the fields of the entry
      if (dbg_out && !dbg_have_exp && (dbg_sel_q || !dba_active || dba_gap)) begin
        dbg_exp = dbg_sel_q ? {64'd0, ocx_ref[dbg_addr_q[7:0]] & OCX_LISTED} : acx_ref[dbg_addr_q];
        dbg_have_exp = !dbg_sel_q;
      end
      if (dbg_ack) begin
        if (!dbg_out) fail("debug ack without a request");
        if (dbg_sel_q) dbg_exp = {64'd0, ocx_ref[dbg_addr_q[7:0]] & OCX_LISTED};
        else if (!dbg_have_exp) fail("allocation debug read served during a DBA pass");
        if (dbg_rdata !== dbg_exp)
          fail($sformatf(
               "debug read sel %0d addr %0d: %h, expected %h",
               dbg_sel_q,
               dbg_addr_q,
               dbg_rdata,
               dbg_exp
               ));
        dbg_out = 0;
        dbg_have_exp = 0;
        dbg_idle = 0;
        dbg_req <= 1'b0;
        n_dbg++;
      end else if (dbg_out) begin
        dbg_wait++;
        if (dbg_wait > 5000) fail("debug read never answered");
      end

      // DBA read data, exactly three cycles after the enable
      if (rd_pend.size() != 0 && rd_pend[0].due == cyc) begin
        if (dba_rd_data !== acx_ref[rd_pend[0].addr])
          fail($sformatf(
               "DBA read %0d: %h, expected %h",
               rd_pend[0].addr,
               dba_rd_data,
               acx_ref[rd_pend[0].addr]
               ));
        wr_pend.push_back('{due: cyc + $urandom_range(0, 3), addr: rd_pend[0].addr});
        void'(rd_pend.pop_front());
        n_dba_rd++;
      end
    end

    // New report op
    if (!rpt_op_valid || rpt_op_ready) begin
      rpt_op_valid <= 1'b0;
      rpt_next_v = 0;
      if (rpt_en && !run_wait && $urandom_range(0, 3) != 0) begin
        logic [`PK_ALLOC_W-1:0] a;
        logic [63:0] arg;
        a = pick_acx();
        if (!(dbg_out && !dbg_sel_q && dbg_addr_q == a)) begin
          arg = {$urandom, $urandom};
          if ($urandom_range(0, 1)) arg[23:0] = 24'($urandom_range(0, 900));
          // mostly the tags the entries hold, so that used entries are common
          for (int i = 0; i < 3; i++)
            if ($urandom_range(0, 3) != 0) arg[51+3*i+:3] = acx_ref[a][56+20*i+17+:3];
          rpt_next_v = 1;
          rpt_next_a = a;
          rpt_op_valid <= 1'b1;
          rpt_op_addr  <= a;
          rpt_op_code  <= `PK_OP_REPORT;
          rpt_op_arg   <= arg;
        end
      end
    end

    // New ONU op, directed ones first
    if (!onu_op_valid || onu_op_ready) begin
      onu_op_valid <= 1'b0;
      onu_next_v = 0;
      if (onu_directed.size() != 0) begin
        onu_next_v = 1;
        onu_next_a = onu_directed[0].addr;
        onu_op_valid <= 1'b1;
        onu_op_addr  <= onu_directed[0].addr;
        onu_op_code  <= onu_directed[0].code;
        onu_op_arg   <= onu_directed[0].arg;
        void'(onu_directed.pop_front());
      end else if (onu_en && $urandom_range(0, 2) != 0) begin
        logic [`PK_ONU_W-1:0] a;
        logic [2:0] code;
        logic [63:0] arg;
        a = pick_ocx();
        arg = {$urandom, $urandom};
        case ($urandom_range(
            0, 5
        ))
          0: code = `PK_OP_WRITE;
          1: code = `PK_OP_SET_EQD;
          2: code = `PK_OP_SET_STATE;
          3: code = `PK_OP_ADD_DRIFT;
          4: begin
            code = `PK_OP_MON;
            arg[18:16] = 3'($urandom_range(0, 2));  // short blocks, so that many close
          end
          default: code = `PK_OP_READ;
        endcase
        if (!(dbg_out && dbg_sel_q && dbg_addr_q[7:0] == a)) begin
          onu_next_v = 1;
          onu_next_a = a;
          onu_op_valid <= 1'b1;
          onu_op_addr  <= a;
          onu_op_code  <= code;
          onu_op_arg   <= arg;
        end
      end
    end

    // New debug read, never on an entry with a client op waiting
    if (!dbg_out) dbg_idle++;
    if (dbg_en && !dbg_out && dbg_idle > 3 && $urandom_range(0, 7) == 0) begin
      logic sel;
      logic [`PK_ALLOC_W-1:0] a;
      sel = 1'($urandom);
      a   = sel ? {2'b00, pick_ocx()} : pick_acx();
      if (!(sel && onu_next_v && onu_next_a == a[7:0]) &&
          !(!sel && rpt_next_v && rpt_next_a == a)) begin
        dbg_out = 1;
        dbg_wait = 0;
        dbg_sel_q = sel;
        dbg_addr_q = a;
        dbg_req  <= 1'b1;
        dbg_sel  <= sel;
        dbg_addr <= a;
      end
    end

    // DBA run
    dba_rd_en <= 1'b0;
    dba_wr_en <= 1'b0;
    if (run_on && !rst) begin
      if (gap_left != 0) begin
        gap_left--;
        if (gap_left == 0) begin
          dba_gap <= 1'b0;
          if (passes_left == 0) begin
            run_on = 0;
            dba_active <= 1'b0;
          end else start_pass();
        end
      end else begin
        if (pass_list.size() != 0 && $urandom_range(0, 4) != 0) begin
          dba_rd_en   <= 1'b1;
          dba_rd_addr <= pass_list[0];
          rd_pend.push_back('{due: cyc + 4, addr: pass_list[0]});
          void'(pass_list.pop_front());
        end
        if (wr_pend.size() != 0 && wr_pend[0].due <= cyc) begin
          logic [127:0] e;
          e = rnd_acx_entry();
          dba_wr_en   <= 1'b1;
          dba_wr_addr <= wr_pend[0].addr;
          dba_wr_data <= e;
          acx_ref[wr_pend[0].addr] = e;
          void'(wr_pend.pop_front());
          n_dba_wr++;
        end else if (pass_list.size() == 0 && rd_pend.size() == 0 && wr_pend.size() == 0) begin
          passes_left--;
          gap_left = $urandom_range(2, 24);
          dba_gap <= 1'b1;
        end
      end
    end else if (run_wait && !rst) begin
      if (!rpt_op_valid && since_rpt >= 8) begin
        run_wait = 0;
        run_on = 1;
        passes_left = 3;
        dba_active <= 1'b1;
        start_pass();
      end
    end else if (dba_en && !rst && !dba_active && $urandom_range(0, 299) == 0) begin
      run_wait = 1;
    end
  end

  // SEQUENCE
  task automatic sweep_check();
    // every entry must read zero after the sweep
    for (int sel = 0; sel < 2; sel++) begin
      for (int a = 0; a < (sel ? `PK_NUM_ONU : `PK_NUM_ALLOC); a++) begin
        repeat (4) @(posedge clk);
        dbg_out = 1;
        dbg_wait = 0;
        dbg_sel_q = sel[0];
        dbg_addr_q = `PK_ALLOC_W'(a);
        dbg_req  <= 1'b1;
        dbg_sel  <= sel[0];
        dbg_addr <= `PK_ALLOC_W'(a);
        while (dbg_out) @(posedge clk);
      end
    end
  endtask

  task automatic do_reset(int cycles);
    int unsigned t0;
    rpt_en = 0;
    onu_en = 0;
    dbg_en = 0;
    dba_en = 0;
    while (dbg_out || run_on || run_wait || rpt_op_valid || onu_op_valid) @(posedge clk);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    onu_exp_q.delete();
    ref_clear();
    rst <= 1'b0;
    t0 = cyc;
    rpt_en = 1;
    onu_en = 1;
    while (!ctx_init_done) begin
      @(posedge clk);
      if (cyc - t0 > 1100) fail("sweep did not end within 1,100 cycles");
    end
    rpt_en = 0;
    onu_en = 0;
    repeat (8) @(posedge clk);
    sweep_check();
  endtask

  // A one-cycle reset in the cycle a debug read is admitted must drop the read.
  task automatic reset_under_debug(bit sel);
    int unsigned t0;
    while (dbg_out || run_on || run_wait || rpt_op_valid || onu_op_valid) @(posedge clk);
    repeat (4) @(posedge clk);
    dbg_req  <= 1'b1;
    dbg_sel  <= sel;
    dbg_addr <= sel ? {2'b00, hot_ocx[0]} : hot_acx[0];
    rst      <= 1'b1;
    @(posedge clk);
    dbg_req <= 1'b0;
    rst     <= 1'b0;
    onu_exp_q.delete();
    ref_clear();
    t0 = cyc;
    while (!ctx_init_done) begin
      @(posedge clk);
      if (cyc - t0 > 1100) fail("sweep did not end within 1,100 cycles");
    end
    repeat (8) @(posedge clk);
  endtask

  // A monitor op that closes a one-sample block leaves BLOCK (30) and HELD (31) in the
  // entry. A debug read right after it must show HELD and read BLOCK as 0.
  task automatic block_close_read();
    logic [`PK_ONU_W-1:0] a;
    a = hot_ocx[0];
    while (dbg_out || onu_op_valid || onu_exp_q.size() != 0) @(posedge clk);
    onu_directed.push_back('{addr: a, code: `PK_OP_WRITE, arg: 64'h0000_0000_0300_1000});
    onu_directed.push_back('{addr: a, code: `PK_OP_MON, arg: 64'h0000_0000_0100_0005});
    while (onu_directed.size() != 0 || onu_op_valid || onu_exp_q.size() != 0) @(posedge clk);
    if (ocx_ref[a][31:30] != 2'b11 || ocx_ref[a][47:32] != 16'd5)
      fail($sformatf("reference entry %h after a one-sample block", ocx_ref[a]));
    dbg_out = 1;
    dbg_wait = 0;
    dbg_sel_q = 1'b1;
    dbg_addr_q = {2'b00, a};
    dbg_req  <= 1'b1;
    dbg_sel  <= 1'b1;
    dbg_addr <= {2'b00, a};
    while (dbg_out) @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < HOT; i++) begin
      hot_acx[i] = `PK_ALLOC_W'($urandom);
      hot_ocx[i] = `PK_ONU_W'($urandom);
    end
    hot_acx[1] = hot_acx[0] + 1'b1;

    do_reset(5);
    block_close_read();
    rpt_en = 1;
    onu_en = 1;
    dbg_en = 1;
    dba_en = 1;
    repeat (CYCLES / 2) @(posedge clk);

    // a second reset over a used RAM
    do_reset(3);
    rpt_en = 1;
    onu_en = 1;
    dbg_en = 1;
    dba_en = 1;
    repeat (CYCLES / 2) @(posedge clk);
    rpt_en = 0;
    onu_en = 0;
    dbg_en = 0;
    dba_en = 0;
    wait (!dbg_out && !run_on && !run_wait);
    repeat (10) @(posedge clk);
    if (onu_exp_q.size() != 0) fail("ONU results missing at the end");

    // reset cutting a debug read, then traffic again
    for (int sel = 0; sel < 2; sel++) begin
      reset_under_debug(sel[0]);
      rpt_en = 1;
      onu_en = 1;
      dbg_en = 1;
      repeat (2000) @(posedge clk);
      rpt_en = 0;
      onu_en = 0;
      dbg_en = 0;
      wait (!dbg_out);
      repeat (10) @(posedge clk);
      if (onu_exp_q.size() != 0) fail("ONU results missing after the short reset");
    end

    if (n_rpt < 1000 || n_onu < 1000 || n_dbg < 1500 || n_dba_rd < 500 || n_fwd < 100)
      fail($sformatf(
           "too little traffic: rpt %0d onu %0d dbg %0d dba %0d fwd %0d",
           n_rpt,
           n_onu,
           n_dbg,
           n_dba_rd,
           n_fwd
           ));
    if (n_hist_held < 200) fail($sformatf("only %0d reports met a history entry in use", n_hist_held));
    $display(
        "ctx: reports %0d, ONU ops %0d, debug reads %0d, DBA reads %0d writes %0d, same-entry pairs %0d",
        n_rpt, n_onu, n_dbg, n_dba_rd, n_dba_wr, n_fwd);
    $display("PASS ctx");
    $finish;
  end

endmodule
