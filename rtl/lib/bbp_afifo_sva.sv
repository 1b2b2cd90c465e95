// Asynchronous FIFO checker

module bbp_afifo_sva #(
    parameter int unsigned DEPTH_LOG2 = 3,
    localparam int unsigned PTR_W = DEPTH_LOG2 + 1
) (
    input logic             wclk,
    input logic             wrst_n,
    input logic             rclk,
    input logic             winc,
    input logic             wfull,
    input logic             wbusy,
    input logic             rinc,
    input logic             rempty,
    input logic             flush,
    input logic             write_accept,
    input logic [PTR_W-1:0] write_bin,
    input logic [PTR_W-1:0] read_bin
);

  localparam logic [PTR_W-1:0] DEPTH = PTR_W'(1) << DEPTH_LOG2;

  logic [PTR_W-1:0] fill;
  logic settled;

  // Compare the true pointers of both sides
  // The pointers only mean a fill level once both sides are out of their combined resets, which
  // flush and wbusy already include.
  assign fill = write_bin - read_bin;
  assign settled = !flush && !wbusy;

  // Check writes and reads
  a_write_not_full :
  assert property (@(posedge wclk) disable iff (!settled) write_accept |-> (fill < DEPTH))
  else $error("afifo: write into a full FIFO");

  a_write_only_when_free :
  assert property (@(posedge wclk) disable iff (!wrst_n) write_accept |-> winc && !wfull && !wbusy)
  else $error("afifo: write accepted while full or busy");

  a_read_not_empty :
  assert property (@(posedge rclk) disable iff (!settled) (rinc && !rempty) |-> (fill != '0))
  else $error("afifo: read from an empty FIFO");

  a_fill_in_range :
  assert property (@(posedge rclk) disable iff (!settled) fill <= DEPTH)
  else $error("afifo: pointers out of range");

  // FIFO at its fullest
  c_fifo_full :
  cover property (@(posedge wclk) disable iff (!settled) wfull && fill == DEPTH);

endmodule

bind bbp_afifo bbp_afifo_sva #(
    .DEPTH_LOG2(DEPTH_LOG2)
) u_afifo_sva (
    .wclk        (wclk),
    .wrst_n      (wrst_n),
    .rclk        (rclk),
    .winc        (winc),
    .wfull       (wfull),
    .wbusy       (wbusy),
    .rinc        (rinc),
    .rempty      (rempty),
    .flush       (flush),
    .write_accept(write_accept),
    .write_bin   (write_bin),
    .read_bin    (read_bin)
);
