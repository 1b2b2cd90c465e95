// Asynchronous FIFO

module bbp_afifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH_LOG2 = 3
) (
    input  logic             wclk,
    input  logic             wrst_n,
    input  logic             winc,
    input  logic [WIDTH-1:0] wdata,
    output logic             wfull,
    output logic             wbusy,

    input  logic             rclk,
    input  logic             rrst_n,
    input  logic             rinc,
    output logic [WIDTH-1:0] rdata,
    output logic             rempty
);

  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;
  localparam int unsigned PTR_W = DEPTH_LOG2 + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t value);
    return value ^ (value >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t value);
    ptr_t result;
    result[PTR_W-1] = value[PTR_W-1];
    for (int bit_index = PTR_W - 2; bit_index >= 0; bit_index--) begin
      result[bit_index] = result[bit_index+1] ^ value[bit_index];
    end
    return result;
  endfunction

  logic [WIDTH-1:0] mem[DEPTH];

  logic read_reset_w_n;
  logic write_reset_r_n;
  logic read_view_n;
  // Each combined reset is a synchronous reset here and the asynchronous input of a reset
  // synchronizer on the other side, which is the intent.
  /* verilator lint_off SYNCASYNCNET */
  logic write_active_n;
  logic read_active_n;
  /* verilator lint_on SYNCASYNCNET */

  ptr_t write_bin;
  ptr_t write_gray;
  ptr_t read_gray_w;
  ptr_t read_bin_w;
  logic write_accept;

  ptr_t read_bin;
  ptr_t read_gray;
  ptr_t write_gray_r;
  logic flush;

  // Cross the resets
  // A reset of either side resets both. The read side also waits for the release of the write
  // side, so both pointers leave reset at zero, the write side first, and no pointer jumps.
  bbp_rst_sync u_read_reset_sync (
      .clk      (wclk),
      .rst_in_n (rrst_n),
      .rst_out_n(read_reset_w_n)
  );

  assign write_active_n = wrst_n && read_reset_w_n;

  bbp_rst_sync u_write_reset_sync (
      .clk      (rclk),
      .rst_in_n (write_active_n),
      .rst_out_n(write_reset_r_n)
  );

  assign read_active_n = rrst_n && write_reset_r_n;

  // Release the read pointer copy after the read side
  // A write reset clears the read pointer only at the next read edge, which can come after the
  // write side has left reset. The copy is held at zero until the read side is out of reset too.
  bbp_rst_sync u_read_active_sync (
      .clk      (wclk),
      .rst_in_n (read_active_n),
      .rst_out_n(read_view_n)
  );

  // Cross pointers
  // The crossing holds only while each pointer's bits reach their first synchronizer flops less
  // than one period of the faster clock apart, and while the word read from mem settles before it
  // is popped, two read periods after its write at the earliest. Timing must bound every path
  // between the clocks, the reset synchronizer inputs included, to one period of the faster
  // clock (one core period in the band FIFOs), because cutting them leaves placement free.
  bbp_sync #(
      .WIDTH(PTR_W)
  ) u_read_ptr_sync (
      .clk  (wclk),
      .rst_n(read_view_n),
      .d    (read_gray),
      .q    (read_gray_w)
  );

  bbp_sync #(
      .WIDTH(PTR_W)
  ) u_write_ptr_sync (
      .clk  (rclk),
      .rst_n(read_active_n),
      .d    (write_gray),
      .q    (write_gray_r)
  );

  // Write side status
  assign read_bin_w = gray_to_bin(read_gray_w);
  assign wfull = (write_bin[PTR_W-1] != read_bin_w[PTR_W-1])
      && (write_bin[PTR_W-2:0] == read_bin_w[PTR_W-2:0]);
  assign wbusy = !write_active_n;
  assign write_accept = winc && !wfull && !wbusy;

  // Advance write pointer
  always_ff @(posedge wclk) begin
    if (!write_active_n) begin
      write_bin  <= '0;
      write_gray <= '0;
    end else if (write_accept) begin
      write_bin  <= write_bin + 1'b1;
      write_gray <= bin_to_gray(write_bin + 1'b1);
    end
  end

  // Store word
  always_ff @(posedge wclk) begin
    if (write_accept) begin
      mem[write_bin[DEPTH_LOG2-1:0]] <= wdata;
    end
  end

  // Advance read pointer
  assign flush = !read_active_n;

  always_ff @(posedge rclk) begin
    if (flush) begin
      read_bin  <= '0;
      read_gray <= '0;
    end else if (rinc && !rempty) begin
      read_bin  <= read_bin + 1'b1;
      read_gray <= bin_to_gray(read_bin + 1'b1);
    end
  end

  // Read side status
  assign rempty = flush || (read_gray == write_gray_r);
  assign rdata  = mem[read_bin[DEPTH_LOG2-1:0]];

endmodule
