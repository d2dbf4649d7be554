// Resets in the phases of fuse programming and of the power-on load

// Programming phase as the eFuse port and test_active show it, the bins of cg_prog_reset
string port_phase;
bit port_phase_armed;
bit port_pgm_before;
bit port_active_before;

initial begin
  port_phase = "none";
  port_phase_armed = 1'b0;
end

always @(negedge clk) begin : program_phase_watch
  if (!port_phase_armed || rst_n !== 1'b1) port_phase = "none";
  else begin
    if (port_phase == "none") port_phase = "decode";
    if (efuse_pgm === 1'b1 && !port_pgm_before) port_phase = (port_phase == "verify" || port_phase == "commit") ? "commit" : "blow";
    else if (efuse_rd === 1'b1 && port_phase == "blow") port_phase = "verify";
    else if (|test_active && !port_active_before) begin
      if (port_phase == "decode") port_phase = "segment";
      else if (port_phase == "commit") port_phase = "clear";
    end
  end
  port_pgm_before = efuse_pgm === 1'b1;
  port_active_before = |test_active;
end

// Power-on load phase at the eFuse port, the bins of cg_load_reset
// The apply bin is read from the fuse controller's chain request, because the repair ports
// also move in the first cycles after reset, before any record has been read.
integer load_reads_base;
longint load_last_ready;

always @(negedge clk) if (efuse_ready === 1'b1) load_last_ready = cycle;

// A read lasts from its request to the cycle after its data.
// Test efuse_ready itself as well, because a task that wakes at the same falling edge can
// run before the watcher above has recorded the data cycle.
function automatic bit load_read_busy();
  load_read_busy = u_efuse.read_count > 0 || efuse_ready === 1'b1 || cycle - load_last_ready < 2;
endfunction

function automatic string load_bin();
  if (func_rst_n === 1'b1) load_bin = "none";
  else if (|u_dut.u_core.fc_ch_req) load_bin = "apply";
  else if (u_efuse.reads == load_reads_base) load_bin = "wait_read";
  else if (load_read_busy()) load_bin = "read";
  else if (u_efuse.reads - load_reads_base >= FUSE_WORDS) load_bin = "after_reads";
  else load_bin = "between_reads";
endfunction

// Count func_rst_n edges, which must come only from rst_n and the end of a load
integer func_falls = 0;
integer func_rises = 0;

always @(negedge func_rst_n) func_falls = func_falls + 1;
always @(posedge func_rst_n) func_rises = func_rises + 1;

// Outputs that rst_n holds at their reset values
task automatic check_core_in_reset(input string when);
  logic [SPARE_FIELDS*16-1:0] fields;
  check_eq($sformatf("func_rst_n %s", when), func_rst_n, 1'b0);
  check_eq($sformatf("pready %s", when), pready, 1'b0);
  check_eq($sformatf("test_active %s", when), test_active, '0);
  check_eq($sformatf("efuse_pgm %s", when), efuse_pgm, 1'b0);
  check_eq($sformatf("efuse_rd %s", when), efuse_rd, 1'b0);
  check_eq($sformatf("irq %s", when), irq, 1'b0);
  for (int g = 0; g < NM; g = g + 1) begin
    fields = port_fields(g);
    for (int s = 0; s < SPARE_FIELDS; s = s + 1)
      if (fields[16*s+RDATA_VALID_BIT] !== 1'b0) fail($sformatf("repair port %0d of memory %0d valid %s", s, g, when));
  end
endtask

// Assert one reset at a clk falling edge, so it lands in the phase just reached.
// trst_n and WRSTN are released at the falling tck edge after a rising one,
// because the bound checkers see a reset only at a rising tck edge.
task automatic assert_reset_now(input string kind, input integer c);
  case (kind)
    "rst": begin
      rst_n = 1'b0;
      clk_wait(2);
      @(negedge clk);
      check_core_in_reset("two cycles into rst_n");
      clk_wait(2);
      @(negedge clk);
      rst_n = 1'b1;
    end
    "trst": begin
      trst_n = 1'b0;
      @(posedge tck);
      @(negedge tck);
      trst_n = 1'b1;
    end
    default: begin
      wsp_wrstn[c] = 1'b0;
      @(posedge tck);
      @(negedge tck);
      wsp_wrstn[c] = 1'b1;
    end
  endcase
endtask

// Access in the domain that was reset, right after its reset
task automatic access_after_reset(input string kind, input integer c, input string when);
  logic [JTAG_MAX-1:0] out;
  logic [WIR_W-1:0] captured;
  logic [31:0] data;
  bit error;
  case (kind)
    "rst": begin
      apb_read({REG_ID, 2'b00}, data, error);
      check_eq($sformatf("PSLVERR of an ID read right after rst_n %s", when), error, 1'b0);
      check_eq($sformatf("ID read right after rst_n %s", when), data, REG_ID_VALUE);
      note($sformatf("APB read of ID right after rst_n done at cycle %0d, func_rst_n %0d", cycle, func_rst_n));
    end
    "trst": begin
      jtag_reset_tms();
      jtag_dr(32, '0, out);
      check_eq($sformatf("IDCODE right after trst_n %s", when), out[31:0], IDCODE);
      note($sformatf("IDCODE through the TAP done at cycle %0d, func_rst_n %0d", cycle, func_rst_n));
    end
    default: begin
      wsp_wir(c, WIR_REGACC, captured);
      check_eq($sformatf("WIR of cluster %0d captured right after WRSTN %s", c, when), captured, WIR_BYPASS);
      wdr_access(PATH_WSP, c, 1'b0, REG_ID, 32'd0, data, error);
      check_eq($sformatf("ERROR of an ID read through WSP %0d after WRSTN %s", c, when), error, 1'b0);
      check_eq($sformatf("ID read through WSP %0d after WRSTN %s", c, when), data, REG_ID_VALUE);
      wsp_wir(c, WIR_BYPASS, captured);
      note($sformatf("WIR scan and ID read through WSP %0d done at cycle %0d, func_rst_n %0d", c, cycle, func_rst_n));
    end
  endcase
endtask

function automatic string reset_label(input string kind, input integer c);
  reset_label = kind == "rst" ? "rst_n" : kind == "trst" ? "trst_n" : $sformatf("WRSTN of cluster %0d", c);
endfunction

// Wait for the power-on load to reach one phase; false on a time-out
task automatic wait_load_phase(input string phase, input integer g, output bit reached);
  longint start;
  integer busy;
  start = cycle;
  reached = 1'b0;
  case (phase)
    "wait_read": begin
      @(negedge clk);
      reached = u_efuse.reads == load_reads_base;
    end
    "read": begin
      while (u_efuse.reads < load_reads_base + 5 && cycle - start < 5000) @(negedge clk);
      reached = u_efuse.reads == load_reads_base + 5 && u_efuse.read_count > 0;
    end
    "between_reads": begin
      while (u_efuse.reads < load_reads_base + 5 && cycle - start < 5000) @(negedge clk);
      while (load_read_busy() && cycle - start < 5000) @(negedge clk);
      reached = u_efuse.reads == load_reads_base + 5;
    end
    "after_reads": begin
      while (!(u_efuse.reads == load_reads_base + FUSE_WORDS && !load_read_busy()) && func_rst_n !== 1'b1 &&
             cycle - start < 5000)
        @(negedge clk);
      reached = func_rst_n === 1'b0 && u_efuse.reads == load_reads_base + FUSE_WORDS;
    end
    // Land eight cycles into the first chain access of the load, which applies the first record
    // The ports show the record only as that access ends, so they cannot place the reset inside it.
    default: begin
      busy = 0;
      while (busy < 8 && func_rst_n !== 1'b1 && cycle - start < 5000) begin
        @(negedge clk);
        busy = |u_dut.u_core.fc_ch_req ? busy + 1 : 0;
      end
      reached = func_rst_n === 1'b0 && busy == 8;
    end
  endcase
endtask

// A core reset, then a reset of KIND once the power-on load reaches PHASE
task automatic load_reset(input string kind, input string phase, input integer g, input integer c);
  string bin;
  bit reached;
  integer rises;
  core_reset(4);
  load_reads_base = u_efuse.reads;
  load_last_ready = -10;
  rises = func_rises;
  wait_load_phase(phase, g, reached);
  bin = load_bin();
  if (!reached) fail($sformatf("power-on load phase %s not reached, the eFuse port shows %s after %0d reads", phase, bin,
                               u_efuse.reads - load_reads_base));
  note($sformatf("%s in power-on load phase %s (coverage bin %s), %0d eFuse reads, %0d pulses", reset_label(kind, c),
                 phase, bin, u_efuse.reads - load_reads_base, u_efuse.pulses));
  if (phase == "apply") note($sformatf("memory %0d repair ports show 0x%016h as its record is applied", g, port_fields(g)));
  assert_reset_now(kind, c);
  if (kind == "rst") load_reads_base = u_efuse.reads;
  access_after_reset(kind, c, $sformatf("in load phase %s", phase));
  wait_repair_ready(5000);
  check_eq($sformatf("eFuse reads of the load after %s in phase %s", reset_label(kind, c), phase),
           u_efuse.reads - load_reads_base, FUSE_WORDS);
  check_eq($sformatf("func_rst_n rises after %s in load phase %s", reset_label(kind, c), phase), func_rises - rises, 1);
  check_eq($sformatf("test_active after the load"), test_active, '0);
endtask

// Wait for a programming to reach one phase of the record of memory g. The
// record's pulses start after PRECEDING pulses, and PULSES is where the model
// expects the reset.
task automatic wait_program_phase(input string phase, input integer g, input integer base, input integer base_reads,
                                  input integer pulses, output bit reached);
  longint start;
  integer reads;
  start = cycle;
  reached = 1'b0;
  case (phase)
    "decode": begin
      while (u_efuse.reads < base_reads + 2 && cycle - start < 20000) @(negedge clk);
      reached = test_active == '0 && u_efuse.pulses == base;
    end
    "segment", "clear": begin
      while (u_efuse.pulses < base + pulses && cycle - start < 20000) @(negedge clk);
      while (test_active[g] !== 1'b1 && cycle - start < 20000) @(negedge clk);
      clk_wait(8);
      @(negedge clk);
      reached = test_active[g] === 1'b1 && u_efuse.pulses == base + pulses;
    end
    "blow", "commit": begin
      while (u_efuse.pulses < base + pulses && cycle - start < 20000) @(negedge clk);
      reached = u_efuse.pulses == base + pulses && efuse_pgm === 1'b0;
    end
    default: begin
      while (u_efuse.pulses < base + pulses && cycle - start < 20000) @(negedge clk);
      reads = u_efuse.reads;
      while (u_efuse.reads == reads && efuse_pgm !== 1'b1 && cycle - start < 20000) @(negedge clk);
      reached = u_efuse.reads > reads && u_efuse.pulses == base + pulses && u_efuse.read_count > 0;
    end
  endcase
endtask

// FUSE_CTRL.PROGRAM and a reset of KIND in PHASE of the record of memory g
task automatic program_reset(input string kind, input string phase, input integer g, input integer preceding,
                             input integer ones, input integer pulses, input integer c);
  integer base;
  integer base_reads;
  integer falls;
  integer rises;
  bit reached;
  string bin;
  string expected_bin;
  base = u_efuse.pulses;
  base_reads = u_efuse.reads;
  falls = func_falls;
  rises = func_rises;
  fuse_program();
  port_phase_armed = 1'b1;
  wait_program_phase(phase, g, base, base_reads, pulses, reached);
  bin = port_phase;
  expected_bin = phase == "commit_read" ? "commit" : phase;
  if (!reached) fail($sformatf("programming phase %s of memory %0d not reached", phase, g));
  note($sformatf("%s in programming phase %s of memory %0d's record (coverage bin %s), %0d pulses of the programming, %0d of the record's %0d",
                 reset_label(kind, c), phase, g, bin, u_efuse.pulses - base,
                 u_efuse.pulses - base > preceding ? u_efuse.pulses - base - preceding : 0, ones));

  // The port rule of cg_prog_reset takes any read between pulses for the read-back,
  // so it can name a later bin than the phase that the pulse counts prove
  if (bin != expected_bin) note($sformatf("cg_prog_reset's port rule records bin %s for phase %s", bin, expected_bin));
  check_eq($sformatf("pulses of the programming preceding %s in phase %s", reset_label(kind, c), phase), u_efuse.pulses - base,
           pulses);
  assert_reset_now(kind, c);
  port_phase_armed = 1'b0;
  if (kind == "rst") begin
    load_reads_base = u_efuse.reads;
    access_after_reset(kind, c, $sformatf("in programming phase %s", phase));
    wait_repair_ready(5000);
    check_eq($sformatf("pulses after rst_n in programming phase %s", phase), u_efuse.pulses - base, pulses);
    check_eq("eFuse reads of the power-on load after the programming", u_efuse.reads - load_reads_base, FUSE_WORDS);
    check_eq($sformatf("func_rst_n falls and rises with rst_n in programming phase %s", phase),
             {func_falls - falls, func_rises - rises}, {32'd1, 32'd1});
  end else begin
    access_after_reset(kind, c, $sformatf("in programming phase %s", phase));
    wait_fuse_idle(200000);
    check_eq($sformatf("func_rst_n falls during the programming with %s", reset_label(kind, c)), func_falls - falls, 0);
  end
  check_eq($sformatf("test_active after %s in programming phase %s", reset_label(kind, c), phase), test_active, '0);
endtask
