// Operand mover checker

module mover_checker (
    input wire clk,
    input wire rst_n,
    input wire m_axi_awvalid,
    input wire m_axi_awready,
    input wire [5:0] m_axi_awid,
    input wire [63:0] m_axi_awaddr,
    input wire [7:0] m_axi_awlen,
    input wire [2:0] m_axi_awsize,
    input wire [1:0] m_axi_awburst,
    input wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [1023:0] m_axi_wdata,
    input wire [127:0] m_axi_wstrb,
    input wire m_axi_wlast,
    input wire m_axi_bvalid,
    input wire m_axi_bready,
    input wire [5:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [5:0] m_axi_arid,
    input wire [63:0] m_axi_araddr,
    input wire [7:0] m_axi_arlen,
    input wire [2:0] m_axi_arsize,
    input wire [1:0] m_axi_arburst,
    input wire m_axi_rvalid,
    input wire m_axi_rready,
    input wire [5:0] m_axi_rid,
    input wire [1023:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire hq_rd_req_valid,
    input wire mov_hq_rd_req_ready,
    input wire [63:0] hq_rd_req_addr,
    input wire [12:0] hq_rd_req_bytes,
    input wire mov_hq_rd_valid,
    input wire hq_rd_ready,
    input wire [1023:0] mov_hq_rd_data,
    input wire mov_hq_rd_last,
    input wire mov_hq_rd_error,
    input wire hq_wr_req_valid,
    input wire mov_hq_wr_req_ready,
    input wire [63:0] hq_wr_req_addr,
    input wire [12:0] hq_wr_req_bytes,
    input wire hq_wr_valid,
    input wire mov_hq_wr_ready,
    input wire [127:0] hq_wr_strb,
    input wire hq_wr_last,
    input wire ldr_rd_req_valid,
    input wire mov_ldr_rd_req_ready,
    input wire [63:0] ldr_rd_req_addr,
    input wire [12:0] ldr_rd_req_bytes,
    input wire mov_ldr_rd_valid,
    input wire ldr_rd_ready,
    input wire [1023:0] mov_ldr_rd_data,
    input wire mov_ldr_rd_last,
    input wire mov_ldr_rd_error,
    input wire dsp_local_valid,
    input wire mov_dsp_ready,
    input wire [263:0] dsp_local_desc,
    input wire mov_cpl_valid,
    input wire rsv_mov_cpl_ready,
    input wire [5:0] mov_cpl_sched,
    input wire [14:0] mov_cpl_vertex,
    input wire rcv_chunk_valid,
    input wire mov_chunk_ready,
    input wire [5:0] rcv_chunk_sched,
    input wire [63:0] rcv_chunk_addr,
    input wire [12:0] rcv_chunk_bytes,
    input wire xp_rxd_valid,
    input wire mov_rxd_ready,
    input wire [1023:0] xp_rxd_data,
    input wire xp_rxd_last,
    input wire [63:0] xp_rxd_addr,
    input wire [12:0] xp_rxd_bytes,
    input wire xp_rxd_reduce,
    input wire [5:0] xp_rxd_chunk,
    input wire mov_abort_valid,
    input wire [7:0] mov_abort_error,
    input wire enable_q,
    input wire rob_alloc_valid,
    input wire [5:0] rob_free_id,
    input wire [63:0] chunk_busy,
    input wire [63:0] tag_busy
);

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  // AXI address and data channels, mover side
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  // AXI response channels, memory side
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
      $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));

  // R is never held back once the engine is ready
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) enable_q |-> m_axi_rready);
  a_r_ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready |=> m_axi_rready);

  // burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd7 && m_axi_arburst == 2'b01 && m_axi_arlen < 8'd16 &&
      m_axi_araddr[6:0] == 7'd0 && {1'b0, m_axi_araddr[10:7]} + {1'b0, m_axi_arlen[3:0]} < 5'd16)
  else
    $error(
        "AR id %0d addr %h len %0d size %0d burst %0d",
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst
    );
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd7 && m_axi_awburst == 2'b01 && m_axi_awlen < 8'd16 &&
      m_axi_awaddr[6:0] == 7'd0 && {1'b0, m_axi_awaddr[10:7]} + {1'b0, m_axi_awlen[3:0]} < 5'd16)
  else $error("AW id %0d addr %h len %0d", m_axi_awid, m_axi_awaddr, m_axi_awlen);

  // outstanding transactions and read IDs
  reg [ 6:0] reads_open_q;
  reg [ 6:0] writes_open_q;
  reg [63:0] read_id_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q   <= 7'd0;
      writes_open_q  <= 7'd0;
      read_id_open_q <= 64'd0;
    end else begin
      reads_open_q  <= reads_open_q + {6'd0, ar_fire} - {6'd0, r_fire && m_axi_rlast};
      writes_open_q <= writes_open_q + {6'd0, aw_fire} - {6'd0, b_fire};
      if (ar_fire) begin
        read_id_open_q[m_axi_arid] <= 1'b1;
      end
      if (r_fire && m_axi_rlast) begin
        read_id_open_q[m_axi_rid] <= 1'b0;
      end
    end
  end

  a_reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open_q <= 7'd64);
  a_writes_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open_q <= 7'd64);
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !read_id_open_q[m_axi_arid]);
  a_r_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> read_id_open_q[m_axi_rid]);
  a_alloc_free_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_alloc_valid |-> !chunk_busy[rob_free_id]);
  a_r_chunk_busy :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> chunk_busy[m_axi_rid]);
  a_b_tag_busy :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> tag_busy[m_axi_bid]);

  // WLAST on the beat that AWLEN names, whichever of AW and W comes first
  reg [7:0] aw_len_q[0:127];
  reg [7:0] w_len_q[0:127];
  reg [15:0] aw_count_q;
  reg [15:0] w_count_q;
  reg [7:0] w_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= 16'd0;
      w_count_q  <= 16'd0;
      w_beat_q   <= 8'd0;
    end else begin
      if (w_fire) begin
        if (aw_count_q > w_count_q) begin
          a_wlast :
          assert (m_axi_wlast == (w_beat_q == aw_len_q[w_count_q[6:0]]))
          else $error("WLAST wrong on beat %0d of write burst %0d", w_beat_q, w_count_q);
        end else if (aw_fire) begin
          a_wlast_same_cycle :
          assert (m_axi_wlast == (w_beat_q == m_axi_awlen))
          else $error("WLAST wrong on beat %0d of write burst %0d", w_beat_q, w_count_q);
        end
        a_w_overrun :
        assert (w_beat_q < 8'd16)
        else $error("write burst %0d runs past 16 beats", w_count_q);
        if (m_axi_wlast) begin
          w_len_q[w_count_q[6:0]] <= w_beat_q;
          w_count_q <= w_count_q + 16'd1;
          w_beat_q <= 8'd0;
        end else begin
          w_beat_q <= w_beat_q + 8'd1;
        end
      end
      if (aw_fire) begin
        aw_len_q[aw_count_q[6:0]] <= m_axi_awlen;
        aw_count_q <= aw_count_q + 16'd1;
        if (w_count_q > aw_count_q) begin
          a_wlen_early :
          assert (w_len_q[aw_count_q[6:0]] == m_axi_awlen)
          else
            $error(
                "write burst %0d sent %0d beats before an AWLEN of %0d",
                aw_count_q,
                w_len_q[aw_count_q[6:0]] + 1,
                m_axi_awlen + 1
            );
        end
      end
    end
  end

  // client streams
  a_hq_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mov_hq_rd_valid && !hq_rd_ready |=> mov_hq_rd_valid &&
      $stable(
      {mov_hq_rd_data, mov_hq_rd_last, mov_hq_rd_error}
  ));
  a_ldr_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mov_ldr_rd_valid && !ldr_rd_ready |=> mov_ldr_rd_valid &&
      $stable(
      {mov_ldr_rd_data, mov_ldr_rd_last, mov_ldr_rd_error}
  ));
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mov_cpl_valid && !rsv_mov_cpl_ready |=> mov_cpl_valid &&
      $stable(
      {mov_cpl_sched, mov_cpl_vertex}
  ));
  a_abort_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      mov_abort_valid |-> mov_abort_error == 8'h20 || mov_abort_error == 8'h21);

  // requests from the clients
  a_hq_rd_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_rd_req_valid && !mov_hq_rd_req_ready |=> hq_rd_req_valid &&
      $stable(
      {hq_rd_req_addr, hq_rd_req_bytes}
  ));
  a_ldr_rd_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_rd_req_valid && !mov_ldr_rd_req_ready |=> ldr_rd_req_valid &&
      $stable(
      {ldr_rd_req_addr, ldr_rd_req_bytes}
  ));
  a_hq_wr_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_wr_req_valid && !mov_hq_wr_req_ready |=> hq_wr_req_valid &&
      $stable(
      {hq_wr_req_addr, hq_wr_req_bytes}
  ));
  a_hq_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_wr_valid && !mov_hq_wr_ready |=> hq_wr_valid && $stable(
      {hq_wr_strb, hq_wr_last}
  ));
  a_dsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsp_local_valid && !mov_dsp_ready |=> dsp_local_valid && $stable(
      dsp_local_desc
  ));
  a_chunk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_chunk_valid && !mov_chunk_ready |=> rcv_chunk_valid &&
      $stable(
      {rcv_chunk_sched, rcv_chunk_addr, rcv_chunk_bytes}
  ));
  a_rxd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xp_rxd_valid && !mov_rxd_ready |=> xp_rxd_valid &&
      $stable(
      {xp_rxd_data, xp_rxd_last, xp_rxd_addr, xp_rxd_bytes, xp_rxd_reduce, xp_rxd_chunk}
  ));

  // receive responses end on the beat their byte count names
  reg  [ 4:0] rxd_beat_q;
  wire [12:0] rxd_bytes_less = xp_rxd_bytes - 13'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_beat_q <= 5'd0;
    end else if (xp_rxd_valid && mov_rxd_ready) begin
      rxd_beat_q <= xp_rxd_last ? 5'd0 : rxd_beat_q + 5'd1;
    end
  end

  a_rxd_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      xp_rxd_valid |-> xp_rxd_last == ({1'b0, rxd_beat_q[3:0]} == {1'b0, rxd_bytes_less[10:7]}));

