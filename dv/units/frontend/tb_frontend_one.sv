// Front end testbench, one band

module tb_frontend_one;

  tb_frontend #(.NUM_BANDS(1)) u_tb ();

endmodule
