// Top-level testbench

`timescale 1ps / 1ps

module tb_top;

`include "wm_shapes.vh"
`include "wm_cluster.vh"
`include "wm_opcodes.vh"
`include "wm_regmap.vh"
`include "wm_repair.vh"
`include "rom_signature.vh"

  // Build parameters
`ifdef WM_BUILD_NOROM
  // Reduced build without its ROM cluster, so controller 3 is absent
  localparam integer NUM_CLUSTERS = 3;
  localparam [MAX_CLUSTERS*CL_SHAPE_W-1:0] CL_SHAPE = 8'h24;
  localparam [MAX_CLUSTERS*CL_MEMS_W-1:0] CL_MEMS = 20'h00421;
  localparam [MAX_CLUSTERS*CL_STAGES_W-1:0] CL_STAGES = 128'h00000000_00000000_00000003_00000001;
`elsif WM_BUILD_REDUCED
  localparam integer NUM_CLUSTERS = 4;
  localparam [MAX_CLUSTERS*CL_SHAPE_W-1:0] CL_SHAPE = 8'hE4;
  localparam [MAX_CLUSTERS*CL_MEMS_W-1:0] CL_MEMS = 20'h08421;
  localparam [MAX_CLUSTERS*CL_STAGES_W-1:0] CL_STAGES = 128'h00000002_00000000_00000003_00000001;
`else
  localparam integer NUM_CLUSTERS = 4;
  localparam [MAX_CLUSTERS*CL_SHAPE_W-1:0] CL_SHAPE = 8'h90;
  localparam [MAX_CLUSTERS*CL_MEMS_W-1:0] CL_MEMS = 20'h84108;
  localparam [MAX_CLUSTERS*CL_STAGES_W-1:0] CL_STAGES = 128'hFFAA5500_FFAA5500_0000FA50_0000FA50;
`endif
`ifdef WM_LEAN
  localparam [31:0] IDCODE = TAP_IDCODE_LEAN;
  localparam bit LEAN = 1'b1;
`else
  localparam [31:0] IDCODE = TAP_IDCODE_DEFAULT;
  localparam bit LEAN = 1'b0;
`endif

  localparam integer NC = NUM_CLUSTERS;
  localparam integer NM = wm_cl_total(CL_MEMS, NUM_CLUSTERS);
  localparam integer N72 = wm_cl_shape_count(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE_S72);
  localparam integer N128 = wm_cl_shape_count(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE_T128);
  localparam integer N32 = wm_cl_shape_count(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE_S32);
  localparam integer NR32 = wm_cl_shape_count(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, SHAPE_R32);
  localparam integer NR32_PORTS = (NR32 > 0) ? NR32 : 1;

  // Every ROM holds the test image, so each R32 field carries its signature
  localparam [2047:0] ROM_SIGNATURE = rom_signatures();

  // Clock periods in ps, tck exactly nine clk periods and offset from clk edges
  localparam integer CLK_HALF = 1111;
  localparam integer CLK_PERIOD = 2 * CLK_HALF;
  localparam integer TCK_HALF = 9 * CLK_HALF;
  localparam integer TCK_PERIOD = 2 * TCK_HALF;
  localparam integer TCK_OFFSET = 500;

  // Clocks and resets
  reg clk;
  wire tck;
  reg tck_osc;
  reg tck_run;
  bit openocd_mode;
  reg openocd_tck;
  reg rst_n;
  reg trst_n;
  reg tms;
  reg tdi;
  wire tdo;
  wire tdo_en;
  wire func_rst_n;

  // External WSPs
  reg [NC-1:0] wsp_wrstn;
  reg [NC-1:0] wsp_selectwir;
  reg [NC-1:0] wsp_shiftwr;
  reg [NC-1:0] wsp_capturewr;
  reg [NC-1:0] wsp_updatewr;
  reg [NC-1:0] wsp_transferdr;
  reg [NC-1:0] wsp_wsi;
  wire [NC-1:0] wsp_wso;

  // APB
  reg [11:0] paddr;
  reg psel;
  reg penable;
  reg pwrite;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [NM-1:0] test_active;

  // eFuse
  wire efuse_rd;
  wire [5:0] efuse_addr;
  wire [31:0] efuse_rdata;
  wire efuse_ready;
  wire efuse_pgm;
  wire [10:0] efuse_bit;
  wire efuse_busy;

  // S72 ports
  reg [N72-1:0] f72_me;
  reg [N72-1:0] f72_we;
  reg [N72*S72_AW-1:0] f72_addr;
  reg [N72*S72_FDW-1:0] f72_wdata;
  wire [N72*S72_FDW-1:0] f72_rdata;
  wire [N72-1:0] f72_sec;
  wire [N72-1:0] f72_ded;
  wire [N72-1:0] m72_me;
  wire [N72-1:0] m72_cken;
  wire [N72-1:0] m72_we;
  wire [N72*S72_AW-1:0] m72_addr;
  wire [N72*S72_DW-1:0] m72_din;
  wire [N72*S72_DW-1:0] m72_dout;
  wire [N72*S72_SPARE_ROWS-1:0] m72_rr_valid;
  wire [N72*S72_SPARE_ROWS*S72_ROW_W-1:0] m72_rr_addr;
  wire [N72*S72_SPARE_COLS-1:0] m72_cr_valid;
  wire [N72*S72_SPARE_COLS*IO_IDX_W-1:0] m72_cr_io;

  // T128 ports
  reg [N128-1:0] f128_re;
  reg [N128*T128_AW-1:0] f128_raddr;
  wire [N128*T128_DW-1:0] f128_rdata;
  reg [N128-1:0] f128_we;
  reg [N128*T128_AW-1:0] f128_waddr;
  reg [N128*T128_DW-1:0] f128_wdata;
  wire [N128-1:0] m128_re;
  wire [N128-1:0] m128_rcken;
  wire [N128*T128_AW-1:0] m128_raddr;
  wire [N128*T128_DW-1:0] m128_dout;
  wire [N128-1:0] m128_we;
  wire [N128-1:0] m128_wcken;
  wire [N128*T128_AW-1:0] m128_waddr;
  wire [N128*T128_DW-1:0] m128_din;
  wire [N128*T128_SPARE_ROWS-1:0] m128_rr_valid;
  wire [N128*T128_SPARE_ROWS*T128_ROW_W-1:0] m128_rr_addr;
  wire [N128*T128_SPARE_COLS-1:0] m128_cr_valid;
  wire [N128*T128_SPARE_COLS*IO_IDX_W-1:0] m128_cr_io;

  // S32 ports
  reg [N32-1:0] f32_me;
  reg [N32-1:0] f32_we;
  reg [N32*S32_AW-1:0] f32_addr;
  reg [N32*S32_DW-1:0] f32_wdata;
  wire [N32*S32_DW-1:0] f32_rdata;
  wire [N32-1:0] m32_me;
  wire [N32-1:0] m32_cken;
  wire [N32-1:0] m32_we;
  wire [N32*S32_AW-1:0] m32_addr;
  wire [N32*S32_DW-1:0] m32_din;
  wire [N32*S32_DW-1:0] m32_dout;

  // R32 ports, one unused field in a build without a ROM
  reg [NR32_PORTS-1:0] fr32_me;
  reg [NR32_PORTS*R32_AW-1:0] fr32_addr;
  wire [NR32_PORTS*R32_DW-1:0] fr32_rdata;
  wire [NR32_PORTS-1:0] mr32_me;
  wire [NR32_PORTS-1:0] mr32_cken;
  wire [NR32_PORTS*R32_AW-1:0] mr32_addr;
  wire [NR32_PORTS*R32_DW-1:0] mr32_dout;

  // In-field handshake. WM_INFIELD is set when the Full top has the ports, and the
  // reduced build turns the in-field test on.
