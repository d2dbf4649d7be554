// MBIST Full top

module wm_mbist_full (
    clk,
    rst_n,
    func_rst_n,
    tck,
    trst_n,
    tms,
    tdi,
    tdo,
    tdo_en,
    wsp_wrstn,
    wsp_selectwir,
    wsp_shiftwr,
    wsp_capturewr,
    wsp_updatewr,
    wsp_transferdr,
    wsp_wsi,
    wsp_wso,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    test_active,
    ift_req,
    ift_gnt,
    efuse_rd,
    efuse_addr,
    efuse_rdata,
    efuse_ready,
    efuse_pgm,
    efuse_bit,
    efuse_busy,
    f72_me,
    f72_we,
    f72_addr,
    f72_wdata,
    f72_rdata,
    f72_sec,
    f72_ded,
    m72_me,
    m72_cken,
    m72_we,
    m72_addr,
    m72_din,
    m72_dout,
    m72_rr_valid,
    m72_rr_addr,
    m72_cr_valid,
    m72_cr_io,
    f128_re,
    f128_raddr,
    f128_rdata,
    f128_we,
    f128_waddr,
    f128_wdata,
    m128_re,
    m128_rcken,
    m128_raddr,
    m128_dout,
    m128_we,
    m128_wcken,
    m128_waddr,
    m128_din,
    m128_rr_valid,
    m128_rr_addr,
    m128_cr_valid,
    m128_cr_io,
    f32_me,
    f32_we,
    f32_addr,
    f32_wdata,
    f32_rdata,
    m32_me,
    m32_cken,
    m32_we,
    m32_addr,
    m32_din,
    m32_dout,
    fr32_me,
    fr32_addr,
    fr32_rdata,
    mr32_me,
    mr32_cken,
    mr32_addr,
    mr32_dout
);

  parameter integer NUM_CLUSTERS = 4;
  parameter [7:0] CL_SHAPE = 8'h90;
  parameter [19:0] CL_MEMS = 20'h84108;
  parameter [127:0] CL_STAGES = {32'hFFAA5500, 32'hFFAA5500, 32'h0000FA50, 32'h0000FA50};
  parameter [2047:0] ROM_SIGNATURE = 2048'h0;
  parameter [31:0] IDCODE = 32'h1574D001;
  parameter integer INFIELD = 0;

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_regmap.vh"
  `include "wm_cluster.vh"

  localparam integer NC = NUM_CLUSTERS;
  localparam integer NM = wm_cl_total(CL_MEMS, NUM_CLUSTERS);
  localparam integer N72 = wm_cl_shape_count(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE_S72);
  localparam integer N128 = wm_cl_shape_count(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE_T128);
  localparam integer N32 = wm_cl_shape_count(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE_S32);
  localparam integer NR32 = wm_cl_shape_count(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE_R32);
  localparam integer NR32_PORTS = (NR32 > 0) ? NR32 : 1;
  localparam integer NIFT = (INFIELD != 0) ? NM : 1;

  // Clocks, resets and access
  input clk;
  input rst_n;
  output func_rst_n;
  input tck;
  input trst_n;
  input tms;
  input tdi;
  output tdo;
  output tdo_en;
  input [NC-1:0] wsp_wrstn;
  input [NC-1:0] wsp_selectwir;
  input [NC-1:0] wsp_shiftwr;
  input [NC-1:0] wsp_capturewr;
  input [NC-1:0] wsp_updatewr;
  input [NC-1:0] wsp_transferdr;
  input [NC-1:0] wsp_wsi;
  output [NC-1:0] wsp_wso;
  input [11:0] paddr;
  input psel;
  input penable;
  input pwrite;
  input [31:0] pwdata;
  input [3:0] pstrb;
  input [2:0] pprot;
  output [31:0] prdata;
  output pready;
  output pslverr;
  output irq;
  output [NM-1:0] test_active;

  // In-field handshake
  output [NIFT-1:0] ift_req;
  input [NIFT-1:0] ift_gnt;

  // eFuse macro
  output efuse_rd;
  output [5:0] efuse_addr;
  input [31:0] efuse_rdata;
  input efuse_ready;
  output efuse_pgm;
  output [10:0] efuse_bit;
  input efuse_busy;

  // S72 group
  input [N72-1:0] f72_me;
  input [N72-1:0] f72_we;
  input [N72*S72_AW-1:0] f72_addr;
  input [N72*S72_FDW-1:0] f72_wdata;
  output [N72*S72_FDW-1:0] f72_rdata;
  output [N72-1:0] f72_sec;
  output [N72-1:0] f72_ded;
  output [N72-1:0] m72_me;
  output [N72-1:0] m72_cken;
  output [N72-1:0] m72_we;
  output [N72*S72_AW-1:0] m72_addr;
  output [N72*S72_DW-1:0] m72_din;
  input [N72*S72_DW-1:0] m72_dout;
  output [N72*S72_SPARE_ROWS-1:0] m72_rr_valid;
  output [N72*S72_SPARE_ROWS*S72_ROW_W-1:0] m72_rr_addr;
  output [N72*S72_SPARE_COLS-1:0] m72_cr_valid;
  output [N72*S72_SPARE_COLS*IO_IDX_W-1:0] m72_cr_io;

  // T128 group
  input [N128-1:0] f128_re;
  input [N128*T128_AW-1:0] f128_raddr;
  output [N128*T128_DW-1:0] f128_rdata;
  input [N128-1:0] f128_we;
  input [N128*T128_AW-1:0] f128_waddr;
  input [N128*T128_DW-1:0] f128_wdata;
  output [N128-1:0] m128_re;
  output [N128-1:0] m128_rcken;
  output [N128*T128_AW-1:0] m128_raddr;
  input [N128*T128_DW-1:0] m128_dout;
  output [N128-1:0] m128_we;
  output [N128-1:0] m128_wcken;
  output [N128*T128_AW-1:0] m128_waddr;
  output [N128*T128_DW-1:0] m128_din;
  output [N128*T128_SPARE_ROWS-1:0] m128_rr_valid;
  output [N128*T128_SPARE_ROWS*T128_ROW_W-1:0] m128_rr_addr;
  output [N128*T128_SPARE_COLS-1:0] m128_cr_valid;
  output [N128*T128_SPARE_COLS*IO_IDX_W-1:0] m128_cr_io;

  // S32 group
  input [N32-1:0] f32_me;
  input [N32-1:0] f32_we;
  input [N32*S32_AW-1:0] f32_addr;
  input [N32*S32_DW-1:0] f32_wdata;
  output [N32*S32_DW-1:0] f32_rdata;
  output [N32-1:0] m32_me;
  output [N32-1:0] m32_cken;
  output [N32-1:0] m32_we;
  output [N32*S32_AW-1:0] m32_addr;
  output [N32*S32_DW-1:0] m32_din;
  input [N32*S32_DW-1:0] m32_dout;

  // R32 group, one unused field in a build without a ROM
  input [NR32_PORTS-1:0] fr32_me;
  input [NR32_PORTS*R32_AW-1:0] fr32_addr;
  output [NR32_PORTS*R32_DW-1:0] fr32_rdata;
  output [NR32_PORTS-1:0] mr32_me;
  output [NR32_PORTS-1:0] mr32_cken;
  output [NR32_PORTS*R32_AW-1:0] mr32_addr;
  input [NR32_PORTS*R32_DW-1:0] mr32_dout;


  wire        core_rst_n;
  wire        apb_rq_valid;
  wire        apb_rq_write;
  wire [ 9:0] apb_rq_addr;
  wire [31:0] apb_rq_wdata;
  wire        apb_rq_grant;
  wire [31:0] apb_rs_rdata;
  wire        apb_rs_err;

  // APB port
  wm_apb u_apb (
      .clk     (clk),
      .rst_n   (core_rst_n),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .rq_valid(apb_rq_valid),
      .rq_write(apb_rq_write),
      .rq_addr (apb_rq_addr),
      .rq_wdata(apb_rq_wdata),
      .rq_grant(apb_rq_grant),
      .rs_rdata(apb_rs_rdata),
      .rs_err  (apb_rs_err)
  );

  // Core
  wm_mbist_core #(
      .NUM_CLUSTERS (NUM_CLUSTERS),
      .CL_SHAPE     (CL_SHAPE),
      .CL_MEMS      (CL_MEMS),
      .CL_STAGES    (CL_STAGES),
      .ROM_SIGNATURE(ROM_SIGNATURE),
      .IDCODE       (IDCODE),
      .INFIELD      (INFIELD)
  ) u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_rst_n    (core_rst_n),
      .func_rst_n    (func_rst_n),
      .tck           (tck),
      .trst_n        (trst_n),
      .tms           (tms),
      .tdi           (tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .wsp_wrstn     (wsp_wrstn),
      .wsp_selectwir (wsp_selectwir),
      .wsp_shiftwr   (wsp_shiftwr),
      .wsp_capturewr (wsp_capturewr),
      .wsp_updatewr  (wsp_updatewr),
      .wsp_transferdr(wsp_transferdr),
      .wsp_wsi       (wsp_wsi),
      .wsp_wso       (wsp_wso),
      .apb_rq_valid  (apb_rq_valid),
      .apb_rq_write  (apb_rq_write),
      .apb_rq_addr   (apb_rq_addr),
      .apb_rq_wdata  (apb_rq_wdata),
      .apb_rq_grant  (apb_rq_grant),
      .apb_rs_rdata  (apb_rs_rdata),
      .apb_rs_err    (apb_rs_err),
      .irq           (irq),
      .test_active   (test_active),
      .ift_req       (ift_req),
      .ift_gnt       (ift_gnt),
      .efuse_rd      (efuse_rd),
      .efuse_addr    (efuse_addr),
      .efuse_rdata   (efuse_rdata),
      .efuse_ready   (efuse_ready),
      .efuse_pgm     (efuse_pgm),
      .efuse_bit     (efuse_bit),
      .efuse_busy    (efuse_busy),
      .f72_me        (f72_me),
      .f72_we        (f72_we),
      .f72_addr      (f72_addr),
      .f72_wdata     (f72_wdata),
      .f72_rdata     (f72_rdata),
      .f72_sec       (f72_sec),
      .f72_ded       (f72_ded),
      .m72_me        (m72_me),
      .m72_cken      (m72_cken),
      .m72_we        (m72_we),
      .m72_addr      (m72_addr),
      .m72_din       (m72_din),
      .m72_dout      (m72_dout),
      .m72_rr_valid  (m72_rr_valid),
      .m72_rr_addr   (m72_rr_addr),
      .m72_cr_valid  (m72_cr_valid),
      .m72_cr_io     (m72_cr_io),
      .f128_re       (f128_re),
      .f128_raddr    (f128_raddr),
      .f128_rdata    (f128_rdata),
      .f128_we       (f128_we),
      .f128_waddr    (f128_waddr),
      .f128_wdata    (f128_wdata),
      .m128_re       (m128_re),
      .m128_rcken    (m128_rcken),
      .m128_raddr    (m128_raddr),
      .m128_dout     (m128_dout),
      .m128_we       (m128_we),
      .m128_wcken    (m128_wcken),
      .m128_waddr    (m128_waddr),
      .m128_din      (m128_din),
      .m128_rr_valid (m128_rr_valid),
      .m128_rr_addr  (m128_rr_addr),
      .m128_cr_valid (m128_cr_valid),
      .m128_cr_io    (m128_cr_io),
      .f32_me        (f32_me),
      .f32_we        (f32_we),
      .f32_addr      (f32_addr),
      .f32_wdata     (f32_wdata),
      .f32_rdata     (f32_rdata),
      .m32_me        (m32_me),
      .m32_cken      (m32_cken),
      .m32_we        (m32_we),
      .m32_addr      (m32_addr),
      .m32_din       (m32_din),
      .m32_dout      (m32_dout),
      .fr32_me       (fr32_me),
      .fr32_addr     (fr32_addr),
      .fr32_rdata    (fr32_rdata),
      .mr32_me       (mr32_me),
      .mr32_cken     (mr32_cken),
      .mr32_addr     (mr32_addr),
      .mr32_dout     (mr32_dout)
  );

endmodule
