// Send posting order

module mdo_send_order (
    clk,
    rst_n,
    ord_phase,
    ord_post_valid,
    ord_post_slot,
    ord_seek_valid,
    ord_seek_slot,
    ord_env_cursor,
    ord_peer_cursor,
    ord_env_later,
    ord_peer_later
);

  `include "mdo_limits.vh"

  // A 48-bit count of posts does not wrap within 2^47 posts, about 12 days
  // at one post every 4 cycles, so any two live sends compare correctly.
  localparam ORDER_W = 48;

  // phases of the four-cycle window
  localparam PH_ISSUE = 2'd0;
  localparam PH_DESC = 2'd1;
  localparam PH_VIEW = 2'd2;
  localparam PH_COMMIT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [1:0] ord_phase;
  input wire ord_post_valid;
  input wire [MDO_SLOT_W-1:0] ord_post_slot;
  input wire ord_seek_valid;
  input wire [MDO_SLOT_W-1:0] ord_seek_slot;
  input wire [MDO_SLOT_W-1:0] ord_env_cursor;
  input wire [MDO_SLOT_W-1:0] ord_peer_cursor;
  output reg ord_env_later;
  output reg ord_peer_later;

  // ---------------------------------------------------------------
  // Posting count, taken by each post as it commits
  // ---------------------------------------------------------------

  reg [ORDER_W-1:0] count_q;
  reg write_pending_q;
  reg [MDO_SLOT_W-1:0] write_slot_q;
  reg [ORDER_W-1:0] write_value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {ORDER_W{1'b0}};
      write_pending_q <= 1'b0;
    end else begin
      if (ord_post_valid) begin
        count_q <= count_q + 1'b1;
        write_pending_q <= 1'b1;
      end else if (ord_phase == PH_ISSUE) begin
        write_pending_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ord_post_valid) begin
      write_slot_q  <= ord_post_slot;
      write_value_q <= count_q;
    end
  end

  // ---------------------------------------------------------------
  // Order RAM, one access per phase from its input flops
  // ---------------------------------------------------------------

  // Loaded in phase 1: the seeking send; 2: its envelope cursor; 3: its
  // peer cursor; 0: the write of the last committed post. The access
  // follows one cycle after the load.
  reg ram_en_q;
  reg ram_we_q;
  reg [MDO_SLOT_W-1:0] ram_addr_q;
  reg [ORDER_W-1:0] ram_wdata_q;
  wire [ORDER_W-1:0] ram_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_en_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_en_q <= (ord_phase == PH_ISSUE) ? write_pending_q : ord_seek_valid;
      ram_we_q <= (ord_phase == PH_ISSUE) & write_pending_q;
    end
  end

  always @(posedge clk) begin
    case (ord_phase)
      PH_ISSUE: ram_addr_q <= write_slot_q;
      PH_DESC:  ram_addr_q <= ord_seek_slot;
      PH_VIEW:  ram_addr_q <= ord_env_cursor;
      default:  ram_addr_q <= ord_peer_cursor;
    endcase
    ram_wdata_q <= write_value_q;
  end

  mdo_ram_sp #(
      .WIDTH (ORDER_W),
      .DEPTH (MDO_SLOT_COUNT),
      .ADDR_W(MDO_SLOT_W)
  ) u_order (
      .clk(clk),
      .ram_en(ram_en_q),
      .ram_we(ram_we_q),
      .ram_addr(ram_addr_q),
      .ram_wdata(ram_wdata_q),
      .ram_rdata(ram_rdata)
  );

  // ---------------------------------------------------------------
  // Registered read data and the two comparisons
  // ---------------------------------------------------------------

  // The send's own count returns in phase 0, the envelope cursor's in
  // phase 1 and the peer cursor's in phase 2, each a cycle after the
  // macro gives it.
  reg [ORDER_W-1:0] read_q;
  reg [ORDER_W-1:0] seek_order_q;

  always @(posedge clk) begin
    read_q <= ram_rdata;
    if (ord_phase == PH_ISSUE) begin
      seek_order_q <= read_q;
    end
  end

  // a cursor posted after the seeking send
  wire [ORDER_W-1:0] distance = read_q - seek_order_q;

  always @(posedge clk) begin
    if (ord_phase == PH_DESC) begin
      ord_env_later <= ~distance[ORDER_W-1];
    end
    if (ord_phase == PH_VIEW) begin
      ord_peer_later <= ~distance[ORDER_W-1];
    end
  end

endmodule
