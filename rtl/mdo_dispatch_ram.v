// Dispatcher single-port RAM in groups of macros

module mdo_dispatch_ram #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4096,
    parameter ADDR_W  = 12,
    parameter GROUP_W = 10
) (
    clk,
    rst_n,
    grp_en,
    grp_we,
    grp_addr,
    grp_wdata,
    grp_rdata
);

  localparam GROUP_DEPTH = 1 << GROUP_W;
  localparam GROUP_COUNT = (DEPTH + GROUP_DEPTH - 1) / GROUP_DEPTH;
  localparam SELECT_W = (ADDR_W > GROUP_W) ? ADDR_W - GROUP_W : 1;
  localparam LAST_DEPTH = DEPTH - (GROUP_COUNT - 1) * GROUP_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire grp_en;
  input wire grp_we;
  input wire [ADDR_W-1:0] grp_addr;
  input wire [WIDTH-1:0] grp_wdata;
  output wire [WIDTH-1:0] grp_rdata;

  function integer log2_ceil;
    input integer value;
    begin
      log2_ceil = 0;
      while ((1 << log2_ceil) < value) begin
        log2_ceil = log2_ceil + 1;
      end
    end
  endfunction

  genvar gg;

  // The request is taken into the port flops of its group, which drive
  // that group's macros alone, and the RAM is accessed in the next cycle.
  // Each copy takes only the accesses of its own group, which keeps
  // synthesis from merging the copies back into one flop.
  wire [SELECT_W-1:0] select = (ADDR_W > GROUP_W) ? grp_addr[ADDR_W-1:ADDR_W-SELECT_W] : {SELECT_W{1'b0}};
  wire [WIDTH-1:0] group_rdata[0:GROUP_COUNT-1];
  reg read_q;
  reg [SELECT_W-1:0] select_q;
  reg [SELECT_W-1:0] read_select_q;

  // remember the group of the last read as the RAM takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      select_q <= {SELECT_W{1'b0}};
      read_select_q <= {SELECT_W{1'b0}};
    end else begin
      read_q   <= grp_en & !grp_we;
      select_q <= select;
      if (read_q) begin
        read_select_q <= select_q;
      end
    end
  end

  generate
    for (gg = 0; gg < GROUP_COUNT; gg = gg + 1) begin : g_group
      localparam WORDS = (gg == GROUP_COUNT - 1) ? LAST_DEPTH : GROUP_DEPTH;
      localparam WORD_W = (WORDS > 1) ? log2_ceil(WORDS) : 1;
      wire hit = grp_en & (select == gg[SELECT_W-1:0]);
      reg en_q;
      reg we_q;
      reg [WORD_W-1:0] addr_q;
      reg [WIDTH-1:0] wdata_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          en_q <= 1'b0;
          we_q <= 1'b0;
        end else begin
          en_q <= hit;
          we_q <= hit & grp_we;
        end
      end

      always @(posedge clk) begin
        if (hit) begin
          addr_q <= grp_addr[WORD_W-1:0];
        end
        if (hit & grp_we) begin
          wdata_q <= grp_wdata;
        end
      end

      mdo_ram_sp #(
          .WIDTH (WIDTH),
          .DEPTH (WORDS),
          .ADDR_W(WORD_W)
      ) u_ram (
          .clk(clk),
          .ram_en(en_q),
          .ram_we(we_q),
          .ram_addr(addr_q),
          .ram_wdata(wdata_q),
          .ram_rdata(group_rdata[gg])
      );
    end
  endgenerate

  assign grp_rdata = group_rdata[read_select_q];

endmodule
