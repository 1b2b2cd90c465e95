// Asynchronous FIFO

// A reset of either side empties the whole FIFO through a handshake. The write side raises
// restart_req while wrst_n is low. The read side flushes (read pointer follows the synchronized
// write pointer, rempty high) while rrst_n is low or restart_req is seen, and holds restart_ack
// until restart_req has dropped and the write pointer it sees is zero. The write side zeroes its
// pointer and refuses writes while it sees restart_ack. The write pointer therefore jumps only
// while the read side is flushing, so the Gray code never changes by more than one bit while
// the read side uses it. Writes resume after the handshake ends.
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

  ptr_t write_bin;
  ptr_t write_gray;
  ptr_t read_gray_w;
  ptr_t read_bin_w;
  logic restart_req;
  logic restart_ack_w;
  logic write_accept;

  ptr_t read_bin;
  ptr_t read_gray;
  ptr_t write_gray_r;
  logic restart_req_r;
  logic restart_ack;
  logic flush;

  // Cross pointers and handshake
  // The pointer synchronizers have no reset because a reset value would fake a pointer match.
  bbp_sync #(
      .WIDTH(PTR_W)
  ) u_read_ptr_sync (
      .clk  (wclk),
      .rst_n(1'b1),
      .d    (read_gray),
      .q    (read_gray_w)
  );

  bbp_sync #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_ack_sync (
      .clk  (wclk),
      .rst_n(wrst_n),
      .d    (restart_ack),
      .q    (restart_ack_w)
  );

  bbp_sync #(
      .WIDTH(PTR_W)
  ) u_write_ptr_sync (
      .clk  (rclk),
      .rst_n(1'b1),
      .d    (write_gray),
      .q    (write_gray_r)
  );

  // The request synchronizer keeps running through a read-side reset. Resetting it would hide a
  // pending request for two edges after the release, and the acknowledge would then pulse twice.
  bbp_sync #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_req_sync (
      .clk  (rclk),
      .rst_n(1'b1),
      .d    (restart_req),
      .q    (restart_req_r)
  );

  // Write side status
  assign read_bin_w = gray_to_bin(read_gray_w);
  assign wfull = (write_bin[PTR_W-1] != read_bin_w[PTR_W-1])
      && (write_bin[PTR_W-2:0] == read_bin_w[PTR_W-2:0]);
  assign wbusy = !wrst_n || restart_req || restart_ack_w;
  assign write_accept = winc && !wfull && !wbusy;

  // Request restart
  always_ff @(posedge wclk) begin
    if (!wrst_n) begin
      restart_req <= 1'b1;
    end else if (restart_ack_w) begin
      restart_req <= 1'b0;
    end
  end

  // Advance or zero write pointer
  always_ff @(posedge wclk) begin
    if (restart_ack_w) begin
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

  // Acknowledge restart
  always_ff @(posedge rclk) begin
    if (!rrst_n || restart_req_r) begin
      restart_ack <= 1'b1;
    end else if (write_gray_r == '0) begin
      restart_ack <= 1'b0;
    end
  end

  // Follow or advance read pointer
  assign flush = !rrst_n || restart_req_r || restart_ack;

  always_ff @(posedge rclk) begin
    if (flush) begin
      read_bin  <= gray_to_bin(write_gray_r);
      read_gray <= write_gray_r;
    end else if (rinc && !rempty) begin
      read_bin  <= read_bin + 1'b1;
      read_gray <= bin_to_gray(read_bin + 1'b1);
    end
  end

  // Read side status
  assign rempty = flush || (read_gray == write_gray_r);
  assign rdata  = mem[read_bin[DEPTH_LOG2-1:0]];

endmodule
