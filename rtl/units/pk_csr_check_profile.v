// Profile overhead, lead spread and arrival monitor rules of the commit check.

/* verilator lint_off UNUSEDSIGNAL */  // the rules read only some fields of a profile
module pk_csr_check_profile (
    input  wire         clk,
    input  wire         rst,
    input  wire         start,
    input  wire [  3:0] step,       // one-hot, the four profile cycles of the sequence
    input  wire [255:0] profiles,
    output wire [ 39:0] overhead,   // GUARD + PREAMBLE + DELIM, 10 bits a profile
    output wire [  9:0] ovh_max,
    output wire         prf_fail,
    output wire [  1:0] prf_index,
    output wire         mon_fail
);
  /* verilator lint_on UNUSEDSIGNAL */

  integer i;

  // PROFILE FIELDS
  wire [7:0] guard[0:3];
  wire [7:0] preamble[0:3];
  wire [7:0] delim[0:3];
  wire [7:0] reset_lead[0:3];
  wire [7:0] open_lead[0:3];
  wire [7:0] close_lag[0:3];

  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_prf
      assign guard[p]      = profiles[p*64+0+:8];
      assign preamble[p]   = profiles[p*64+8+:8];
      assign delim[p]      = profiles[p*64+16+:8];
      assign reset_lead[p] = profiles[p*64+24+:8];
      assign open_lead[p]  = profiles[p*64+32+:8];
      assign close_lag[p]  = profiles[p*64+40+:8];
    end
  endgenerate

  // PROFILE RULE
  reg [9:0] ovh_reg                                                 [0:3];
  reg [8:0] gp_reg                                                  [0:3];
  reg [7:0] rl_min_reg;
  reg [7:0] ol_min_reg;
  reg [7:0] cl_min_reg;
  reg [7:0] del_min_reg;
  reg [8:0] gp_min_reg;
  reg [9:0] ovh_max_reg;
  reg [9:0] m_reg;  // smallest DELIM plus smallest GUARD + PREAMBLE
  reg       prf_fail_reg;
  reg [1:0] prf_idx_reg;

  reg [7:0] rl_min;
  reg [7:0] ol_min;
  reg [7:0] cl_min;
  reg [7:0] del_min;
  reg [8:0] gp_min;
  reg [9:0] ovh_mx;
  reg       prf_bad;
  reg [1:0] prf_first;

  always @(*) begin
    rl_min  = reset_lead[0];
    ol_min  = open_lead[0];
    cl_min  = close_lag[0];
    del_min = delim[0];
    gp_min  = gp_reg[0];
    ovh_mx  = ovh_reg[0];
    for (i = 1; i < 4; i = i + 1) begin
      if (reset_lead[i] < rl_min) rl_min = reset_lead[i];
      if (open_lead[i] < ol_min) ol_min = open_lead[i];
      if (close_lag[i] < cl_min) cl_min = close_lag[i];
      if (delim[i] < del_min) del_min = delim[i];
      if (gp_reg[i] < gp_min) gp_min = gp_reg[i];
      if (ovh_reg[i] > ovh_mx) ovh_mx = ovh_reg[i];
    end
  end

  // First profile under 4 words of overhead, else the first whose lead is M or more above the least.
  always @(*) begin
    prf_bad   = 1'b0;
    prf_first = 2'd0;
    for (i = 3; i >= 0; i = i - 1) begin
      if ({2'b00, reset_lead[i] - rl_min_reg} >= m_reg ||
          {2'b00, open_lead[i] - ol_min_reg} >= m_reg ||
          {2'b00, close_lag[i] - cl_min_reg} >= m_reg) begin
        prf_bad   = 1'b1;
        prf_first = i[1:0];
      end
    end
    for (i = 3; i >= 0; i = i - 1) begin
      if (ovh_reg[i] < 10'd4) begin
        prf_bad   = 1'b1;
        prf_first = i[1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (step[0]) begin
      for (i = 0; i < 4; i = i + 1) begin
        gp_reg[i]  <= {1'b0, guard[i]} + {1'b0, preamble[i]};
        ovh_reg[i] <= {2'b00, guard[i]} + {2'b00, preamble[i]} + {2'b00, delim[i]};
      end
    end
    if (step[1]) begin
      rl_min_reg  <= rl_min;
      ol_min_reg  <= ol_min;
      cl_min_reg  <= cl_min;
      del_min_reg <= del_min;
      gp_min_reg  <= gp_min;
      ovh_max_reg <= ovh_mx;
    end
    if (step[2]) m_reg <= {2'b00, del_min_reg} + {1'b0, gp_min_reg};
  end

  always @(posedge clk) begin
    if (rst || start) begin
      prf_fail_reg <= 1'b0;
      prf_idx_reg  <= 2'd0;
    end else if (step[3]) begin
      prf_fail_reg <= prf_bad;
      prf_idx_reg  <= prf_first;
    end
  end

  // MONITOR RULE
  // The arrival monitor learns a burst 17 bursts ahead of its lock open and
  // keeps it until its decision, so both spans are bounded in bursts of the
  // shortest length M + 1. A ranging window must close after its own answer.
  reg [7:0] rl_max_reg;
  reg [7:0] ol_max_reg;
  reg [7:0] cl_max_reg;
  reg mon_fail_reg;

  reg [7:0] rl_max;
  reg [7:0] ol_max;
  reg [7:0] cl_max;

  wire [10:0] mon_bursts = {1'b0, m_reg} + 11'd1;
  wire [15:0] mon_ahead = {8'd0, rl_max_reg} + 16'd32;
  wire [15:0] mon_ahead_limit = {1'b0, mon_bursts, 4'd0} + {8'd0, ol_min_reg};
  wire [15:0] mon_held = {8'd0, ol_max_reg} + {8'd0, cl_max_reg} + 16'd400;
  wire [15:0] mon_held_limit = {mon_bursts, 5'd0} + {2'b00, mon_bursts, 3'd0};
  wire [8:0] window_close = {1'b0, close_lag[0]};
  wire [8:0] window_answer = {1'b0, delim[0]} + 9'd8;
  wire        mon_bad = (mon_ahead > mon_ahead_limit) | (mon_held > mon_held_limit) |
      (window_close < window_answer);

  always @(*) begin
    rl_max = reset_lead[0];
    ol_max = open_lead[0];
    cl_max = close_lag[0];
    for (i = 1; i < 4; i = i + 1) begin
      if (reset_lead[i] > rl_max) rl_max = reset_lead[i];
      if (open_lead[i] > ol_max) ol_max = open_lead[i];
      if (close_lag[i] > cl_max) cl_max = close_lag[i];
    end
  end

  always @(posedge clk) begin
    if (step[1]) begin
      rl_max_reg <= rl_max;
      ol_max_reg <= ol_max;
      cl_max_reg <= cl_max;
    end
  end

  always @(posedge clk) begin
    if (rst || start) mon_fail_reg <= 1'b0;
    else if (step[3]) mon_fail_reg <= mon_bad;
  end


  // RESULTS
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_ovh
      assign overhead[p*10+:10] = ovh_reg[p];
    end
  endgenerate

  assign ovh_max   = ovh_max_reg;
  assign prf_fail  = prf_fail_reg;
  assign prf_index = prf_idx_reg;
  assign mon_fail  = mon_fail_reg;

endmodule
