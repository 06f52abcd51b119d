`timescale 1ps / 1ps

module pk_stream_src (
    input  logic        clk,
    output logic        tvalid,
    input  logic        tready,
    output logic [63:0] tdata
);

  int gap_percent = 30;
  longint sent = 0;
  longint ready_low_cycles = 0;
  int unsigned rng;

  // QUEUE
  localparam int DEPTH = 8192;
  bit [63:0] beats[DEPTH];
  int head = 0;
  int tail = 0;
  int level = 0;

  // DIRECTED BEATS
  // Each is presented so that it is sampled exactly at its edge; queued traffic waits meanwhile.
  localparam int DIRECTED = 4;
  bit [63:0] dir_beat[DIRECTED];
  longint dir_cycle[DIRECTED];
  bit dir_accepted[DIRECTED];
  int dir_count = 0;
  int dir_index = 0;
  bit dir_live = 1'b0;

  initial begin
    tvalid = 1'b0;
    tdata = '0;
  end

  function automatic void seed_rng(int unsigned s);
    rng = s | 1;
  endfunction

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic void clear();
    head = 0;
    tail = 0;
    level = 0;
    dir_count = 0;
    dir_index = 0;
    dir_live = 1'b0;
  endfunction

  function automatic void push(bit [63:0] beat);
    if (level == DEPTH) begin
      tb_top.fail("report source queue overflow");
      return;
    end
    beats[tail] = beat;
    tail = (tail + 1) % DEPTH;
    level++;
  endfunction

  always @(posedge clk) begin
    bit hold;
    if (tvalid && !tready) ready_low_cycles++;
    if (tvalid && tready) begin
      sent++;
      tb_top.report_accepted(tdata);
    end
    hold = tvalid && !tready;

    // directed beat sampled at this edge, or its edge missed
    if (dir_index < dir_count) begin
      if (dir_live && tb_top.cycle == dir_cycle[dir_index]) begin
        dir_accepted[dir_index] = tready;
        dir_index++;
        dir_live = 1'b0;
      end else if (tb_top.cycle >= dir_cycle[dir_index]) begin
        dir_accepted[dir_index] = 1'b0;
        dir_index++;
      end
    end

    if (!hold) begin
      if (dir_index < dir_count) begin
        if (tb_top.cycle + 1 == dir_cycle[dir_index]) begin
          tvalid <= 1'b1;
          tdata <= dir_beat[dir_index];
          dir_live = 1'b1;
        end else tvalid <= 1'b0;
      end else if (level > 0 && (rnd() % 100) >= gap_percent) begin
        tvalid <= 1'b1;
        tdata <= beats[head];
        head = (head + 1) % DEPTH;
        level--;
      end else begin
        tvalid <= 1'b0;
      end
    end
  end

  // Queue directed beats a few hundred cycles ahead, in time order, then wait for them.
  function automatic void directed_add(bit [63:0] beat, longint at_cycle);
    dir_beat[dir_count] = beat;
    dir_cycle[dir_count] = at_cycle;
    dir_accepted[dir_count] = 1'b0;
    dir_count++;
  endfunction

  task automatic directed_wait();
    while (dir_index < dir_count) @(posedge clk);
    dir_count = 0;
    dir_index = 0;
  endtask

endmodule
