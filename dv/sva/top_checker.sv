// Top-level port checkers

module mdo_top_checker (
    input logic clk,
    input logic rst_n,

    // register interface
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [15:0] s_axil_araddr,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,

    // memory manager
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [5:0] m_axi_awid,
    input logic [63:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_awlock,
    input logic [3:0] m_axi_awcache,
    input logic [2:0] m_axi_awprot,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [1023:0] m_axi_wdata,
    input logic [127:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [5:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [5:0] m_axi_arid,
    input logic [63:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_arlock,
    input logic [3:0] m_axi_arcache,
    input logic [2:0] m_axi_arprot,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [5:0] m_axi_rid,
    input logic [1023:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,

    // transport streams
    input logic m_axis_wr_tvalid,
    input logic m_axis_wr_tready,
    input logic [255:0] m_axis_wr_tdata,
    input logic s_axis_cpl_tvalid,
    input logic s_axis_cpl_tready,
    input logic [255:0] s_axis_cpl_tdata,
    input logic m_axis_ctl_tvalid,
    input logic m_axis_ctl_tready,
    input logic [511:0] m_axis_ctl_tdata,
    input logic s_axis_ctl_tvalid,
    input logic s_axis_ctl_tready,
    input logic [511:0] s_axis_ctl_tdata,
    input logic [15:0] s_axis_ctl_tuser,
    input logic s_axis_rxd_tvalid,
    input logic s_axis_rxd_tready,
    input logic [1023:0] s_axis_rxd_tdata,
    input logic [7:0] s_axis_rxd_tuser,
    input logic s_axis_rxd_tlast
);

  // failure identifiers, one per property
  localparam int F_AXIL_AW_HOLD = 0;
  localparam int F_AXIL_W_HOLD = 1;
  localparam int F_AXIL_B_HOLD = 2;
  localparam int F_AXIL_AR_HOLD = 3;
  localparam int F_AXIL_R_HOLD = 4;
  localparam int F_AXIL_B_REQUEST = 5;
  localparam int F_AXIL_R_REQUEST = 6;
  localparam int F_AXIL_ONE_WRITE = 7;
  localparam int F_AXIL_ONE_READ = 8;
  localparam int F_AXIL_OKAY = 9;
  localparam int F_AW_HOLD = 10;
  localparam int F_W_HOLD = 11;
  localparam int F_B_HOLD = 12;
  localparam int F_AR_HOLD = 13;
  localparam int F_R_HOLD = 14;
  localparam int F_AW_FIXED = 15;
  localparam int F_AR_FIXED = 16;
  localparam int F_AW_LEN = 17;
  localparam int F_AR_LEN = 18;
  localparam int F_AW_ALIGN = 19;
  localparam int F_AR_ALIGN = 20;
  localparam int F_AW_2K = 21;
  localparam int F_AR_2K = 22;
  localparam int F_WLAST = 23;
  localparam int F_AR_LIMIT = 24;
  localparam int F_ARID_UNIQUE = 25;
  localparam int F_RID_KNOWN = 26;
  localparam int F_AWID_UNIQUE = 27;
  localparam int F_BID_KNOWN = 28;
  localparam int F_RLAST = 29;
  localparam int F_WR_HOLD = 30;
  localparam int F_CTL_HOLD = 31;
  localparam int F_CPL_HOLD = 32;
  localparam int F_SCTL_HOLD = 33;
  localparam int F_RXD_HOLD = 34;
  localparam int F_RESET_LOW = 35;
  localparam int F_RESET_QUIET = 36;
  localparam int F_PAIRING = 37;
  localparam int FAIL_IDS = 38;

  localparam int QUIET_CYCLES = 8;
  localparam int PAIR_SLACK = 8;
  localparam int READ_LIMIT = 64;

  // Failure tallies are read by the checker's own self-test. A build with
  // MDO_TOP_CHECKER_COUNT only counts and prints, so that one simulation can
  // go through several illegal sequences.
  logic [FAIL_IDS-1:0][15:0] fail_counts = '0;
  int unsigned fail_total = 0;

  function automatic void fail(input int id, input string name);
    fail_counts[id] = fail_counts[id] + 16'd1;
    fail_total = fail_total + 1;
`ifdef MDO_TOP_CHECKER_COUNT
    $display("%0t top checker: %s failed", $time, name);
`else
    $error("top checker: %s failed", name);
`endif
  endfunction

  // transfers
  wire axil_aw_fire = s_axil_awvalid && s_axil_awready;
  wire axil_w_fire = s_axil_wvalid && s_axil_wready;
  wire axil_b_fire = s_axil_bvalid && s_axil_bready;
  wire axil_ar_fire = s_axil_arvalid && s_axil_arready;
  wire axil_r_fire = s_axil_rvalid && s_axil_rready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire wr_fire = m_axis_wr_tvalid && m_axis_wr_tready;
  wire cpl_fire = s_axis_cpl_tvalid && s_axis_cpl_tready;
  wire ctl_fire = m_axis_ctl_tvalid && m_axis_ctl_tready;
  wire sctl_fire = s_axis_ctl_tvalid && s_axis_ctl_tready;
  wire rxd_fire = s_axis_rxd_tvalid && s_axis_rxd_tready;

  wire any_transfer = aw_fire || w_fire || b_fire || ar_fire || r_fire || wr_fire || cpl_fire ||
      ctl_fire || sctl_fire || rxd_fire;
  wire any_handshake_output = s_axil_awready || s_axil_wready || s_axil_bvalid ||
      s_axil_arready || s_axil_rvalid || m_axi_awvalid || m_axi_wvalid || m_axi_bready ||
      m_axi_arvalid || m_axi_rready || m_axis_wr_tvalid || s_axis_cpl_tready ||
      m_axis_ctl_tvalid || s_axis_ctl_tready || s_axis_rxd_tready;

  // register interface

  // track accepted register requests
  logic [1:0] axil_aw_open_q;
  logic [1:0] axil_w_open_q;
  logic [1:0] axil_ar_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_aw_open_q <= 2'd0;
      axil_w_open_q  <= 2'd0;
      axil_ar_open_q <= 2'd0;
    end else begin
      axil_aw_open_q <= axil_aw_open_q + 2'(axil_aw_fire) - 2'(axil_b_fire);
      axil_w_open_q  <= axil_w_open_q + 2'(axil_w_fire) - 2'(axil_b_fire);
      axil_ar_open_q <= axil_ar_open_q + 2'(axil_ar_fire) - 2'(axil_r_fire);
    end
  end

  a_axil_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else fail(F_AXIL_AW_HOLD, "s_axil AW held");

  a_axil_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ))
  else fail(F_AXIL_W_HOLD, "s_axil W held");

  a_axil_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else fail(F_AXIL_B_HOLD, "s_axil B held");

  a_axil_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else fail(F_AXIL_AR_HOLD, "s_axil AR held");

  a_axil_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else fail(F_AXIL_R_HOLD, "s_axil R held");

  // responses only for accepted requests
  a_axil_b_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> axil_aw_open_q != 2'd0 && axil_w_open_q != 2'd0)
  else fail(F_AXIL_B_REQUEST, "s_axil B without a write");

  a_axil_r_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> axil_ar_open_q != 2'd0)
  else fail(F_AXIL_R_REQUEST, "s_axil R without a read");

  // one write and one read at a time
  a_axil_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axil_aw_fire && axil_aw_open_q != 2'd0 || axil_w_fire && axil_w_open_q != 2'd0) |->
      axil_b_fire)
  else fail(F_AXIL_ONE_WRITE, "s_axil second write accepted");

  a_axil_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      axil_ar_fire && axil_ar_open_q != 2'd0 |-> axil_r_fire)
  else fail(F_AXIL_ONE_READ, "s_axil second read accepted");

  a_axil_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_axil_bvalid && s_axil_bresp != 2'b00) && !(s_axil_rvalid && s_axil_rresp != 2'b00))
  else fail(F_AXIL_OKAY, "s_axil response not OKAY");

  // memory manager

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot
      }
  ))
  else fail(F_AW_HOLD, "m_axi AW held");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else fail(F_W_HOLD, "m_axi W held");

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ))
  else fail(F_B_HOLD, "m_axi B held");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot
      }
  ))
  else fail(F_AR_HOLD, "m_axi AR held");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ))
  else fail(F_R_HOLD, "m_axi R held");

  // fixed burst attributes
  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd7 && m_axi_awburst == 2'b01 && !m_axi_awlock &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0)
  else fail(F_AW_FIXED, "m_axi AW size, burst, lock, cache or prot");

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd7 && m_axi_arburst == 2'b01 && !m_axi_arlock &&
      m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0)
  else fail(F_AR_FIXED, "m_axi AR size, burst, lock, cache or prot");

  // burst length and placement
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen <= 8'd15)
  else fail(F_AW_LEN, "m_axi AWLEN above 15");

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen <= 8'd15)
  else fail(F_AR_LEN, "m_axi ARLEN above 15");

  a_aw_align :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[6:0] == 7'd0)
  else fail(F_AW_ALIGN, "m_axi AWADDR not 128-byte aligned");

  a_ar_align :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[6:0] == 7'd0)
  else fail(F_AR_ALIGN, "m_axi ARADDR not 128-byte aligned");

  a_aw_2k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> {1'b0, m_axi_awaddr[10:7]} + m_axi_awlen <= 9'd15)
  else fail(F_AW_2K, "m_axi write burst crosses 2 KB");

  a_ar_2k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> {1'b0, m_axi_araddr[10:7]} + m_axi_arlen <= 9'd15)
  else fail(F_AR_2K, "m_axi read burst crosses 2 KB");

  // Write data may run ahead of its address. Burst lengths are kept by burst
  // number from both sides, and a burst is checked as soon as both are known.
  int aw_count_q;
  int w_burst_q;
  logic [7:0] w_beat_q;
  logic [7:0] aw_len_mem[256];
  logic [7:0] w_len_mem[256];

  wire w_known = w_burst_q < aw_count_q || aw_fire && w_burst_q == aw_count_q;
  wire [7:0] w_len = w_burst_q < aw_count_q ? aw_len_mem[w_burst_q[7:0]] : m_axi_awlen;
  wire w_last_bad = w_fire && w_known && (m_axi_wlast != (w_beat_q == w_len));
  wire aw_late_bad = aw_fire && aw_count_q < w_burst_q && w_len_mem[aw_count_q[7:0]] != m_axi_awlen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= 0;
      w_burst_q  <= 0;
      w_beat_q   <= 8'd0;
    end else begin
      if (aw_fire) begin
        aw_len_mem[aw_count_q[7:0]] <= m_axi_awlen;
        aw_count_q <= aw_count_q + 1;
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          w_len_mem[w_burst_q[7:0]] <= w_beat_q;
          w_burst_q <= w_burst_q + 1;
          w_beat_q <= 8'd0;
        end else begin
          w_beat_q <= w_beat_q + 8'd1;
        end
      end
    end
  end

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !w_last_bad && !aw_late_bad)
  else fail(F_WLAST, "m_axi WLAST not on beat AWLEN+1 of its burst");

  // outstanding reads by ID
  logic [63:0] rd_open_q;
  logic [7:0] rd_len_q[64];
  logic [7:0] rd_beat_q[64];
  logic [6:0] rd_count_q;

  wire rd_retire = r_fire && m_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open_q  <= 64'd0;
      rd_count_q <= 7'd0;
    end else begin
      if (rd_retire) begin
        rd_open_q[m_axi_rid] <= 1'b0;
      end else if (r_fire) begin
        rd_beat_q[m_axi_rid] <= rd_beat_q[m_axi_rid] + 8'd1;
      end
      if (ar_fire) begin
        rd_open_q[m_axi_arid] <= 1'b1;
        rd_len_q[m_axi_arid]  <= m_axi_arlen;
        rd_beat_q[m_axi_arid] <= 8'd0;
      end
      rd_count_q <= rd_count_q + 7'(ar_fire) - 7'(rd_retire);
    end
  end

  a_ar_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire |-> rd_count_q - 7'(rd_retire) < 7'(READ_LIMIT))
  else fail(F_AR_LIMIT, "m_axi more than 64 reads outstanding");

  a_arid_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire |-> !rd_open_q[m_axi_arid] || rd_retire && m_axi_rid == m_axi_arid)
  else fail(F_ARID_UNIQUE, "m_axi ARID already outstanding");

  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> rd_open_q[m_axi_rid])
  else fail(F_RID_KNOWN, "m_axi RID not outstanding");

  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && rd_open_q[m_axi_rid] |->
      m_axi_rlast == (rd_beat_q[m_axi_rid] == rd_len_q[m_axi_rid]))
  else fail(F_RLAST, "m_axi RLAST not on beat ARLEN+1");

  // outstanding writes by ID
  logic [63:0] wr_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open_q <= 64'd0;
    end else begin
      if (b_fire) begin
        wr_open_q[m_axi_bid] <= 1'b0;
      end
      if (aw_fire) begin
        wr_open_q[m_axi_awid] <= 1'b1;
      end
    end
  end

  a_awid_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire |-> !wr_open_q[m_axi_awid] || b_fire && m_axi_bid == m_axi_awid)
  else fail(F_AWID_UNIQUE, "m_axi AWID already outstanding");

  a_bid_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> wr_open_q[m_axi_bid])
  else fail(F_BID_KNOWN, "m_axi BID not outstanding");

  // transport streams

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_wr_tvalid && !m_axis_wr_tready |=> m_axis_wr_tvalid && $stable(
      m_axis_wr_tdata
  ))
  else fail(F_WR_HOLD, "m_axis_wr held");

  a_ctl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_ctl_tvalid && !m_axis_ctl_tready |=> m_axis_ctl_tvalid && $stable(
      m_axis_ctl_tdata
  ))
  else fail(F_CTL_HOLD, "m_axis_ctl held");

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_cpl_tvalid && !s_axis_cpl_tready |=> s_axis_cpl_tvalid && $stable(
      s_axis_cpl_tdata
  ))
  else fail(F_CPL_HOLD, "s_axis_cpl held");

  a_sctl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_ctl_tvalid && !s_axis_ctl_tready |=> s_axis_ctl_tvalid && $stable(
      {s_axis_ctl_tdata, s_axis_ctl_tuser}
  ))
  else fail(F_SCTL_HOLD, "s_axis_ctl held");

  a_rxd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_rxd_tvalid && !s_axis_rxd_tready |=> s_axis_rxd_tvalid && $stable(
      {s_axis_rxd_tdata, s_axis_rxd_tuser, s_axis_rxd_tlast}
  ))
  else fail(F_RXD_HOLD, "s_axis_rxd held");

  // reset

  // Count cycles from the release of rst_n. These two properties must also
  // sample while rst_n is low, so they have no disable clause. Both skip the
  // first clock edge of the simulation, where the reset may not have acted yet.
  logic [3:0] since_reset_q;
  logic clocked_q = 1'b0;
  logic reset_seen_q = 1'b0;

  always @(posedge clk) begin
    clocked_q <= 1'b1;
    reset_seen_q <= !rst_n;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= 4'd0;
    end else if (since_reset_q != 4'(QUIET_CYCLES)) begin
      since_reset_q <= since_reset_q + 4'd1;
    end
  end

  a_reset_low :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> !any_handshake_output)
  else fail(F_RESET_LOW, "valid or ready output high in reset");

  a_reset_quiet :
  assert property (@(posedge clk) clocked_q && since_reset_q < 4'(QUIET_CYCLES) |-> !any_transfer)
  else fail(F_RESET_QUIET, "stream or m_axi transfer in reset or within 8 cycles of it");

  // control message pairing

  // inline work requests accepted minus control beats accepted
  int  pair_diff_q;
  wire inline_fire = wr_fire && m_axis_wr_tdata[7:0] == 8'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_diff_q <= 0;
    end else begin
      pair_diff_q <= pair_diff_q + int'(inline_fire) - int'(ctl_fire);
    end
  end

  a_pairing :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_diff_q <= PAIR_SLACK && pair_diff_q >= -PAIR_SLACK)
  else fail(F_PAIRING, "SEND_INLINE and m_axis_ctl counts differ by more than 8");

endmodule

bind mdo_coe_top mdo_top_checker u_top_checker (.*);
