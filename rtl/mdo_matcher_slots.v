// Tag matcher slot link tables

module mdo_matcher_slots (
    clk,
    rst_n,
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
  input wire rst_n;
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

  // Every table takes its requests into flops ahead of the macros and
  // registers its read data, as the bin table does. A read asked for in
  // cycle t returns in cycle t + 3, with the one write asked for in cycle
  // t + 1 or t + 2 forwarded from the last-write registers.

  // slots of the reads in flight
  reg [MDO_SLOT_W-1:0] slt_slot_q1;
  reg [MDO_SLOT_W-1:0] slt_slot_q2;
  reg [MDO_SLOT_W-1:0] slt_slot_q3;

  always @(posedge clk) begin
    slt_slot_q1 <= slt_read_slot;
    slt_slot_q2 <= slt_slot_q1;
    slt_slot_q3 <= slt_slot_q2;
  end

  // last writes, each held until the next one
  reg slt_last_record_valid;
  reg [MDO_SLOT_W-1:0] slt_last_record_slot;
  reg [RECORD_W-1:0] slt_last_record_data;
  reg slt_last_next_valid;
  reg [MDO_SLOT_W-1:0] slt_last_next_slot;
  reg [MDO_SLOT_W-1:0] slt_last_next_data;
  reg slt_last_prev_valid;
  reg [MDO_SLOT_W-1:0] slt_last_prev_slot;
  reg [MDO_SLOT_W-1:0] slt_last_prev_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slt_last_record_valid <= 1'b0;
      slt_last_next_valid <= 1'b0;
      slt_last_prev_valid <= 1'b0;
    end else begin
      slt_last_record_valid <= slt_last_record_valid | slt_record_write;
      slt_last_next_valid <= slt_last_next_valid | slt_next_write;
      slt_last_prev_valid <= slt_last_prev_valid | slt_prev_write;
    end
  end

  always @(posedge clk) begin
    if (slt_record_write) begin
      slt_last_record_slot <= slt_record_slot;
      slt_last_record_data <= slt_record_data;
    end
    if (slt_next_write) begin
      slt_last_next_slot <= slt_next_slot;
      slt_last_next_data <= slt_next_data;
    end
    if (slt_prev_write) begin
      slt_last_prev_slot <= slt_prev_slot;
      slt_last_prev_data <= slt_prev_data;
    end
  end

  // Split the records into four banks by the low slot bits, so the sweep
  // that clears their live bits takes 1,024 cycles like the bin table.
  wire [BANK_COUNT*RECORD_W-1:0] slt_bank_data;

  genvar gb;
  generate
    for (gb = 0; gb < BANK_COUNT; gb = gb + 1) begin : g_bank
      wire read_here = slt_read_valid & (slt_read_slot[BANK_W-1:0] == gb);
      wire write_here = slt_record_write & (slt_record_slot[BANK_W-1:0] == gb);
      wire [RECORD_W-1:0] ram_rdata;
      reg ram_en_q;
      reg ram_we_q;
      reg [INDEX_W-1:0] ram_addr_q;
      reg [RECORD_W-1:0] ram_wdata_q;
      reg [RECORD_W-1:0] rdata_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_en_q <= 1'b0;
          ram_we_q <= 1'b0;
        end else begin
          ram_en_q <= slt_init_active | read_here | write_here;
          ram_we_q <= slt_init_active | write_here;
        end
      end

      always @(posedge clk) begin
        ram_addr_q <= slt_init_active ? slt_init_index :
            write_here ? slt_record_slot[MDO_SLOT_W-1:BANK_W] : slt_read_slot[MDO_SLOT_W-1:BANK_W];
        ram_wdata_q <= slt_init_active ? {RECORD_W{1'b0}} : slt_record_data;
        rdata_q <= ram_rdata;
      end

      mdo_ram_sp #(
          .WIDTH (RECORD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(INDEX_W)
      ) u_record (
          .clk(clk),
          .ram_en(ram_en_q),
          .ram_we(ram_we_q),
          .ram_addr(ram_addr_q),
          .ram_wdata(ram_wdata_q),
          .ram_rdata(ram_rdata)
      );

      assign slt_bank_data[gb*RECORD_W+:RECORD_W] = rdata_q;
    end
  endgenerate

  // Next and previous links hold meaning only inside a live FIFO, so they
  // need no clearing.
  reg slt_next_en_q;
  reg slt_next_we_q;
  reg [MDO_SLOT_W-1:0] slt_next_addr_q;
  reg [MDO_SLOT_W-1:0] slt_next_wdata_q;
  reg slt_prev_en_q;
  reg slt_prev_we_q;
  reg [MDO_SLOT_W-1:0] slt_prev_addr_q;
  reg [MDO_SLOT_W-1:0] slt_prev_wdata_q;
  wire [MDO_SLOT_W-1:0] slt_next_rdata;
  wire [MDO_SLOT_W-1:0] slt_prev_rdata;
  reg [MDO_SLOT_W-1:0] slt_next_data_q;
  reg [MDO_SLOT_W-1:0] slt_prev_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slt_next_en_q <= 1'b0;
      slt_next_we_q <= 1'b0;
      slt_prev_en_q <= 1'b0;
      slt_prev_we_q <= 1'b0;
    end else begin
      slt_next_en_q <= slt_read_valid | slt_next_write;
      slt_next_we_q <= slt_next_write;
      slt_prev_en_q <= slt_read_valid | slt_prev_write;
      slt_prev_we_q <= slt_prev_write;
    end
  end

  always @(posedge clk) begin
    slt_next_addr_q <= slt_next_write ? slt_next_slot : slt_read_slot;
    slt_next_wdata_q <= slt_next_data;
    slt_prev_addr_q <= slt_prev_write ? slt_prev_slot : slt_read_slot;
    slt_prev_wdata_q <= slt_prev_data;
    slt_next_data_q <= slt_next_rdata;
    slt_prev_data_q <= slt_prev_rdata;
  end

  mdo_ram_sp #(
      .WIDTH (MDO_SLOT_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_next (
      .clk(clk),
      .ram_en(slt_next_en_q),
      .ram_we(slt_next_we_q),
      .ram_addr(slt_next_addr_q),
      .ram_wdata(slt_next_wdata_q),
      .ram_rdata(slt_next_rdata)
  );

  mdo_ram_sp #(
      .WIDTH (MDO_SLOT_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_prev (
      .clk(clk),
      .ram_en(slt_prev_en_q),
      .ram_we(slt_prev_we_q),
      .ram_addr(slt_prev_addr_q),
      .ram_wdata(slt_prev_wdata_q),
      .ram_rdata(slt_prev_rdata)
  );

  // pick the bank and forward the last writes
  wire [RECORD_W-1:0] slt_bank_record = slt_bank_data[slt_slot_q3[BANK_W-1:0]*RECORD_W+:RECORD_W];

  assign slt_read_record = (slt_last_record_valid & (slt_last_record_slot == slt_slot_q3)) ?
      slt_last_record_data : slt_bank_record;
  assign slt_read_next = (slt_last_next_valid & (slt_last_next_slot == slt_slot_q3)) ?
      slt_last_next_data : slt_next_data_q;
  assign slt_read_prev = (slt_last_prev_valid & (slt_last_prev_slot == slt_slot_q3)) ?
      slt_last_prev_data : slt_prev_data_q;

endmodule
