// Acquisition RAM tiled from macro shapes

module bbp_acq_ram #(
    parameter  int unsigned DEPTH       = 1024,
    parameter  int unsigned WIDTH       = 256,
    parameter  int unsigned MACRO_DEPTH = 256,
    parameter  int unsigned MACRO_WIDTH = 256,
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned TILE_ADDR_W = (MACRO_DEPTH > 1) ? $clog2(MACRO_DEPTH) : 1;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLS * MACRO_WIDTH;

  logic [PADDED_W-1:0] padded_wdata;
  logic [ROWS-1:0][PADDED_W-1:0] row_rdata;
  logic [ROW_W-1:0] row_sel;
  logic [ROW_W-1:0] read_row;
  logic [TILE_ADDR_W-1:0] tile_addr;

  // Split the address
  if (ROWS > 1) begin : g_rows
    assign row_sel = ROW_W'(addr >> TILE_ADDR_W);
  end else begin : g_one_row
    assign row_sel = '0;
  end
  assign tile_addr = TILE_ADDR_W'(addr);
  assign padded_wdata = PADDED_W'(wdata);

  // Place MACRO_DEPTH x MACRO_WIDTH tiles, so every instance over 4,096 bits matches an ASAP7
  // fakeram shape. Rows split the depth and columns split the width.
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      bbp_ram_sp #(
          .DEPTH(MACRO_DEPTH),
          .WIDTH(MACRO_WIDTH)
      ) u_tile (
          .clk  (clk),
          .en   (en && (row_sel == ROW_W'(row))),
          .we   (we),
          .addr (tile_addr),
          .wdata(padded_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .rdata(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // Select the row that was read
  always_ff @(posedge clk) begin
    if (en) begin
      read_row <= row_sel;
    end
  end

  assign rdata = WIDTH'(row_rdata[read_row]);

endmodule
