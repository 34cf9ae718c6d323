// Port stub of the engine top for the top checker's self-test

module mdo_coe_top #(
    parameter VARIANT = 0
) (
    input wire clk,
    input wire rst_n,

    // register interface
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [15:0] s_axil_awaddr,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    input wire [15:0] s_axil_araddr,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,

    // memory manager
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [5:0] m_axi_awid,
    output wire [63:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    output wire [1023:0] m_axi_wdata,
    output wire [127:0] m_axi_wstrb,
    output wire m_axi_wlast,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    input wire [5:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [5:0] m_axi_arid,
    output wire [63:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [5:0] m_axi_rid,
    input wire [1023:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,

    // work requests to the transport
    output wire m_axis_wr_tvalid,
    input wire m_axis_wr_tready,
    output wire [255:0] m_axis_wr_tdata,

    // work request completions
    input wire s_axis_cpl_tvalid,
    output wire s_axis_cpl_tready,
    input wire [255:0] s_axis_cpl_tdata,

    // control messages out
    output wire m_axis_ctl_tvalid,
    input wire m_axis_ctl_tready,
    output wire [511:0] m_axis_ctl_tdata,

    // control messages in, source peer in TUSER
    input wire s_axis_ctl_tvalid,
    output wire s_axis_ctl_tready,
    input wire [511:0] s_axis_ctl_tdata,
    input wire [15:0] s_axis_ctl_tuser,

    // RDMA read response data, work request tag in TUSER
    input wire s_axis_rxd_tvalid,
    output wire s_axis_rxd_tready,
    input wire [1023:0] s_axis_rxd_tdata,
    input wire [7:0] s_axis_rxd_tuser,
    input wire s_axis_rxd_tlast,

    // stub drive of every output
    input wire stub_s_axil_awready,
    input wire stub_s_axil_wready,
    input wire stub_s_axil_bvalid,
    input wire [1:0] stub_s_axil_bresp,
    input wire stub_s_axil_arready,
    input wire stub_s_axil_rvalid,
    input wire [31:0] stub_s_axil_rdata,
    input wire [1:0] stub_s_axil_rresp,
    input wire stub_m_axi_awvalid,
    input wire [5:0] stub_m_axi_awid,
    input wire [63:0] stub_m_axi_awaddr,
    input wire [7:0] stub_m_axi_awlen,
    input wire [2:0] stub_m_axi_awsize,
    input wire [1:0] stub_m_axi_awburst,
    input wire stub_m_axi_awlock,
    input wire [3:0] stub_m_axi_awcache,
    input wire [2:0] stub_m_axi_awprot,
    input wire stub_m_axi_wvalid,
    input wire [1023:0] stub_m_axi_wdata,
    input wire [127:0] stub_m_axi_wstrb,
    input wire stub_m_axi_wlast,
    input wire stub_m_axi_bready,
    input wire stub_m_axi_arvalid,
    input wire [5:0] stub_m_axi_arid,
    input wire [63:0] stub_m_axi_araddr,
    input wire [7:0] stub_m_axi_arlen,
    input wire [2:0] stub_m_axi_arsize,
    input wire [1:0] stub_m_axi_arburst,
    input wire stub_m_axi_arlock,
    input wire [3:0] stub_m_axi_arcache,
    input wire [2:0] stub_m_axi_arprot,
    input wire stub_m_axi_rready,
    input wire stub_m_axis_wr_tvalid,
    input wire [255:0] stub_m_axis_wr_tdata,
    input wire stub_s_axis_cpl_tready,
    input wire stub_m_axis_ctl_tvalid,
    input wire [511:0] stub_m_axis_ctl_tdata,
    input wire stub_s_axis_ctl_tready,
    input wire stub_s_axis_rxd_tready
);

  // outputs follow the stub inputs
  assign s_axil_awready = stub_s_axil_awready;
  assign s_axil_wready = stub_s_axil_wready;
  assign s_axil_bvalid = stub_s_axil_bvalid;
  assign s_axil_bresp = stub_s_axil_bresp;
  assign s_axil_arready = stub_s_axil_arready;
  assign s_axil_rvalid = stub_s_axil_rvalid;
  assign s_axil_rdata = stub_s_axil_rdata;
  assign s_axil_rresp = stub_s_axil_rresp;
  assign m_axi_awvalid = stub_m_axi_awvalid;
  assign m_axi_awid = stub_m_axi_awid;
  assign m_axi_awaddr = stub_m_axi_awaddr;
  assign m_axi_awlen = stub_m_axi_awlen;
  assign m_axi_awsize = stub_m_axi_awsize;
  assign m_axi_awburst = stub_m_axi_awburst;
  assign m_axi_awlock = stub_m_axi_awlock;
  assign m_axi_awcache = stub_m_axi_awcache;
  assign m_axi_awprot = stub_m_axi_awprot;
  assign m_axi_wvalid = stub_m_axi_wvalid;
  assign m_axi_wdata = stub_m_axi_wdata;
  assign m_axi_wstrb = stub_m_axi_wstrb;
  assign m_axi_wlast = stub_m_axi_wlast;
  assign m_axi_bready = stub_m_axi_bready;
  assign m_axi_arvalid = stub_m_axi_arvalid;
  assign m_axi_arid = stub_m_axi_arid;
  assign m_axi_araddr = stub_m_axi_araddr;
  assign m_axi_arlen = stub_m_axi_arlen;
  assign m_axi_arsize = stub_m_axi_arsize;
  assign m_axi_arburst = stub_m_axi_arburst;
  assign m_axi_arlock = stub_m_axi_arlock;
  assign m_axi_arcache = stub_m_axi_arcache;
  assign m_axi_arprot = stub_m_axi_arprot;
  assign m_axi_rready = stub_m_axi_rready;
  assign m_axis_wr_tvalid = stub_m_axis_wr_tvalid;
  assign m_axis_wr_tdata = stub_m_axis_wr_tdata;
  assign s_axis_cpl_tready = stub_s_axis_cpl_tready;
  assign m_axis_ctl_tvalid = stub_m_axis_ctl_tvalid;
  assign m_axis_ctl_tdata = stub_m_axis_ctl_tdata;
  assign s_axis_ctl_tready = stub_s_axis_ctl_tready;
  assign s_axis_rxd_tready = stub_s_axis_rxd_tready;

endmodule
