// Two-port RAM, synthesis view

module mdo_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 64,
    parameter ADDR_W = 6
) (
    input wire clk,
    input wire ram_rd_en,
    input wire [ADDR_W-1:0] ram_rd_addr,
    output wire [WIDTH-1:0] ram_rd_data,
    input wire ram_wr_en,
    input wire [ADDR_W-1:0] ram_wr_addr,
    input wire [WIDTH-1:0] ram_wr_data
);

  // ASAP7 register file shapes
  localparam SHAPE_COUNT = 3;
  localparam SHAPE_32X46 = 0;
  localparam SHAPE_64X64 = 1;
  localparam SHAPE_128X64 = 2;

  // per-macro overhead in um2, as in the single-port view
  localparam MACRO_OVERHEAD = 1000;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        SHAPE_32X46: shape_depth = 32;
        SHAPE_64X64: shape_depth = 64;
        default: shape_depth = 128;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        SHAPE_32X46: shape_width = 46;
        default: shape_width = 64;
      endcase
    end
  endfunction

  // macro area in um2, rounded up
  function integer shape_area;
    input integer shape;
    begin
      case (shape)
        SHAPE_32X46: shape_area = 83;
        SHAPE_64X64: shape_area = 230;
        default: shape_area = 276;
      endcase
    end
  endfunction

  function integer tile_cost;
    input integer shape;
    begin
      tile_cost = ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape))
          * ((WIDTH + shape_width(shape) - 1) / shape_width(shape))
          * (shape_area(shape) + MACRO_OVERHEAD);
    end
  endfunction

  // cheapest shape for this depth and width
  function integer best_shape;
    input integer unused;
    integer shape;
    begin
      best_shape = 0;
      for (shape = 1; shape < SHAPE_COUNT; shape = shape + 1) begin
        if (tile_cost(shape) < tile_cost(best_shape)) begin
          best_shape = shape;
        end
      end
    end
  endfunction

  function integer log2_ceil;
    input integer value;
    begin
      log2_ceil = 0;
      while ((1 << log2_ceil) < value) begin
        log2_ceil = log2_ceil + 1;
      end
    end
  endfunction

  localparam SHAPE = best_shape(0);
  localparam MACRO_DEPTH = shape_depth(SHAPE);
  localparam MACRO_WIDTH = shape_width(SHAPE);
  localparam MACRO_ADDR_W = log2_ceil(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? log2_ceil(ROWS) : 1;
  localparam WIDE_ADDR_W = MACRO_ADDR_W + ROW_W;
  localparam TILE_WIDTH = COLUMNS * MACRO_WIDTH;

  genvar gr;
  genvar gc;

  // split both addresses into row and macro word
  wire [WIDE_ADDR_W-1:0] wide_rd_addr = {{WIDE_ADDR_W{1'b0}}, ram_rd_addr};
  wire [WIDE_ADDR_W-1:0] wide_wr_addr = {{WIDE_ADDR_W{1'b0}}, ram_wr_addr};
  wire [MACRO_ADDR_W-1:0] macro_rd_addr = wide_rd_addr[MACRO_ADDR_W-1:0];
  wire [MACRO_ADDR_W-1:0] macro_wr_addr = wide_wr_addr[MACRO_ADDR_W-1:0];
  wire [ROW_W-1:0] rd_row = (ROWS > 1) ? wide_rd_addr[MACRO_ADDR_W+:ROW_W] : {ROW_W{1'b0}};
  wire [ROW_W-1:0] wr_row = (ROWS > 1) ? wide_wr_addr[MACRO_ADDR_W+:ROW_W] : {ROW_W{1'b0}};
  wire [TILE_WIDTH-1:0] macro_wdata = {{TILE_WIDTH{1'b0}}, ram_wr_data};
  wire [TILE_WIDTH-1:0] row_rdata[0:ROWS-1];

  // row of the last read; the macros hold their read data between reads
  reg [ROW_W-1:0] read_row_q;

  always @(posedge clk) begin
    if (ram_rd_en) begin
      read_row_q <= rd_row;
    end
  end

  assign ram_rd_data = row_rdata[read_row_q][WIDTH-1:0];

  // tile the macros
  generate
    for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_row
      wire row_rd_en = ram_rd_en & (rd_row == gr);
      wire row_wr_en = ram_wr_en & (wr_row == gr);

      for (gc = 0; gc < COLUMNS; gc = gc + 1) begin : g_column
        wire [MACRO_WIDTH-1:0] wdata = macro_wdata[gc*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] rdata;

        assign row_rdata[gr][gc*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        if (SHAPE == SHAPE_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(row_rd_en),
              .raddr_in(macro_rd_addr),
              .rdata_out(rdata),
              .wen_in(row_wr_en),
              .waddr_in(macro_wr_addr),
              .wdata_in(wdata),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else if (SHAPE == SHAPE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(row_rd_en),
              .raddr_in(macro_rd_addr),
              .rdata_out(rdata),
              .wen_in(row_wr_en),
              .waddr_in(macro_wr_addr),
              .wdata_in(wdata),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(row_rd_en),
              .raddr_in(macro_rd_addr),
              .rdata_out(rdata),
              .wen_in(row_wr_en),
              .waddr_in(macro_wr_addr),
              .wdata_in(wdata),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  endgenerate

endmodule
