// Register block cover points

module csr_cover (
    input wire clk,
    input wire rst_n,
    input wire s_axil_awvalid,
    input wire s_axil_awready,
    input wire s_axil_wvalid,
    input wire s_axil_wready,
    input wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire s_axil_arvalid,
    input wire s_axil_arready,
    input wire s_axil_rvalid,
    input wire s_axil_rready,
    input wire engine_ready,
    input wire ldr_comm_rd_valid,
    input wire ldr_rankmap_rd_valid,
    input wire [1:0] comm_cmd_q,
    input wire [1:0] rankmap_cmd_q
);

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;

  // write channel order
  c_write_together :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && w_fire);
  c_write_address_first :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && !s_axil_wvalid);
  c_write_data_first :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && !s_axil_awvalid);

  // back-pressure and overlap
  c_read_beside_write :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && (aw_fire || w_fire));
  c_write_response_held :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);
  c_read_response_held :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);

  // write offered behind a held response
  c_write_behind_response_together :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready && s_axil_awvalid && s_axil_wvalid);
  c_write_behind_response_address :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready && s_axil_awvalid && !s_axil_wvalid);
  c_write_behind_response_data :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready && !s_axil_awvalid && s_axil_wvalid);

  // table commands beside loader lookups
  c_comm_command_behind_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) comm_cmd_q != 2'd0 && ldr_comm_rd_valid);
  c_rankmap_command_behind_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) rankmap_cmd_q != 2'd0 && ldr_rankmap_rd_valid);

  // access before the tables are clear
  c_access_before_ready :
  cover property (@(posedge clk) disable iff (!rst_n) (s_axil_awvalid || s_axil_arvalid) && !engine_ready);

endmodule

bind mdo_csr csr_cover u_csr_cover (.*);
