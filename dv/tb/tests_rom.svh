// ROM BIST tests

task automatic run_rom_test(input string name, output bit found);
  found = 1'b0;
endtask