endmodule

// Reorder buffer bank rule
module mover_rob_checker (
    input wire clk,
    input wire rst_n,
    input wire r2_valid_q,
    input wire [3:0] r2_bank_q,
    input wire rd_any,
    input wire [3:0] rd_bank,
    input wire [15:0] bank_en_q,
    input wire [15:0] bank_we_q,
    input wire rob_free_any,
    input wire [5:0] rob_free_id,
    input wire rob_alloc_valid,
    input wire [63:0] busy_q,
    input wire [63:0] release_q,
    input wire [63:0] done_q,
    input wire [63:0] rob_release
);

  // The R beat writes its bank in the next cycle, and the reader never
  // takes that bank.
  a_read_beside_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      r2_valid_q |-> !(rd_any && rd_bank == r2_bank_q));
  a_write_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      r2_valid_q |=> $onehot(bank_we_q) && (bank_we_q & ~bank_en_q) == '0);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_en_q & ~bank_we_q));

  // the chunk on offer is free, and taken only while offered
  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) rob_free_any |-> !busy_q[rob_free_id]);
  a_alloc_offered :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc_valid |-> rob_free_any);

  // only a held chunk is released
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) (rob_release & ~busy_q) == '0);

  // A chunk returns to the pool once released and read, and at once.
  for (genvar chunk = 0; chunk < 64; chunk++) begin : g_chunk
    a_return_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q[chunk] ##1 !busy_q[chunk] |-> $past(release_q[chunk] && done_q[chunk]));
    a_return_prompt :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q[chunk] && release_q[chunk] && done_q[chunk] |=> !busy_q[chunk]);
  end

