// Tag matcher bin table

module mdo_matcher_bins (
    clk,
    rst_n,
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
  input wire rst_n;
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

  // A request goes to the macros one cycle after it is made, from flops,
  // and read data is registered as it leaves them. A read asked for in cycle
  // t therefore returns in cycle t + 3. It must not meet a write asked for in
  // cycle t, and the one write asked for in cycle t + 1 or t + 2 is forwarded
  // from the last-write register.

  // sets of the reads in flight
  reg [SET_W-1:0] bin_set0_q1;
  reg [SET_W-1:0] bin_set1_q1;
  reg [SET_W-1:0] bin_set0_q2;
  reg [SET_W-1:0] bin_set1_q2;
  reg [SET_W-1:0] bin_set0_q3;
  reg [SET_W-1:0] bin_set1_q3;

  always @(posedge clk) begin
    bin_set0_q1 <= bin_read_set0;
    bin_set1_q1 <= bin_read_set1;
    bin_set0_q2 <= bin_set0_q1;
    bin_set1_q2 <= bin_set1_q1;
    bin_set0_q3 <= bin_set0_q2;
    bin_set1_q3 <= bin_set1_q2;
  end

  // last write, held until the next one
  reg bin_last_valid;
  reg [CELL_W-1:0] bin_last_cell;
  reg [SET_W-1:0] bin_last_set;
  reg [ENTRY_W-1:0] bin_last_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_last_valid <= 1'b0;
    end else if (bin_write_valid) begin
      bin_last_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (bin_write_valid) begin
      bin_last_cell  <= bin_write_cell;
      bin_last_set   <= bin_write_set;
      bin_last_entry <= bin_write_entry;
    end
  end

  // one RAM per way, cell = bank * 4 + way
  genvar gc;
  generate
    for (gc = 0; gc < CELL_COUNT; gc = gc + 1) begin : g_cell
      wire write_here = bin_write_valid & (bin_write_cell == gc);
      wire [SET_W-1:0] read_set = (gc >= WAY_COUNT) ? bin_read_set1 : bin_read_set0;
      wire [SET_W-1:0] read_set_q3 = (gc >= WAY_COUNT) ? bin_set1_q3 : bin_set0_q3;
      wire [ENTRY_W-1:0] ram_rdata;
      reg ram_en_q;
      reg ram_we_q;
      reg [SET_W-1:0] ram_addr_q;
      reg [ENTRY_W-1:0] ram_wdata_q;
      reg [ENTRY_W-1:0] rdata_q;

      // macro controls, clearing the valid bits during the sweep
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_en_q <= 1'b0;
          ram_we_q <= 1'b0;
        end else begin
          ram_en_q <= bin_init_active | bin_read_valid | write_here;
          ram_we_q <= bin_init_active | write_here;
        end
      end

      always @(posedge clk) begin
        ram_addr_q  <= bin_init_active ? bin_init_index : write_here ? bin_write_set : read_set;
        ram_wdata_q <= bin_init_active ? {ENTRY_W{1'b0}} : bin_write_entry;
        rdata_q     <= ram_rdata;
      end

      mdo_ram_sp #(
          .WIDTH (ENTRY_W),
          .DEPTH (SET_COUNT),
          .ADDR_W(SET_W)
      ) u_way (
          .clk(clk),
          .ram_en(ram_en_q),
          .ram_we(ram_we_q),
          .ram_addr(ram_addr_q),
          .ram_wdata(ram_wdata_q),
          .ram_rdata(ram_rdata)
      );

      // forward the last write
      wire forward = bin_last_valid & (bin_last_cell == gc) & (bin_last_set == read_set_q3);

      assign bin_read_entries[gc*ENTRY_W+:ENTRY_W] = forward ? bin_last_entry : rdata_q;
    end
  endgenerate

endmodule
