// tb_fifo: pk_fifo in flops (1, 5, 16 words, 32x16 at the 512-bit edge, 31x40
// below the depth edge) and in RAM (32x17 at the edge, 40x75 on four
// fakeregfile_32x46, 256x8, 64x64, 65x64, 512x64, 100x100 two tiles wide)
// under random push/pop phases that fill to full and drain to empty,
// full-rate streaming and resets mid-run, against a scoreboard queue: data
// order, nothing lost or duplicated, count, in_ready, out_valid exactly when
// not empty, throughput.
`timescale 1ns / 1ps

module fifo_h #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 8,
    parameter int SEED  = 1
) (
    input  logic clk,
    input  logic rst,
    input  int   mode,   // 0 idle, 1 fill, 2 drain, 3 stream, 4 random
    output int   n_pop,
    output int   n_full,
    output int   n_empty,
    output int   n_stream_stall
);
    localparam int CW = $clog2(DEPTH + 1);

    logic             in_valid = 1'b0;
    logic [WIDTH-1:0] in_data = '0;
    logic             in_ready;
    logic             out_valid;
    logic [WIDTH-1:0] out_data;
    logic             out_ready = 1'b0;
    logic [CW-1:0]    count;

    pk_fifo #(.DEPTH(DEPTH), .WIDTH(WIDTH)) dut (
        .clk(clk), .rst(rst), .in_valid(in_valid), .in_data(in_data), .in_ready(in_ready),
        .out_valid(out_valid), .out_data(out_data), .out_ready(out_ready), .count(count)
    );

    logic [WIDTH-1:0] sb [$];
    int               stream_cyc;
    int unsigned      seq;

    initial begin
        n_pop = 0;
        n_full = 0;
        n_empty = 0;
        n_stream_stall = 0;
        void'($urandom(SEED));
    end

    task automatic fail(string why);
        $display("FAIL fifo: pk_fifo %0dx%0d: %s (t=%0t)", DEPTH, WIDTH, why, $time);
        $fatal(1);
    endtask

    function automatic logic [WIDTH-1:0] next_word();
        logic [WIDTH-1:0] w;
        for (int i = 0; i < WIDTH; i++) w[i] = 1'($urandom);
        // a running number in the low bits makes every word distinct enough
        for (int i = 0; i < WIDTH && i < 16; i++) w[i] = seq[i];
        seq++;
        return w;
    endfunction

    function automatic bit pct(int p);
        return $urandom_range(0, 99) < p;
    endfunction

    always @(posedge clk) begin
        if (rst) begin
            sb.delete();
            stream_cyc = 0;
        end else begin
            if (32'(count) != sb.size()) fail($sformatf("count %0d, scoreboard %0d", count, sb.size()));
            if (in_ready != (sb.size() != DEPTH)) fail("in_ready not equal to !full");
            if (out_valid != (sb.size() != 0)) fail("out_valid not equal to !empty");
            if (sb.size() == DEPTH) n_full++;
            if (sb.size() == 0) n_empty++;
            if (out_valid && out_ready) begin
                if (sb.size() == 0) fail("pop from empty");
                if (out_data !== sb[0]) fail($sformatf("out_data %h, expected %h", out_data, sb[0]));
                void'(sb.pop_front());
                n_pop++;
            end
            if (in_valid && in_ready) sb.push_back(in_data);
            // streaming: after a short warm-up, one push and one pop every cycle
            if (mode == 3) begin
                stream_cyc++;
                if (stream_cyc > 8 && !(in_valid && in_ready && out_valid && out_ready))
                    n_stream_stall++;
            end else begin
                stream_cyc = 0;
            end
        end
        // Next stimulus. in_data only changes after a push (valid/ready rule).
        if (!in_valid || in_ready || rst) in_data <= next_word();
        case (mode)
            1: begin in_valid <= pct(80); out_ready <= pct(20); end
            2: begin in_valid <= pct(20); out_ready <= pct(80); end
            3: begin in_valid <= 1'b1; out_ready <= 1'b1; end
            4: begin in_valid <= pct(50); out_ready <= pct(50); end
            default: begin in_valid <= 1'b0; out_ready <= 1'b0; end
        endcase
    end
endmodule

module tb_fifo;
    logic clk = 1'b0;
    logic rst = 1'b1;
    int   mode = 0;
    always #0.9375 clk = ~clk;  // 533.33 MHz

    localparam int N = 12;
    int n_pop [N];
    int n_full [N];
    int n_empty [N];
    int n_stall [N];

    fifo_h #(.DEPTH(1),   .WIDTH(8),   .SEED(31)) h0 (.clk(clk), .rst(rst), .mode(mode),
        .n_pop(n_pop[0]), .n_full(n_full[0]), .n_empty(n_empty[0]), .n_stream_stall(n_stall[0]));
    fifo_h #(.DEPTH(5),   .WIDTH(7),   .SEED(32)) h1 (.clk(clk), .rst(rst), .mode(mode),
        .n_pop(n_pop[1]), .n_full(n_full[1]), .n_empty(n_empty[1]), .n_stream_stall(n_stall[1]));
    fifo_h #(.DEPTH(16),  .WIDTH(32),  .SEED(33)) h2 (.clk(clk), .rst(rst), .mode(mode),
        .n_pop(n_pop[2]), .n_full(n_full[2]), .n_empty(n_empty[2]), .n_stream_stall(n_stall[2]));
    fifo_h #(.DEPTH(64),  .WIDTH(64),  .SEED(34)) h3 (.clk(clk), .rst(rst), .mode(mode),
        .n_pop(n_pop[3]), .n_full(n_full[3]), .n_empty(n_empty[3]), .n_stream_stall(n_stall[3]));
    fifo_h #(.DEPTH(65),  .WIDTH(64),  .SEED(35)) h4 (.clk(clk), .rst(rst), .mode(mode),
        .n_pop(n_pop[4]), .n_full(n_full[4]), .n_empty(n_empty[4]), .n_stream_stall(n_stall[4]));
    fifo_h #(.DEPTH(512), .WIDTH(64),  .SEED(36)) h5 (.clk(clk), .rst(rst), .mode(mode),
        .n_pop(n_pop[5]), .n_full(n_full[5]), .n_empty(n_empty[5]), .n_stream_stall(n_stall[5]));
    fifo_h #(.DEPTH(100), .WIDTH(100), .SEED(37)) h6 (.clk(clk), .rst(rst), .mode(mode),
        .n_pop(n_pop[6]), .n_full(n_full[6]), .n_empty(n_empty[6]), .n_stream_stall(n_stall[6]));

    fifo_h #(.DEPTH(32),  .WIDTH(16),  .SEED(38)) h7 (.clk(clk), .rst(rst), .mode(mode),
        .n_pop(n_pop[7]), .n_full(n_full[7]), .n_empty(n_empty[7]), .n_stream_stall(n_stall[7]));
    fifo_h #(.DEPTH(32),  .WIDTH(17),  .SEED(39)) h8 (.clk(clk), .rst(rst), .mode(mode),
        .n_pop(n_pop[8]), .n_full(n_full[8]), .n_empty(n_empty[8]), .n_stream_stall(n_stall[8]));
    fifo_h #(.DEPTH(31),  .WIDTH(40),  .SEED(40)) h9 (.clk(clk), .rst(rst), .mode(mode),
        .n_pop(n_pop[9]), .n_full(n_full[9]), .n_empty(n_empty[9]), .n_stream_stall(n_stall[9]));
    fifo_h #(.DEPTH(40),  .WIDTH(75),  .SEED(41)) h10 (.clk(clk), .rst(rst), .mode(mode),
        .n_pop(n_pop[10]), .n_full(n_full[10]), .n_empty(n_empty[10]), .n_stream_stall(n_stall[10]));
    fifo_h #(.DEPTH(256), .WIDTH(8),   .SEED(42)) h11 (.clk(clk), .rst(rst), .mode(mode),
        .n_pop(n_pop[11]), .n_full(n_full[11]), .n_empty(n_empty[11]), .n_stream_stall(n_stall[11]));

    task automatic run_mode(int m, int cycles);
        mode <= m;
        repeat (cycles) @(posedge clk);
    endtask

    task automatic pulse_reset(int cycles);
        rst <= 1'b1;
        repeat (cycles) @(posedge clk);
        rst <= 1'b0;
    endtask

    initial begin
        void'($urandom(30));
        repeat (3) @(posedge clk);
        rst <= 1'b0;
        for (int round = 0; round < 6; round++) begin
            run_mode(1, 2000);                 // fill to full and stay there
            run_mode(3, 300);                  // stream while full
            run_mode(2, 2000);                 // drain to empty
            run_mode(3, 300);                  // stream from empty
            run_mode(4, 1500);                 // random
            run_mode(1, $urandom_range(50, 600));
            run_mode(3, 100);                  // stream while partly full
            if (round % 2 == 1) pulse_reset($urandom_range(1, 3));  // reset mid-run
            run_mode(4, $urandom_range(100, 400));
            pulse_reset(1);
        end
        run_mode(2, 2000);
        run_mode(0, 5);
        for (int i = 0; i < N; i++) begin
            if (i != 0 && n_stall[i] != 0) begin  // DEPTH 1 cannot stream (in_ready low when full)
                $display("FAIL fifo: instance %0d stalled %0d cycles while streaming", i, n_stall[i]);
                $fatal(1);
            end
            if (n_full[i] < 100 || n_empty[i] < 100 || n_pop[i] < 5000) begin
                $display("FAIL fifo: instance %0d coverage full %0d empty %0d pops %0d",
                         i, n_full[i], n_empty[i], n_pop[i]);
                $fatal(1);
            end
        end
        for (int i = 0; i < N; i++)
            $display("fifo: instance %0d pops %0d cycles full %0d empty %0d",
                     i, n_pop[i], n_full[i], n_empty[i]);
        $display("PASS fifo");
        $finish;
    end
endmodule
