// Macro contents for the testbench

// Fill words from a 32-bit xorshift, or with zeros when the seed is 0
`define TB_RAM_FILL(MACRO, ROWS, WIDTH)                                              \
  module tb_fill_``MACRO;                                                            \
    import "DPI-C" context function void fa_ram_fill_register_``MACRO();            \
    export "DPI-C" function fa_ram_fill_``MACRO;                                     \
    function automatic void fa_ram_fill_``MACRO(input int unsigned seed);            \
      int unsigned state = seed;                                                     \
      for (int row = 0; row < ROWS; row++) begin                                     \
        for (int chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin                \
          for (int bit_index = 0; bit_index < 32; bit_index++) begin                 \
            if (chunk * 32 + bit_index < WIDTH) begin                                \
              MACRO.mem[row][chunk*32+bit_index] = seed != 0 && state[bit_index];    \
            end                                                                      \
          end                                                                        \
          state = state ^ (state << 13);                                             \
          state = state ^ (state >> 17);                                             \
          state = state ^ (state << 5);                                              \
        end                                                                          \
      end                                                                            \
    endfunction                                                                      \
    initial fa_ram_fill_register_``MACRO();                                          \
  endmodule                                                                          \
  bind MACRO tb_fill_``MACRO u_fill ();

`TB_RAM_FILL(fakeram7_256x256, 256, 256)
`TB_RAM_FILL(fakeram7_64x256, 64, 256)
`TB_RAM_FILL(fakeram7_2048x39, 2048, 39)
`TB_RAM_FILL(fakeregfile_128x64, 128, 64)
