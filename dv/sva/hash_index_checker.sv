// Hashed index checker

module hash_index_checker #(
    parameter KEY_W   = 40,
    parameter VALUE_W = 24,
    parameter TAG_W   = 8
) (
    input logic clk,
    input logic rst_n,
    input logic hix_init_done,
    input logic hix_req_valid,
    input logic hix_req_ready,
    input logic [1:0] hix_req_op,
    input logic [KEY_W-1:0] hix_req_key,
    input logic [VALUE_W-1:0] hix_req_value,
    input logic [TAG_W-1:0] hix_req_tag,
    input logic hix_rsp_valid,
    input logic [TAG_W-1:0] hix_rsp_tag,
    input logic hix_rsp_hit,
    input logic hix_rsp_full,
    input logic hix_rsp_duplicate,
    input logic hix_init_active,
    input logic hix_valid_s2,
    input logic hix_valid_s4,
    input logic hix_write_s5,
    input logic [7:0] hix_way_hit_s4,
    input logic [7:0] hix_stash_hit_s4
);

  localparam logic [1:0] OP_LOOKUP = 2'd0;
  localparam logic [1:0] OP_INSERT = 2'd1;
  localparam int LATENCY = 5;

  wire take = hix_req_valid && hix_req_ready;

  // requests accepted and not yet answered
  logic [3:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + {3'd0, take} - {3'd0, hix_rsp_valid};
    end
  end

  // request held until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hix_req_valid && !hix_req_ready |=> hix_req_valid && $stable(
      hix_req_op
  ) && $stable(
      hix_req_key
  ) && $stable(
      hix_req_value
  ) && $stable(
      hix_req_tag
  ));

  // nothing accepted or answered before the sweep ends
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !hix_init_done |-> !hix_req_ready);
  a_rsp_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !hix_init_done |-> !hix_rsp_valid);
  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) hix_init_done |=> hix_init_done);

  // one response per request, in order, at a fixed latency
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> ##LATENCY hix_rsp_valid && hix_rsp_tag == $past(
      hix_req_tag, LATENCY
  ));
  a_rsp_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) hix_rsp_valid |-> open_q != 0);
  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_q <= LATENCY);

  // only an insert can be full or a duplicate
  a_full_insert_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && hix_req_op != OP_INSERT |-> ##LATENCY !hix_rsp_full && !hix_rsp_duplicate);
  a_full_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n) hix_rsp_valid && hix_rsp_full |-> !hix_rsp_hit);
  a_duplicate_hit :
  assert property (@(posedge clk) disable iff (!rst_n) hix_rsp_valid && hix_rsp_duplicate |-> hix_rsp_hit);

`ifndef HASH_INDEX_DUPLICATES_EXPECTED
  // an insert of a present key is a caller error
  a_no_duplicate_insert :
  assert property (@(posedge clk) disable iff (!rst_n) hix_rsp_valid |-> !hix_rsp_duplicate);
`endif

  // keys stay unique across ways and stash
  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) hix_valid_s4 |-> $onehot0(
      {hix_way_hit_s4, hix_stash_hit_s4}
  ));

  // a way RAM never sees a read and a write together
  a_port_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(hix_valid_s2 && hix_write_s5));
  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) hix_init_active |-> !hix_valid_s2 && !hix_write_s5);

  // a modifying request leaves a gap, a lookup does not need one
  a_modify_gap :
  assert property (@(posedge clk) disable iff (!rst_n) take && hix_req_op != OP_LOOKUP |=> !hix_req_ready);

endmodule

bind mdo_hash_index hash_index_checker #(
    .KEY_W  (KEY_W),
    .VALUE_W(VALUE_W),
    .TAG_W  (TAG_W)
) u_hash_index_checker (.*);
