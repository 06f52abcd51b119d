// tb_hs: pk_hs_src (200 MHz) and pk_hs_dst (533.33 MHz, unrelated phase)
// with random transport delays on req, ack and busy (the unknown sampling
// point of a synchronizer, each line on its own), random destination work
// times (including finish in the take cycle) and random resets of either side
// alone, often mid-transfer. Checks: every take sees the payload of an
// issued request that has not completed; no request is taken twice within one
// destination reset epoch; every done returns the response of its own request
// (never a stale one), stable for at least a source cycle before it is
// sampled; a completed request with no destination reset in its lifetime had
// exactly one take; no hang without resets.
`timescale 1ns / 1ps

module tb_hs;
    localparam real TS = 5.0;     // source period, 200 MHz
    localparam real TD = 1.875;   // destination period, 533.33 MHz
    localparam int  NID = 1 << 16;

    logic sclk = 1'b0;
    logic dclk = 1'b0;
    always #(TS / 2) sclk = ~sclk;
    initial begin
        #0.37;
        forever #(TD / 2) dclk = ~dclk;
    end

    // ---------------------------------------------------------------- DUTs
    logic srst = 1'b1;
    logic drst = 1'b1;
    logic start = 1'b0;
    wire  ready, req, done;
    logic ack_line = 1'b0;
    logic busy_line = 1'b0;
    logic req_line = 1'b0;
    logic fin_q = 1'b0;
    logic zero_lat = 1'b0;
    wire  take, ack, busy;
    wire  finish = fin_q || (take && zero_lat);

    pk_hs_src u_src (
        .clk(sclk), .rst(srst), .start(start), .ack_async(ack_line), .busy_async(busy_line),
        .ready(ready), .req(req), .done(done)
    );

    pk_hs_dst u_dst (
        .clk(dclk), .rst(drst), .req_async(req_line), .finish(finish),
        .take(take), .ack(ack), .busy(busy)
    );

    pk_hs_pair_chk u_pair_chk (
        .src_clk(sclk), .src_rst(srst), .start(start), .ready(ready), .done(done),
        .dst_clk(dclk), .dst_rst(drst), .take(take)
    );

    // Transport delays: each change of a crossing level arrives after a
    // random delay shorter than the shortest time between its changes.
    always @(req) begin
        automatic int unsigned dl = $urandom_range(0, 4000);
        automatic logic v = req;
        fork begin #(dl * 1ps); req_line = v; end join_none
    end
    always @(ack) begin
        automatic int unsigned dl = $urandom_range(0, 1500);
        automatic logic v = ack;
        fork begin #(dl * 1ps); ack_line = v; end join_none
    end
    always @(busy) begin
        automatic int unsigned dl = $urandom_range(0, 1500);
        automatic logic v = busy;
        fork begin #(dl * 1ps); busy_line = v; end join_none
    end

    // ------------------------------------------------------ payload, response
    logic [31:0] s_payload = '0;   // source register, loaded with start only
    logic [63:0] d_resp = '0;      // destination register, loaded with finish only

    function automatic logic [31:0] f_resp(logic [31:0] id);
        return (id * 32'h9E37_79B9) ^ 32'h5A5A_0F0F;
    endfunction

    // ------------------------------------------------------------ bookkeeping
    int          takes [NID];       // takes of each request id
    int          finishes [NID];
    int          take_epoch [NID];  // destination epoch of the last take, -1 none
    bit          completed [NID];
    int          dst_epoch = 0;     // destination resets so far
    int          next_id = 1;
    int          cur_id = 0;        // source request in progress, 0 none
    int          cur_epoch0 = 0;    // dst_epoch when cur_id started
    realtime     resp_time = 0;     // when d_resp was last loaded
    int          work_id = 0;       // destination request in progress, 0 none
    int          work_left = 0;
    int          n_done = 0, n_take = 0, n_stale_take = 0, n_retake = 0;
    int          n_srst_mid = 0, n_drst_mid = 0, n_srst = 0, n_drst = 0;
    int          p_srst = 0, p_drst = 0;   // reset chance per cycle, 1/1000 units
    int          srst_left = 0, drst_left = 0;
    int          src_idle_cycles = 0;

    task automatic fail(string why);
        $display("FAIL hs: %s (t=%0t)", why, $time);
        $fatal(1);
    endtask

    initial begin
        void'($urandom(41));
        foreach (take_epoch[i]) take_epoch[i] = -1;
    end

    // ------------------------------------------------------------- source side
    always @(posedge sclk) begin
        // sample what the DUT sees at this edge
        if (srst) begin
            if (cur_id != 0) n_srst_mid++;
            cur_id = 0;
        end else begin
            if (done) begin
                if (cur_id == 0) fail("done without a request");
                if (d_resp !== {32'(cur_id), f_resp(32'(cur_id))})
                    fail($sformatf("request %0d got response %h (of request %0d)",
                                   cur_id, d_resp, d_resp[63:32]));
                if ($realtime - resp_time < TS)
                    fail($sformatf("response of %0d loaded %0.3f ns before it was sampled",
                                   cur_id, $realtime - resp_time));
                if (takes[cur_id] < 1 || finishes[cur_id] < 1)
                    fail($sformatf("request %0d done without take and finish", cur_id));
                if (dst_epoch == cur_epoch0 && (takes[cur_id] != 1 || finishes[cur_id] != 1))
                    fail($sformatf("request %0d done after %0d takes, %0d finishes",
                                   cur_id, takes[cur_id], finishes[cur_id]));
                if (takes[cur_id] > 1) n_retake++;
                completed[cur_id] = 1'b1;
                n_done++;
                cur_id = 0;
                src_idle_cycles = 0;
            end
            if (start) begin
                if (cur_id != 0) fail("start while a request is in progress");
                cur_id = int'(s_payload);
                cur_epoch0 = dst_epoch;
            end
        end
        // watchdog: without resets a request completes within a few cycles
        src_idle_cycles++;
        if (p_srst == 0 && p_drst == 0 && src_idle_cycles > 200) fail("no transfer completes (hang)");
        // next cycle: reset or start
        start <= 1'b0;
        if (srst_left > 0) srst_left--;
        else if ($urandom_range(0, 999) < p_srst) begin
            srst_left = $urandom_range(1, 3);
            n_srst++;
        end
        srst <= (srst_left > 0);
        if (srst_left == 0 && ready && !start && $urandom_range(0, 1) == 1) begin
            if (next_id >= NID) fail("out of request ids");
            start <= 1'b1;
            s_payload <= 32'(next_id);
            next_id++;
        end
    end

    // ------------------------------------------------------- destination side
    bit drst_prev = 1'b1;

    always @(posedge dclk) begin
        if (drst) begin
            if (work_id != 0 || ack || busy) n_drst_mid++;
            if (!drst_prev) dst_epoch++;
            work_id = 0;
        end else begin
            if (take) begin
                automatic int id = int'(s_payload);
                if (id <= 0 || id >= next_id) fail($sformatf("take of unissued request %0d", id));
                if (completed[id]) fail($sformatf("take of completed request %0d", id));
                if (take_epoch[id] == dst_epoch) fail($sformatf("request %0d taken twice", id));
                if (id != cur_id) n_stale_take++;
                take_epoch[id] = dst_epoch;
                takes[id]++;
                n_take++;
                work_id = id;
                work_left = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 60) : $urandom_range(0, 6);
            end
            if (finish) begin
                if (work_id == 0) fail("finish without work");
                d_resp <= {32'(work_id), f_resp(32'(work_id))};
                resp_time = $realtime;
                finishes[work_id]++;
                work_id = 0;
            end
        end
        drst_prev = drst;
        // next cycle: reset, finish
        if (drst_left > 0) drst_left--;
        else if ($urandom_range(0, 999) < p_drst) begin
            drst_left = $urandom_range(1, 3);
            n_drst++;
        end
        drst <= (drst_left > 0);
        zero_lat <= ($urandom_range(0, 3) == 0);
        fin_q <= 1'b0;
        if (work_id != 0 && !take) begin
            if (work_left == 0) fin_q <= (drst_left == 0);
            else work_left--;
        end
    end

    // ------------------------------------------------------------------ phases
    task automatic phase(int ps, int pd, int src_cycles);
        p_srst = ps;
        p_drst = pd;
        src_idle_cycles = 0;
        repeat (src_cycles) @(posedge sclk);
    endtask

    initial begin
        int d0;
        srst_left = 2;
        drst_left = 3;
        phase(0, 0, 2000);        // no resets
        d0 = n_done;
        if (d0 < 50) fail($sformatf("only %0d transfers without resets", d0));
        for (int r = 0; r < 4; r++) begin
            phase(25, 0, 20000);  // source (AXI) resets alone
            phase(0, 8, 20000);   // destination resets alone
            phase(25, 8, 20000);  // both, unrelated
            phase(0, 0, 1000);    // recovery, watchdog armed
        end
        if (n_srst_mid < 200 || n_drst_mid < 200)
            fail($sformatf("too few mid-transfer resets: source %0d, destination %0d",
                           n_srst_mid, n_drst_mid));
        $display("hs: %0d transfers done, %0d takes (%0d of aborted requests, %0d requests taken again after a destination reset)",
                 n_done, n_take, n_stale_take, n_retake);
        $display("hs: %0d source resets (%0d mid-transfer), %0d destination resets (%0d mid-transfer)",
                 n_srst, n_srst_mid, n_drst, n_drst_mid);
        $display("PASS hs");
        $finish;
    end
endmodule
