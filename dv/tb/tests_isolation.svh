// Isolation entry, exit and holds across a core reset

localparam integer ISO_NONE = 0;
localparam integer ISO_READ = 1;
localparam integer ISO_WRITE = 2;
localparam integer ISO_READS = 0;
localparam integer ISO_WRITE_READ = 1;
localparam integer ISO_ADDRESSES = 8;
localparam integer ISO_SETTLE = 20;
localparam integer ISO_HELD = 40;
localparam integer ISO_LIMIT = 4000;
localparam integer ISO_REPORTS = 6;
localparam integer HOLD_EDGES_MIN = 3;
localparam integer HOLD_EDGES_MAX = 4;
localparam integer LEAN_RELEASE_MIN = 4;
localparam integer LEAN_RELEASE_MAX = 6;

// Testbench SECDED code, checked against the model's vectors
logic [7:0] secded_column[0:S72_FDW-1];
logic [S72_FDW-1:0] secded_row[0:7];

initial begin : secded_table
  integer j;
  integer value;
  logic [15:0] rotated;
  j = 0;
  for (value = 0; value < 256; value = value + 1)
    if ($countones(value[7:0]) == 3 && j < 56) begin
      secded_column[j] = value[7:0];
      j = j + 1;
    end
  for (j = 0; j < 8; j = j + 1) begin
    rotated = {8'h1F, 8'h1F} << j;
    secded_column[56+j] = rotated[15:8];
  end
  for (value = 0; value < 8; value = value + 1)
    for (j = 0; j < S72_FDW; j = j + 1) secded_row[value][j] = secded_column[j][value];
end

function automatic [S72_DW-1:0] secded_encode(input [S72_FDW-1:0] data);
  logic [7:0] check;
  for (int k = 0; k < 8; k = k + 1) check[k] = ^(data & secded_row[k]);
  secded_encode = {check, data};
endfunction