`ifdef WM_INFIELD
`ifdef WM_BUILD_REDUCED
`define WM_IFT_TB
`endif
`endif
`ifdef WM_IFT_TB
  localparam integer INFIELD = 1;
`else
  localparam integer INFIELD = 0;
`endif
  localparam integer NIFT = INFIELD ? NM : 1;
  wire [NIFT-1:0] ift_req;
  wire [NIFT-1:0] ift_gnt;

  // Fault injection requests
  string fault_file;
  integer fault_mem;
  bit fault_clear;
  integer fault_request;
  integer fault_phase;
  bit fault_append;
  bit transient_armed[0:63];

  // Test bookkeeping
  string test_name;
  integer errors;
  integer watchdog_cycles;
  longint unsigned cycle;

  // Design under test
`ifdef WM_LEAN
  wm_mbist_lean #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .CL_SHAPE(CL_SHAPE),
      .CL_MEMS(CL_MEMS),
      .CL_STAGES(CL_STAGES),
      .ROM_SIGNATURE(ROM_SIGNATURE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .func_rst_n(func_rst_n),
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .wsp_wrstn(wsp_wrstn),
      .wsp_selectwir(wsp_selectwir),
      .wsp_shiftwr(wsp_shiftwr),
      .wsp_capturewr(wsp_capturewr),
      .wsp_updatewr(wsp_updatewr),
      .wsp_transferdr(wsp_transferdr),
      .wsp_wsi(wsp_wsi),
      .wsp_wso(wsp_wso),
      .irq(irq),
      .test_active(test_active),
      .f72_me(f72_me),
      .f72_we(f72_we),
      .f72_addr(f72_addr),
      .f72_wdata(f72_wdata),
      .f72_rdata(f72_rdata),
      .f72_sec(f72_sec),
      .f72_ded(f72_ded),
      .m72_me(m72_me),
      .m72_cken(m72_cken),
      .m72_we(m72_we),
      .m72_addr(m72_addr),
      .m72_din(m72_din),
      .m72_dout(m72_dout),
      .f128_re(f128_re),
      .f128_raddr(f128_raddr),
      .f128_rdata(f128_rdata),
      .f128_we(f128_we),
      .f128_waddr(f128_waddr),
      .f128_wdata(f128_wdata),
      .m128_re(m128_re),
      .m128_rcken(m128_rcken),
      .m128_raddr(m128_raddr),
      .m128_dout(m128_dout),
      .m128_we(m128_we),
      .m128_wcken(m128_wcken),
      .m128_waddr(m128_waddr),
      .m128_din(m128_din),
      .f32_me(f32_me),
      .f32_we(f32_we),
      .f32_addr(f32_addr),
      .f32_wdata(f32_wdata),
      .f32_rdata(f32_rdata),
      .m32_me(m32_me),
      .m32_cken(m32_cken),
      .m32_we(m32_we),
      .m32_addr(m32_addr),
      .m32_din(m32_din),
      .m32_dout(m32_dout),
      .fr32_me(fr32_me),
      .fr32_addr(fr32_addr),
      .fr32_rdata(fr32_rdata),
      .mr32_me(mr32_me),
      .mr32_cken(mr32_cken),
      .mr32_addr(mr32_addr),
      .mr32_dout(mr32_dout)
  );

  // No APB, eFuse or repair ports in Lean
  assign prdata = '0;
  assign pready = 1'b0;
  assign pslverr = 1'b0;
  assign m72_rr_valid = '0;
  assign m72_rr_addr = '0;
  assign m72_cr_valid = '0;
  assign m72_cr_io = '0;
  assign m128_rr_valid = '0;
  assign m128_rr_addr = '0;
  assign m128_cr_valid = '0;
  assign m128_cr_io = '0;
`else
  wm_mbist_full #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .CL_SHAPE(CL_SHAPE),
      .CL_MEMS(CL_MEMS),
      .CL_STAGES(CL_STAGES),
      .ROM_SIGNATURE(ROM_SIGNATURE),
