// Checkers of the common cells.
`ifndef PK_TEST_NAME
`define PK_TEST_NAME "pk_common_chk"
`endif

`define PK_CHK_FAIL(msg) begin $display("FAIL %0s: %m %0s", `PK_TEST_NAME, msg); $fatal(1); end

// RAM 1R1W: addresses in range when enabled, enables known. Active from
// the first clock edge: the user's enables must be low out of reset.
module pk_ram_1r1w_chk #(
    parameter DEPTH    = 1024,
    parameter AW       = 10,
    parameter WR_DEPTH = DEPTH,  // write words, more than DEPTH with narrow writes
    parameter WAW      = AW
) (
    input logic           clk,
    input logic           wr_en,
    input logic [WAW-1:0] wr_addr,
    input logic           rd_en,
    input logic [AW-1:0]  rd_addr
);
    a_en_known: assert property (@(posedge clk) !$isunknown({wr_en, rd_en}))
        else `PK_CHK_FAIL("wr_en/rd_en unknown")
    a_wr_addr: assert property (@(posedge clk) wr_en |-> (32'(wr_addr) < WR_DEPTH))
        else `PK_CHK_FAIL("wr_addr out of range")
    a_rd_addr: assert property (@(posedge clk) rd_en |-> (32'(rd_addr) < DEPTH))
        else `PK_CHK_FAIL("rd_addr out of range")
endmodule

// RAM 1-port: address below DEPTH when enabled, enables known.
module pk_ram_1p_chk #(
    parameter DEPTH = 1024,
    parameter AW    = 10
) (
    input logic          clk,
    input logic          en,
    input logic          we,
    input logic [AW-1:0] addr
);
    a_en_known: assert property (@(posedge clk) !$isunknown(en))
        else `PK_CHK_FAIL("en unknown")
    a_we_known: assert property (@(posedge clk) en |-> !$isunknown(we))
        else `PK_CHK_FAIL("we unknown while en")
    a_addr: assert property (@(posedge clk) en |-> (32'(addr) < DEPTH))
        else `PK_CHK_FAIL("addr out of range")
endmodule

// FIFO: no push when full, no pop when empty, count bounds and bookkeeping,
// in_ready low only when full, show-ahead output stable until popped, and
// each word followed in turn to its pop (pk_order_chk).
module pk_fifo_chk #(
    parameter DEPTH = 512,
    parameter WIDTH = 64,
    parameter CW    = 10
) (
    input logic             clk,
    input logic             rst,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             in_ready,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data,
    input logic             out_ready,
    input logic [CW-1:0]    count
);
    wire push = in_valid && in_ready;
    wire pop  = out_valid && out_ready;

    a_count_max: assert property (@(posedge clk) disable iff (rst) 32'(count) <= DEPTH)
        else `PK_CHK_FAIL("count above DEPTH")
    a_no_push_full: assert property (@(posedge clk) disable iff (rst)
        (32'(count) == DEPTH) |-> !in_ready)
        else `PK_CHK_FAIL("in_ready while full")
    a_ready_not_full: assert property (@(posedge clk) disable iff (rst)
        (32'(count) < DEPTH) |-> in_ready)
        else `PK_CHK_FAIL("in_ready low while not full")
    a_no_pop_empty: assert property (@(posedge clk) disable iff (rst)
        (count == '0) |-> !out_valid)
        else `PK_CHK_FAIL("out_valid while empty")
    a_count_step: assert property (@(posedge clk) disable iff (rst)
        !$past(rst) |-> (count == CW'($past(count) + CW'($past(push)) - CW'($past(pop)))))
        else `PK_CHK_FAIL("count does not follow push/pop")
    a_out_hold: assert property (@(posedge clk) disable iff (rst)
        (out_valid && !out_ready) |=> (out_valid && $stable(out_data)))
        else `PK_CHK_FAIL("out_data changed or dropped before pop")
    a_known: assert property (@(posedge clk) disable iff (rst)
        !$isunknown({in_valid, out_ready, in_ready, out_valid}))
        else `PK_CHK_FAIL("handshake unknown")

    // COVERAGE
    c_fifo_full: cover property (@(posedge clk) disable iff (rst) in_valid && !in_ready);

    // ORDER
    pk_order_chk #(
        .WIDTH (WIDTH),
        .CW    (CW)
    ) u_order (
        .clk         (clk),
        .rst         (rst),
        .take_first  (push),
        .data_first  (in_data),
        .take_second (1'b0),
        .data_second ({WIDTH{1'b0}}),
        .pop         (pop),
        .out_valid   (out_valid),
        .out_data    (out_data),
        .count       (count)
    );
endmodule

// FIFO order, shared by the FIFO and the monitor queue checkers. The next word
// taken while none is followed must leave when the words ahead of it have
// left. A queue that takes two words in one cycle puts the first ahead.
module pk_order_chk #(
    parameter WIDTH = 64,
    parameter CW    = 10
) (
    input logic             clk,
    input logic             rst,
    input logic             take_first,
    input logic [WIDTH-1:0] data_first,
    input logic             take_second,
    input logic [WIDTH-1:0] data_second,
    input logic             pop,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data,
    input logic [CW-1:0]    count
);
    logic             track_reg;
    logic [CW-1:0]    ahead_reg;
    logic [WIDTH-1:0] track_data_reg;

    always_ff @(posedge clk) begin
        if (rst) begin
            track_reg <= 1'b0;
        end else if (!track_reg && (take_first || take_second)) begin
            track_reg      <= 1'b1;
            ahead_reg      <= count - CW'(pop);
            track_data_reg <= take_first ? data_first : data_second;
        end else if (track_reg && pop) begin
            if (ahead_reg == '0) track_reg <= 1'b0;
            else ahead_reg <= ahead_reg - 1'b1;
        end
    end

    a_track_inside: assert property (@(posedge clk) disable iff (rst)
        track_reg |-> (ahead_reg < count))
        else `PK_CHK_FAIL("followed word lost")
    a_order: assert property (@(posedge clk) disable iff (rst)
        (track_reg && (ahead_reg == '0)) |-> (out_valid && (out_data == track_data_reg)))
        else `PK_CHK_FAIL("word out of order or changed")
endmodule

// Handshake, source side (clock of pk_hs_src). ack_s is the synchronized ack.
// All checks are off while rst is high (the state before the first reset is
// random); reset effects are checked on the first cycle after it.
module pk_hs_src_chk (
    input logic clk,
    input logic rst,
    input logic start,
    input logic ready,
    input logic req,
    input logic done,
    input logic ack_s
);
    a_start_ready: assert property (@(posedge clk) disable iff (rst) start |-> ready)
        else `PK_CHK_FAIL("start while not ready")
    a_ready_idle: assert property (@(posedge clk) disable iff (rst) ready |-> (!req && !ack_s))
        else `PK_CHK_FAIL("ready with req high or ack seen high")
    a_req_rise: assert property (@(posedge clk) disable iff (rst) $rose(req) |-> $past(start && !rst))
        else `PK_CHK_FAIL("req rose without start")
    a_req_fall: assert property (@(posedge clk) disable iff (rst) $fell(req) |-> $past(done || rst))
        else `PK_CHK_FAIL("req fell before ack rose")
    a_done_req: assert property (@(posedge clk) disable iff (rst) done |-> (req && ack_s))
        else `PK_CHK_FAIL("done without req and ack")
    a_done_pulse: assert property (@(posedge clk) disable iff (rst) done |=> !done)
        else `PK_CHK_FAIL("done longer than one cycle")
    a_rst_req: assert property (@(posedge clk) disable iff (rst) $past(rst) |-> !req)
        else `PK_CHK_FAIL("req high after reset")
endmodule

// Handshake, destination side (clock of pk_hs_dst). req_s is the
// synchronized req.
module pk_hs_dst_chk (
    input logic clk,
    input logic rst,
    input logic req_s,
    input logic take,
    input logic finish,
    input logic ack,
    input logic busy
);
    a_take_idle: assert property (@(posedge clk) disable iff (rst) take |-> (!busy && !ack && req_s && !rst))
        else `PK_CHK_FAIL("take while not idle or without req")
    a_take_pulse: assert property (@(posedge clk) disable iff (rst) take |=> !take)
        else `PK_CHK_FAIL("take longer than one cycle")
    a_finish_work: assert property (@(posedge clk) disable iff (rst)
        finish |-> (take || (busy && !ack)))
        else `PK_CHK_FAIL("finish without a taken request")
    a_ack_rise: assert property (@(posedge clk) disable iff (rst) $rose(ack) |-> $past(finish && (take || busy)))
        else `PK_CHK_FAIL("ack rose without finish")
    a_ack_fall: assert property (@(posedge clk) disable iff (rst) $fell(ack) |-> $past(rst || !req_s))
        else `PK_CHK_FAIL("ack fell before req fell")
    a_ack_busy: assert property (@(posedge clk) disable iff (rst) ack |-> busy)
        else `PK_CHK_FAIL("ack high without busy")
    a_busy_rise: assert property (@(posedge clk) disable iff (rst) $rose(busy) |-> $past(take))
        else `PK_CHK_FAIL("busy rose without take")
    a_busy_fall: assert property (@(posedge clk) disable iff (rst) $fell(busy) |-> ($past(rst) || $fell(ack)))
        else `PK_CHK_FAIL("busy fell while working")
    a_rst: assert property (@(posedge clk) disable iff (rst) $past(rst) |-> (!ack && !busy))
        else `PK_CHK_FAIL("ack or busy high after reset")
endmodule

// Handshake, both halves: every take belongs to a started request that is not
// done and has not been taken since the last destination reset, and every
// done follows a take of its own request. Requests are numbered on the
// source clock and the destination records the number it took.
module pk_hs_pair_chk (
    input logic src_clk,
    input logic src_rst,
    input logic start,
    input logic ready,
    input logic done,
    input logic dst_clk,
    input logic dst_rst,
    input logic take
);
    logic [31:0] start_id_reg = '0;
    logic        issued_reg = 1'b0;
    logic        epoch_valid_reg = 1'b0;
    logic [31:0] epoch_id_reg;
    logic        ever_valid_reg = 1'b0;
    logic [31:0] ever_id_reg;

    always_ff @(posedge src_clk) begin
        if (!src_rst && start && ready) begin
            start_id_reg <= start_id_reg + 1;
            issued_reg   <= 1'b1;
        end else if (!src_rst && done) begin
            issued_reg <= 1'b0;
        end
    end

    always_ff @(posedge dst_clk) begin
        if (dst_rst) begin
            epoch_valid_reg <= 1'b0;
        end else if (take) begin
            epoch_valid_reg <= 1'b1;
            epoch_id_reg    <= start_id_reg;
            ever_valid_reg  <= 1'b1;
            ever_id_reg     <= start_id_reg;
        end
    end

    a_take_once: assert property (@(posedge dst_clk) disable iff (dst_rst)
        take |-> (issued_reg && !(epoch_valid_reg && (epoch_id_reg == start_id_reg))))
        else `PK_CHK_FAIL("take without a live request or taken twice")
    a_done_taken: assert property (@(posedge src_clk) disable iff (src_rst)
        done |-> (issued_reg && ever_valid_reg && (ever_id_reg == start_id_reg)))
        else `PK_CHK_FAIL("done before its request was taken")
endmodule

// Read-modify-write pipeline: one user of the read port at a time, external
// writes kept off pipeline writes, fixed stage latency, and the entry handed to
// the modify step equal to a shadow copy of every RAM write. An external write
// to the entry in the modify cycle or the one before is not forwarded, so the
// shadow check skips those ops.
module pk_rmw_chk #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter AW    = 10
) (
    input logic             clk,
    input logic             rst,
    input logic             op_valid,
    input logic             ext_rd_en,
    input logic             ext_wr_en,
    input logic [AW-1:0]    ext_wr_addr,
    input logic             s4_wr,
    input logic             wr_en,
    input logic [AW-1:0]    wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic             mod_valid,
    input logic [AW-1:0]    mod_addr,
    input logic [WIDTH-1:0] mod_data,
    input logic             res_valid,
    input logic             res_write,
    input logic [AW-1:0]    res_addr,
    input logic [WIDTH-1:0] res_data
);
    logic [WIDTH-1:0] shadow      [DEPTH];
    logic             shadow_set  [DEPTH];
    logic             ext_hit_reg;
    logic [AW-1:0]    ext_addr_reg;

    always_ff @(posedge clk) begin
        if (wr_en) begin
            shadow[wr_addr]     <= wr_data;
            shadow_set[wr_addr] <= 1'b1;
        end
        ext_hit_reg  <= ext_wr_en && !rst;
        ext_addr_reg <= ext_wr_addr;
    end

    initial begin
        for (int i = 0; i < DEPTH; i++) shadow_set[i] = 1'b0;
    end

    wire ext_near = (ext_wr_en && (ext_wr_addr == mod_addr)) ||
        (ext_hit_reg && (ext_addr_reg == mod_addr));
    wire [WIDTH-1:0] expect_data = (res_valid && res_write && (res_addr == mod_addr)) ?
        res_data : shadow[mod_addr];

    a_known: assert property (@(posedge clk) disable iff (rst)
        !$isunknown({op_valid, ext_rd_en, ext_wr_en, mod_valid, res_valid}))
        else `PK_CHK_FAIL("rmw control unknown")
    a_read_alone: assert property (@(posedge clk) disable iff (rst) !(op_valid && ext_rd_en))
        else `PK_CHK_FAIL("op issued with an external read")
    a_write_alone: assert property (@(posedge clk) disable iff (rst) !(ext_wr_en && s4_wr))
        else `PK_CHK_FAIL("external write with a pipeline write")
    a_latency: assert property (@(posedge clk) disable iff (rst)
        op_valid |-> ##3 mod_valid ##1 res_valid)
        else `PK_CHK_FAIL("op did not reach modify and result in 3 and 4 cycles")
    a_forward: assert property (@(posedge clk) disable iff (rst)
        mod_valid && shadow_set[mod_addr] && !ext_near |-> (mod_data == expect_data))
        else `PK_CHK_FAIL("modify step saw a stale entry")
endmodule
