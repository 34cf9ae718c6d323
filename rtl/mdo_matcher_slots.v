// Tag matcher slot link tables

module mdo_matcher_slots (
    clk,
    slt_init_active,
    slt_init_index,
    slt_read_valid,
    slt_read_slot,
    slt_read_record,
    slt_read_next,
    slt_read_prev,
    slt_record_write,
    slt_record_slot,
    slt_record_data,
    slt_next_write,
    slt_next_slot,
    slt_next_data,
    slt_prev_write,
    slt_prev_slot,
    slt_prev_data
);

  `include "mdo_limits.vh"

  parameter SEQ_W = MDO_SEQ_W;

  localparam SET_W = 10;
  localparam CELL_W = 3;
  localparam RECORD_W = 2 + MDO_COMM_W + SEQ_W + CELL_W + SET_W;
  localparam BANK_COUNT = 4;
  localparam BANK_W = 2;
  localparam BANK_DEPTH = MDO_SLOT_COUNT / BANK_COUNT;
  localparam INDEX_W = MDO_SLOT_W - BANK_W;

  input wire clk;
  input wire slt_init_active;
  input wire [INDEX_W-1:0] slt_init_index;
  input wire slt_read_valid;
  input wire [MDO_SLOT_W-1:0] slt_read_slot;
  output wire [RECORD_W-1:0] slt_read_record;
  output wire [MDO_SLOT_W-1:0] slt_read_next;
  output wire [MDO_SLOT_W-1:0] slt_read_prev;
  input wire slt_record_write;
  input wire [MDO_SLOT_W-1:0] slt_record_slot;
  input wire [RECORD_W-1:0] slt_record_data;
  input wire slt_next_write;
  input wire [MDO_SLOT_W-1:0] slt_next_slot;
  input wire [MDO_SLOT_W-1:0] slt_next_data;
  input wire slt_prev_write;
  input wire [MDO_SLOT_W-1:0] slt_prev_slot;
  input wire [MDO_SLOT_W-1:0] slt_prev_data;

  // Split the records into four banks by the low slot bits, so the sweep
  // that clears their live bits takes 1,024 cycles like the bin table.
  reg [BANK_W-1:0] slt_read_bank_q;
  wire [BANK_COUNT*RECORD_W-1:0] slt_bank_rdata;

  always @(posedge clk) begin
    if (slt_read_valid) begin
      slt_read_bank_q <= slt_read_slot[BANK_W-1:0];
    end
  end

  assign slt_read_record = slt_bank_rdata[slt_read_bank_q*RECORD_W+:RECORD_W];

  // record banks
  genvar gb;
  generate
    for (gb = 0; gb < BANK_COUNT; gb = gb + 1) begin : g_bank
      wire read_here = slt_read_valid & (slt_read_slot[BANK_W-1:0] == gb);
      wire write_here = slt_record_write & (slt_record_slot[BANK_W-1:0] == gb);
      wire ram_en = slt_init_active | read_here | write_here;
      wire ram_we = slt_init_active | write_here;
      wire [INDEX_W-1:0] ram_addr;
      wire [RECORD_W-1:0] ram_wdata;

      assign ram_addr = slt_init_active ? slt_init_index :
          write_here ? slt_record_slot[MDO_SLOT_W-1:BANK_W] : slt_read_slot[MDO_SLOT_W-1:BANK_W];
      assign ram_wdata = slt_init_active ? {RECORD_W{1'b0}} : slt_record_data;

      mdo_ram_sp #(
          .WIDTH (RECORD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(INDEX_W)
      ) u_record (
          .clk(clk),
          .ram_en(ram_en),
          .ram_we(ram_we),
          .ram_addr(ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(slt_bank_rdata[gb*RECORD_W+:RECORD_W])
      );
    end
  endgenerate

  // Next and previous links hold meaning only inside a live FIFO, so they
  // need no clearing.
  mdo_ram_sp #(
      .WIDTH (MDO_SLOT_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_next (
      .clk(clk),
      .ram_en(slt_read_valid | slt_next_write),
      .ram_we(slt_next_write),
      .ram_addr(slt_next_write ? slt_next_slot : slt_read_slot),
      .ram_wdata(slt_next_data),
      .ram_rdata(slt_read_next)
  );

  mdo_ram_sp #(
      .WIDTH (MDO_SLOT_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_prev (
      .clk(clk),
      .ram_en(slt_read_valid | slt_prev_write),
      .ram_we(slt_prev_write),
      .ram_addr(slt_prev_write ? slt_prev_slot : slt_read_slot),
      .ram_wdata(slt_prev_data),
      .ram_rdata(slt_read_prev)
  );

endmodule
