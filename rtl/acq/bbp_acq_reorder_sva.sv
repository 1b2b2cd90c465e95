// Spectrum copy-out checker

module bbp_acq_reorder_sva (
    input logic clk,
    input logic rst_n,
    input logic copying,
    input logic read_valid,
    input logic scale_valid,
    input logic copy_valid,
    input logic copy_done
);

  // Leave reset with the copy-out pipeline empty
  a_empty_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rst_n
  ) |-> !(copying || read_valid || scale_valid || copy_valid || copy_done))
  else $error("acq reorder: copy-out pipeline not empty after reset");

  // Move each copied word one stage per cycle
  a_copy_follows_scale :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (copy_valid == $past(
      scale_valid
  )))
  else $error("acq reorder: copy_valid does not follow scale_valid");

endmodule

bind bbp_acq_reorder bbp_acq_reorder_sva u_reorder_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .copying    (copying),
    .read_valid (read_valid),
    .scale_valid(scale_valid),
    .copy_valid (copy_valid),
    .copy_done  (copy_done)
);
