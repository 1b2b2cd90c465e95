// Fixed delay line

module bbp_acq_delay #(
    parameter int unsigned LENGTH = 127,
    parameter int unsigned WIDTH  = 39
) (
    // Leave clock and reset unused in a zero-length line
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             clk,
    input  logic             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] din,
    output logic [WIDTH-1:0] dout
);

  localparam int unsigned FLOP_BITS = 4096;

  if (LENGTH == 0) begin : g_wire
    assign dout = din;
  end else if ((LENGTH * WIDTH <= FLOP_BITS) || (LENGTH < 5)) begin : g_flops
    logic [LENGTH-1:0][WIDTH-1:0] line;

    // Shift the line
    always_ff @(posedge clk) begin
      line[0] <= din;
      for (int i = 1; i < LENGTH; i++) begin
        line[i] <= line[i-1];
      end
    end
    assign dout = line[LENGTH-1];
  end else begin : g_ram
    // Keep two entries in each word of a one-port RAM, so a read and a write take alternate cycles.
    // The RAM part takes an odd length, with one more register at the input where needed.
    localparam int unsigned CORE_LENGTH = LENGTH - 1;
    localparam int unsigned RAM_LENGTH = (CORE_LENGTH % 2 == 1) ? CORE_LENGTH : CORE_LENGTH - 1;
    localparam int unsigned SPAN = (RAM_LENGTH - 1) / 2;
    localparam int unsigned ADDR_W = $clog2(SPAN);
    localparam int unsigned WORDS = 1 << ADDR_W;
    localparam int unsigned MACRO_DEPTH = (WORDS >= 512) ? 2048 : (WORDS >= 128) ? WORDS : 64;
    localparam int unsigned MACRO_WIDTH = (WORDS >= 512) ? 39 : (WORDS == 256) ? 128 :
        (WORDS == 128) ? 64 : 28;

    logic [WIDTH-1:0] ram_din;
    logic [WIDTH-1:0] low_hold;
    logic [WIDTH-1:0] high_hold;
    logic [2*WIDTH-1:0] ram_rdata;
    logic write_phase;
    logic read_phase;
    logic [ADDR_W-1:0] write_addr;
    logic [ADDR_W-1:0] read_addr;

    // Pad an even length with one register
    if (RAM_LENGTH != CORE_LENGTH) begin : g_pad
      always_ff @(posedge clk) begin
        ram_din <= din;
      end
    end else begin : g_no_pad
      assign ram_din = din;
    end

    // Alternate read and write. The read phase is its own register, the complement of the write
    // phase, so that the macro controls and the data registers do not share one fan-out.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_phase <= 1'b0;
        read_phase  <= 1'b1;
        write_addr  <= '0;
      end else begin
        write_phase <= !write_phase;
        read_phase  <= write_phase;
        if (write_phase) begin
          write_addr <= write_addr + 1'b1;
        end
      end
    end

    assign read_addr = write_addr - ADDR_W'(SPAN);

    // Pair the entries. Hold the second entry of a read word in its own register, because the
    // read-first RAM updates rdata on the write cycle too.
    always_ff @(posedge clk) begin
      if (read_phase) begin
        low_hold <= ram_din;
      end
      if (!read_phase) begin
        high_hold <= ram_rdata[2*WIDTH-1:WIDTH];
      end
    end

    bbp_acq_ram #(
        .DEPTH      (WORDS),
        .WIDTH      (2 * WIDTH),
        .MACRO_DEPTH(MACRO_DEPTH),
        .MACRO_WIDTH(MACRO_WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (1'b1),
        .we   (write_phase),
        .addr (write_phase ? write_addr : read_addr),
        .wdata({ram_din, low_hold}),
        .rdata(ram_rdata)
    );

    // Register the output to keep the macro and the read select away from the logic after it
    always_ff @(posedge clk) begin
      dout <= read_phase ? high_hold : ram_rdata[WIDTH-1:0];
    end
  end

endmodule
