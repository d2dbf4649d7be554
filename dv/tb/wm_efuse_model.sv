// eFuse macro model

`timescale 1ps / 1ps

module wm_efuse_model #(
    parameter integer BITS = 2048,
    parameter integer READ_CYCLES = 4,
    parameter integer BUSY_TAIL = 2,
    parameter integer PULSE_CYCLES = 8
) (
    input clk,
    input rd,
    input [5:0] addr,
    output reg [31:0] rdata,
    output reg ready,
    input pgm,
    input [10:0] bit_addr,
    output busy
);

  reg fuse[0:BITS-1];
  reg stuck[0:BITS-1];
  integer errors;
  integer pulse_length;
  integer reads;
  bit pulse_check;
  integer pulse_log[$];
  integer read_count;
  reg [5:0] read_addr;
  reg pgm_seen;
  reg [10:0] pgm_bit;
  integer tail;
  integer pulses;

  // A pulse that the block's reset cuts short blows its bit only when
  // cut_blows is set, so a test can give the macro either behaviour
  bit cut_expected;
  bit cut_blows;
  integer cuts;
  integer cut_length;

  assign busy = read_count > 0 || pgm || pgm_seen || tail > 0;

  initial begin
    errors = 0;
    read_count = 0;
    pgm_seen = 1'b0;
    tail = 0;
    pulses = 0;
    cuts = 0;
    cut_expected = 1'b0;
    cut_blows = 1'b0;
    cut_length = 0;
    pulse_length = 0;
    reads = 0;
    pulse_check = 1'b1;
    ready = 1'b0;
    rdata = '0;
    clear();
  end

  task automatic clear();
    integer i;
    for (i = 0; i < BITS; i = i + 1) begin
      fuse[i] = 1'b0;
      stuck[i] = 1'b0;
    end
  endtask

  // Preload a blown bit, or make a bit that never blows
  task automatic blow(input integer index);
    if (!stuck[index]) fuse[index] = 1'b1;
  endtask

  task automatic set_stuck(input integer index);
    stuck[index] = 1'b1;
  endtask

  function automatic integer count_ones();
    integer i;
    count_ones = 0;
    for (i = 0; i < BITS; i = i + 1) count_ones = count_ones + fuse[i];
  endfunction

  function automatic bit fuse_bit(input integer index);
    fuse_bit = fuse[index];
  endfunction

  function automatic [31:0] word(input integer w);
    integer j;
    begin
      for (j = 0; j < 32; j = j + 1) word[j] = fuse[32*w+j];
    end
  endfunction

  task automatic protocol_error(input string msg);
    errors = errors + 1;
    $display("[%0t] ERROR: eFuse model: %s", $time, msg);
  endtask

  // Read: ready in the READ_CYCLES-th cycle after the request cycle, busy until then
  always @(posedge clk) begin
    ready <= 1'b0;
    if (read_count > 0) begin
      read_count <= read_count - 1;
      if (read_count == 1) begin
        ready <= 1'b1;
        rdata <= word(read_addr);
      end
    end
    if (rd === 1'b1) begin
      reads <= reads + 1;
      if (busy) protocol_error("read request while busy");
      else if (pgm === 1'b1) protocol_error("read request during a program pulse");
      else if ($isunknown(addr)) protocol_error("read request with an unknown address");
      else if (READ_CYCLES == 1) begin
        ready <= 1'b1;
        rdata <= word(addr);
      end else begin
        read_count <= READ_CYCLES - 1;
        read_addr <= addr;
      end
    end
  end

  // Program: busy from the first pulse cycle until BUSY_TAIL cycles after it
  always @(posedge clk) begin
    if (tail > 0) tail <= tail - 1;
    if (pgm === 1'b1 && !pgm_seen) begin
      if (read_count > 0 || tail > 0) protocol_error("program pulse starts while busy");
      if ($isunknown(bit_addr)) protocol_error("program pulse with an unknown bit address");
      else if (fuse[bit_addr]) protocol_error($sformatf("bit %0d programmed again, it reads 1", bit_addr));
      pgm_seen <= 1'b1;
      pgm_bit <= bit_addr;
      pulse_length <= 1;
    end else if (pgm === 1'b1) begin
      if (bit_addr !== pgm_bit) protocol_error("efuse_bit changes during a program pulse");
      pulse_length <= pulse_length + 1;
    end
    if (pgm !== 1'b1 && pgm_seen) begin
      pgm_seen <= 1'b0;
      tail <= BUSY_TAIL;
      if (cut_expected && pulse_length < PULSE_CYCLES) begin
        cut_expected <= 1'b0;
        cut_length <= pulse_length;
        cuts <= cuts + 1;
        if (cut_blows) blow(pgm_bit);
      end else begin
        if (pulse_check && pulse_length != PULSE_CYCLES)
          protocol_error($sformatf("program pulse of bit %0d lasted %0d cycles", pgm_bit, pulse_length));
        pulses <= pulses + 1;
        pulse_log.push_back(pgm_bit);
        blow(pgm_bit);
      end
    end
  end

endmodule
