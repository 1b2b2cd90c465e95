// Accumulator port checks

module bbp_acq_accum_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] port_read,
    input logic [1:0] port_write
);

  // Never read and write one bank in the same cycle
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_port_apart :
    assert property (@(posedge clk) disable iff (!rst_n) !(port_read[b] && port_write[b]))
    else $error("acq accum: bank %0d read and written in one cycle", b);
  end

endmodule

bind bbp_acq_accum bbp_acq_accum_sva u_accum_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .port_read (port_read),
    .port_write(port_write)
);
