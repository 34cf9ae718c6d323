// Register block checker

module csr_checker (
    input wire clk,
    input wire rst_n,
    input wire s_axil_awvalid,
    input wire s_axil_awready,
    input wire [15:0] s_axil_awaddr,
    input wire s_axil_wvalid,
    input wire s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    input wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    input wire s_axil_arready,
    input wire [15:0] s_axil_araddr,
    input wire s_axil_rvalid,
    input wire s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [1:0] s_axil_rresp,
    input wire engine_ready,
    input wire xp_idle,
    input wire csr_credit_load,
    input wire csr_sq_doorbell,
    input wire ldr_comm_rd_valid,
    input wire ldr_rankmap_rd_valid,
    input wire rankmap_ram_en,
    input wire rankmap_ram_we,
    input wire [1:0] comm_cmd_q,
    input wire [1:0] rankmap_cmd_q,
    input wire aw_held_q,
    input wire w_held_q
);

  // transactions accepted and not yet answered
  reg [1:0] aw_open_q;
  reg [1:0] w_open_q;
  reg [1:0] ar_open_q;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= 2'd0;
      w_open_q <= 2'd0;
      ar_open_q <= 2'd0;
    end else begin
      aw_open_q <= aw_open_q + {1'b0, aw_fire} - {1'b0, b_fire};
      w_open_q <= w_open_q + {1'b0, w_fire} - {1'b0, b_fire};
      ar_open_q <= ar_open_q + {1'b0, ar_fire} - {1'b0, r_fire};
    end
  end

  // set by reset, clear from the second cycle after release
  reg releasing_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      releasing_q <= 1'b1;
    end else begin
      releasing_q <= 1'b0;
    end
  end

  // nothing taken in reset, everything from the first cycle after it
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_ready_at_release :
  assert property (@(posedge clk) rst_n && releasing_q |-> s_axil_awready && s_axil_wready && s_axil_arready);

  // manager rules, checked on the testbench side
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // responses held until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));

  // every response is OKAY
  a_b_okay : assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00);
  a_r_okay : assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00);

  // a response only for an accepted request
  a_b_after_aw_w :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open_q != 0 && w_open_q != 0);
  a_r_after_ar : assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open_q != 0);
  a_one_write : assert property (@(posedge clk) disable iff (!rst_n) aw_open_q <= 2'd2 && w_open_q <= 2'd2);
  a_one_read : assert property (@(posedge clk) disable iff (!rst_n) ar_open_q <= 2'd1);

  // a held address or data word comes only from a handshake
  a_aw_held_by_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(aw_held_q) |-> $past(aw_fire));
  a_w_held_by_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(w_held_q) |-> $past(w_fire));

  // side effects
  a_credit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_credit_load |-> $past(xp_idle && engine_ready));
  a_credit_pulse : assert property (@(posedge clk) disable iff (!rst_n) csr_credit_load |=> !csr_credit_load);
  a_doorbell_pulse : assert property (@(posedge clk) disable iff (!rst_n) csr_sq_doorbell |=> !csr_sq_doorbell);

  // the loader owns the rank map port when it asks
  a_rankmap_priority :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_rankmap_rd_valid |-> rankmap_ram_en && !rankmap_ram_we);
  a_comm_cmd_legal : assert property (@(posedge clk) disable iff (!rst_n) comm_cmd_q != 2'd3);
  a_rankmap_cmd_legal : assert property (@(posedge clk) disable iff (!rst_n) rankmap_cmd_q != 2'd3);

  // a table command runs in the first cycle without a loader lookup
  a_comm_progress :
  assert property (@(posedge clk) disable iff (!rst_n) comm_cmd_q != 0 && !ldr_comm_rd_valid |=> comm_cmd_q == 0);

endmodule

bind mdo_csr csr_checker u_csr_checker (.*);
