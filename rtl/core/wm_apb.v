// APB4 slave port

module wm_apb (
    input         clk,
    input         rst_n,
    input  [11:0] paddr,
    input         psel,
    input         penable,
    input         pwrite,
    input  [31:0] pwdata,
    input  [ 3:0] pstrb,
    input  [ 2:0] pprot,
    output [31:0] prdata,
    output        pready,
    output        pslverr,
    output        rq_valid,
    output        rq_write,
    output [ 9:0] rq_addr,
    output [31:0] rq_wdata,
    input         rq_grant,
    input  [31:0] rs_rdata,
    input         rs_err
);

  reg         apb_ready_q;
  reg         apb_err_q;
  reg  [31:0] apb_rdata_q;
  wire        apb_access_s;
  wire        apb_strb_bad_s;
  wire        apb_done_s;
  wire        apb_rdata_gclk;
  wire [ 4:0] apb_ignored_unused;

  // Detect first access-phase cycle
  assign apb_access_s       = psel & penable & ~apb_ready_q;
  assign apb_strb_bad_s     = pwrite & (pstrb != 4'hF);

  // Request the map, refusing partial strobes locally
  assign rq_valid           = apb_access_s & ~apb_strb_bad_s;
  assign rq_write           = pwrite;
  assign rq_addr            = paddr[11:2];
  assign rq_wdata           = pwdata;
  assign apb_done_s         = rq_grant | (apb_access_s & apb_strb_bad_s);
  assign apb_ignored_unused = {pprot, paddr[1:0]};

  // Answer one cycle after the access is performed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
      apb_err_q   <= 1'b0;
    end else begin
      apb_ready_q <= apb_done_s;
      apb_err_q   <= apb_done_s & (~rq_grant | rs_err);
    end
  end

  wm_clk_gate u_rdata_gate (
      .clk    (clk),
      .en     (rq_grant | ~rst_n),
      .test_en(1'b0),
      .gclk   (apb_rdata_gclk)
  );

  always @(posedge apb_rdata_gclk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rdata_q <= 32'd0;
    end else begin
      apb_rdata_q <= rs_rdata;
    end
  end

  assign prdata  = apb_rdata_q;
  assign pready  = apb_ready_q;
  assign pslverr = apb_err_q;

endmodule
