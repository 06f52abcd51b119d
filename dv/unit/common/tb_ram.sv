// tb_ram: pk_ram_1r1w and pk_ram_1p at several sizes (flop arrays and macro
// tilings of each regfile kind and of two fakeram kinds) under random reads
// and writes, compared with a behavioural array: read latency 2, read data
// held until the next read completes (not with REQ_REG), same-cycle read of the
// written word not checked (undefined by contract). Narrow writes of pk_ram_1r1w
// (WR_WIDTH) go through the bit write mask of the tiles.
`timescale 1ns / 1ps

// One 1R1W RAM with its own random traffic and reference model.
module ram_1r1w_h #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 8,
    parameter int SEED  = 1,
    parameter int REQ_REG = 0,
    parameter int WR_WIDTH = WIDTH,
    parameter int FLOP_BITS = 4096
) (
    input  logic clk,
    input  logic run,
    output int   n_checked
);
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam int SLICES = WIDTH / WR_WIDTH;
    localparam int WR_DEPTH = DEPTH * SLICES;
    localparam int WAW = (WR_DEPTH > 1) ? $clog2(WR_DEPTH) : 1;

    logic                wr_en = 1'b0;
    logic [WAW-1:0]      wr_addr = '0;
    logic [WR_WIDTH-1:0] wr_data = '0;
    logic                rd_en = 1'b0;
    logic [AW-1:0]       rd_addr = '0;
    logic [WIDTH-1:0]    rd_data;

    pk_ram_1r1w #(.DEPTH(DEPTH), .WIDTH(WIDTH), .WR_WIDTH(WR_WIDTH), .FLOP_BITS(FLOP_BITS),
                  .REQ_REG(REQ_REG)) dut (
        .clk(clk), .wr_en(wr_en), .wr_addr(wr_addr), .wr_data(wr_data),
        .rd_en(rd_en), .rd_addr(rd_addr), .rd_data(rd_data)
    );

    logic [WIDTH-1:0]  ref_mem [DEPTH];
    logic [SLICES-1:0] ref_vld [DEPTH];  // slices written
    int unsigned       wr_row, wr_slice;
    bit               p1_v, p1_chk, p2_v, p2_chk, have_hold;
    logic [WIDTH-1:0] p1_exp, p2_exp, hold;
    int unsigned      cyc, last_wa;

    initial begin
        n_checked = 0;
        void'($urandom(SEED));
        foreach (ref_vld[i]) ref_vld[i] = '0;
    end

    function automatic logic [WR_WIDTH-1:0] rnd_word();
        logic [WR_WIDTH-1:0] w;
        for (int i = 0; i < WR_WIDTH; i++) w[i] = 1'($urandom);
        return w;
    endfunction

    function automatic logic [AW-1:0] rnd_addr(int unsigned near);
        int unsigned a;
        if ($urandom_range(0, 1) == 0) a = $urandom_range(0, DEPTH - 1);
        else a = (near + $urandom_range(0, 3)) % DEPTH;
        return AW'(a);
    endfunction

    if (DEPTH * WIDTH > FLOP_BITS) begin : g_info
        initial $display("ram: pk_ram_1r1w %0dx%0d (writes of %0d) tiles kind %0d, %0d deep x %0d wide of %0dx%0d",
                         DEPTH, WIDTH, WR_WIDTH, dut.g_tile.KIND, dut.g_tile.ND, dut.g_tile.NW,
                         dut.g_tile.TD, dut.g_tile.TW);
    end else begin : g_info
        initial $display("ram: pk_ram_1r1w %0dx%0d (writes of %0d) flop array", DEPTH, WIDTH, WR_WIDTH);
    end

    task automatic fail(string why);
        $display("FAIL ram: pk_ram_1r1w %0dx%0d: %s (t=%0t)", DEPTH, WIDTH, why, $time);
        $fatal(1);
    endtask

    always @(posedge clk) begin
        // Output of the read issued two edges ago, or held data.
        if (p2_v) begin
            if (p2_chk) begin
                if (rd_data !== p2_exp) fail($sformatf("read data %h, expected %h", rd_data, p2_exp));
                n_checked++;
            end
            hold = rd_data;
            have_hold = 1'b1;
        end else if (REQ_REG == 0 && have_hold && (rd_data !== hold)) begin
            fail("rd_data not held between reads");
        end
        p2_v = p1_v;
        p2_chk = p1_chk;
        p2_exp = p1_exp;
        wr_row = 32'(wr_addr) / SLICES;
        wr_slice = 32'(wr_addr) % SLICES;
        p1_v = rd_en;
        p1_chk = rd_en && (&ref_vld[rd_addr]) && !(wr_en && (wr_row == 32'(rd_addr)));
        p1_exp = ref_mem[rd_addr];
        if (wr_en) begin
            ref_mem[wr_row][wr_slice*WR_WIDTH+:WR_WIDTH] = wr_data;
            ref_vld[wr_row][wr_slice] = 1'b1;
        end
        // Next stimulus: first sweep-write every address, then random traffic
        // with reads near recent writes and some same-word collisions.
        cyc++;
        if (!run) begin
            wr_en <= 1'b0;
            rd_en <= 1'b0;
        end else if (cyc <= WR_DEPTH) begin
            wr_en <= 1'b1;
            wr_addr <= WAW'(cyc - 1);
            wr_data <= rnd_word();
            rd_en <= ($urandom_range(0, 3) == 0);
            rd_addr <= rnd_addr(0);
        end else begin
            wr_en <= ($urandom_range(0, 99) < 50);
            last_wa = $urandom_range(0, WR_DEPTH - 1);
            wr_addr <= WAW'(last_wa);
            wr_data <= rnd_word();
            rd_en <= ($urandom_range(0, 99) < 60);
            if ($urandom_range(0, 19) == 0) rd_addr <= AW'(last_wa / SLICES);
            else rd_addr <= rnd_addr(last_wa / SLICES);
        end
    end
endmodule

// One 1-port RAM with its own random traffic and reference model.
module ram_1p_h #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 8,
    parameter int SEED  = 1
) (
    input  logic clk,
    input  logic run,
    output int   n_checked
);
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic             en = 1'b0;
    logic             we = 1'b0;
    logic [AW-1:0]    addr = '0;
    logic [WIDTH-1:0] wr_data = '0;
    logic [WIDTH-1:0] rd_data;

    pk_ram_1p #(.DEPTH(DEPTH), .WIDTH(WIDTH)) dut (
        .clk(clk), .en(en), .we(we), .addr(addr), .wr_data(wr_data), .rd_data(rd_data)
    );

    logic [WIDTH-1:0] ref_mem [DEPTH];
    bit               ref_vld [DEPTH];
    bit               p1_v, p1_chk, p2_v, p2_chk, have_hold;
    logic [WIDTH-1:0] p1_exp, p2_exp, hold;
    int unsigned      cyc, near;

    initial begin
        n_checked = 0;
        void'($urandom(SEED));
        foreach (ref_vld[i]) ref_vld[i] = 1'b0;
    end

    function automatic logic [WIDTH-1:0] rnd_word();
        logic [WIDTH-1:0] w;
        for (int i = 0; i < WIDTH; i++) w[i] = 1'($urandom);
        return w;
    endfunction

    if (DEPTH * WIDTH > 4096) begin : g_info
        initial $display("ram: pk_ram_1p %0dx%0d tiles kind %0d, %0d deep x %0d wide of %0dx%0d",
                         DEPTH, WIDTH, dut.g_tile.KIND, dut.g_tile.ND, dut.g_tile.NW,
                         dut.g_tile.TD, dut.g_tile.TW);
    end else begin : g_info
        initial $display("ram: pk_ram_1p %0dx%0d flop array", DEPTH, WIDTH);
    end

    task automatic fail(string why);
        $display("FAIL ram: pk_ram_1p %0dx%0d: %s (t=%0t)", DEPTH, WIDTH, why, $time);
        $fatal(1);
    endtask

    always @(posedge clk) begin
        if (p2_v) begin
            if (p2_chk) begin
                if (rd_data !== p2_exp) fail($sformatf("read data %h, expected %h", rd_data, p2_exp));
                n_checked++;
            end
            hold = rd_data;
            have_hold = 1'b1;
        end else if (have_hold && (rd_data !== hold)) begin
            fail("rd_data not held between reads");
        end
        p2_v = p1_v;
        p2_chk = p1_chk;
        p2_exp = p1_exp;
        p1_v = en && !we;
        p1_chk = en && !we && ref_vld[addr];
        p1_exp = ref_mem[addr];
        if (en && we) begin
            ref_mem[addr] = wr_data;
            ref_vld[addr] = 1'b1;
        end
        cyc++;
        if (!run) begin
            en <= 1'b0;
        end else if (cyc <= DEPTH) begin
            // sweep-write, with a read every fourth cycle
            en <= 1'b1;
            we <= (cyc % 4 != 0);
            addr <= (cyc % 4 != 0) ? AW'(cyc - 1) : AW'($urandom_range(0, DEPTH - 1));
            wr_data <= rnd_word();
        end else begin
            en <= ($urandom_range(0, 99) < 80);
            we <= ($urandom_range(0, 99) < 40);
            if ($urandom_range(0, 1) == 0) near = $urandom_range(0, DEPTH - 1);
            else near = (near + 1) % DEPTH;
            addr <= AW'(near);
            wr_data <= rnd_word();
        end
    end
endmodule

module tb_ram;
    logic clk = 1'b0;
    logic run = 1'b0;
    always #0.9375 clk = ~clk;  // 533.33 MHz

    int c [19];

    // 1R1W: flops (small, exactly 4096 bits), fakeregfile_128x64 x8 (1024x64),
    // x32 (4096x64 frame ring), fakeregfile_32x46 x3 (96x46) and x20
    // (300x70, padded both ways), fakeregfile_64x64 x2 (64x100).
    ram_1r1w_h #(.DEPTH(16),   .WIDTH(8),   .SEED(11)) h0 (.clk(clk), .run(run), .n_checked(c[0]));
    ram_1r1w_h #(.DEPTH(64),   .WIDTH(64),  .SEED(12)) h1 (.clk(clk), .run(run), .n_checked(c[1]));
    ram_1r1w_h #(.DEPTH(1024), .WIDTH(64),  .SEED(13)) h2 (.clk(clk), .run(run), .n_checked(c[2]));
    ram_1r1w_h #(.DEPTH(4096), .WIDTH(64),  .SEED(14)) h3 (.clk(clk), .run(run), .n_checked(c[3]));
    ram_1r1w_h #(.DEPTH(96),   .WIDTH(46),  .SEED(15)) h4 (.clk(clk), .run(run), .n_checked(c[4]));
    ram_1r1w_h #(.DEPTH(300),  .WIDTH(70),  .SEED(16)) h5 (.clk(clk), .run(run), .n_checked(c[5]));
    ram_1r1w_h #(.DEPTH(64),   .WIDTH(100), .SEED(17)) h6 (.clk(clk), .run(run), .n_checked(c[6]));
    // Registered requests: frame ring tiles and flops.
    ram_1r1w_h #(.DEPTH(4096), .WIDTH(64),  .SEED(18), .REQ_REG(1)) h7 (.clk(clk), .run(run), .n_checked(c[12]));
    ram_1r1w_h #(.DEPTH(16),   .WIDTH(8),   .SEED(19), .REQ_REG(1)) h8 (.clk(clk), .run(run), .n_checked(c[13]));
    // Narrow writes under the bit mask: fakeregfile_32x46 x1 (32x32 of single
    // bits, as the moved bits of pk_rpt), x2 side by side (32x64, the mask
    // across the column edge), x3 deep (96x32 of 4 bits), registered requests,
    // and flops.
    ram_1r1w_h #(.DEPTH(32), .WIDTH(32), .SEED(31), .WR_WIDTH(1), .FLOP_BITS(0)) h9 (.clk(clk), .run(run), .n_checked(c[14]));
    ram_1r1w_h #(.DEPTH(32), .WIDTH(64), .SEED(32), .WR_WIDTH(1), .FLOP_BITS(0)) h10 (.clk(clk), .run(run), .n_checked(c[15]));
    ram_1r1w_h #(.DEPTH(96), .WIDTH(32), .SEED(33), .WR_WIDTH(4), .FLOP_BITS(0)) h11 (.clk(clk), .run(run), .n_checked(c[16]));
    ram_1r1w_h #(.DEPTH(32), .WIDTH(32), .SEED(34), .WR_WIDTH(1), .FLOP_BITS(0), .REQ_REG(1)) h12 (.clk(clk), .run(run), .n_checked(c[17]));
    ram_1r1w_h #(.DEPTH(16), .WIDTH(8),  .SEED(35), .WR_WIDTH(2)) h13 (.clk(clk), .run(run), .n_checked(c[18]));
    // 1-port: flops, fakeram_256x64 x1, fakeram7_256x32 x12 (1024x96),
    // fakeram_256x128 x4 (1024x128), 300x70 padded.
    ram_1p_h #(.DEPTH(8),    .WIDTH(8),   .SEED(21)) p0 (.clk(clk), .run(run), .n_checked(c[7]));
    ram_1p_h #(.DEPTH(256),  .WIDTH(64),  .SEED(22)) p1 (.clk(clk), .run(run), .n_checked(c[8]));
    ram_1p_h #(.DEPTH(1024), .WIDTH(96),  .SEED(23)) p2 (.clk(clk), .run(run), .n_checked(c[9]));
    ram_1p_h #(.DEPTH(1024), .WIDTH(128), .SEED(24)) p3 (.clk(clk), .run(run), .n_checked(c[10]));
    ram_1p_h #(.DEPTH(300),  .WIDTH(70),  .SEED(25)) p4 (.clk(clk), .run(run), .n_checked(c[11]));

    task automatic run_cycles(int n);
        repeat (n) @(posedge clk);
    endtask

    initial begin
        run_cycles(3);
        run = 1'b1;
        run_cycles(30000);
        run = 1'b0;
        run_cycles(4);
        foreach (c[i]) begin
            if (c[i] < 2000) begin
                $display("FAIL ram: harness %0d checked only %0d reads", i, c[i]);
                $fatal(1);
            end
        end
        $display("ram: reads checked 1r1w %0d %0d %0d %0d %0d %0d %0d, 1p %0d %0d %0d %0d %0d, req_reg %0d %0d, narrow %0d %0d %0d %0d %0d",
                 c[0], c[1], c[2], c[3], c[4], c[5], c[6], c[7], c[8], c[9], c[10], c[11], c[12], c[13],
                 c[14], c[15], c[16], c[17], c[18]);
        $display("PASS ram");
        $finish;
    end
endmodule