// Decoded word as {ded, sec, data}
function automatic [S72_FDW+1:0] secded_decode(input [S72_DW-1:0] word);
  logic [S72_DW-1:0] again;
  logic [7:0] syndrome;
  logic [S72_FDW-1:0] data;
  again = secded_encode(word[S72_FDW-1:0]);
  syndrome = again[S72_DW-1:S72_FDW] ^ word[S72_DW-1:S72_FDW];
  data = word[S72_FDW-1:0];
  if (syndrome == 8'd0) return {2'b00, data};
  if ($countones(syndrome) == 1) return {2'b01, data};
  for (int j = 0; j < S72_FDW; j = j + 1)
    if (secded_column[j] == syndrome) begin
      data[j] = ~data[j];
      return {2'b01, data};
    end
  return {2'b10, data};
endfunction

// Model vectors used as memory words and INTEST stimulus
logic [S72_DW-1:0] iso_sec_word;
logic [S72_DW-1:0] iso_ded_word;
logic [S72_FDW+1:0] iso_sec_decoded;
logic [S72_DW-1:0] iso_enc_word;

task automatic iso_secded_check();
  integer fd;
  integer count;
  integer wrong;
  integer sec;
  integer ded;
  string line;
  string kind;
  logic [S72_DW-1:0] codeword;
  logic [S72_FDW-1:0] data;
  logic [S72_FDW+1:0] decoded;
  iso_sec_word = '0;
  iso_ded_word = '0;
  iso_enc_word = '0;
  fd = $fopen({CASES_FOLDER, "/secded_vectors.txt"}, "r");
  if (fd == 0) begin
    fail("cannot open secded_vectors.txt");
    return;
  end
  count = 0;
  wrong = 0;
  while ($fgets(line, fd) > 0) begin
    if ($sscanf(line, "%s", kind) != 1) continue;
    if (kind == "enc" && $sscanf(line, "enc %h %h", data, codeword) == 2) begin
      if (secded_encode(data) !== codeword) wrong = wrong + 1;
      if (iso_enc_word == '0 && data != '0) iso_enc_word = codeword;
      count = count + 1;
    end else if (kind == "dec" && $sscanf(line, "dec %h %h %d %d", codeword, data, sec, ded) == 4) begin
      decoded = secded_decode(codeword);
      if (decoded !== {ded[0], sec[0], data}) wrong = wrong + 1;
      if (sec == 1 && data != '0 && iso_sec_word == '0) begin
        iso_sec_word = codeword;
        iso_sec_decoded = {ded[0], sec[0], data};
      end
      if (ded == 1 && iso_ded_word == '0) iso_ded_word = codeword;
      count = count + 1;
    end
  end
  $fclose(fd);
  note($sformatf("testbench SECDED code against %0d vectors of the model, %0d differ", count, wrong));
  if (count == 0) fail("no SECDED vector read");
  if (wrong != 0) fail($sformatf("testbench SECDED code differs from the model on %0d vectors", wrong));
  if (iso_sec_word == '0 || iso_ded_word == '0 || iso_enc_word == '0)
    fail("vectors lack a corrected, an uncorrectable or an encoded word");
endtask

// Accessors by shape. The backdoor reaches the first memory of each shape, so
// these tests run on the reduced build. A new shape adds its case here. The
// ROM takes the holds and runs without traffic, and its isolation is checked by
// the ROM tests.
function automatic bit iso_reachable(input integer g);
  iso_reachable = mem_local(g) == 0 && (mem_shape(g) == SHAPE_S72 || mem_shape(g) == SHAPE_T128 ||
                                        mem_shape(g) == SHAPE_S32);
endfunction

// Memories that carry the traffic
function automatic logic [63:0] iso_traffic_mask();
  iso_traffic_mask = '0;
  for (int g = 0; g < NM; g = g + 1) iso_traffic_mask[g] = iso_reachable(g);
endfunction

function automatic [MAX_DW-1:0] iso_raw(input integer g, input integer address);
  iso_raw = '0;
  case (mem_shape(g))
    SHAPE_S72: iso_raw[S72_DW-1:0] = g_s72[0].u_mem.raw(address);
    SHAPE_T128: iso_raw[T128_DW-1:0] = g_t128[0].u_mem.u_array.raw(address);
    default: iso_raw[S32_DW-1:0] = g_s32[0].u_mem.raw(address);
  endcase
endfunction

task automatic iso_backdoor_write(input integer g, input integer address, input [MAX_DW-1:0] word);
  case (mem_shape(g))
    SHAPE_S72: g_s72[0].u_mem.write_raw(address, word[S72_DW-1:0]);
    SHAPE_T128: g_t128[0].u_mem.u_array.write_raw(address, word[T128_DW-1:0]);
    default: g_s32[0].u_mem.write_raw(address, word[S32_DW-1:0]);
  endcase
endtask

// Functional outputs as {ded, sec, data}
function automatic [MAX_DW+1:0] iso_outputs(input integer g);
  integer k;
  k = mem_local(g);
  iso_outputs = '0;
  case (mem_shape(g))
    SHAPE_S72: begin
      iso_outputs[S72_FDW-1:0] = f72_rdata[k*S72_FDW+:S72_FDW];
      iso_outputs[MAX_DW+1:MAX_DW] = {f72_ded[k], f72_sec[k]};
    end
    SHAPE_T128: iso_outputs[T128_DW-1:0] = f128_rdata[k*T128_DW+:T128_DW];
    default: iso_outputs[S32_DW-1:0] = f32_rdata[k*S32_DW+:S32_DW];
  endcase
endfunction

// Functional outputs that a macro word gives, decoded on S72
function automatic [MAX_DW+1:0] iso_expected(input integer g, input [MAX_DW-1:0] word);
  logic [S72_FDW+1:0] decoded;
  iso_expected = '0;
  case (mem_shape(g))
    SHAPE_S72: begin
      decoded = secded_decode(word[S72_DW-1:0]);
      iso_expected[S72_FDW-1:0] = decoded[S72_FDW-1:0];
      iso_expected[MAX_DW+1:MAX_DW] = decoded[S72_FDW+1:S72_FDW];
    end
    SHAPE_T128: iso_expected[T128_DW-1:0] = word[T128_DW-1:0];
    default: iso_expected[S32_DW-1:0] = word[S32_DW-1:0];
  endcase
endfunction

function automatic [MAX_DW-1:0] iso_macro_dout(input integer g);
  integer k;
  k = mem_local(g);
  iso_macro_dout = '0;
  case (mem_shape(g))
    SHAPE_S72: iso_macro_dout[S72_DW-1:0] = m72_dout[k*S72_DW+:S72_DW];
    SHAPE_T128: iso_macro_dout[T128_DW-1:0] = m128_dout[k*T128_DW+:T128_DW];
    default: iso_macro_dout[S32_DW-1:0] = m32_dout[k*S32_DW+:S32_DW];
  endcase
endfunction

// Word the macro stores for a functional write
function automatic [MAX_DW-1:0] iso_image(input integer g, input [MAX_DW-1:0] data);
  iso_image = '0;
  case (mem_shape(g))
    SHAPE_S72: iso_image[S72_DW-1:0] = secded_encode(data[S72_FDW-1:0]);
    SHAPE_T128: iso_image[T128_DW-1:0] = data[T128_DW-1:0];
    default: iso_image[S32_DW-1:0] = data[S32_DW-1:0];
  endcase
endfunction

function automatic bit iso_macro_idle(input integer g);
  integer k;
  k = mem_local(g);
  case (mem_shape(g))
    SHAPE_S72: iso_macro_idle = m72_me[k] === 1'b0 && m72_cken[k] === 1'b0 && m72_we[k] === 1'b0;
    SHAPE_T128:
    iso_macro_idle = m128_re[k] === 1'b0 && m128_rcken[k] === 1'b0 && m128_we[k] === 1'b0 && m128_wcken[k] === 1'b0;
    default: iso_macro_idle = m32_me[k] === 1'b0 && m32_cken[k] === 1'b0 && m32_we[k] === 1'b0;
  endcase
endfunction

// The macro port carries exactly the functional request
function automatic bit iso_port_carries(input integer g, input integer op, input [MAX_AW-1:0] address,
                                        input [MAX_DW-1:0] data);
  integer k;
  bit write;
  k = mem_local(g);
  write = op == ISO_WRITE;
  if (op == ISO_NONE) return iso_macro_idle(g);
  case (mem_shape(g))
    SHAPE_S72:
    iso_port_carries = {m72_me[k], m72_cken[k], m72_we[k]} === {2'b11, write} &&
        m72_addr[k*S72_AW+:S72_AW] === address[S72_AW-1:0] &&
        (!write || m72_din[k*S72_DW+:S72_DW] === secded_encode(data[S72_FDW-1:0]));
    SHAPE_T128:
    iso_port_carries = write ? {m128_we[k], m128_wcken[k], m128_re[k]} === 3'b110 &&
        m128_waddr[k*T128_AW+:T128_AW] === address[T128_AW-1:0] && m128_din[k*T128_DW+:T128_DW] === data[T128_DW-1:0] :
        {m128_re[k], m128_rcken[k], m128_we[k]} === 3'b110 && m128_raddr[k*T128_AW+:T128_AW] === address[T128_AW-1:0];
    default:
    iso_port_carries = {m32_me[k], m32_cken[k], m32_we[k]} === {2'b11, write} &&
        m32_addr[k*S32_AW+:S32_AW] === address[S32_AW-1:0] &&
        (!write || m32_din[k*S32_DW+:S32_DW] === data[S32_DW-1:0]);
  endcase
endfunction

task automatic iso_drive(input integer g, input integer op, input [MAX_AW-1:0] address, input [MAX_DW-1:0] data);
  integer k;
  k = mem_local(g);
  case (mem_shape(g))
    SHAPE_S72: begin
      f72_me[k] = op != ISO_NONE;
      f72_we[k] = op == ISO_WRITE;
      f72_addr[k*S72_AW+:S72_AW] = address[S72_AW-1:0];
      f72_wdata[k*S72_FDW+:S72_FDW] = data[S72_FDW-1:0];
    end
    SHAPE_T128: begin
      f128_re[k] = op == ISO_READ;
      f128_raddr[k*T128_AW+:T128_AW] = address[T128_AW-1:0];
      f128_we[k] = op == ISO_WRITE;
      f128_waddr[k*T128_AW+:T128_AW] = address[T128_AW-1:0];
      f128_wdata[k*T128_DW+:T128_DW] = data[T128_DW-1:0];
    end
    default: begin
      f32_me[k] = op != ISO_NONE;
      f32_we[k] = op == ISO_WRITE;
      f32_addr[k*S32_AW+:S32_AW] = address[S32_AW-1:0];
      f32_wdata[k*S32_DW+:S32_DW] = data[S32_DW-1:0];
    end
  endcase
endtask

// Known words in every memory
logic [MAX_AW-1:0] iso_address[0:63][0:ISO_ADDRESSES-1];

task automatic iso_fill();
  logic [MAX_DW-1:0] word;
  integer stride;
  for (int g = 0; g < NM; g = g + 1) begin
    if (!iso_reachable(g)) continue;
    stride = memory_words(g) / ISO_ADDRESSES;
    for (int n = 0; n < ISO_ADDRESSES; n = n + 1) begin
      iso_address[g][n] = n * stride + $urandom % stride;
      word = iso_image(g, random_word(g));
      if (mem_shape(g) == SHAPE_S72 && n == 1) word = {{(MAX_DW - S72_DW) {1'b0}}, iso_sec_word};
      if (mem_shape(g) == SHAPE_S72 && n == 2) word = {{(MAX_DW - S72_DW) {1'b0}}, iso_ded_word};
      iso_backdoor_write(g, iso_address[g][n], word);
    end
  end
endtask

// Traffic results per memory
integer iso_reads[0:63];
integer iso_writes[0:63];
integer iso_dropped[0:63];
integer iso_edge_reads[0:63];
integer iso_held[0:63];
integer iso_entries[0:63];
integer iso_exits[0:63];
integer iso_after_exit[0:63];
integer iso_reported[0:63];
time iso_rise_time[0:63];
time iso_fall_time[0:63];
bit iso_stop;

task automatic iso_clear();
  for (int g = 0; g < 64; g = g + 1) begin
    iso_reads[g] = 0;
    iso_writes[g] = 0;
    iso_dropped[g] = 0;
    iso_edge_reads[g] = 0;
    iso_held[g] = 0;
    iso_entries[g] = 0;
    iso_exits[g] = 0;
    iso_after_exit[g] = 0;
    iso_reported[g] = 0;
    iso_rise_time[g] = 0;
    iso_fall_time[g] = 0;
  end
endtask

task automatic iso_fail(input integer g, input string msg);
  iso_reported[g] = iso_reported[g] + 1;
  if (iso_reported[g] <= ISO_REPORTS) fail($sformatf("memory %0d cycle %0d: %s", g, cycle, msg));
  else errors = errors + 1;
endtask

function automatic string iso_either(input bit condition, input string yes, input string no);
  iso_either = condition ? yes : no;
endfunction

task automatic iso_compare(input integer g, input [MAX_DW+1:0] seen, input [MAX_DW+1:0] expected, input string what);
  if (seen !== expected) iso_fail(g, $sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
endtask

// One functional request per cycle on memory g until iso_stop. A request
// driven in a cycle with test_active low is accepted at the next edge, and a
// read returns its word in the cycle after. From the second cycle of an
// isolation on, the outputs hold 0; in other cycles they follow the macro's
// read data. Under a hold or a fuse access (QUIET) the macro stays disabled
// and a dropped write leaves the stored word.
task automatic iso_traffic(input integer g, input integer mode, input bit quiet);
  integer op;
  integer previous_op;
  integer count;
  integer since_exit;
  integer previous_since_exit;
  bit active;
  bit previous_active;
  logic [MAX_AW-1:0] address;
  logic [MAX_AW-1:0] previous_address;
  logic [MAX_DW-1:0] data;
  logic [MAX_DW-1:0] previous_data;
  logic [MAX_DW-1:0] previous_word;
  logic [MAX_DW-1:0] word;
  previous_op = ISO_NONE;
  previous_active = test_active[g] === 1'b1;
  previous_since_exit = ISO_LIMIT;
  since_exit = ISO_LIMIT;
  count = 0;
  address = iso_address[g][0];
  data = '0;
  forever begin
    @(negedge clk);
    active = test_active[g] === 1'b1;

    // Check the outputs of this cycle
    if (previous_op == ISO_READ && !previous_active) begin
      iso_compare(g, iso_outputs(g), iso_expected(g, iso_raw(g, previous_address)),
                  $sformatf("read of 0x%0h accepted %s", previous_address,
                            iso_either(active, "at the edge that starts isolation", "outside isolation")));
      iso_reads[g] = iso_reads[g] + 1;
      if (active) iso_edge_reads[g] = iso_edge_reads[g] + 1;
      if (previous_since_exit <= 1) iso_after_exit[g] = iso_after_exit[g] + 1;
    end else if (previous_active && active) begin
      iso_compare(g, iso_outputs(g), '0, "functional outputs from the second cycle of isolation");
      iso_held[g] = iso_held[g] + 1;
    end else
      iso_compare(g, iso_outputs(g), iso_expected(g, iso_macro_dout(g)),
                  "functional outputs against the macro's read data");

    // Check the word of the last write
    if (previous_op == ISO_WRITE) begin
      word = iso_raw(g, previous_address);
      if (!previous_active) begin
        iso_compare(g, {2'b00, word}, {2'b00, iso_image(g, previous_data)},
                    $sformatf("word stored by a write of 0x%0h accepted outside isolation", previous_address));
        iso_writes[g] = iso_writes[g] + 1;
        if (previous_since_exit <= 1) iso_after_exit[g] = iso_after_exit[g] + 1;
      end else if (quiet)
        iso_compare(g, {2'b00, word}, {2'b00, previous_word},
                    $sformatf("word at 0x%0h after a write dropped in isolation", previous_address));
    end
    if (previous_op != ISO_NONE && previous_active) iso_dropped[g] = iso_dropped[g] + 1;

    // Count isolation edges
    if (active && !previous_active) begin
      iso_entries[g] = iso_entries[g] + 1;
      iso_rise_time[g] = $time - CLK_HALF;
    end
    if (!active && previous_active) begin
      iso_exits[g] = iso_exits[g] + 1;
      iso_fall_time[g] = $time - CLK_HALF;
      since_exit = 0;
    end

    // Check the last request, then stop
    if (iso_stop) begin
      iso_drive(g, ISO_NONE, '0, '0);
      if (previous_op == ISO_NONE) break;
      previous_op = ISO_NONE;
      previous_active = active;
      continue;
    end

    // Drive the next request
    if (mode == ISO_WRITE_READ && count % 2 == 0) begin
      op = ISO_WRITE;
      address = iso_address[g][$urandom%ISO_ADDRESSES];
      data = random_word(g);
    end else begin
      op = ISO_READ;
      if (mode != ISO_WRITE_READ) address = iso_address[g][$urandom%ISO_ADDRESSES];
    end
    previous_word = iso_raw(g, address);
    iso_drive(g, op, address, data);
    #1;
    if (!active && !iso_port_carries(g, op, address, data))
      iso_fail(g, "macro port does not carry the functional request outside isolation");
    if (active && quiet && !iso_macro_idle(g))
      iso_fail(g, "macro port enabled while a hold or a fuse access isolates it");
    previous_op = op;
    previous_address = address;
    previous_data = data;
    previous_active = active;
    previous_since_exit = since_exit;
    if (since_exit < ISO_LIMIT) since_exit = since_exit + 1;
    count = count + 1;
  end
endtask

// Traffic on every memory until iso_stop
task automatic iso_traffic_start(input integer mode, input bit quiet);
  iso_clear();
  iso_stop = 1'b0;
  for (int g = 0; g < NM; g = g + 1)
    if (iso_reachable(g))
      fork
        automatic integer m = g;
        iso_traffic(m, mode, quiet);
      join_none
  clk_wait(ISO_SETTLE);
endtask

task automatic iso_traffic_stop();
  clk_wait(ISO_SETTLE);
  iso_stop = 1'b1;
  wait fork;
  iso_stop = 1'b0;
endtask

// Wait until the memories of MASK are all isolated, or all free
task automatic iso_wait(input logic [63:0] mask, input bit isolated, input integer limit, input string what);
  integer n;
  n = 0;
  while (((test_active & mask[NM-1:0]) !== (isolated ? mask[NM-1:0] : '0)) && n < limit) begin
    @(negedge clk);
    n = n + 1;
  end
  if ((test_active & mask[NM-1:0]) !== (isolated ? mask[NM-1:0] : '0))
    fail($sformatf("memories 0x%0h not %s within %0d cycles %s, test_active 0x%0h", mask,
                   iso_either(isolated, "isolated", "free"), limit, what, test_active));
endtask

// Summary checks of one memory's traffic
task automatic iso_summary(input integer g, input integer windows, input bit writes);
  note($sformatf("memory %0d (%s): %0d isolations, %0d exits, %0d reads and %0d writes checked", g,
                 shape_name(mem_shape(g)), iso_entries[g], iso_exits[g], iso_reads[g], iso_writes[g]));
  note($sformatf("memory %0d: %0d reads at an entry edge, %0d cycles at the safe value, %0d requests dropped", g,
                 iso_edge_reads[g], iso_held[g], iso_dropped[g]));
  note($sformatf("memory %0d: %0d requests checked in the first two cycles after an exit", g, iso_after_exit[g]));
  if (iso_reported[g] > ISO_REPORTS)
    note($sformatf("memory %0d: %0d more mismatches not shown", g, iso_reported[g] - ISO_REPORTS));
  if (windows < 0) begin
    if (iso_entries[g] == 0) fail($sformatf("memory %0d never isolated", g));
  end else if (iso_entries[g] != windows)
    fail($sformatf("memory %0d isolated %0d times, expected %0d", g, iso_entries[g], windows));
  if (iso_exits[g] != iso_entries[g])
    fail($sformatf("memory %0d left isolation %0d times after %0d entries", g, iso_exits[g], iso_entries[g]));
  if (iso_entries[g] > 0) begin
    if (iso_edge_reads[g] < iso_entries[g] && !writes)
      fail($sformatf("memory %0d: %0d reads at %0d entry edges", g, iso_edge_reads[g], iso_entries[g]));
    if (iso_held[g] == 0) fail($sformatf("memory %0d: no cycle of isolation checked at the safe value", g));
    if (iso_after_exit[g] < 2 * iso_exits[g])
      fail($sformatf("memory %0d: %0d requests checked right after %0d exits", g, iso_after_exit[g], iso_exits[g]));
  end
  if (iso_reads[g] == 0) fail($sformatf("memory %0d: no read checked", g));
  if (writes && iso_writes[g] == 0) fail($sformatf("memory %0d: no write checked", g));
endtask

// Rising clk edges from a tck update edge to a clk edge
function automatic integer iso_edges(input time update, input time edge_time);
  iso_edges = (edge_time - CLK_HALF) / CLK_PERIOD - (update - CLK_HALF) / CLK_PERIOD;
endfunction

function automatic logic [63:0] iso_all();
  iso_all = '0;
  iso_all[NM-1:0] = '1;
endfunction

function automatic [MAX_CLUSTERS-1:0] iso_clusters(input integer free);
  iso_clusters = '0;
  for (int c = 0; c < NC; c = c + 1) if (c != free) iso_clusters[c] = 1'b1;
endfunction

function automatic logic [63:0] iso_members(input [MAX_CLUSTERS-1:0] clusters);
  iso_members = '0;
  for (int g = 0; g < NM; g = g + 1) if (clusters[mem_cluster(g)]) iso_members[g] = 1'b1;
endfunction

function automatic string iso_instruction_name(input [WIR_W-1:0] instruction);
  case (instruction)
    WIR_SAFE: iso_instruction_name = "WS_SAFE";
    WIR_CLAMP: iso_instruction_name = "WS_CLAMP";
    WIR_INTEST: iso_instruction_name = "WS_INTEST";
    WIR_PRELOAD: iso_instruction_name = "WS_PRELOAD";
    default: iso_instruction_name = "WS_BYPASS";
  endcase
endfunction

// One WIR instruction into every cluster of CLUSTERS through the TAP; the
// update edge is left in update_time
task automatic iso_tap_wir(input [MAX_CLUSTERS-1:0] clusters, input [WIR_W-1:0] instruction, input bit check,
                           input [WIR_W-1:0] expected);
  logic [MAX_CLUSTERS-1:0] segsel;
  logic [MAX_CLUSTERS*WIR_W-1:0] wir;
  logic [MAX_CLUSTERS*WIR_W-1:0] captured;
  tap_segsel(clusters, segsel);
  wir = '0;
  for (int c = 0; c < NC; c = c + 1) if (clusters[c]) wir[c*WIR_W+:WIR_W] = instruction;
  tap_wir(clusters, wir, captured);
  for (int c = 0; c < NC; c = c + 1)
    if (check && clusters[c])
      check_eq($sformatf("WIR of cluster %0d captured before %s", c, iso_instruction_name(instruction)),
               captured[c*WIR_W+:WIR_W], expected);
endtask

// WBR segments of CLUSTERS chained through the TAP, INTEST register of every
// S72 cluster loaded with STIMULUS and cells with 0. Returns the captured
// INTEST register of the lowest S72 cluster.
task automatic iso_tap_intest_scan(input [MAX_CLUSTERS-1:0] clusters, input [INTEST_W-1:0] stimulus,
                                   output [INTEST_W-1:0] response);
  logic [TAP_IR_W-1:0] ir;
  logic [JTAG_MAX-1:0] data_in;
  logic [JTAG_MAX-1:0] data_out;
  integer offset;
  bit seen;
  data_in = '0;
  offset = 0;
  seen = 1'b0;
  response = '0;
  for (int c = 0; c < NC; c = c + 1)
    if (clusters[c]) begin
      if (wm_cl_shape(CL_SHAPE, c) == SHAPE_S72) data_in[offset+2*cluster_cells(c)+:INTEST_W] = stimulus;
      offset = offset + wbr_length(c);
    end
  jtag_ir(TAP_IR_WDR, ir);
  jtag_dr(offset, data_in, data_out);
  offset = 0;
  for (int c = 0; c < NC; c = c + 1)
    if (clusters[c]) begin
      if (wm_cl_shape(CL_SHAPE, c) == SHAPE_S72 && !seen) begin
        response = data_out[offset+2*cluster_cells(c)+:INTEST_W];
        seen = 1'b1;
      end
      offset = offset + wbr_length(c);
    end
endtask

// INTEST stimulus for collar 0
function automatic [INTEST_W-1:0] iso_decode_stimulus();
  iso_decode_stimulus = '0;
  iso_decode_stimulus[S72_DW-1:0] = iso_sec_word;
  iso_decode_stimulus[INTEST_SELECT_BIT] = 1'b1;
endfunction

function automatic [INTEST_W-1:0] iso_encode_stimulus();
  iso_encode_stimulus = '0;
  iso_encode_stimulus[S72_FDW-1:0] = iso_enc_word[S72_FDW-1:0];
endfunction

// INTEST vectors under the hold
task automatic iso_intest_vectors(input [MAX_CLUSTERS-1:0] clusters);
  logic [INTEST_W-1:0] response;
  logic [INTEST_W-1:0] expected;
  bit s72_held;
  s72_held = 1'b0;
  for (int c = 0; c < NC; c = c + 1) if (clusters[c] && wm_cl_shape(CL_SHAPE, c) == SHAPE_S72) s72_held = 1'b1;
  if (!s72_held) return;
  iso_tap_intest_scan(clusters, iso_encode_stimulus(), response);
  expected = iso_decode_stimulus();
  expected[S72_FDW+1:0] = iso_sec_decoded;
  expected[S72_DW-1:S72_FDW+2] = '0;
  check_eq("INTEST capture of the decoder stimulus", response, expected);
  iso_tap_intest_scan(clusters, iso_decode_stimulus(), response);
  expected = iso_encode_stimulus();
  expected[S72_DW-1:0] = iso_enc_word;
  check_eq("INTEST capture of the encoder stimulus", response, expected);
endtask

// Isolation by a wrapper hold on every cluster
task automatic test_iso_hold(input [WIR_W-1:0] instruction, input integer mode);
  logic [MAX_CLUSTERS-1:0] clusters;
  time entry_update;
  time exit_update;
  integer edges;
  integer reference;
  integer late;
  logic [INTEST_W-1:0] unused;
  string traffic;
  iso_secded_check();
  iso_fill();
  clusters = iso_clusters(-1);

  // Load the decoder stimulus before the hold
  if (instruction == WIR_INTEST) begin
    note("INTEST register of the S72 cluster loaded through WS_PRELOAD");
    iso_tap_wir(clusters, WIR_PRELOAD, 1'b0, WIR_BYPASS);
    iso_tap_intest_scan(clusters, iso_decode_stimulus(), unused);
  end

  traffic = iso_either(mode == ISO_READS, "a read every cycle", "a write and a read of its address in turn");
  note($sformatf("%s on every cluster through the TAP, with %s on every memory", iso_instruction_name(instruction),
                 traffic));
  iso_traffic_start(mode, 1'b1);
  iso_tap_wir(clusters, instruction, 1'b0, WIR_BYPASS);
  entry_update = update_time;
  iso_wait(iso_all(), 1'b1, 40, $sformatf("after %s", iso_instruction_name(instruction)));
  if (instruction == WIR_INTEST) iso_intest_vectors(clusters);
  clk_wait(ISO_HELD);
  note($sformatf("WS_BYPASS ends the hold at cycle %0d", cycle));
  iso_tap_wir(clusters, WIR_BYPASS, 1'b1, instruction);
  exit_update = update_time;
  iso_wait(iso_all(), 1'b0, 40, "after WS_BYPASS");
  iso_traffic_stop();

  // Check the isolation edges of each memory
  reference = -1;
  for (int g = 0; g < NM; g = g + 1) begin
    if (!iso_reachable(g)) continue;
    iso_summary(g, 1, mode == ISO_WRITE_READ);
    edges = iso_edges(entry_update, iso_rise_time[g]);
    note($sformatf("memory %0d isolated on clk edge %0d after the update edge, free on clk edge %0d after the next",
                   g, edges, iso_edges(exit_update, iso_fall_time[g])));
    if (edges < HOLD_EDGES_MIN || edges > HOLD_EDGES_MAX)
      fail($sformatf("memory %0d isolated on clk edge %0d after the update edge, expected %0d to %0d", g, edges,
                     HOLD_EDGES_MIN, HOLD_EDGES_MAX));
    if (iso_rise_time[g] != iso_rise_time[0]) fail($sformatf("memory %0d isolated at another edge than memory 0", g));
    if (!(instruction == WIR_INTEST && mem_shape(g) == SHAPE_S72)) begin
      edges = iso_edges(exit_update, iso_fall_time[g]);
      if (edges < HOLD_EDGES_MIN || edges > HOLD_EDGES_MAX)
        fail($sformatf("memory %0d free on clk edge %0d after the update edge, expected %0d to %0d", g, edges,
                       HOLD_EDGES_MIN, HOLD_EDGES_MAX));
      if (reference < 0) reference = g;
      else if (iso_fall_time[g] != iso_fall_time[reference])
        fail($sformatf("memory %0d left the hold at another edge than memory %0d", g, reference));
    end
  end

  // Check the one or two extra INTEST cycles of S72
  if (instruction == WIR_INTEST && reference >= 0)
    for (int g = 0; g < NM; g = g + 1)
      if (mem_shape(g) == SHAPE_S72) begin
        late = iso_edges(iso_fall_time[reference], iso_fall_time[g]);
        note($sformatf("S72 memory %0d leaves WS_INTEST %0d clk edges after memory %0d", g, late, reference));
        if (late < 1 || late > 2)
          fail($sformatf("S72 memory %0d left WS_INTEST %0d clk edges after memory %0d, expected 1 or 2", g, late,
                         reference));
      end
endtask

// Isolation by a run, aborted once every memory has been under test. Over
// WDR_REG a short batch can end before the start's scans return, so each
// memory is only required to have entered isolation once.
task automatic test_iso_run();
  logic [31:0] data;
  integer n;
  bit entered;
  iso_secded_check();
  iso_fill();
  bist_use_path();
  for (int c = 0; c < NC; c = c + 1) bist_set_controller(c, ALGO_MARCH_CM, ORDER_FAST_ROW, BG_CHECKER);
  bist_select(iso_traffic_mask());
  note("run of every SRAM with a read every cycle on each");
  iso_traffic_start(ISO_READS, 1'b0);
  bist_start();
  n = 0;
  entered = 1'b0;
  while (!entered && n < ISO_LIMIT) begin
    @(negedge clk);
    entered = 1'b1;
    for (int g = 0; g < NM; g = g + 1) if (iso_reachable(g) && iso_entries[g] == 0) entered = 1'b0;
    n = n + 1;
  end
  if (!entered) fail($sformatf("not every memory entered isolation within %0d cycles of the start", ISO_LIMIT));
  clk_wait(ISO_HELD);
  note($sformatf("ABORT_ALL at cycle %0d", cycle));
  bist_write(REG_RUN_CTRL, 32'd1 << RUN_CTRL_ABORT_ALL_BIT);
  bist_wait_idle(40000);
  iso_wait(iso_all(), 1'b0, 100, "after the abort");
  iso_traffic_stop();
  for (int g = 0; g < NM; g = g + 1) if (iso_reachable(g)) iso_summary(g, -1, 1'b0);
  bist_read(REG_STATUS, data);
  check_eq("STATUS.BUSY after the abort", data[STATUS_BUSY_LSB+:4], 4'd0);
endtask

`ifndef WM_LEAN
// Isolation by REPAIR_SEL reads and by a programming
localparam integer ISO_FAULT_ADDRESS = 'h0A7;
localparam integer ISO_FAULT_BIT = 77;

task automatic test_iso_fuse();
  logic [63:0] fields;
  logic [31:0] data;
  integer t128;
  iso_secded_check();
  iso_fill();
  for (int g = 0; g < NM; g = g + 1) begin
    if (!wm_shape_repairable(mem_shape(g))) continue;
    note($sformatf("REPAIR_SEL read of memory %0d with a read every cycle on every SRAM", g));
    iso_traffic_start(ISO_READS, 1'b1);
    read_segment(g, fields);
    iso_traffic_stop();
    for (int m = 0; m < NM; m = m + 1) if (iso_reachable(m)) iso_summary(m, m == g ? 1 : 0, 1'b0);
  end

  // Repair a T128 cell to leave the memory pending
  t128 = shape_global(SHAPE_T128, 0);
  note($sformatf("repair of one stuck cell of memory %0d, then a programming beside the traffic", t128));
  void'(g_t128[0].u_mem.add_fault("SAF", ISO_FAULT_ADDRESS, ISO_FAULT_BIT, 1, 0, 0, 0, 0));
  g_t128[0].u_mem.apply_stuck();
  repair_configure(mem_cluster(t128), ALGO_MATS_PLUS, ORDER_FAST_ROW, BG_CHECKER, 1'b1);
  bist_select(64'd1 << t128);
  bist_start();
  bist_wait_idle(400000);
  bist_read(REG_RESULT0 + t128 / 8, data);
  note($sformatf("memory %0d result %0d after the repair run", t128, result_of(data, t128)));
  mem_clear_faults(t128);
  iso_fill();
  iso_traffic_start(ISO_READS, 1'b1);
  fuse_program();
  wait_fuse_idle(200000);
  iso_traffic_stop();
  for (int m = 0; m < NM; m = m + 1) if (iso_reachable(m)) iso_summary(m, m == t128 ? -1 : 0, 1'b0);
endtask
`endif

// Wrapper holds across rst_n
bit hold_watch_on;
integer hold_watch_misses;

task automatic hold_watch(input logic [63:0] held);
  hold_watch_misses = 0;
  while (hold_watch_on) begin
    @(negedge clk);
    if (hold_watch_on && func_rst_n === 1'b1 && (test_active & held[NM-1:0]) !== held[NM-1:0]) begin
      hold_watch_misses = hold_watch_misses + 1;
      if (hold_watch_misses <= ISO_REPORTS)
        fail($sformatf("held memories not isolated while func_rst_n is high, test_active 0x%0h", test_active));
    end
  end
endtask

task automatic hold_start(input logic [63:0] select, input bit refused, input [RUN_ERR_W-1:0] reason,
                          input string what);
  logic [31:0] data;
  bit error;
  bist_select(select);
  bist_access(1'b1, REG_RUN_CTRL, 32'd1 << RUN_CTRL_START_BIT, data, error);
  check_eq($sformatf("error response of a start %s", what), error, refused);
  bist_read(REG_RUN_ERR, data);
  note($sformatf("start %s: error %0d, RUN_ERR %0d", what, error, data[RUN_ERR_W-1:0]));
  check_eq($sformatf("RUN_ERR of a start %s", what), data[RUN_ERR_W-1:0], refused ? reason : RUN_ERR_NONE);
endtask

// First read after func_rst_n, from the falling edge of its cycle
task automatic hold_first_read(input logic [63:0] held);
  logic [MAX_AW-1:0] address[0:63];
  bit active[0:63];
  for (int g = 0; g < NM; g = g + 1) begin
    if (!iso_reachable(g)) continue;
    address[g] = iso_address[g][g%ISO_ADDRESSES];
    active[g] = test_active[g] === 1'b1;
    iso_drive(g, ISO_READ, address[g], '0);
  end
  #1;
  note($sformatf("functional reads in the first cycle with func_rst_n high, test_active 0x%0h", test_active));
  for (int g = 0; g < NM; g = g + 1)
    if (!iso_reachable(g)) continue;
    else if (held[g]) begin
      check_eq($sformatf("test_active of held memory %0d in the first cycle with func_rst_n high", g), active[g], 1'b1);
      if (!iso_macro_idle(g)) fail($sformatf("macro port of held memory %0d enabled by the first read after rst_n", g));
    end else begin
      check_eq($sformatf("test_active of free memory %0d in the first cycle with func_rst_n high", g), active[g], 1'b0);
      if (!iso_port_carries(g, ISO_READ, address[g], '0))
        fail($sformatf("macro port of free memory %0d does not carry the first read after rst_n", g));
    end
  @(negedge clk);
  for (int g = 0; g < NM; g = g + 1) begin
    if (!iso_reachable(g)) continue;
    iso_drive(g, ISO_NONE, '0, '0);
    if (held[g]) iso_compare(g, iso_outputs(g), '0, "read data of a held memory after the first read");
    else
      iso_compare(g, iso_outputs(g), iso_expected(g, iso_raw(g, address[g])),
                  "read data of the free memory after the first read");
  end
endtask

task automatic test_hold_reset(input [WIR_W-1:0] instruction, input integer free);
  logic [MAX_CLUSTERS-1:0] clusters;
  logic [63:0] held;
  logic [63:0] free_mask;
  logic [31:0] data;
  logic [MAX_DW-1:0] word;
  logic [MAX_DW-1:0] seen;
  logic [INTEST_W-1:0] unused;
  bit sec;
  bit ded;
  longint release_cycle;
  integer edges;
  iso_secded_check();
  iso_fill();
  clusters = iso_clusters(free);
  held = iso_members(clusters);
  free_mask = iso_all() & ~held;

  // Reach the registers over APB, in Lean over the free cluster's WSP
  if (LEAN) begin
    bist_path = PATH_WSP;
    bist_path_cluster = free;
    wsp_regacc_select(free);
    note($sformatf("registers through WDR_REG of cluster %0d over its WSP", free));
  end

  // Hold every cluster but the free one
  if (instruction == WIR_INTEST) begin
    iso_tap_wir(clusters, WIR_PRELOAD, 1'b0, WIR_BYPASS);
    iso_tap_intest_scan(clusters, iso_decode_stimulus(), unused);
  end
  note($sformatf("%s on clusters 0x%0h through the TAP, cluster %0d free", iso_instruction_name(instruction), clusters,
                 free));
  iso_tap_wir(clusters, instruction, 1'b0, WIR_BYPASS);
  iso_wait(held, 1'b1, 40, $sformatf("after %s", iso_instruction_name(instruction)));
  check_eq("test_active before rst_n", test_active, held[NM-1:0]);

  // Pulse rst_n under the holds
  note("rst_n pulse with the holds in place");
  @(negedge clk);
  rst_n = 1'b0;
  clk_wait(2);
  @(negedge clk);
  check_eq("test_active while rst_n is asserted", test_active, '0);
  check_eq("func_rst_n while rst_n is asserted", func_rst_n, 1'b0);
  clk_wait(2);
  @(negedge clk);
  rst_n = 1'b1;
  release_cycle = cycle;
  hold_watch_on = 1'b1;
  fork
    hold_watch(held);
  join_none
  fork
    begin
      while (func_rst_n !== 1'b1 && cycle - release_cycle < 5000) @(negedge clk);
      if (func_rst_n !== 1'b1) fail("func_rst_n not released within 5000 cycles of rst_n");
      edges = cycle - release_cycle;
      note($sformatf("func_rst_n high from clk edge %0d after the rst_n release", edges));
      if (LEAN && (edges < LEAN_RELEASE_MIN || edges > LEAN_RELEASE_MAX))
        fail($sformatf("Lean func_rst_n high from clk edge %0d after the rst_n release, expected %0d to %0d", edges,
                       LEAN_RELEASE_MIN, LEAN_RELEASE_MAX));
      hold_first_read(held);
    end
    begin
      // Start at once, in Full during the power-on load
      if (LEAN) hold_start(held, 1'b1, RUN_ERR_HELD, "issued right after rst_n");
      else begin
        hold_start(held, 1'b1, RUN_ERR_NOT_READY, "during the power-on load");
        bist_read(REG_STATUS, data);
        if (data[STATUS_REPAIR_READY_BIT]) fail("power-on load over before the start during it was checked");
      end
    end
  join

  // Start after REPAIR_READY
  bist_read(REG_STATUS, data);
  check_eq("STATUS.REPAIR_READY after func_rst_n", data[STATUS_REPAIR_READY_BIT], 1'b1);
  hold_start(held, 1'b1, RUN_ERR_HELD, "of held memories after REPAIR_READY");
  hold_start(free_mask, 1'b0, RUN_ERR_NONE, "of the free memory after REPAIR_READY");
  bist_write(REG_RUN_CTRL, 32'd1 << RUN_CTRL_ABORT_ALL_BIT);
  bist_wait_idle(40000);
  hold_watch_on = 1'b0;
  wait fork;
  check_eq("cycles with a held memory free while func_rst_n was high", hold_watch_misses, 0);

  // End the holds and use the memories at once
  note("WS_BYPASS ends the holds");
  iso_tap_wir(clusters, WIR_BYPASS, 1'b1, instruction);
  iso_wait(iso_all(), 1'b0, 40, "after WS_BYPASS");
  for (int g = 0; g < NM; g = g + 1) begin
    if (!iso_reachable(g)) continue;
    word = random_word(g);
    func_write(g, iso_address[g][0], word);
    func_read(g, iso_address[g][0], seen, sec, ded);
    check_eq($sformatf("memory %0d read back after the hold", g), seen, word);
  end
endtask

// Dispatcher

task automatic run_isolation_test(input string name, output bit found);
  bist_defaults();
  found = 1'b1;
  if (iso_traffic_mask() != sram_memories()) begin
    if (name.substr(0, 3) == "iso_" || name.substr(0, 4) == "hold_") begin
      fail("the isolation tests need the reduced build");
      return;
    end
  end
  case (name)
    "iso_entry_run": test_iso_run();
    "iso_entry_safe": test_iso_hold(WIR_SAFE, ISO_READS);
    "iso_entry_clamp": test_iso_hold(WIR_CLAMP, ISO_READS);
    "iso_entry_intest": test_iso_hold(WIR_INTEST, ISO_READS);
    "iso_intest_exit": test_iso_hold(WIR_INTEST, ISO_WRITE_READ);
`ifndef WM_LEAN
    "iso_entry_fuse": test_iso_fuse();
`endif
    "hold_reset_safe": test_hold_reset(WIR_SAFE, 2);
    "hold_reset_clamp": test_hold_reset(WIR_CLAMP, 0);
    "hold_reset_intest": test_hold_reset(WIR_INTEST, 1);
    default: found = 1'b0;
  endcase
endtask
