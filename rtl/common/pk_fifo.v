// Synchronous show-ahead FIFO.
module pk_fifo #(
    parameter DEPTH = 512,
    parameter WIDTH = 64
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       in_valid,
    input  wire [WIDTH-1:0]           in_data,
    output wire                       in_ready,
    output wire                       out_valid,
    output wire [WIDTH-1:0]           out_data,
    input  wire                       out_ready,
    output wire [$clog2(DEPTH+1)-1:0] count
);

    localparam integer CW        = $clog2(DEPTH + 1);
    localparam integer PW        = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam integer FLOP_BITS = 4096;
    localparam         USE_RAM   = (DEPTH * WIDTH) > FLOP_BITS;

    localparam integer  LAST_I = DEPTH - 1;
    localparam [CW-1:0] FULL   = DEPTH[CW-1:0];
    localparam [PW-1:0] LAST   = LAST_I[PW-1:0];

    wire push = in_valid && in_ready;
    wire pop  = out_valid && out_ready;

    reg [CW-1:0] cnt_q;

    always @(posedge clk) begin
        if (rst) cnt_q <= {CW{1'b0}};
        else if (push && !pop) cnt_q <= cnt_q + 1'b1;
        else if (pop && !push) cnt_q <= cnt_q - 1'b1;
    end

    assign count    = cnt_q;
    assign in_ready = (cnt_q != FULL);

    generate
        if (!USE_RAM) begin : g_flop
            reg [WIDTH-1:0] mem [0:DEPTH-1];
            reg [PW-1:0]    wp_q;
            reg [PW-1:0]    rp_q;

            always @(posedge clk) begin
                if (rst) begin
                    wp_q <= {PW{1'b0}};
                    rp_q <= {PW{1'b0}};
                end else begin
                    if (push) wp_q <= (wp_q == LAST) ? {PW{1'b0}} : wp_q + 1'b1;
                    if (pop) rp_q <= (rp_q == LAST) ? {PW{1'b0}} : rp_q + 1'b1;
                end
            end

            always @(posedge clk) begin
                if (push) mem[wp_q] <= in_data;
            end

            assign out_valid = (cnt_q != {CW{1'b0}});
            assign out_data  = mem[rp_q];
        end else begin : g_ram
            // RAM side
            reg  [PW-1:0]    wp_q;
            reg  [PW-1:0]    rp_q;
            reg  [CW-1:0]    ram_cnt_q;   // words in the RAM not yet read
            reg              rd1_q;       // read issued last cycle
            reg              rd2_q;       // read data on ram_q this cycle
            wire [WIDTH-1:0] ram_q;

            // Prefetch buffer, 4 words
            reg  [WIDTH-1:0] pf [0:3];
            reg  [1:0]       pf_wp_q;
            reg  [1:0]       pf_rp_q;
            reg  [2:0]       pf_cnt_q;

            // Words in the prefetch buffer plus reads in flight never exceed 4.
            wire [2:0] pf_used = pf_cnt_q + {2'b00, rd1_q} + {2'b00, rd2_q};
            wire ram_empty = (ram_cnt_q == {CW{1'b0}});
            wire bypass    = push && ram_empty && !rd1_q && !rd2_q && !pf_cnt_q[2];
            // RAM enables are low in a reset cycle (clean for the RAM checker).
            wire ram_wr    = !rst && push && !bypass;
            wire ram_rd    = !rst && !ram_empty && (pf_used < 3'd4);
            wire pf_in     = rd2_q || bypass;

            pk_ram_1r1w #(
                .DEPTH (DEPTH),
                .WIDTH (WIDTH)
            ) u_ram (
                .clk     (clk),
                .wr_en   (ram_wr),
                .wr_addr (wp_q),
                .wr_data (in_data),
                .rd_en   (ram_rd),
                .rd_addr (rp_q),
                .rd_data (ram_q)
            );

            always @(posedge clk) begin
                if (rst) begin
                    wp_q      <= {PW{1'b0}};
                    rp_q      <= {PW{1'b0}};
                    ram_cnt_q <= {CW{1'b0}};
                    rd1_q     <= 1'b0;
                    rd2_q     <= 1'b0;
                    pf_wp_q   <= 2'd0;
                    pf_rp_q   <= 2'd0;
                    pf_cnt_q  <= 3'd0;
                end else begin
                    if (ram_wr) wp_q <= (wp_q == LAST) ? {PW{1'b0}} : wp_q + 1'b1;
                    if (ram_rd) rp_q <= (rp_q == LAST) ? {PW{1'b0}} : rp_q + 1'b1;
                    if (ram_wr && !ram_rd) ram_cnt_q <= ram_cnt_q + 1'b1;
                    else if (ram_rd && !ram_wr) ram_cnt_q <= ram_cnt_q - 1'b1;
                    rd1_q <= ram_rd;
                    rd2_q <= rd1_q;
                    if (pf_in) pf_wp_q <= pf_wp_q + 1'b1;
                    if (pop) pf_rp_q <= pf_rp_q + 1'b1;
                    if (pf_in && !pop) pf_cnt_q <= pf_cnt_q + 1'b1;
                    else if (pop && !pf_in) pf_cnt_q <= pf_cnt_q - 1'b1;
                end
            end

            always @(posedge clk) begin
                if (pf_in) pf[pf_wp_q] <= rd2_q ? ram_q : in_data;
            end

            assign out_valid = (pf_cnt_q != 3'd0);
            assign out_data  = pf[pf_rp_q];
        end
    endgenerate

endmodule
