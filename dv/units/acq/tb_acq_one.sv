// Acquisition unit test, one FFT path

module tb_acq_one;
  tb_acq_bench #(
      .FFT_PATHS(1),
      .LONG_RUN (1'b0)
  ) u_bench ();
endmodule
