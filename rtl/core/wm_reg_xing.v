// Register crossing, clk side

module wm_reg_xing (
    clk,
    rst_n,
    req_async,
    write_async,
    addr_async,
    wdata_async,
    ack,
    rdata,
    err,
    rq_valid,
    rq_write,
    rq_addr,
    rq_wdata,
    rq_grant,
    rs_rdata,
    rs_err
);

  `include "wm_opcodes.vh"

  input clk;
  input rst_n;
  input req_async;
  input write_async;
  input [REG_ADDR_W-1:0] addr_async;
  input [REG_DATA_W-1:0] wdata_async;
  output reg ack;
  output [REG_DATA_W-1:0] rdata;
  output err;
  output rq_valid;
  output rq_write;
  output [REG_ADDR_W-1:0] rq_addr;
  output [REG_DATA_W-1:0] rq_wdata;
  input rq_grant;
  input [REG_DATA_W-1:0] rs_rdata;
  input rs_err;

  wire        xing_req_s2;
  reg         xing_armed_q;
  reg         xing_err_q;
  reg  [31:0] xing_rdata_q;
  wire        xing_rdata_gclk;

  // Synchronize request. Reset it high, so that only a sampled low request arms the port and
  // a request left up through a core reset is never taken for a new one.
  wm_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (req_async),
      .q    (xing_req_s2)
  );

  // Arm on a low request, serve once, acknowledge until the request falls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_armed_q <= 1'b0;
      ack          <= 1'b0;
    end else if (!xing_req_s2) begin
      xing_armed_q <= 1'b1;
      ack          <= 1'b0;
    end else if (rq_grant) begin
      xing_armed_q <= 1'b0;
      ack          <= 1'b1;
    end
  end

  // Hold the held request fields straight from the tck side
  assign rq_valid = xing_req_s2 & xing_armed_q;
  assign rq_write = write_async;
  assign rq_addr  = addr_async;
  assign rq_wdata = wdata_async;

  // Capture response at grant, and clock through reset like every gated field
  wm_clk_gate u_rdata_gate (
      .clk    (clk),
      .en     (rq_grant | ~rst_n),
      .test_en(1'b0),
      .gclk   (xing_rdata_gclk)
  );

  always @(posedge xing_rdata_gclk or negedge rst_n) begin
    if (!rst_n) begin
      xing_rdata_q <= 32'd0;
    end else begin
      xing_rdata_q <= rs_rdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_err_q <= 1'b0;
    end else if (rq_grant) begin
      xing_err_q <= rs_err;
    end
  end

  assign rdata = xing_rdata_q;
  assign err   = xing_err_q;

endmodule
