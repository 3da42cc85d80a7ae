// Move unit properties for the simulator

module fv_move_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic write_accept_i,
    input logic copy_i,
    input logic fresh_image_i,
    input logic on_path_i,
    input logic busy_i,
    input logic done_i,
    input logic ok_i,
    input logic wrote_i,
    input logic [3:0] reads_i,
    input logic [3:0] writes_i,
    input logic [3:0] ops_bound_i,
    input logic [3:0] dwell_i
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); FreshImage :
  assert property (write_accept_i |-> fresh_image_i)
  else $error("FreshImage failed");
  WriteOnPath :
  assert property (write_accept_i && copy_i |-> on_path_i)
  else $error("WriteOnPath failed");
  OpsBounded :
  assert property (busy_i |-> reads_i <= ops_bound_i && writes_i <= ops_bound_i)
  else $error("OpsBounded failed");
  DoneWithLastWrite :
  assert property (done_i && copy_i |-> (!ok_i || writes_i == ops_bound_i) &&
                   (writes_i == 4'd0 || wrote_i))
  else $error("DoneWithLastWrite failed");
  OwnCyclesBounded :
  assert property (busy_i |-> dwell_i <= 4'd3)
  else $error("OwnCyclesBounded failed");

endmodule

bind fv_move fv_write_sva u_write_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .write_accept_i  (write_accept),
    .verify_i        (op_q == fa_pkg::PLACE_VERIFY),
    .in_partition_i  (in_partition),
    .abstract_zero_i (abstract_zero),
    .written_before_i(bucket_written_q[write_side][write_bucket]),
    .kept_ok_i       (kept_ok),
    .make_ok_i       (make_ok),
    .single_ok_i     (single_ok),
    .break_ok_i      (break_ok),
    .resident_kept_i (resident_kept)
);

bind fv_move fv_move_sva u_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .write_accept_i(write_accept),
    .copy_i        (op_q == fa_pkg::PLACE_COPY),
    .fresh_image_i (fresh_image),
    .on_path_i     (on_path),
    .busy_i        (!req_ready),
    .done_i        (done),
    .ok_i          (ok),
    .wrote_i       (wrote_q),
    .reads_i       (reads_q),
    .writes_i      (writes_q),
    .ops_bound_i   (ops_bound),
    .dwell_i       (dwell)
);
