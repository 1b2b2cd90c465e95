// Scheduler RAM checks

module bbp_sched_store_sva (
    input logic clk,
    input logic snap_read,
    input logic cfg_issue,
    input logic cfg_we
);

  // Check host accesses avoid the snapshot
  a_cfg_outside_snapshot :
  assert property (@(posedge clk) snap_read |-> !cfg_issue);

  // Cover host reads and writes
  c_cfg_read :
  cover property (@(posedge clk) cfg_issue && !cfg_we);
  c_cfg_write :
  cover property (@(posedge clk) cfg_issue && cfg_we);

endmodule

bind bbp_sched_store bbp_sched_store_sva u_store_sva (
    .clk      (clk),
    .snap_read(snap_read),
    .cfg_issue(cfg.issue),
    .cfg_we   (cfg.we)
);
