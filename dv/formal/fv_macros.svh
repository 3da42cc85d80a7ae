// Assertion macros left out of the proofs

// Stand in for the assertion macros, whose implications and sampled-value functions the proof
// front end cannot read. The units' own proof lemmas use plain clocked assertions instead.
`define FA_ASSERT_SVH
`define FA_ASSERT(name, prop, clk, rst_n)
`define FA_ASSERT_KNOWN(name, sig, clk, rst_n)
`define FA_COVER(name, prop, clk, rst_n)
`define FA_ASSERT_COMB(name, prop)
