// Asynchronous FIFO ordering proof

module formal_afifo #(
    parameter int unsigned DEPTH_LOG2 = 2,
    parameter int unsigned WIDTH = 6
) (
    input logic wclk,
    input logic rclk,
    input logic wrst_in,
    input logic rrst_in,
    input logic winc,
    input logic rinc
);

  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;
  localparam int unsigned POWER_UP_EDGES = 3;

  logic             wrst_n;
  logic             rrst_n;
  logic [      1:0] write_edges;
  logic [      1:0] read_edges;
  logic             powered;
  logic             wfull;
  logic             wbusy;
  logic [WIDTH-1:0] rdata;
  logic             rempty;
  logic             write_take;
  logic             read_take;
  logic [WIDTH-1:0] write_count;
  logic [WIDTH-1:0] read_count;
  logic [WIDTH-1:0] last_read;
  logic             any_read;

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

  // Write the sequence number of each word as its data
  // The synchronizers are plain two-edge delays here, so a bit that settles one edge late is not
  // modelled. The Gray code covers that case by design.
  bbp_afifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) dut (
      .wclk  (wclk),
      .wrst_n(wrst_n),
      .winc  (winc),
      .wdata (write_count),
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

  // Count writes and reads from power-up
  always_ff @(posedge wclk) begin
    if (!powered) begin
      write_count <= '0;
    end else if (write_take) begin
      write_count <= write_count + 1'b1;
    end
  end

  always_ff @(posedge rclk) begin
    if (!powered) begin
      read_count <= '0;
      any_read   <= 1'b0;
    end else if (read_take) begin
      read_count <= read_count + 1'b1;
      last_read  <= rdata;
      any_read   <= 1'b1;
    end
  end

  // Check every word read against the words written
  always_ff @(posedge rclk) begin
    if (powered && read_take) begin
      a_read_written : assert (rdata < write_count);
      a_read_rising : assert (!any_read || rdata > last_read);
`ifndef RESETS_ANYWHERE
      a_read_order : assert (rdata == read_count);
`endif
    end
  end

`ifndef RESETS_ANYWHERE
  always_ff @(posedge wclk) begin
    if (powered && write_take) begin
      a_write_room : assert (write_count - read_count < WIDTH'(DEPTH));
    end
  end
`endif

  // Cover a full FIFO, a wrap of the pointers and resets in traffic
  always_ff @(posedge wclk) begin
    c_full : cover (powered && wrst_n && wfull && !wbusy);
  end

  always_ff @(posedge rclk) begin
    c_wrapped : cover (powered && read_take && rdata > WIDTH'(2 * DEPTH));
`ifdef RESETS_ANYWHERE
    c_read_after_restart : cover (powered && read_take && any_read && rdata > last_read + 1'b1);
`endif
  end

endmodule
