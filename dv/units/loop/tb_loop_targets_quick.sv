// Loop-level targets, short run

module tb_loop_targets_quick;

  // Widen the phase bound
  // The deviation of 3,000 correlated epochs scatters by about 9%.
  tb_loop_targets #(
      .SETTLE_EPOCHS  (500),
      .MEASURE_EPOCHS (3000),
      .SIGMA_TOLERANCE(0.25),
      .MP_EPOCHS      (2500),
      .MP_AVERAGE     (400),
      .MP_STRIDE      (3)
  ) targets ();

endmodule
