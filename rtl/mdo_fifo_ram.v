// Synchronous FIFO in a two-port RAM, registered output

module mdo_fifo_ram #(
    parameter WIDTH = 32,
    parameter DEPTH = 16,
    parameter ADDR_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire fifo_in_valid,
    output wire fifo_in_ready,
    input wire [WIDTH-1:0] fifo_in_data,
    output wire fifo_out_valid,
    input wire fifo_out_ready,
    output wire [WIDTH-1:0] fifo_out_data,
    output wire [ADDR_W:0] fifo_count
);

  localparam STAGE_DEPTH = 2;

  reg [ADDR_W-1:0] wr_ptr_q;
  reg [ADDR_W-1:0] rd_ptr_q;
  reg [ADDR_W:0] ram_count_q;
  reg [ADDR_W:0] count_q;
  reg read_valid_q;
  reg head_valid_q;
  reg skid_valid_q;
  reg [WIDTH-1:0] head_q;
  reg [WIDTH-1:0] skid_q;

  wire [WIDTH-1:0] ram_rd_data;

  wire push = fifo_in_valid & fifo_in_ready;
  wire pop = head_valid_q & fifo_out_ready;
  wire ram_empty = (ram_count_q == {(ADDR_W + 1) {1'b0}});

  // A read reserves its stage slot a cycle ahead of its data, so the stage
  // counts the read in flight. A pop frees a slot in the same cycle, which
  // keeps one read per cycle going while the head drains.
  wire [1:0] stage_used = {1'b0, head_valid_q} + {1'b0, skid_valid_q} + {1'b0, read_valid_q};
  wire [1:0] stage_kept = stage_used - {1'b0, pop};
  wire stage_room = (stage_kept < STAGE_DEPTH[1:0]);

  // Entries in the RAM are older than the input, so the input goes straight
  // to the stage only while the RAM holds none.
  wire ram_read = !ram_empty && stage_room;
  wire bypass = push && ram_empty && stage_room;
  wire ram_write = push && !bypass;

  assign fifo_in_ready  = (count_q != DEPTH[ADDR_W:0]);
  assign fifo_out_valid = head_valid_q;
  assign fifo_out_data  = head_q;
  assign fifo_count     = count_q;

  // storage
  mdo_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk(clk),
      .ram_rd_en(ram_read),
      .ram_rd_addr(rd_ptr_q),
      .ram_rd_data(ram_rd_data),
      .ram_wr_en(ram_write),
      .ram_wr_addr(wr_ptr_q),
      .ram_wr_data(fifo_in_data)
  );

  // pointers and occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_W{1'b0}};
      rd_ptr_q <= {ADDR_W{1'b0}};
      ram_count_q <= {(ADDR_W + 1) {1'b0}};
      count_q <= {(ADDR_W + 1) {1'b0}};
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= ram_read;
      if (ram_write) begin
        wr_ptr_q <= (wr_ptr_q == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (ram_write && !ram_read) begin
        ram_count_q <= ram_count_q + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count_q <= ram_count_q - 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Refill the output stage in order: what stays after a pop, then the RAM
  // word that arrives, then a bypassed input.
  wire keep_skid = skid_valid_q && !pop;
  wire head_from_skid = pop && skid_valid_q;
  wire head_open = !head_valid_q || (pop && !skid_valid_q);
  wire skid_open = !skid_valid_q || pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      head_valid_q <= (head_valid_q && !pop) || head_from_skid || read_valid_q || bypass;
      skid_valid_q <= keep_skid ||
          ((head_valid_q && !pop) || head_from_skid ? (read_valid_q || bypass) :
           (read_valid_q && bypass));
    end
  end

  always @(posedge clk) begin
    if (head_from_skid) begin
      head_q <= skid_q;
    end else if (head_open && read_valid_q) begin
      head_q <= ram_rd_data;
    end else if (head_open && bypass) begin
      head_q <= fifo_in_data;
    end

    if (skid_open) begin
      if (read_valid_q && (!head_open || head_from_skid)) begin
        skid_q <= ram_rd_data;
      end else if (bypass) begin
        skid_q <= fifo_in_data;
      end
    end
  end

endmodule
