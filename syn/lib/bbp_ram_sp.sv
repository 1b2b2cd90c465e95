// One-port RAM on ASAP7 macros

// Arrays of 4,096 bits or less stay in flops, unless they are exactly one fakeram shape. Larger
// ones are tiled from the fakeram shape that costs the least area, where every macro is charged
// MACRO_HALO_AREA on top of its own area to steer away from many small macros. Read-first and
// hold behaviour match the simulation model.
module bbp_ram_sp #(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 36,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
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
  localparam int unsigned SHAPES = 15;
  localparam shape_t SHAPE_TABLE[SHAPES] = '{
      '{2048, 39, 3354},
      '{256, 256, 2752},
      '{64, 256, 1517},
      '{256, 32, 344},
      '{256, 34, 365},
      '{128, 64, 344},
      '{64, 21, 56},
      '{64, 25, 67},
      '{64, 28, 75},
      '{256, 128, 1376},
      '{256, 64, 688},
      '{32, 46, 62},
      '{512, 8, 172},
      '{64, 20, 54},
      '{64, 22, 59}
  };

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

  // Find a shape that fits the array exactly
  // Callers that tile a larger array themselves (the acquisition delay lines) hand each tile over
  // in a macro shape. Such a tile can be under the flop limit while the whole array is not.
  function automatic bit is_macro_shape();
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      if (DEPTH == SHAPE_TABLE[shape].depth && WIDTH == SHAPE_TABLE[shape].width) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  localparam int unsigned SHAPE = pick_shape();
  localparam bit IN_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS) && !is_macro_shape();
  localparam int unsigned MACRO_DEPTH = SHAPE_TABLE[SHAPE].depth;
  localparam int unsigned MACRO_WIDTH = SHAPE_TABLE[SHAPE].width;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLS * MACRO_WIDTH;

  if (IN_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Read and write
    always_ff @(posedge clk) begin
      if (en) begin
        rdata <= mem[addr];
        if (we) begin
          mem[addr] <= wdata;
        end
      end
    end

  end else begin : g_macros
    logic [ROW_W+MACRO_ADDR_W-1:0] full_addr;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row;
    logic [PADDED_W-1:0] padded_wdata;
    logic [ROWS-1:0][PADDED_W-1:0] row_rdata;

    // Split the address
    assign full_addr = (ROW_W + MACRO_ADDR_W)'(addr);
    assign macro_addr = full_addr[MACRO_ADDR_W-1:0];
    assign row = (ROWS > 1) ? full_addr[MACRO_ADDR_W+:ROW_W] : '0;
    assign padded_wdata = PADDED_W'(wdata);

    `define BBP_SP_TILE(NAME) \
          NAME u_macro ( \
              .clk   (clk), \
              .ce_in (row_enable), \
              .we_in (we), \
              .addr_in(macro_addr), \
              .wd_in (padded_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]), \
              .rd_out(row_rdata[tile_row][col*MACRO_WIDTH+:MACRO_WIDTH]) \
          );

    // Place the tiles
    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      logic row_enable;
      assign row_enable = en && (row == ROW_W'(tile_row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (SHAPE)
          0: begin : g_tile
            `BBP_SP_TILE(fakeram7_2048x39)
          end
          1: begin : g_tile
            `BBP_SP_TILE(fakeram7_256x256)
          end
          2: begin : g_tile
            `BBP_SP_TILE(fakeram7_64x256)
          end
          3: begin : g_tile
            `BBP_SP_TILE(fakeram7_256x32)
          end
          4: begin : g_tile
            `BBP_SP_TILE(fakeram7_256x34)
          end
          5: begin : g_tile
            `BBP_SP_TILE(fakeram7_128x64)
          end
          6: begin : g_tile
            `BBP_SP_TILE(fakeram7_64x21)
          end
          7: begin : g_tile
            `BBP_SP_TILE(fakeram7_64x25)
          end
          8: begin : g_tile
            `BBP_SP_TILE(fakeram7_64x28)
          end
          9: begin : g_tile
            `BBP_SP_TILE(fakeram_256x128)
          end
          10: begin : g_tile
            `BBP_SP_TILE(fakeram_256x64)
          end
          11: begin : g_tile
            `BBP_SP_TILE(fakeram_32x46)
          end
          12: begin : g_tile
            `BBP_SP_TILE(fakeram_512x8)
          end
          13: begin : g_tile
            `BBP_SP_TILE(fakeram_64x20)
          end
          default:
          begin : g_tile
            `BBP_SP_TILE(fakeram_64x22)
          end
        endcase
      end
    end

    `undef BBP_SP_TILE

    // Select the row that was read
    always_ff @(posedge clk) begin
      if (en) begin
        read_row <= row;
      end
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];
  end

endmodule