endmodule

// Write tag offers
module mover_write_checker (
    input wire clk,
    input wire rst_n,
    input wire low_valid_q,
    input wire [5:0] low_q,
    input wire high_valid_q,
    input wire [5:0] high_q,
    input wire rxd_tag_alloc,
    input wire rxd_tag_any,
    input wire rxd_tag_want,
    input wire grant,
    input wire [1:0] grant_src,
    input wire [5:0] grant_tag,
    input wire [5:0] rxd_tag_id,
    input wire [63:0] busy_q,
    input wire rxd_plain_valid
);

  wire other_take = grant && grant_src != 2'd0;

  // a plain response never wants a reduce tag, which the plain grant relies on
  a_plain_no_want : assert property (@(posedge clk) disable iff (!rst_n) rxd_plain_valid |-> !rxd_tag_want);

  // offers are free and distinct
  a_low_free :
  assert property (@(posedge clk) disable iff (!rst_n) low_valid_q |-> !busy_q[low_q]);
  a_high_free :
  assert property (@(posedge clk) disable iff (!rst_n) high_valid_q |-> !busy_q[high_q]);
  a_offers_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      low_valid_q && high_valid_q |-> low_q != high_q);

  // an offer is made whenever a tag is free
  a_offer_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !low_valid_q && !high_valid_q && !(&busy_q) |=> low_valid_q || high_valid_q);

  // the two allocations of a cycle take different free tags
  a_rxd_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxd_tag_alloc |-> rxd_tag_any && !busy_q[rxd_tag_id]);
  a_other_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) other_take |-> !busy_q[grant_tag]);
  a_alloc_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxd_tag_alloc && other_take |-> rxd_tag_id != grant_tag);
  a_alloc_wants :
  assert property (@(posedge clk) disable iff (!rst_n) rxd_tag_alloc |-> rxd_tag_want);

