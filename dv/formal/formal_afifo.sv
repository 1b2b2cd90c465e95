// Asynchronous FIFO ordering proof

module formal_afifo #(
    parameter int unsigned DEPTH_LOG2 = 1
) (
    input logic wclk,
    input logic rclk,
    input logic wrst_in,
    input logic rrst_in,
    input logic winc,
    input logic rinc,
    input logic mark_first,
    input logic mark_second
);

  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;
  localparam int unsigned COUNT_W = DEPTH_LOG2 + 2;
  localparam int unsigned POWER_UP_EDGES = 3;

  // Data values of the two followed words
  localparam logic [1:0] PLAIN = 2'd0;
  localparam logic [1:0] FIRST = 2'd1;
  localparam logic [1:0] SECOND = 2'd2;

  logic               wrst_n;
  logic               rrst_n;
  logic [        1:0] write_edges;
  logic [        1:0] read_edges;
  logic               powered;
  logic [        1:0] wdata;
  logic               wfull;
  logic               wbusy;
  logic [        1:0] rdata;
  logic               rempty;
  logic               write_take;
  logic               read_take;
  logic               was_busy;

  // Followed words
  logic               first_written;
  logic               second_written;
  logic               first_read;
  logic               second_read;
  logic               first_reset_write;
  logic               first_reset_read;
  logic               second_reset_write;
  logic               second_reset_read;
  logic               first_lost;
  logic               second_lost;

  // Word counts, modulo four FIFO depths
  logic [COUNT_W-1:0] write_total;
  logic [COUNT_W-1:0] read_total;
  logic [COUNT_W-1:0] held;
  logic               any_read;

  // Hold both sides in reset at power-up
  initial begin
    wrst_n = 1'b0;
    rrst_n = 1'b0;
    write_edges = '0;
    read_edges = '0;
  end

  assign powered = (write_edges == 2'(POWER_UP_EDGES)) && (read_edges == 2'(POWER_UP_EDGES));

  always @(posedge wclk) begin
    wrst_n <= wrst_in;
    if (write_edges != 2'(POWER_UP_EDGES)) begin
      write_edges <= write_edges + 1'b1;
    end
  end

  always @(posedge rclk) begin
    rrst_n <= rrst_in;
    if (read_edges != 2'(POWER_UP_EDGES)) begin
      read_edges <= read_edges + 1'b1;
    end
  end

  always_comb begin
    if (!powered) begin
      assume (!wrst_in && !rrst_in);
    end
  end

`ifndef RESETS_ANYWHERE
  // Keep both sides out of reset after power-up
  always_comb begin
    if (powered) begin
      assume (wrst_in && rrst_in);
    end
  end
`endif

  // Pick the followed words
  // Every other word carries PLAIN. The FIFO never looks at its data, so two followed words at
  // free positions stand for every pair of words written.
  always_comb begin
    wdata = PLAIN;
    if (!first_written && mark_first) begin
      wdata = FIRST;
    end else if (first_written && !second_written && mark_second) begin
      wdata = SECOND;
    end
  end

  // The synchronizers are plain two-edge delays here, so a bit that settles one edge late is not
  // modelled. The Gray code covers that case by design.
  bbp_afifo #(
      .WIDTH     (2),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) dut (
      .wclk  (wclk),
      .wrst_n(wrst_n),
      .winc  (winc),
      .wdata (wdata),
      .wfull (wfull),
      .wbusy (wbusy),
      .rclk  (rclk),
      .rrst_n(rrst_n),
      .rinc  (rinc),
      .rdata (rdata),
      .rempty(rempty)
  );

  assign write_take = winc && !wfull && !wbusy && wrst_n;
  assign read_take  = rinc && !rempty && rrst_n;

  // Follow the words on the write side
  // A followed word counts as lost once either reset is seen low after it was written.
  initial begin
    first_written = 1'b0;
    second_written = 1'b0;
    first_reset_write = 1'b0;
    second_reset_write = 1'b0;
    write_total = '0;
    was_busy = 1'b1;
  end

  always @(posedge wclk) begin
    was_busy <= wbusy;
    if (write_take) begin
      write_total <= write_total + 1'b1;
      if (wdata == FIRST) begin
        first_written <= 1'b1;
      end
      if (wdata == SECOND) begin
        second_written <= 1'b1;
      end
    end
    if (!wrst_n && first_written) begin
      first_reset_write <= 1'b1;
    end
    if (!wrst_n && second_written) begin
      second_reset_write <= 1'b1;
    end
  end

  // Follow the words on the read side
  initial begin
    first_read = 1'b0;
    second_read = 1'b0;
    first_reset_read = 1'b0;
    second_reset_read = 1'b0;
    read_total = '0;
    any_read = 1'b0;
  end

  always @(posedge rclk) begin
    if (read_take) begin
      read_total <= read_total + 1'b1;
      any_read   <= 1'b1;
      if (rdata == FIRST) begin
        first_read <= 1'b1;
      end
      if (rdata == SECOND) begin
        second_read <= 1'b1;
      end
    end
    if (!rrst_n && first_written) begin
      first_reset_read <= 1'b1;
    end
    if (!rrst_n && second_written) begin
      second_reset_read <= 1'b1;
    end
  end

  assign first_lost  = first_reset_write || first_reset_read;
  assign second_lost = second_reset_write || second_reset_read;
  assign held        = write_total - read_total;

  // Check every followed word read
  always_ff @(posedge rclk) begin
    if (read_take && rdata == FIRST) begin
      a_read_written_first : assert (first_written);
      a_read_once_first : assert (!first_read);
      a_read_order_first : assert (!second_read);
      a_read_after_reset_first : assert (!first_lost);
    end
    if (read_take && rdata == SECOND) begin
      a_read_written_second : assert (second_written);
      a_read_once_second : assert (!second_read);
      a_read_order_second : assert (first_read || first_lost);
      a_read_after_reset_second : assert (!second_lost);
    end
    if (read_take) begin
      a_read_known : assert (rdata != 2'd3);
    end
  end

`ifndef RESETS_ANYWHERE
  always_ff @(posedge wclk) begin
    if (write_take) begin
      a_write_room : assert (held < COUNT_W'(DEPTH));
    end
  end
`endif

  // Cover a full FIFO, a wrap of the pointers and resets in traffic
  always_ff @(posedge wclk) begin
    c_full : cover (powered && wrst_n && wfull && !wbusy);
  end

  always_ff @(posedge rclk) begin
    c_wrapped : cover (powered && read_take && read_total > COUNT_W'(2 * DEPTH));
`ifdef RESETS_ANYWHERE
    c_read_after_restart : cover (read_take && any_read && rdata == SECOND && first_lost);
`endif
  end

`ifdef RESETS_ANYWHERE
  // Cover every phase of both reset synchronizers and a write just after release
  always_ff @(posedge wclk) begin
    c_read_reset_half : cover (powered && dut.u_read_reset_sync.chain == 2'b01);
    c_read_view_half : cover (powered && dut.u_read_active_sync.chain == 2'b01);
    c_write_after_reset : cover (powered && was_busy && write_take && first_written);
    c_write_before_read_clear : cover (powered && write_take && dut.flush && dut.read_bin != '0);
  end

  always_ff @(posedge rclk) begin
    c_write_reset_half : cover (powered && dut.u_write_reset_sync.chain == 2'b01);
    c_read_held_in_reset : cover (powered && rrst_n && !wbusy && dut.flush && write_total != '0);
  end
`endif

endmodule
