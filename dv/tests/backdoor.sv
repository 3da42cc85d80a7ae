// Bank macro backdoor

module tb_bank_backdoor;

  import "DPI-C" context function void fa_bank_backdoor_register();

  export "DPI-C" function fa_bank_backdoor_read;
  export "DPI-C" function fa_bank_backdoor_flip;

  // Read one 32-bit word of a row
  function automatic int unsigned fa_bank_backdoor_read(input int unsigned row,
                                                        input int unsigned word);
    return fakeram7_256x256.mem[row[7:0]][word[2:0]*32+:32];
  endfunction

  // Invert one stored bit
  function automatic void fa_bank_backdoor_flip(input int unsigned row, input int unsigned index);
    fakeram7_256x256.mem[row[7:0]][index[7:0]] = !fakeram7_256x256.mem[row[7:0]][index[7:0]];
  endfunction

  // Hand this instance's scope to the testbench, which calls the functions above through it
  initial fa_bank_backdoor_register();

endmodule

bind fakeram7_256x256 tb_bank_backdoor u_backdoor ();

// Directory macro backdoor

module tb_dir_backdoor;

  import "DPI-C" context function void fa_dir_backdoor_register();

  export "DPI-C" function fa_dir_backdoor_read;
  export "DPI-C" function fa_dir_backdoor_flip;

  // Read bits 31:0 (word 0) or 38:32 (word 1) of a row
  function automatic int unsigned fa_dir_backdoor_read(input int unsigned row,
                                                       input int unsigned word);
    if (word[0]) return 32'(fakeram7_2048x39.mem[row[10:0]][38:32]);
    return fakeram7_2048x39.mem[row[10:0]][31:0];
  endfunction

  // Invert one stored bit
  function automatic void fa_dir_backdoor_flip(input int unsigned row, input int unsigned index);
    fakeram7_2048x39.mem[row[10:0]][index[5:0]] = !fakeram7_2048x39.mem[row[10:0]][index[5:0]];
  endfunction

  initial fa_dir_backdoor_register();

endmodule

bind fakeram7_2048x39 tb_dir_backdoor u_dir_backdoor ();
