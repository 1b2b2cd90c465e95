// Acquisition unit test, two FFT paths

module tb_acq;
`ifdef ACQ_LONG
  tb_acq_bench #(
      .FFT_PATHS(2),
      .LONG_RUN (1'b1)
  ) u_bench ();
`else
  tb_acq_bench #(
      .FFT_PATHS(2),
      .LONG_RUN (1'b0)
  ) u_bench ();
`endif
endmodule