`ifdef WM_INFIELD
      .INFIELD(INFIELD),
`endif
      .IDCODE(IDCODE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .func_rst_n(func_rst_n),
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_en(tdo_en),
      .wsp_wrstn(wsp_wrstn),
      .wsp_selectwir(wsp_selectwir),
      .wsp_shiftwr(wsp_shiftwr),
      .wsp_capturewr(wsp_capturewr),
      .wsp_updatewr(wsp_updatewr),
      .wsp_transferdr(wsp_transferdr),
      .wsp_wsi(wsp_wsi),
      .wsp_wso(wsp_wso),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .test_active(test_active),
      .efuse_rd(efuse_rd),
      .efuse_addr(efuse_addr),
      .efuse_rdata(efuse_rdata),
      .efuse_ready(efuse_ready),
      .efuse_pgm(efuse_pgm),
      .efuse_bit(efuse_bit),
      .efuse_busy(efuse_busy),
      .f72_me(f72_me),
      .f72_we(f72_we),
      .f72_addr(f72_addr),
      .f72_wdata(f72_wdata),
      .f72_rdata(f72_rdata),
      .f72_sec(f72_sec),
      .f72_ded(f72_ded),
      .m72_me(m72_me),
      .m72_cken(m72_cken),
      .m72_we(m72_we),
      .m72_addr(m72_addr),
      .m72_din(m72_din),
      .m72_dout(m72_dout),
      .m72_rr_valid(m72_rr_valid),
      .m72_rr_addr(m72_rr_addr),
      .m72_cr_valid(m72_cr_valid),
      .m72_cr_io(m72_cr_io),
      .f128_re(f128_re),
      .f128_raddr(f128_raddr),
      .f128_rdata(f128_rdata),
      .f128_we(f128_we),
      .f128_waddr(f128_waddr),
      .f128_wdata(f128_wdata),
      .m128_re(m128_re),
      .m128_rcken(m128_rcken),
      .m128_raddr(m128_raddr),
      .m128_dout(m128_dout),
      .m128_we(m128_we),
      .m128_wcken(m128_wcken),
      .m128_waddr(m128_waddr),
      .m128_din(m128_din),
      .m128_rr_valid(m128_rr_valid),
      .m128_rr_addr(m128_rr_addr),
      .m128_cr_valid(m128_cr_valid),
      .m128_cr_io(m128_cr_io),
      .f32_me(f32_me),
      .f32_we(f32_we),
      .f32_addr(f32_addr),
      .f32_wdata(f32_wdata),
      .f32_rdata(f32_rdata),
      .m32_me(m32_me),
      .m32_cken(m32_cken),
      .m32_we(m32_we),
      .m32_addr(m32_addr),
      .m32_din(m32_din),
      .m32_dout(m32_dout),
      .fr32_me(fr32_me),
      .fr32_addr(fr32_addr),
      .fr32_rdata(fr32_rdata),
      .mr32_me(mr32_me),
      .mr32_cken(mr32_cken),
      .mr32_addr(mr32_addr),
`ifdef WM_INFIELD
      .ift_req(ift_req),
      .ift_gnt(ift_gnt),
`endif
      .mr32_dout(mr32_dout)
  );