endmodule

// Internal FIFOs that cannot push back
module mover_fifo_checker (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire push_ready
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);

endmodule

// Two-port RAM FIFO
module fifo_ram_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 16,
    parameter ADDR_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire fifo_out_valid,
    input wire fifo_out_ready,
    input wire [WIDTH-1:0] fifo_out_data,
    input wire [ADDR_W:0] count_q,
    input wire [ADDR_W:0] ram_count_q,
    input wire [ADDR_W-1:0] wr_ptr_q,
    input wire [ADDR_W-1:0] rd_ptr_q,
    input wire read_valid_q,
    input wire head_valid_q,
    input wire skid_valid_q,
    input wire ram_read,
    input wire ram_write,
    input wire bypass
);

  // the head holds until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_out_valid && !fifo_out_ready |=> fifo_out_valid && $stable(
      fifo_out_data
  ));

  // entries in the RAM, in flight and in the stage
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, count_q} == {1'b0, ram_count_q} + {{ADDR_W{1'b0}}, read_valid_q} +
      {{ADDR_W{1'b0}}, head_valid_q} + {{ADDR_W{1'b0}}, skid_valid_q});
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= DEPTH[ADDR_W:0]);
  a_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      (skid_valid_q |-> head_valid_q) && !(read_valid_q && head_valid_q && skid_valid_q));

  // no read of the word being written, bypass only past an empty RAM
  a_ram_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read && ram_write |-> rd_ptr_q != wr_ptr_q);
  a_bypass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      bypass |-> ram_count_q == {(ADDR_W + 1) {1'b0}} && !ram_write);

endmodule

bind mdo_mover mover_checker u_mover_checker (.*);

bind mdo_mover_rob mover_rob_checker u_rob_checker (.*);

bind mdo_mover_write mover_write_checker u_write_checker (.*);

bind mdo_mover_stream mover_fifo_checker u_out_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(out_push),
    .push_ready(out_ready_unused)
);

bind mdo_mover_copy mover_fifo_checker u_out_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(out_push),
    .push_ready(out_ready_unused)
);

bind mdo_mover_rxd mover_fifo_checker u_result_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(red_out_valid),
    .push_ready(result_ready_unused)
);

bind mdo_fifo_ram fifo_ram_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_fifo_checker (
    .*
);
