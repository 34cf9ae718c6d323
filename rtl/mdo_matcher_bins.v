// Tag matcher bin table

module mdo_matcher_bins (
    clk,
    bin_init_active,
    bin_init_index,
    bin_read_valid,
    bin_read_set0,
    bin_read_set1,
    bin_write_valid,
    bin_write_cell,
    bin_write_set,
    bin_write_entry,
    bin_read_entries
);

  `include "mdo_limits.vh"

  localparam SET_W = 10;
  localparam SET_COUNT = 1024;
  localparam WAY_COUNT = 4;
  localparam CELL_COUNT = 8;
  localparam CELL_W = 3;
  localparam KEY_W = MDO_COMM_W + MDO_RANK_W + MDO_TAG_W;
  localparam ENTRY_W = 1 + KEY_W + 2 * MDO_SLOT_W;

  input wire clk;
  input wire bin_init_active;
  input wire [SET_W-1:0] bin_init_index;
  input wire bin_read_valid;
  input wire [SET_W-1:0] bin_read_set0;
  input wire [SET_W-1:0] bin_read_set1;
  input wire bin_write_valid;
  input wire [CELL_W-1:0] bin_write_cell;
  input wire [SET_W-1:0] bin_write_set;
  input wire [ENTRY_W-1:0] bin_write_entry;
  output wire [CELL_COUNT*ENTRY_W-1:0] bin_read_entries;

  // one RAM per way, cell = bank * 4 + way
  genvar gc;
  generate
    for (gc = 0; gc < CELL_COUNT; gc = gc + 1) begin : g_cell
      wire write_here = bin_write_valid & (bin_write_cell == gc);
      wire ram_en = bin_init_active | bin_read_valid | write_here;
      wire ram_we = bin_init_active | write_here;
      wire [SET_W-1:0] read_set = (gc >= WAY_COUNT) ? bin_read_set1 : bin_read_set0;
      wire [SET_W-1:0] ram_addr;
      wire [ENTRY_W-1:0] ram_wdata;

      // clear the valid bit during the sweep
      assign ram_addr  = bin_init_active ? bin_init_index : write_here ? bin_write_set : read_set;
      assign ram_wdata = bin_init_active ? {ENTRY_W{1'b0}} : bin_write_entry;

      mdo_ram_sp #(
          .WIDTH (ENTRY_W),
          .DEPTH (SET_COUNT),
          .ADDR_W(SET_W)
      ) u_way (
          .clk(clk),
          .ram_en(ram_en),
          .ram_we(ram_we),
          .ram_addr(ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(bin_read_entries[gc*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

endmodule