`endif

  // Macro models
  genvar k;
  generate
    for (k = 0; k < N72; k = k + 1) begin : g_s72
      wm_sram_sp #(
          .SHAPE(SHAPE_S72),
          .GLOBAL_INDEX(shape_global(SHAPE_S72, k)),
          .AW(S72_AW),
          .DW(S72_DW),
          .SPARE_ROWS(S72_SPARE_ROWS),
          .SPARE_COLS(S72_SPARE_COLS),
          .ROW_W(S72_ROW_W)
      ) u_mem (
          .clk(clk),
          .me(m72_me[k]),
          .cken(m72_cken[k]),
          .we(m72_we[k]),
          .addr(m72_addr[k*S72_AW+:S72_AW]),
          .din(m72_din[k*S72_DW+:S72_DW]),
          .re(1'b0),
          .rcken(1'b0),
          .raddr({S72_AW{1'b0}}),
          .dout(m72_dout[k*S72_DW+:S72_DW]),
          .rr_valid(m72_rr_valid[k*S72_SPARE_ROWS+:S72_SPARE_ROWS]),
          .rr_addr(m72_rr_addr[k*S72_SPARE_ROWS*S72_ROW_W+:S72_SPARE_ROWS*S72_ROW_W]),
          .cr_valid(m72_cr_valid[k*S72_SPARE_COLS+:S72_SPARE_COLS]),
          .cr_io(m72_cr_io[k*S72_SPARE_COLS*IO_IDX_W+:S72_SPARE_COLS*IO_IDX_W])
      );

      always @(fault_request)
        if (fault_mem == shape_global(SHAPE_S72, k)) u_mem.load_faults(fault_file, fault_clear, fault_phase, fault_append);
      always @(negedge test_active[shape_global(SHAPE_S72, k)])
        if (transient_armed[shape_global(SHAPE_S72, k)]) u_mem.drop_faults();
    end

    for (k = 0; k < N128; k = k + 1) begin : g_t128
      wm_sram_tp #(
          .GLOBAL_INDEX(shape_global(SHAPE_T128, k))
      ) u_mem (
          .clk(clk),
          .re(m128_re[k]),
          .rcken(m128_rcken[k]),
          .raddr(m128_raddr[k*T128_AW+:T128_AW]),
          .dout(m128_dout[k*T128_DW+:T128_DW]),
          .we(m128_we[k]),
          .wcken(m128_wcken[k]),
          .waddr(m128_waddr[k*T128_AW+:T128_AW]),
          .din(m128_din[k*T128_DW+:T128_DW]),
          .rr_valid(m128_rr_valid[k*T128_SPARE_ROWS+:T128_SPARE_ROWS]),
          .rr_addr(m128_rr_addr[k*T128_SPARE_ROWS*T128_ROW_W+:T128_SPARE_ROWS*T128_ROW_W]),
          .cr_valid(m128_cr_valid[k*T128_SPARE_COLS+:T128_SPARE_COLS]),
          .cr_io(m128_cr_io[k*T128_SPARE_COLS*IO_IDX_W+:T128_SPARE_COLS*IO_IDX_W])
      );

      always @(fault_request)
        if (fault_mem == shape_global(SHAPE_T128, k)) u_mem.load_faults(fault_file, fault_clear, fault_phase, fault_append);
      always @(negedge test_active[shape_global(SHAPE_T128, k)])
        if (transient_armed[shape_global(SHAPE_T128, k)]) u_mem.drop_faults();
    end

    // S32 has no spares, its repair ports are tied off
    for (k = 0; k < N32; k = k + 1) begin : g_s32
      wm_sram_sp #(
          .SHAPE(SHAPE_S32),
          .GLOBAL_INDEX(shape_global(SHAPE_S32, k)),
          .AW(S32_AW),
          .DW(S32_DW),
          .SPARE_ROWS(0),
          .SPARE_COLS(0),
          .ROW_W(6)
      ) u_mem (
          .clk(clk),
          .me(m32_me[k]),
          .cken(m32_cken[k]),
          .we(m32_we[k]),
          .addr(m32_addr[k*S32_AW+:S32_AW]),
          .din(m32_din[k*S32_DW+:S32_DW]),
          .re(1'b0),
          .rcken(1'b0),
          .raddr({S32_AW{1'b0}}),
          .dout(m32_dout[k*S32_DW+:S32_DW]),
          .rr_valid(1'b0),
          .rr_addr(6'd0),
          .cr_valid(1'b0),
          .cr_io(7'd0)
      );

      always @(fault_request)
        if (fault_mem == shape_global(SHAPE_S32, k)) u_mem.load_faults(fault_file, fault_clear, fault_phase, fault_append);
      always @(negedge test_active[shape_global(SHAPE_S32, k)])
        if (transient_armed[shape_global(SHAPE_S32, k)]) u_mem.drop_faults();
    end

    // ROMs load the test image, a build without one leaves its unused field at 0
    for (k = 0; k < NR32; k = k + 1) begin : g_r32
      wm_rom_model #(
          .GLOBAL_INDEX(shape_global(SHAPE_R32, k)),
          .AW(R32_AW),
          .DW(R32_DW),
          .CB(R32_CB),
          .IMAGE("dv/tests/cases/rom_image.hex")
      ) u_mem (
          .clk(clk),
          .me(mr32_me[k]),
          .cken(mr32_cken[k]),
          .addr(mr32_addr[k*R32_AW+:R32_AW]),
          .dout(mr32_dout[k*R32_DW+:R32_DW])
      );
    end
    if (NR32 == 0) begin : g_no_r32
      assign mr32_dout = '0;
    end
  endgenerate

  // Stand-alone macro models for the check against the model's memory vectors
  reg [2:0] vec_me;
  reg [2:0] vec_we;
  reg [MAX_AW-1:0] vec_addr;
  reg [MAX_DW-1:0] vec_din;
  wire [S72_DW-1:0] vec_dout72;
  wire [T128_DW-1:0] vec_dout128;
  wire [S32_DW-1:0] vec_dout32;

  wm_sram_sp #(
      .SHAPE(SHAPE_S72),
      .AW(S72_AW),
      .DW(S72_DW),
      .SPARE_ROWS(S72_SPARE_ROWS),
      .SPARE_COLS(S72_SPARE_COLS),
      .ROW_W(S72_ROW_W)
  ) u_vec72 (
      .clk(clk),
      .me(vec_me[0]),
      .cken(vec_me[0]),
      .we(vec_we[0]),
      .addr(vec_addr[S72_AW-1:0]),
      .din(vec_din[S72_DW-1:0]),
      .re(1'b0),
      .rcken(1'b0),
      .raddr({S72_AW{1'b0}}),
      .dout(vec_dout72),
      .rr_valid(2'b00),
      .rr_addr(18'd0),
      .cr_valid(2'b00),
      .cr_io(14'd0)
  );

  wm_sram_tp u_vec128 (
      .clk(clk),
      .re(vec_me[1] & ~vec_we[1]),
      .rcken(vec_me[1] & ~vec_we[1]),
      .raddr(vec_addr[T128_AW-1:0]),
      .dout(vec_dout128),
      .we(vec_me[1] & vec_we[1]),
      .wcken(vec_me[1] & vec_we[1]),
      .waddr(vec_addr[T128_AW-1:0]),
      .din(vec_din[T128_DW-1:0]),
      .rr_valid(1'b0),
      .rr_addr(8'd0),
      .cr_valid(2'b00),
      .cr_io(14'd0)
  );

  wm_sram_sp #(
      .SHAPE(SHAPE_S32),
      .AW(S32_AW),
      .DW(S32_DW),
      .SPARE_ROWS(0),
      .SPARE_COLS(0),
      .ROW_W(6)
  ) u_vec32 (
      .clk(clk),
      .me(vec_me[2]),
      .cken(vec_me[2]),
      .we(vec_we[2]),
      .addr(vec_addr[S32_AW-1:0]),
      .din(vec_din[S32_DW-1:0]),
      .re(1'b0),
      .rcken(1'b0),
      .raddr({S32_AW{1'b0}}),
      .dout(vec_dout32),
      .rr_valid(1'b0),
      .rr_addr(6'd0),
      .cr_valid(1'b0),
      .cr_io(7'd0)
  );

  // eFuse macro model
`ifndef WM_LEAN
  wm_efuse_model u_efuse (
      .clk(clk),
      .rd(efuse_rd),
      .addr(efuse_addr),
      .rdata(efuse_rdata),
      .ready(efuse_ready),
      .pgm(efuse_pgm),
      .bit_addr(efuse_bit),
      .busy(efuse_busy)
  );
