// AXI4-Lite slave of the register block and its half of the crossing into clk.
`include "pk_defs.vh"

module pk_csr_axil (
    input  wire                   s_axil_aclk,
    input  wire                   s_axil_aresetn,
    input  wire [`PK_AXIL_AW-1:0] s_axil_awaddr,
    input  wire                   s_axil_awvalid,
    output wire                   s_axil_awready,
    input  wire [`PK_AXIL_DW-1:0] s_axil_wdata,
    input  wire [            3:0] s_axil_wstrb,
    input  wire                   s_axil_wvalid,
    output wire                   s_axil_wready,
    output wire [            1:0] s_axil_bresp,
    output wire                   s_axil_bvalid,
    input  wire                   s_axil_bready,
    input  wire [`PK_AXIL_AW-1:0] s_axil_araddr,
    input  wire                   s_axil_arvalid,
    output wire                   s_axil_arready,
    output wire [`PK_AXIL_DW-1:0] s_axil_rdata,
    output wire [            1:0] s_axil_rresp,
    output wire                   s_axil_rvalid,
    input  wire                   s_axil_rready,
    output wire                   irq,
    input  wire                   irq_async,       // clk-domain flop
    input  wire                   ready_async,     // clk-domain flop, high after the sweep
    output wire                   req,
    input  wire                   ack_async,
    input  wire                   busy_async,
    output wire                   req_write,
    output wire [`PK_AXIL_AW-1:0] req_addr,
    output wire [`PK_AXIL_DW-1:0] req_wdata,
    input  wire                   rsp_err,
    input  wire [`PK_AXIL_DW-1:0] rsp_rdata
);

  localparam [2:0] X_IDLE = 3'd0;
  localparam [2:0] X_START = 3'd1;
  localparam [2:0] X_WAIT = 3'd2;
  localparam [2:0] X_BRESP = 3'd3;
  localparam [2:0] X_RRESP = 3'd4;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  wire arst = !s_axil_aresetn;

  // SYNCHRONIZERS
  wire ready_sync;

  pk_sync_bit #(
      .STAGES(2)
  ) u_sync_irq (
      .clk(s_axil_aclk),
      .rst(arst),
      .d  (irq_async),
      .q  (irq)
  );

  pk_sync_bit #(
      .STAGES(2)
  ) u_sync_ready (
      .clk(s_axil_aclk),
      .rst(arst),
      .d  (ready_async),
      .q  (ready_sync)
  );

  // HANDSHAKE SOURCE
  wire hs_ready;
  wire hs_done;
  reg [2:0] state_reg;

  pk_hs_src #(
      .STAGES   (2),
      .RT_CYCLES(8)
  ) u_hs_src (
      .clk       (s_axil_aclk),
      .rst       (arst),
      .start     (state_reg == X_START),
      .ack_async (ack_async),
      .busy_async(busy_async),
      .ready     (hs_ready),
      .req       (req),
      .done      (hs_done)
  );

  // ACCEPT
  reg                    aw_have_reg;
  reg                    w_have_reg;
  reg  [`PK_AXIL_AW-1:0] awaddr_reg;
  reg  [`PK_AXIL_DW-1:0] wdata_reg;
  reg                    wstrb_ok_reg;

  wire                   accept_ok = (state_reg == X_IDLE) && hs_ready && ready_sync;
  wire                   arready = accept_ok && !aw_have_reg && !w_have_reg;
  wire                   ar_take = s_axil_arvalid && arready;
  wire                   awready = accept_ok && !aw_have_reg && !ar_take;
  wire                   wready = accept_ok && !w_have_reg && !ar_take;
  wire                   aw_take = s_axil_awvalid && awready;
  wire                   w_take = s_axil_wvalid && wready;
  wire                   aw_now = aw_have_reg || aw_take;
  wire                   w_now = w_have_reg || w_take;
  wire                   wr_go = aw_now && w_now;

  wire [`PK_AXIL_AW-1:0] wr_addr = aw_have_reg ? awaddr_reg : s_axil_awaddr;
  wire [`PK_AXIL_DW-1:0] wr_data = w_have_reg ? wdata_reg : s_axil_wdata;
  wire                   wr_strb_ok = w_have_reg ? wstrb_ok_reg : (s_axil_wstrb == 4'hF);

  // Payload held from start until the next access. The clk side samples it at take, which can
  // come after s_axil_aresetn has fallen, so no payload register is reset.
  reg                    pl_write_reg;
  reg  [`PK_AXIL_AW-1:0] pl_addr_reg;
  reg  [`PK_AXIL_DW-1:0] pl_wdata_reg;

  reg  [            1:0] bresp_reg;
  reg                    bvalid_reg;
  reg  [            1:0] rresp_reg;
  reg  [`PK_AXIL_DW-1:0] rdata_reg;
  reg                    rvalid_reg;

  always @(posedge s_axil_aclk) begin
    if (arst) begin
      state_reg   <= X_IDLE;
      aw_have_reg <= 1'b0;
      w_have_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      rvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
      rresp_reg   <= RESP_OKAY;
    end else begin
      case (state_reg)
        X_IDLE: begin
          if (ar_take) begin
            state_reg <= X_START;
          end else if (wr_go) begin
            aw_have_reg <= 1'b0;
            w_have_reg  <= 1'b0;
            if (wr_strb_ok) begin
              state_reg <= X_START;
            end else begin
              bresp_reg  <= RESP_SLVERR;
              bvalid_reg <= 1'b1;
              state_reg  <= X_BRESP;
            end
          end else begin
            if (aw_take) aw_have_reg <= 1'b1;
            if (w_take) w_have_reg <= 1'b1;
          end
        end
        X_START: state_reg <= X_WAIT;
        X_WAIT: begin
          if (hs_done && pl_write_reg) begin
            bresp_reg  <= rsp_err ? RESP_SLVERR : RESP_OKAY;
            bvalid_reg <= 1'b1;
            state_reg  <= X_BRESP;
          end else if (hs_done) begin
            rresp_reg  <= rsp_err ? RESP_SLVERR : RESP_OKAY;
            rvalid_reg <= 1'b1;
            state_reg  <= X_RRESP;
          end
        end
        X_BRESP: begin
          if (s_axil_bready) begin
            bvalid_reg <= 1'b0;
            state_reg  <= X_IDLE;
          end
        end
        X_RRESP: begin
          if (s_axil_rready) begin
            rvalid_reg <= 1'b0;
            state_reg  <= X_IDLE;
          end
        end
        default: state_reg <= X_IDLE;
      endcase
    end
  end

  // DATA
  always @(posedge s_axil_aclk) begin
    if (aw_take) awaddr_reg <= s_axil_awaddr;
    if (w_take) begin
      wdata_reg    <= s_axil_wdata;
      wstrb_ok_reg <= (s_axil_wstrb == 4'hF);
    end
    if ((state_reg == X_IDLE) && ar_take) begin
      pl_write_reg <= 1'b0;
      pl_addr_reg  <= s_axil_araddr;
    end else if ((state_reg == X_IDLE) && wr_go) begin
      pl_write_reg <= 1'b1;
      pl_addr_reg  <= wr_addr;
      pl_wdata_reg <= wr_data;
    end
    if ((state_reg == X_WAIT) && hs_done) rdata_reg <= rsp_err ? {`PK_AXIL_DW{1'b0}} : rsp_rdata;
  end

  assign s_axil_awready = awready;
  assign s_axil_wready  = wready;
  assign s_axil_arready = arready;
  assign s_axil_bresp   = bresp_reg;
  assign s_axil_bvalid  = bvalid_reg;
  assign s_axil_rresp   = rresp_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rvalid  = rvalid_reg;
  assign req_write      = pl_write_reg;
  assign req_addr       = pl_addr_reg;
  assign req_wdata      = pl_wdata_reg;

endmodule
