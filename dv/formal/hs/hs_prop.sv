module hs_prop (
    input wire src_tick,
    input wire dst_tick,
    input wire src_rst,
    input wire dst_rst,
    input wire start_in,
    input wire finish_in
);
  // CLOCKS
  // Both clocks run off the global step. The destination (533 MHz) rises two
  // or three times in every source (200 MHz) period, at any phase.
  reg src_clk = 1'b0;
  reg dst_clk = 1'b0;
  reg [1:0] dst_rises_reg = 2'd0;
  wire src_rise = !src_clk && src_tick;
  wire dst_rise = !dst_clk && dst_tick;

  always @($global_clock) begin
    src_clk <= src_clk ^ src_tick;
    dst_clk <= dst_clk ^ dst_tick;
    if (src_rise) dst_rises_reg <= 2'd0;
    else if (dst_rise) dst_rises_reg <= dst_rises_reg + 2'd1;
  end

  always @(*) begin
    assume (!(src_rise && dst_rise));
    if (src_rise) assume (dst_rises_reg >= 2'd2);
    if (dst_rise) assume (dst_rises_reg <= 2'd2);
  end

  // HALVES
  wire ready;
  wire req;
  wire done;
  wire take;
  wire ack;
  wire busy;
  wire start = start_in && ready;
  wire finish = finish_in && (take || (busy && !ack));

  pk_hs_src #(
      .STAGES   (2),
      .RT_CYCLES(8)
  ) u_src (
      .clk       (src_clk),
      .rst       (src_rst),
      .start     (start),
      .ack_async (ack),
      .busy_async(busy),
      .ready     (ready),
      .req       (req),
      .done      (done)
  );

  pk_hs_dst #(
      .STAGES   (2),
      .RT_CYCLES(16)
  ) u_dst (
      .clk      (dst_clk),
      .rst      (dst_rst),
      .req_async(req),
      .finish   (finish),
      .take     (take),
      .ack      (ack),
      .busy     (busy)
  );

  // EVENTS
  // A clock rises on the step after its tick, and its flops then take the
  // levels of the tick step, so the events of an edge are those levels.
  wire start_event = src_rise && start;
  wire done_event = src_rise && done;
  wire src_rst_event = src_rise && src_rst;
  wire take_event = dst_rise && take;
  wire dst_rst_event = dst_rise && dst_rst;
  wire idle = !req && !ack && !busy;

  // REQUEST RECORD
  // The last request started and not done, whether it was taken in the
  // present reset epoch of the destination and at all, and whether the
  // destination was reset since it started.
  reg src_init_reg = 1'b0;
  reg dst_init_reg = 1'b0;
  reg issued_reg = 1'b0;
  reg epoch_taken_reg = 1'b0;
  reg taken_reg = 1'b0;
  reg dst_reset_seen_reg = 1'b0;

  always @($global_clock) begin
    if (src_rst_event) src_init_reg <= 1'b1;
    if (dst_rst_event) dst_init_reg <= 1'b1;

    if (start_event) issued_reg <= 1'b1;
    else if (done_event) issued_reg <= 1'b0;

    if (start_event || dst_rst_event) epoch_taken_reg <= 1'b0;
    else if (take_event) epoch_taken_reg <= 1'b1;

    if (start_event) taken_reg <= 1'b0;
    else if (take_event) taken_reg <= 1'b1;

    if (start_event) dst_reset_seen_reg <= 1'b0;
    else if (dst_rst_event) dst_reset_seen_reg <= 1'b1;
  end

  // PROPERTIES
  always @(*) begin
    if (!src_init_reg) assume (src_rst);
    if (!dst_init_reg) assume (dst_rst);
    if (src_init_reg && dst_init_reg) begin
      if (take_event) assert (issued_reg && !epoch_taken_reg);
      if (done_event) assert (issued_reg && taken_reg);
      if (done_event && !dst_reset_seen_reg) assert (epoch_taken_reg);
      if (start_event) assert (idle);
    end
  end
endmodule
