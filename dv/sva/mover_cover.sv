// Operand mover cover points

// write tags
module mover_write_cover (
    input logic clk,
    input logic rst_n,
    input logic [63:0] busy_q,
    input logic b_fire,
    input logic rxd_tag_alloc,
    input logic grant,
    input logic [1:0] grant_src
);

  wire take = rxd_tag_alloc || (grant && grant_src != 2'd0);

  c_tags_all_out :
  cover property (@(posedge clk) disable iff (!rst_n) &busy_q);
  c_tag_return_beside_take :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && take);
  // a tag freed by B is offered two cycles later
  c_tags_all_out_return_then_take :
  cover property (@(posedge clk) disable iff (!rst_n) &busy_q && b_fire ##2 take);
  c_two_takes :
  cover property (@(posedge clk) disable iff (!rst_n) rxd_tag_alloc && grant && grant_src != 2'd0);

endmodule

// reorder buffer reads
module mover_rob_cover (
    input logic clk,
    input logic rst_n,
    input logic [3:0] rob_rd_valid,
    input logic [3:0] rd_candidate,
    input logic rob_free_any
);

  c_read_waits_for_write :
  cover property (@(posedge clk) disable iff (!rst_n) (rob_rd_valid & ~rd_candidate) != '0);
  c_chunks_all_out :
  cover property (@(posedge clk) disable iff (!rst_n) !rob_free_any);

endmodule

// read streams
module mover_stream_cover (
    input logic clk,
    input logic rst_n,
    input logic order_valid,
    input logic str_rd_valid,
    input logic [63:0] str_chunk_done,
    input logic [5:0] head_chunk,
    input logic str_out_valid,
    input logic str_out_ready
);

  c_stream_held_by_credit :
  cover property (@(posedge clk) disable iff (!rst_n)
      order_valid && str_chunk_done[head_chunk] && !str_rd_valid);
  c_stream_client_holds :
  cover property (@(posedge clk) disable iff (!rst_n) str_out_valid && !str_out_ready);

endmodule

bind mdo_mover_write mover_write_cover u_write_cover (.*);

bind mdo_mover_rob mover_rob_cover u_rob_cover (.*);

bind mdo_mover_stream mover_stream_cover u_stream_cover (.*);