`endif

  // Functional outputs away from their safe value, by global index
  wire [NM-1:0] func_unsafe;
  generate
    for (k = 0; k < N72; k = k + 1) begin : g_unsafe72
      assign func_unsafe[shape_global(SHAPE_S72, k)] = |f72_rdata[k*S72_FDW+:S72_FDW] | f72_sec[k] | f72_ded[k];
    end
    for (k = 0; k < N128; k = k + 1) begin : g_unsafe128
      assign func_unsafe[shape_global(SHAPE_T128, k)] = |f128_rdata[k*T128_DW+:T128_DW];
    end
    for (k = 0; k < N32; k = k + 1) begin : g_unsafe32
      assign func_unsafe[shape_global(SHAPE_S32, k)] = |f32_rdata[k*S32_DW+:S32_DW];
    end
    for (k = 0; k < NR32; k = k + 1) begin : g_unsafe_r32
      assign func_unsafe[shape_global(SHAPE_R32, k)] = |fr32_rdata[k*R32_DW+:R32_DW];
    end
  endgenerate

  // Functional requests and macro enables, by global index
  wire [NM-1:0] func_access;
  wire [NM-1:0] macro_active;
  generate
    for (k = 0; k < N72; k = k + 1) begin : g_req72
      assign func_access[shape_global(SHAPE_S72, k)] = f72_me[k];
      assign macro_active[shape_global(SHAPE_S72, k)] = m72_me[k] & m72_cken[k];
    end
    for (k = 0; k < N128; k = k + 1) begin : g_req128
      assign func_access[shape_global(SHAPE_T128, k)] = f128_re[k] | f128_we[k];
      assign macro_active[shape_global(SHAPE_T128, k)] = (m128_re[k] & m128_rcken[k]) | (m128_we[k] & m128_wcken[k]);
    end
    for (k = 0; k < N32; k = k + 1) begin : g_req32
      assign func_access[shape_global(SHAPE_S32, k)] = f32_me[k];
      assign macro_active[shape_global(SHAPE_S32, k)] = m32_me[k] & m32_cken[k];
    end
    for (k = 0; k < NR32; k = k + 1) begin : g_req_r32
      assign func_access[shape_global(SHAPE_R32, k)] = fr32_me[k];
      assign macro_active[shape_global(SHAPE_R32, k)] = mr32_me[k] & mr32_cken[k];
    end
  endgenerate

  // System side of the in-field handshake
`ifdef WM_IFT_TB
  wm_ift_system #(
      .NM(NM)
  ) u_ift (
      .clk(clk),
      .rst_n(rst_n),
      .func_rst_n(func_rst_n),
      .ift_req(ift_req),
      .ift_gnt(ift_gnt),
      .test_active(test_active),
      .func_request(func_access),
      .test_op(macro_active & test_active)
  );
`else
  assign ift_gnt = '0;
`endif

  // Port checks
  wm_port_checks #(
      .NM(NM)
  ) u_checks (
      .clk(clk),
      .rst_n(rst_n),
      .test_active(test_active),
      .func_unsafe(func_unsafe)
  );

  // Clock generators
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // tck stops low while tck_run is low; OpenOCD drives it in its own test
  initial begin
    tck_osc = 1'b0;
    #(TCK_OFFSET);
    forever begin
      #(TCK_HALF);
      if (tck_run || tck_osc) tck_osc = ~tck_osc;
    end
  end

  assign tck = openocd_mode ? openocd_tck : tck_osc;

  // clk cycles since the start
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Memory map helpers
  function automatic integer shape_global(input integer shape, input integer index);
    integer c;
    integer seen;
    integer first;
    begin
      shape_global = -1;
      seen = 0;
      first = 0;
      for (c = 0; c < MAX_CLUSTERS; c = c + 1) begin
        if (c < NUM_CLUSTERS) begin
          if (wm_cl_shape(CL_SHAPE, c) == shape && shape_global < 0 && index < seen + wm_cl_mems(CL_MEMS, c))
            shape_global = first + index - seen;
          if (wm_cl_shape(CL_SHAPE, c) == shape) seen = seen + wm_cl_mems(CL_MEMS, c);
          first = first + wm_cl_mems(CL_MEMS, c);
        end
      end
    end
  endfunction

  // Signature vector of the top parameter, the image's signature in every R32 field
  function automatic [2047:0] rom_signatures();
    integer k;
    begin
      rom_signatures = '0;
      for (k = 0; k < NR32; k = k + 1)
        rom_signatures[32*shape_global(SHAPE_R32, k)+:32] = `WM_ROM_IMAGE_SIGNATURE;
    end
  endfunction

  function automatic integer mem_cluster(input integer g);
    integer c;
    begin
      mem_cluster = 0;
      for (c = 0; c < NUM_CLUSTERS; c = c + 1)
        if (g >= wm_cl_first(CL_MEMS, c)) mem_cluster = c;
    end
  endfunction

  function automatic integer mem_shape(input integer g);
    mem_shape = wm_cl_shape(CL_SHAPE, mem_cluster(g));
  endfunction

  // Index of a memory among the memories of its shape
  function automatic integer mem_local(input integer g);
    integer c;
    begin
      c = mem_cluster(g);
      mem_local = wm_cl_shape_first(CL_SHAPE, CL_MEMS, NUM_CLUSTERS, mem_shape(g), c) + g - wm_cl_first(CL_MEMS, c);
    end
  endfunction

  // Cells of a cluster's WBR segment, and its length
  function automatic integer cluster_cells(input integer c);
    cluster_cells = wm_cl_mems(CL_MEMS, c) * wm_shape_ports(wm_cl_shape(CL_SHAPE, c));
  endfunction

  function automatic integer wbr_length(input integer c);
    wbr_length = 2 * cluster_cells(c) + (wm_cl_shape(CL_SHAPE, c) == SHAPE_S72 ? INTEST_W : 0);
  endfunction

  // Load the fault lines of memory g from a scenario file; the memory starts afresh
  task automatic mem_load_faults(input integer g, input string file);
    fault_file = file;
    fault_mem = g;
    fault_clear = 1'b0;
    fault_request = fault_request + 1;
    #1;
  endtask

  // Add the fault lines of one phase of memory g; the stored cells stay
  task automatic mem_add_faults(input integer g, input string file, input integer phase);
    fault_file = file;
    fault_mem = g;
    fault_clear = 1'b0;
    fault_phase = -phase;
    fault_append = 1'b1;
    fault_request = fault_request + 1;
    #1;
    fault_append = 1'b0;
    fault_phase = 1 << 30;
  endtask

  task automatic mem_clear_faults(input integer g);
    fault_file = "";
    fault_mem = g;
    fault_clear = 1'b1;
    fault_request = fault_request + 1;
    #1;
  endtask

  task automatic mem_clear_all_faults();
    integer g;
    for (g = 0; g < NM; g = g + 1) mem_clear_faults(g);
  endtask

  // Reporting
  task automatic note(input string msg);
    $display("[%0t] %s: %s", $time, test_name, msg);
  endtask

  task automatic fail(input string msg);
    errors = errors + 1;
    $display("[%0t] %s: ERROR: %s", $time, test_name, msg);
  endtask

  task automatic check_eq(input string what, input logic [127:0] seen, input logic [127:0] expected);
    if (seen !== expected) fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endtask

  task automatic finish_test();
    integer total;
`ifdef WM_LEAN
    total = errors + u_checks.errors + rom_errors();
