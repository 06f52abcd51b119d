  // SETTINGS
  // FRAMES and m_map_tready, whose level at time 0 differs, come from the bench.
  localparam int FRAME = `PK_FRAME_WORDS;
  localparam int CUTOFF = 50000;
  localparam int DEADLINE = 60000;
  localparam longint WATCHDOG = 66667 * (FRAMES + 4);

  // DUT SIGNALS
  logic        clk = 1'b0;
  logic        rst = 1'b1;
  logic        sys_ready = 1'b0;
  logic [31:0] tb_frame = '0;
  logic [ 2:0] tb_l0_tag = '0;
  logic [16:0] tb_l0_word = '0;
  logic        tb_deadline = 1'b0;
  logic        tb_slip = 1'b0;
  logic [17:0] cfg_abort_lead = 18'd12000;
  logic        map_open = 1'b0;
  logic [ 2:0] map_tag = '0;
  logic [31:0] map_frame = '0;
  logic        map_close = 1'b0;
  logic        rec_valid = 1'b0;
  logic [63:0] rec_data = '0;
  logic        burst_valid = 1'b0;
  logic [`PK_BURST_W-1:0] burst_data = '0;
  logic        m_map_tvalid;
  logic [63:0] m_map_tdata;
  logic        m_map_tlast;
  logic        ring_rd_en = 1'b0;
  logic [ 1:0] ring_rd_slot = '0;
  logic [ 8:0] ring_rd_index = '0;
  logic [`PK_BURST_W-1:0] ring_rd_data;
  logic        stat_ring_rd_en = 1'b0;
  logic [ 1:0] stat_ring_rd_slot = '0;
  logic [ 9:0] stat_ring_rd_index = '0;
  logic        stat_ring_rd_gnt;
  logic [63:0] stat_ring_rd_data;
  logic [ 7:0] slot_state;
  logic [11:0] slot_tag;
  logic [39:0] slot_bursts;
  logic        done_valid;
  logic [ 2:0] done_tag;
  logic        done_aborted;
  logic        map_init_done;
  logic        ev_sent;
  logic        ev_abort;
  logic        ev_deadline;

  always #1 clk = ~clk;

  pk_map dut (
      .clk(clk),
      .rst(rst),
      .sys_ready(sys_ready),
      .tb_frame(tb_frame),
      .tb_l0_tag(tb_l0_tag),
      .tb_l0_word(tb_l0_word),
      .tb_deadline(tb_deadline),
      .tb_slip(tb_slip),
      .cfg_abort_lead(cfg_abort_lead),
      .map_open(map_open),
      .map_tag(map_tag),
      .map_frame(map_frame),
      .map_close(map_close),
      .rec_valid(rec_valid),
      .rec_data(rec_data),
      .burst_valid(burst_valid),
      .burst_data(burst_data),
      .m_map_tvalid(m_map_tvalid),
      .m_map_tready(m_map_tready),
      .m_map_tdata(m_map_tdata),
      .m_map_tlast(m_map_tlast),
      .ring_rd_en(ring_rd_en),
      .ring_rd_slot(ring_rd_slot),
      .ring_rd_index(ring_rd_index),
      .ring_rd_data(ring_rd_data),
      .stat_ring_rd_en(stat_ring_rd_en),
      .stat_ring_rd_slot(stat_ring_rd_slot),
      .stat_ring_rd_index(stat_ring_rd_index),
      .stat_ring_rd_gnt(stat_ring_rd_gnt),
      .stat_ring_rd_data(stat_ring_rd_data),
      .slot_state(slot_state),
      .slot_tag(slot_tag),
      .slot_bursts(slot_bursts),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .done_aborted(done_aborted),
      .map_init_done(map_init_done),
      .ev_sent(ev_sent),
      .ev_abort(ev_abort),
      .ev_deadline(ev_deadline)
  );

  // RESULT
  string test_name;
  int errors = 0;

  function automatic void error(string text);
    $display("ERROR %s", text);
    errors++;
  endfunction

  task automatic report_result();
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  endtask

  initial begin
    #(2 * WATCHDOG);
    $display("FAIL %s: watchdog", test_name);
    $finish;
  end

  // SEED AND RESET
  function automatic void seed_random();
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
  endfunction

  task automatic leave_reset();
    repeat (5) @(negedge clk);
    rst = 1'b0;
    repeat (5) @(negedge clk);
  endtask

  // CRC-32 OF THE SPECIFICATION, ONE BYTE AT A TIME
  function automatic bit [31:0] crc_bytes(bit [7:0] bytes[$]);
    bit [31:0] c = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      c ^= {24'd0, bytes[i]};
      for (int b = 0; b < 8; b++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    end
    return ~c;
  endfunction

  function automatic bit [31:0] crc_beats(bit [63:0] beats[$]);
    bit [7:0] bytes[$];
    foreach (beats[i]) for (int k = 0; k < 8; k++) bytes.push_back(beats[i][8*k+:8]);
    return crc_bytes(bytes);
  endfunction

  // TIME BASE
  // Lane-0 word counted from word 0 of frame 0, three words every two cycles.
  longint abs_word = 0;
  bit two_word = 1'b1;
  longint cycle = 0;
  int cur_frame = 0;
  int fcyc = 0;

  // Last cycle of the frame
  function automatic bit steps_next();
    longint next_word = abs_word + (two_word ? 2 : 1);
    longint last_word = next_word + (two_word ? 0 : 1);
    return int'(last_word / FRAME) != cur_frame;
  endfunction

  // A realign moves the time base ahead by whole frames in the middle of a
  // frame, so the frame it enters has no cycle 0. The bench holds frame_jump
  // for one cycle.
  int frame_jump = 0;

  always @(posedge clk) begin
    if (!rst && frame_jump != 0) begin
      two_word <= !two_word;
      abs_word <= abs_word + (two_word ? 2 : 1) + longint'(frame_jump) * FRAME;
      cur_frame <= cur_frame + frame_jump;
      fcyc <= fcyc + 1;
    end else if (!rst) begin
      two_word <= !two_word;
      abs_word <= abs_word + (two_word ? 2 : 1);
      if (steps_next()) begin
        cur_frame <= cur_frame + 1;
        fcyc <= 0;
      end else begin
        fcyc <= fcyc + 1;
      end
    end
    cycle <= cycle + 1;
  end

  always @(*) begin
    tb_frame = 32'(cur_frame);
    tb_l0_tag = 3'(abs_word / FRAME);
    tb_l0_word = 17'(abs_word % FRAME);
    tb_deadline = !rst && (fcyc == DEADLINE);
  end
