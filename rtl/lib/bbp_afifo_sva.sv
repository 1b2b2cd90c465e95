// Asynchronous FIFO checker

module bbp_afifo_sva #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH_LOG2 = 3,
    localparam int unsigned PTR_W = DEPTH_LOG2 + 1
) (
    input logic             wclk,
    input logic             wrst_n,
    input logic             rclk,
    input logic             winc,
    input logic [WIDTH-1:0] wdata,
    input logic             wfull,
    input logic             wbusy,
    input logic             rinc,
    input logic [WIDTH-1:0] rdata,
    input logic             rempty,
    input logic             flush,
    input logic             write_accept,
    input logic [PTR_W-1:0] write_bin,
    input logic [PTR_W-1:0] read_bin
);

  localparam logic [PTR_W-1:0] DEPTH = PTR_W'(1) << DEPTH_LOG2;

  logic [PTR_W-1:0] fill;
  logic settled;
  logic read_take;

  // Word counts since the latest restart of each side
  int unsigned write_index;
  int unsigned read_index;
  int unsigned held;

  // Followed word
  logic tracking;
  int unsigned track_index;
  logic [WIDTH-1:0] track_data;

  // Compare the true pointers of both sides
  // The pointers only mean a fill level once both sides are out of their combined resets, which
  // flush and wbusy already include.
  assign fill = write_bin - read_bin;
  assign settled = !flush && !wbusy;
  assign read_take = rinc && !rempty;

  // Count words and follow one at a time
  // A reset of either side holds wbusy for at least one write edge and flush for at least one
  // read edge before any word moves again, so both counts restart from zero together. While the
  // read side is in flush it has read nothing since the restart, whatever its count still holds.
  always @(posedge wclk) begin
    if (wbusy) begin
      write_index <= 0;
      tracking    <= 1'b0;
    end else if (write_accept) begin
      write_index <= write_index + 1;
      if (!tracking || read_index > track_index) begin
        tracking    <= 1'b1;
        track_index <= write_index;
        track_data  <= wdata;
      end
    end
  end

  always @(posedge rclk) begin
    if (flush) begin
      read_index <= 0;
    end else if (read_take) begin
      read_index <= read_index + 1;
    end
  end

  assign held = flush ? write_index : write_index - read_index;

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

  // Check the words against the ports
  a_write_room :
  assert property (@(posedge wclk) write_accept |-> held < int'(DEPTH))
  else $error("afifo: %0d words held at a write", held);

  a_read_written :
  assert property (@(posedge rclk) read_take |-> read_index < write_index)
  else $error("afifo: read %0d of %0d words since the restart", read_index + 1, write_index);

  a_read_order :
  assert property (@(posedge rclk) read_take && tracking && read_index == track_index
                   |-> rdata == track_data)
  else $error("afifo: word %0d read as %0h, written as %0h", read_index, rdata, track_data);

  // FIFO at its fullest
  c_fifo_full :
  cover property (@(posedge wclk) disable iff (!settled) wfull && fill == DEPTH);

endmodule

bind bbp_afifo bbp_afifo_sva #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_afifo_sva (
    .wclk        (wclk),
    .wrst_n      (wrst_n),
    .rclk        (rclk),
    .winc        (winc),
    .wdata       (wdata),
    .wfull       (wfull),
    .wbusy       (wbusy),
    .rinc        (rinc),
    .rdata       (rdata),
    .rempty      (rempty),
    .flush       (flush),
    .write_accept(write_accept),
    .write_bin   (write_bin),
    .read_bin    (read_bin)
);
