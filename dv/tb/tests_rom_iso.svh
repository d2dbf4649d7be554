// ROM isolation, hold, abort and reset tests

task automatic run_rom_iso_test(input string name, output bit found);
  found = 1'b0;
endtask
