// One-read one-write RAM on ASAP7 macros

// Arrays of 4,096 bits or less stay in flops. Larger ones are tiled from the fakeregfile shape
// that costs the least area, with MACRO_HALO_AREA charged per macro, and the mask goes straight
// to the macros' own bit mask.
module bbp_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_HALO_AREA = 100;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } shape_t;

  // List the macro shapes in the order of the case below, areas in square micrometres
  localparam int unsigned SHAPES = 3;
  localparam shape_t SHAPE_TABLE[SHAPES] = '{'{128, 64, 275}, '{64, 64, 229}, '{32, 46, 82}};

  // Pick the cheapest tiling
  function automatic int unsigned pick_shape();
    int unsigned best = 0;
    int unsigned best_cost = '1;
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      int unsigned tiles;
      int unsigned cost;
      tiles = ((DEPTH + SHAPE_TABLE[shape].depth - 1) / SHAPE_TABLE[shape].depth) *
          ((WIDTH + SHAPE_TABLE[shape].width - 1) / SHAPE_TABLE[shape].width);
      cost = tiles * (SHAPE_TABLE[shape].area + MACRO_HALO_AREA);
      if (cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = pick_shape();
  localparam int unsigned MACRO_DEPTH = SHAPE_TABLE[SHAPE].depth;
  localparam int unsigned MACRO_WIDTH = SHAPE_TABLE[SHAPE].width;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLS * MACRO_WIDTH;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Write the masked bits
    always_ff @(posedge clk) begin
      if (we) begin
        for (int b = 0; b < WIDTH; b++) begin
          if (wmask[b]) begin
            mem[waddr][b] <= wdata[b];
          end
        end
      end
    end

    // Read a word
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macros
    logic [ROW_W+MACRO_ADDR_W-1:0] full_waddr;
    logic [ROW_W+MACRO_ADDR_W-1:0] full_raddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;
    logic [PADDED_W-1:0] padded_wdata;
    logic [PADDED_W-1:0] padded_wmask;
    logic [ROWS-1:0][PADDED_W-1:0] row_rdata;

    // Split the addresses
    assign full_waddr = (ROW_W + MACRO_ADDR_W)'(waddr);
    assign full_raddr = (ROW_W + MACRO_ADDR_W)'(raddr);
    assign write_row = (ROWS > 1) ? full_waddr[MACRO_ADDR_W+:ROW_W] : '0;
    assign read_row = (ROWS > 1) ? full_raddr[MACRO_ADDR_W+:ROW_W] : '0;
    assign padded_wdata = PADDED_W'(wdata);
    assign padded_wmask = PADDED_W'(wmask);

    `define BBP_1R1W_TILE(NAME) \
          NAME u_macro ( \
              .wclk     (clk), \
              .rclk     (clk), \
              .wen_in   (row_write), \
              .waddr_in (full_waddr[MACRO_ADDR_W-1:0]), \
              .wdata_in (padded_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]), \
              .wmask_in (padded_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]), \
              .ren_in   (row_read), \
              .raddr_in (full_raddr[MACRO_ADDR_W-1:0]), \
              .rdata_out(row_rdata[tile_row][col*MACRO_WIDTH+:MACRO_WIDTH]) \
          );

    // Place the tiles
    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      logic row_write;
      logic row_read;
      assign row_write = we && (write_row == ROW_W'(tile_row));
      assign row_read  = re && (read_row == ROW_W'(tile_row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (SHAPE)
          0: begin : g_tile
            `BBP_1R1W_TILE(fakeregfile_128x64)
          end
          1: begin : g_tile
            `BBP_1R1W_TILE(fakeregfile_64x64)
          end
          default:
          begin : g_tile
            `BBP_1R1W_TILE(fakeregfile_32x46)
          end
        endcase
      end
    end

    `undef BBP_1R1W_TILE

    // Select the row that was read
    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    assign rdata = row_rdata[read_row_q][WIDTH-1:0];
  end

endmodule
