`timescale 1ps / 1ps

module pk_ntc_src (
    input  logic        clk,
    output logic        tvalid,
    input  logic        tready,
    output logic [63:0] tdata
);

  // QUEUED BEATS
  // A queued beat is offered from its cycle on and held until it is accepted.
  bit [63:0] beats[$];
  longint from_cycle[$];
  int beat_id[$];
  int next_id = 0;
  int live_id = -1;

  // With full_load set, a generated beat is offered in every cycle that has nothing queued.
  bit full_load = 1'b0;

  // ACCEPTANCE RECORD, BY BEAT ID
  longint accept_cycle[int];
  int accept_frame[int];
  int accept_fcycle[int];
  longint accepted = 0;
  longint stalled = 0;

  initial begin
    tvalid = 1'b0;
    tdata = '0;
  end

  function automatic int push(bit [63:0] beat, longint at_cycle = 0);
    beats.push_back(beat);
    from_cycle.push_back(at_cycle);
    beat_id.push_back(next_id);
    return next_id++;
  endfunction

  function automatic bit done(int id);
    return accept_cycle.exists(id);
  endfunction

  function automatic bit idle();
    return beats.size() == 0 && !tvalid && !drop;
  endfunction

  // Drops everything queued, and the beat on the port at the next edge.
  bit drop = 1'b0;

  function automatic void clear();
    beats.delete();
    from_cycle.delete();
    beat_id.delete();
    full_load = 1'b0;
    drop = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (tvalid && tready) begin
      accepted++;
      if (live_id >= 0) begin
        accept_cycle[live_id] = tb_top.cycle;
        accept_frame[live_id] = tb_top.tb_frame;
        accept_fcycle[live_id] = tb_top.tb_fcycle;
      end
      tb_top.notice_accepted(tdata);
    end else if (tvalid) stalled++;

    if (drop) begin
      drop = 1'b0;
      live_id = -1;
      tvalid <= 1'b0;
    end else if (!(tvalid && !tready)) begin
      if (beats.size() != 0 && from_cycle[0] <= tb_top.cycle + 1) begin
        tvalid <= 1'b1;
        tdata <= beats.pop_front();
        void'(from_cycle.pop_front());
        live_id = beat_id.pop_front();
      end else if (full_load) begin
        tvalid <= 1'b1;
        tdata <= tb_top.notice_generate();
        live_id = -1;
      end else begin
        tvalid <= 1'b0;
        live_id = -1;
      end
    end
  end

endmodule
