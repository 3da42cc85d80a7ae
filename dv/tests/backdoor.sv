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

// Directory macro read monitor

module tb_dir_read_monitor (
    input logic        clk,
    input logic        ce_in,
    input logic        we_in,
    input logic [10:0] addr_in
);

  import "DPI-C" context function void fa_dir_monitor_register();

  export "DPI-C" function fa_dir_monitor_watch;
  export "DPI-C" function fa_dir_monitor_reads;

  int unsigned watched_row = 32'hffff_ffff;
  int unsigned reads = 0;

  // Count the reads of the watched row
  always @(posedge clk) begin
    if (ce_in && !we_in && watched_row < 2048 && addr_in == watched_row[10:0]) reads = reads + 1;
  end

  // Watch one row from now on, or none with a row above 2047
  function automatic void fa_dir_monitor_watch(input int unsigned row);
    watched_row = row;
    reads = 0;
  endfunction

  function automatic int unsigned fa_dir_monitor_reads();
    return reads;
  endfunction

  initial fa_dir_monitor_register();

endmodule

bind fakeram7_2048x39 tb_dir_read_monitor u_dir_read_monitor (
    .clk(clk),
    .ce_in(ce_in),
    .we_in(we_in),
    .addr_in(addr_in)
);
