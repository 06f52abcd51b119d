`timescale 1ps / 1ps

module pk_axil_bfm (
    input  logic        aclk,
    input  logic        aresetn,
    output logic [11:0] awaddr,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [11:0] araddr,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  int timeout_aclk = 20000;
  longint accesses = 0;
  bit write_busy = 1'b0;
  bit read_busy = 1'b0;

  // Edge of the last address handshake, for aiming accesses at clk cycles.
  longint addr_accept_cycle;
  event addr_accepted;
  bit ar_taken = 1'b0;
  event data_accepted;

  initial begin
    awaddr = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    bready = 1'b0;
    araddr = '0;
    arvalid = 1'b0;
    rready = 1'b0;
  end

  // One write and one read can be outstanding, each from its own thread.
  task automatic acquire(bit is_write);
    if (is_write) begin
      while (write_busy) @(posedge aclk);
      write_busy = 1'b1;
    end else begin
      while (read_busy) @(posedge aclk);
      read_busy = 1'b1;
    end
  endtask

  // WRITE
  task automatic write_body(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                            output bit [1:0] resp, output bit ok);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int waited = 0;
    ok = 1'b0;
    resp = 2'b11;
    @(posedge aclk);
    awaddr <= addr;
    awvalid <= 1'b1;
    wdata <= data;
    wstrb <= strb;
    wvalid <= 1'b1;
    bready <= 1'b1;
    forever begin
      @(posedge aclk);
      if (!aresetn) break;
      if (awvalid && awready && !aw_done) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
        addr_accept_cycle = tb_top.cycle;
        if (w_done || (wvalid && wready)) ->data_accepted;
      end
      if (wvalid && wready && !w_done) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
        if (aw_done) ->data_accepted;
      end
      if (bvalid && bready && aw_done && w_done) begin
        resp = bresp;
        ok = 1'b1;
        break;
      end
      if (++waited > timeout_aclk) break;
    end
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    bready <= 1'b0;
    accesses++;
  endtask

  // READ
  task automatic read_body(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                           output bit ok);
    bit ar_done = 1'b0;
    int waited = 0;
    ok = 1'b0;
    data = '0;
    resp = 2'b11;
    @(posedge aclk);
    araddr <= addr;
    arvalid <= 1'b1;
    rready <= 1'b1;
    forever begin
      @(posedge aclk);
      if (!aresetn) break;
      if (arvalid && arready && !ar_done) begin
        ar_done = 1'b1;
        arvalid <= 1'b0;
        addr_accept_cycle = tb_top.cycle;
        ar_taken = 1'b1;
        ->addr_accepted;
      end
      if (rvalid && rready && ar_done) begin
        data = rdata;
        resp = rresp;
        ok = 1'b1;
        break;
      end
      if (++waited > timeout_aclk) break;
    end
    arvalid <= 1'b0;
    rready <= 1'b0;
    accesses++;
  endtask

  // ACCESS SERVERS
  // Every access runs in one of these two processes, so each AXI pin has a
  // single assignment site. Verilator inlines a task into every caller, and
  // thousands of call sites on the pins made the whole testbench slow.
  bit wr_req = 1'b0;
  bit [11:0] wr_addr;
  bit [31:0] wr_data;
  bit [3:0] wr_strb;
  bit [1:0] wr_resp;
  bit wr_ok;
  bit rd_req = 1'b0;
  bit [11:0] rd_addr;
  bit [31:0] rd_data;
  bit [1:0] rd_resp;
  bit rd_ok;

  initial
    forever begin
      wait (wr_req);
      write_body(wr_addr, wr_data, wr_strb, wr_resp, wr_ok);
      wr_req = 1'b0;
    end

  initial
    forever begin
      wait (rd_req);
      read_body(rd_addr, rd_data, rd_resp, rd_ok);
      rd_req = 1'b0;
    end

  task automatic write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                       output bit [1:0] resp, output bit ok);
    acquire(1'b1);
    wr_addr = addr;
    wr_data = data;
    wr_strb = strb;
    wr_req  = 1'b1;
    wait (!wr_req);
    resp = wr_resp;
    ok = wr_ok;
    write_busy = 1'b0;
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                      output bit ok);
    acquire(1'b0);
    rd_addr = addr;
    rd_req  = 1'b1;
    wait (!rd_req);
    data = rd_data;
    resp = rd_resp;
    ok = rd_ok;
    read_busy = 1'b0;
  endtask

endmodule
