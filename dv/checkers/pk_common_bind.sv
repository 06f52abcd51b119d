// Binds the common cell checkers.
bind pk_ram_1r1w pk_ram_1r1w_chk #(
    .DEPTH    (DEPTH),
    .AW       (AW),
    .WR_DEPTH (DEPTH * SLICES),
    .WAW      (WAW)
) u_pk_ram_1r1w_chk (
    .clk     (clk),
    .wr_en   (wr_en),
    .wr_addr (wr_addr),
    .rd_en   (rd_en),
    .rd_addr (rd_addr)
);

bind pk_ram_1p pk_ram_1p_chk #(
    .DEPTH (DEPTH),
    .AW    (AW)
) u_pk_ram_1p_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr)
);

bind pk_fifo pk_fifo_chk #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .CW    (CW)
) u_pk_fifo_chk (
    .clk       (clk),
    .rst       (rst),
    .in_valid  (in_valid),
    .in_data   (in_data),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_data  (out_data),
    .out_ready (out_ready),
    .count     (count)
);

bind pk_hs_src pk_hs_src_chk u_pk_hs_src_chk (
    .clk   (clk),
    .rst   (rst),
    .start (start),
    .ready (ready),
    .req   (req),
    .done  (done),
    .ack_s (ack_s)
);

bind pk_hs_dst pk_hs_dst_chk u_pk_hs_dst_chk (
    .clk    (clk),
    .rst    (rst),
    .req_s  (req_s),
    .take   (take),
    .finish (finish),
    .ack    (ack),
    .busy   (busy)
);

bind pk_rmw pk_rmw_chk #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .AW    (AW)
) u_pk_rmw_chk (
    .clk         (clk),
    .rst         (rst),
    .op_valid    (op_valid),
    .ext_rd_en   (ext_rd_en),
    .ext_wr_en   (ext_wr_en),
    .ext_wr_addr (ext_wr_addr),
    .s4_wr       (s4_wr),
    .wr_en       (wr_en),
    .wr_addr     (wr_addr),
    .wr_data     (wr_data),
    .mod_valid   (mod_valid),
    .mod_addr    (mod_addr),
    .mod_data    (mod_data),
    .res_valid   (res_valid),
    .res_write   (res_write),
    .res_addr    (res_addr),
    .res_data    (res_data)
);