`else
    total = errors + u_checks.errors + u_efuse.errors + rom_errors();
`endif
`ifdef WM_IFT_TB
    total = total + u_ift.u_checker.errors;
`endif
    if (total == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s with %0d errors", test_name, total);
    $finish;
  endtask

  // Reset tasks
  task automatic clk_wait(input integer n);
    repeat (n) @(posedge clk);
  endtask

  task automatic tck_wait(input integer n);
    repeat (n) @(posedge tck);
  endtask

  // Assert every reset, then release them with the core last
  task automatic reset_all();
    rst_n = 1'b0;
    trst_n = 1'b0;
    wsp_wrstn = '0;
    tck_wait(2);
    clk_wait(4);
    trst_n = 1'b1;
    wsp_wrstn = '1;
    tck_wait(1);
    @(negedge clk);
    rst_n = 1'b1;
    jtag_idle(1);
    wait_core_ready();
  endtask

  // Wait for the first cycle after power-on repair
  task automatic wait_core_ready();
    integer n;
    n = 0;
    while (func_rst_n !== 1'b1 && n < 1000) begin
      @(posedge clk);
      n = n + 1;
    end
    if (func_rst_n !== 1'b1) fail("func_rst_n not released within 1000 cycles of rst_n release");
    @(negedge clk);
  endtask

  task automatic core_reset(input integer cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clk_wait(cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Pulse trst_n, then move the TAP to Run-Test/Idle
  task automatic tap_reset();
    @(negedge tck);
    trst_n = 1'b0;
    @(negedge tck);
    trst_n = 1'b1;
    jtag_idle(1);
  endtask

  task automatic wsp_reset(input integer c);
    @(negedge tck);
    wsp_wrstn[c] = 1'b0;
    @(negedge tck);
    wsp_wrstn[c] = 1'b1;
  endtask

  // Macro enable monitor. Update edges are recorded by the BFMs.
  time update_time;
  integer update_change_count;
  time enable_change_time;
  integer enable_change_count;
  bit enable_monitor;
  time last_clk_rise;
  time last_rst_change;

  initial begin
    update_time = 0;
    update_change_count = 0;
    enable_change_time = 0;
    enable_change_count = 0;
    enable_monitor = 1'b0;
  end

  always @(posedge clk) last_clk_rise = $time;
  always @(rst_n) last_rst_change = $time;

  // Count changes at distinct times; held enables change only on a rising clk edge
  always @(m72_me or m72_cken or m128_re or m128_rcken or m128_we or m128_wcken or m32_me or m32_cken or mr32_me or
           mr32_cken) begin
    if ($time != enable_change_time) enable_change_count = enable_change_count + 1;
    enable_change_time = $time;
    if (enable_monitor && rst_n === 1'b1 && $time != last_clk_rise && $time != last_rst_change)
      fail($sformatf("macro enable changed away from a rising clk edge: m72_me %b m72_cken %b m128_re %b m128_we %b m32_me %b m32_cken %b mr32_me %b mr32_cken %b",
                     m72_me, m72_cken, m128_re, m128_we, m32_me, m32_cken, mr32_me, mr32_cken));
  end

  task automatic mark_update();
    update_time = $time;
    update_change_count = enable_change_count;
  endtask

  // TDO changes only at a falling tck edge
  time last_tck_fall;
  time last_trst_change;
  always @(negedge tck) last_tck_fall = $time;
  always @(trst_n) last_trst_change = $time;
  always @(tdo)
    if (trst_n === 1'b1 && $time != last_tck_fall && $time != last_trst_change)
      fail("tdo changed away from a falling tck edge");

  // Functional port drivers

  // Write one word through the functional port of memory g
  task automatic func_write(input integer g, input [MAX_AW-1:0] addr, input [MAX_DW-1:0] data);
    integer k;
    k = mem_local(g);
    @(negedge clk);
    case (mem_shape(g))
      SHAPE_S72: begin
        f72_me[k] = 1'b1;
        f72_we[k] = 1'b1;
        f72_addr[k*S72_AW+:S72_AW] = addr[S72_AW-1:0];
        f72_wdata[k*S72_FDW+:S72_FDW] = data[S72_FDW-1:0];
      end
      SHAPE_T128: begin
        f128_we[k] = 1'b1;
        f128_waddr[k*T128_AW+:T128_AW] = addr[T128_AW-1:0];
        f128_wdata[k*T128_DW+:T128_DW] = data[T128_DW-1:0];
      end
      SHAPE_R32: fail($sformatf("functional write to ROM %0d, which has no write port", g));
      default: begin
        f32_me[k] = 1'b1;
        f32_we[k] = 1'b1;
        f32_addr[k*S32_AW+:S32_AW] = addr[S32_AW-1:0];
        f32_wdata[k*S32_DW+:S32_DW] = data[S32_DW-1:0];
      end
    endcase
    @(negedge clk);
    func_idle(g);
  endtask

  // Read one word; data is sampled in the cycle after the request
  task automatic func_read(input integer g, input [MAX_AW-1:0] addr, output [MAX_DW-1:0] data, output bit sec,
                           output bit ded);
    integer k;
    k = mem_local(g);
    @(negedge clk);
    case (mem_shape(g))
      SHAPE_S72: begin
        f72_me[k] = 1'b1;
        f72_we[k] = 1'b0;
        f72_addr[k*S72_AW+:S72_AW] = addr[S72_AW-1:0];
      end
      SHAPE_T128: begin
        f128_re[k] = 1'b1;
        f128_raddr[k*T128_AW+:T128_AW] = addr[T128_AW-1:0];
      end
      SHAPE_R32: begin
        fr32_me[k] = 1'b1;
        fr32_addr[k*R32_AW+:R32_AW] = addr[R32_AW-1:0];
      end
      default: begin
        f32_me[k] = 1'b1;
        f32_we[k] = 1'b0;
        f32_addr[k*S32_AW+:S32_AW] = addr[S32_AW-1:0];
      end
    endcase
    @(negedge clk);
    func_idle(g);
    data = '0;
    sec = 1'b0;
    ded = 1'b0;
    case (mem_shape(g))
      SHAPE_S72: begin
        data[S72_FDW-1:0] = f72_rdata[k*S72_FDW+:S72_FDW];
        sec = f72_sec[k];
        ded = f72_ded[k];
      end
      SHAPE_T128: data[T128_DW-1:0] = f128_rdata[k*T128_DW+:T128_DW];
      SHAPE_R32: data[R32_DW-1:0] = fr32_rdata[k*R32_DW+:R32_DW];
      default: data[S32_DW-1:0] = f32_rdata[k*S32_DW+:S32_DW];
    endcase
  endtask

  // Read and write one T128 address in the same cycle
  task automatic func_t128_read_write(input integer g, input [MAX_AW-1:0] addr, input [MAX_DW-1:0] wdata,
                                      output [MAX_DW-1:0] rdata);
    integer k;
    k = mem_local(g);
    @(negedge clk);
    f128_re[k] = 1'b1;
    f128_raddr[k*T128_AW+:T128_AW] = addr[T128_AW-1:0];
    f128_we[k] = 1'b1;
    f128_waddr[k*T128_AW+:T128_AW] = addr[T128_AW-1:0];
    f128_wdata[k*T128_DW+:T128_DW] = wdata[T128_DW-1:0];
    @(negedge clk);
    func_idle(g);
    rdata = '0;
    rdata[T128_DW-1:0] = f128_rdata[k*T128_DW+:T128_DW];
  endtask

  task automatic func_idle(input integer g);
    integer k;
    k = mem_local(g);
    case (mem_shape(g))
      SHAPE_S72: begin
        f72_me[k] = 1'b0;
        f72_we[k] = 1'b0;
      end
      SHAPE_T128: begin
        f128_re[k] = 1'b0;
        f128_we[k] = 1'b0;
      end
      SHAPE_R32: fr32_me[k] = 1'b0;
      default: begin
        f32_me[k] = 1'b0;
        f32_we[k] = 1'b0;
      end
    endcase
  endtask

  // ROM helpers for the first ROM of the build

  // Start functional reads of the first ROM at the next falling clk edge. A read is
  // requested every cycle until rom_read_stop, rom_read_next changes the address, and the
  // data of an address appears on fr32_rdata one cycle after it.
  task automatic rom_read_start(input [R32_AW-1:0] addr);
    if (NR32 == 0) begin
      fail("no ROM in this build");
      return;
    end
    @(negedge clk);
    fr32_me[0] = 1'b1;
    fr32_addr[R32_AW-1:0] = addr;
  endtask

  task automatic rom_read_next(input [R32_AW-1:0] addr);
    @(negedge clk);
    fr32_addr[R32_AW-1:0] = addr;
  endtask

  task automatic rom_read_stop();
    @(negedge clk);
    fr32_me[0] = 1'b0;
  endtask

  // Fault injection on the first ROM, kinds named as in the reference model (CELL, IO,
  // WORDLINE, DECMAP, DECAND, DECOR, DECNONE)
  task automatic rom_inject(input string kind, input integer address, input integer bit_index, input integer value,
                            input integer other);
`ifdef WM_BUILD_REDUCED
    g_r32[0].u_mem.inject_line($sformatf("rfault %s %h %0d %0d %h", kind, address, bit_index, value, other));
`else
    fail("no ROM in this build");
`endif
  endtask

  task automatic rom_clear_faults();
`ifdef WM_BUILD_REDUCED
    g_r32[0].u_mem.clear_faults();
`else
    fail("no ROM in this build");
`endif
  endtask

  // Errors counted by the ROM models
  function automatic integer rom_errors();
    rom_errors = 0;
`ifdef WM_BUILD_REDUCED
    rom_errors = g_r32[0].u_mem.errors;
`endif
  endfunction

  // Bus-functional models
`include "wm_bfm_jtag.svh"
`include "wm_bfm_wsp.svh"
`include "wm_bfm_apb.svh"

  // Tests. Each file defines a dispatcher task run_*_test(name, found) that runs
  // the named test and sets found, or leaves found clear for another file.
`include "tests_access.svh"
`include "tests_bist.svh"
`ifndef WM_LEAN
`include "tests_repair.svh"
`include "tests_reset.svh"
`endif
`include "tests_cover.svh"
`include "tests_regmap.svh"
`include "tests_corner.svh"
`include "tests_isolation.svh"
`include "tests_drain.svh"
`include "tests_rom.svh"
`include "tests_rom_iso.svh"
`include "tests_infield.svh"

  // Idle inputs
  initial begin
    tck_run = 1'b1;
    openocd_mode = 1'b0;
    openocd_tck = 1'b0;
    rst_n = 1'b1;
    trst_n = 1'b1;
    tms = 1'b1;
    tdi = 1'b0;
    wsp_wrstn = '1;
    wsp_selectwir = '0;
    wsp_shiftwr = '0;
    wsp_capturewr = '0;
    wsp_updatewr = '0;
    wsp_transferdr = '0;
    wsp_wsi = '0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = 4'hF;
    pprot = 3'd0;
    f72_me = '0;
    f72_we = '0;
    f72_addr = '0;
    f72_wdata = '0;
    f128_re = '0;
    f128_raddr = '0;
    f128_we = '0;
    f128_waddr = '0;
    f128_wdata = '0;
    f32_me = '0;
    f32_we = '0;
    f32_addr = '0;
    f32_wdata = '0;
    fr32_me = '0;
    fr32_addr = '0;
    vec_me = '0;
    vec_we = '0;
    vec_addr = '0;
    vec_din = '0;
    fault_request = 0;
    fault_phase = 1 << 30;
    fault_append = 1'b0;
    for (int g = 0; g < 64; g = g + 1) transient_armed[g] = 1'b0;
    fault_mem = -1;
    fault_clear = 1'b0;
    errors = 0;

    // Assert the resets with a falling edge, before the first clock edge
    #1;
    rst_n = 1'b0;
    trst_n = 1'b0;
    wsp_wrstn = '0;
  end

  // Watchdog
  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;

    // Sleep to the last clk cycle instead of waking at every edge. clk runs free from time 0,
    // so its rising edge after this delay is exactly the edge that ends cycle watchdog_cycles.
    #(longint'(watchdog_cycles - 1) * CLK_PERIOD);
    @(posedge clk);
    $display("[%0t] %s: ERROR: watchdog expired after %0d clk cycles", $time, test_name, watchdog_cycles);
    $display("TEST FAILED: %s (watchdog)", test_name);
    $finish;
  end

  // Test dispatcher. The scenario, abort and functional, user program, Lean,
  // corner-case, isolation and drain tests each run in a process of their own. Verilator
  // compiles each process into one function, and one function holding every
  // test takes many minutes to compile.
  bit bist_request = 1'b0;
  bit bist_finished = 1'b0;
  bit bist_found;
  bit func_request = 1'b0;
  bit func_finished = 1'b0;
  bit func_found;
  bit program_request = 1'b0;
  bit program_finished = 1'b0;
  bit program_found;
  bit lean_request = 1'b0;
  bit lean_finished = 1'b0;
  bit lean_found;
  bit corner_request = 1'b0;
  bit corner_finished = 1'b0;
  bit corner_found;
  bit isolation_request = 1'b0;
  bit isolation_finished = 1'b0;
  bit isolation_found;
  bit drain_request = 1'b0;
  bit drain_finished = 1'b0;
  bit drain_found;
  bit rom_request = 1'b0;
  bit rom_finished = 1'b0;
  bit rom_found;
  bit rom_iso_request = 1'b0;
  bit rom_iso_finished = 1'b0;
  bit rom_iso_found;
  bit infield_request = 1'b0;
  bit infield_finished = 1'b0;
  bit infield_found;

  initial begin : bist_runner
    wait (bist_request);
    run_bist_test(test_name, bist_found);
    bist_finished = 1'b1;
  end

  initial begin : func_runner
    wait (func_request);
    run_func_test(test_name, func_found);
    func_finished = 1'b1;
  end

  initial begin : program_runner
    wait (program_request);
    run_program_test(test_name, program_found);
    program_finished = 1'b1;
  end

  initial begin : lean_runner
    wait (lean_request);
    run_lean_test(test_name, lean_found);
    lean_finished = 1'b1;
  end

  initial begin : corner_runner
    wait (corner_request);
    run_corner_test(test_name, corner_found);
    corner_finished = 1'b1;
  end

  initial begin : isolation_runner
    wait (isolation_request);
    run_isolation_test(test_name, isolation_found);
    isolation_finished = 1'b1;
  end

  initial begin : drain_runner
    wait (drain_request);
    run_drain_test(test_name, drain_found);
    drain_finished = 1'b1;
  end

  initial begin : rom_runner
    wait (rom_request);
    run_rom_test(test_name, rom_found);
    rom_finished = 1'b1;
  end

  initial begin : rom_iso_runner
    wait (rom_iso_request);
    run_rom_iso_test(test_name, rom_iso_found);
    rom_iso_finished = 1'b1;
  end

  initial begin : infield_runner
    wait (infield_request);
    run_infield_test(test_name, infield_found);
    infield_finished = 1'b1;
  end

  initial begin : dispatcher
    bit found;
    if (!$value$plusargs("TEST=%s", test_name) && !$value$plusargs("test=%s", test_name)) test_name = "";
    #2;
    $display("[%0t] %s: start, %0d clusters, %0d memories", $time, test_name, NC, NM);
    reset_all();
    found = 1'b0;
    run_access_test(test_name, found);
    if (!found) run_cover_test(test_name, found);
    if (!found) run_regmap_test(test_name, found);
    if (!found) begin
      bist_request = 1'b1;
      wait (bist_finished);
      found = bist_found;
    end
    if (!found) begin
      func_request = 1'b1;
      wait (func_finished);
      found = func_found;
    end
    if (!found) begin
      program_request = 1'b1;
      wait (program_finished);
      found = program_found;
    end
    if (!found) begin
      lean_request = 1'b1;
      wait (lean_finished);
      found = lean_found;
    end
    if (!found) begin
      corner_request = 1'b1;
      wait (corner_finished);
      found = corner_found;
    end
    if (!found) begin
      isolation_request = 1'b1;
      wait (isolation_finished);
      found = isolation_found;
    end
    if (!found) begin
      drain_request = 1'b1;
      wait (drain_finished);
      found = drain_found;
    end
    if (!found) begin
      rom_request = 1'b1;
      wait (rom_finished);
      found = rom_found;
    end
    if (!found) begin
      rom_iso_request = 1'b1;
      wait (rom_iso_finished);
      found = rom_iso_found;
    end
    if (!found) begin
      infield_request = 1'b1;
      wait (infield_finished);
      found = infield_found;
    end
    if (!found) fail($sformatf("unknown test '%s'", test_name));
    finish_test();
  end

endmodule
