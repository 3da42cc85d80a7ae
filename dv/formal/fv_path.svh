// Path check shared by the search and execution proofs

`ifndef FV_PATH_SVH
`define FV_PATH_SVH

// A found path has at most MaxMoves moves, starts in A or B, and names every bucket once per bank
function automatic logic fv_path_ok(logic found, logic [2:0] moves, logic first_side,
                                    logic [fa_pkg::MaxMoves:0][fa_pkg::BucketIdxW-1:0] bucket,
                                    logic [fa_pkg::BucketIdxW-1:0] bucket_a,
                                    logic [fa_pkg::BucketIdxW-1:0] bucket_b, int unsigned small_w);
  logic ok;
  ok = moves <= 3'(fa_pkg::MaxMoves) && bucket[0] == (first_side ? bucket_b : bucket_a);
  for (int i = 0; i <= fa_pkg::MaxMoves; i++) begin
    if (i <= int'(moves) && (bucket[i] >> small_w) != '0) begin
      ok = 1'b0;
    end
    for (int j = i + 1; j <= fa_pkg::MaxMoves; j++) begin
      if (j <= int'(moves) && (j - i) % 2 == 0 && bucket[i] == bucket[j]) begin
        ok = 1'b0;
      end
    end
  end
  return !found || ok;
endfunction

`endif
