// Single-port RAM, synthesis view

module mdo_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 256,
    parameter ADDR_W = 8
) (
    input wire clk,
    input wire ram_en,
    input wire ram_we,
    input wire [ADDR_W-1:0] ram_addr,
    input wire [WIDTH-1:0] ram_wdata,
    output wire [WIDTH-1:0] ram_rdata
);

  // ASAP7 single-port macro shapes
  localparam SHAPE_COUNT = 9;
  localparam SHAPE_64X21 = 0;
  localparam SHAPE_64X25 = 1;
  localparam SHAPE_64X28 = 2;
  localparam SHAPE_64X256 = 3;
  localparam SHAPE_128X64 = 4;
  localparam SHAPE_256X32 = 5;
  localparam SHAPE_256X34 = 6;
  localparam SHAPE_256X256 = 7;
  localparam SHAPE_2048X39 = 8;

  // Every macro is charged 1,000 um2 on top of its own area for its halo,
  // power straps and pin access, so the view prefers a few large macros to
  // many small ones.
  localparam MACRO_OVERHEAD = 1000;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        SHAPE_64X21, SHAPE_64X25, SHAPE_64X28, SHAPE_64X256: shape_depth = 64;
        SHAPE_128X64: shape_depth = 128;
        SHAPE_256X32, SHAPE_256X34, SHAPE_256X256: shape_depth = 256;
        default: shape_depth = 2048;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        SHAPE_64X21: shape_width = 21;
        SHAPE_64X25: shape_width = 25;
        SHAPE_64X28: shape_width = 28;
        SHAPE_128X64: shape_width = 64;
        SHAPE_256X32: shape_width = 32;
        SHAPE_256X34: shape_width = 34;
        SHAPE_64X256, SHAPE_256X256: shape_width = 256;
        default: shape_width = 39;
      endcase
    end
  endfunction

  // macro area in um2, rounded up
  function integer shape_area;
    input integer shape;
    begin
      case (shape)
        SHAPE_64X21: shape_area = 57;
        SHAPE_64X25: shape_area = 68;
        SHAPE_64X28: shape_area = 76;
        SHAPE_64X256: shape_area = 1518;
        SHAPE_128X64: shape_area = 344;
        SHAPE_256X32: shape_area = 344;
        SHAPE_256X34: shape_area = 366;
        SHAPE_256X256: shape_area = 2752;
        default: shape_area = 3354;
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

  // split the address into row and macro word
  wire [WIDE_ADDR_W-1:0] wide_addr = {{WIDE_ADDR_W{1'b0}}, ram_addr};
  wire [MACRO_ADDR_W-1:0] macro_addr = wide_addr[MACRO_ADDR_W-1:0];
  wire [ROW_W-1:0] addr_row = (ROWS > 1) ? wide_addr[MACRO_ADDR_W+:ROW_W] : {ROW_W{1'b0}};
  wire [TILE_WIDTH-1:0] macro_wdata = {{TILE_WIDTH{1'b0}}, ram_wdata};
  wire [TILE_WIDTH-1:0] row_rdata[0:ROWS-1];

  // Remember the row of the last read. Every macro keeps its read data
  // while it is not enabled, as the behavioural wrapper does, so the output
  // holds across writes and idle cycles.
  reg [ROW_W-1:0] read_row_q;

  always @(posedge clk) begin
    if (ram_en & !ram_we) begin
      read_row_q <= addr_row;
    end
  end

  assign ram_rdata = row_rdata[read_row_q][WIDTH-1:0];

  // tile the macros
  generate
    for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_row
      wire row_en = ram_en & (addr_row == gr);

      for (gc = 0; gc < COLUMNS; gc = gc + 1) begin : g_column
        wire [MACRO_WIDTH-1:0] wdata = macro_wdata[gc*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] rdata;

        assign row_rdata[gr][gc*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        if (SHAPE == SHAPE_64X21) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(ram_we),
              .addr_in(macro_addr),
              .wd_in(wdata),
              .rd_out(rdata)
          );
        end else if (SHAPE == SHAPE_64X25) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(ram_we),
              .addr_in(macro_addr),
              .wd_in(wdata),
              .rd_out(rdata)
          );
        end else if (SHAPE == SHAPE_64X28) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(ram_we),
              .addr_in(macro_addr),
              .wd_in(wdata),
              .rd_out(rdata)
          );
        end else if (SHAPE == SHAPE_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(ram_we),
              .addr_in(macro_addr),
              .wd_in(wdata),
              .rd_out(rdata)
          );
        end else if (SHAPE == SHAPE_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(ram_we),
              .addr_in(macro_addr),
              .wd_in(wdata),
              .rd_out(rdata)
          );
        end else if (SHAPE == SHAPE_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(ram_we),
              .addr_in(macro_addr),
              .wd_in(wdata),
              .rd_out(rdata)
          );
        end else if (SHAPE == SHAPE_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(ram_we),
              .addr_in(macro_addr),
              .wd_in(wdata),
              .rd_out(rdata)
          );
        end else if (SHAPE == SHAPE_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(ram_we),
              .addr_in(macro_addr),
              .wd_in(wdata),
              .rd_out(rdata)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(ram_we),
              .addr_in(macro_addr),
              .wd_in(wdata),
              .rd_out(rdata)
          );
        end
      end
    end
  endgenerate

endmodule
