// Hashed index cover points

module hash_index_cover #(
    parameter TAG_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic hix_req_valid,
    input logic hix_req_ready,
    input logic [1:0] hix_req_op,
    input logic hix_rsp_valid,
    input logic hix_rsp_hit,
    input logic hix_rsp_full,
    input logic hix_valid_s4,
    input logic [7:0] hix_way_hit_s4,
    input logic [7:0] hix_stash_hit_s4
);

  localparam logic [1:0] OP_LOOKUP = 2'd0;
  localparam logic [1:0] OP_INSERT = 2'd1;
  localparam logic [1:0] OP_DELETE = 2'd2;
  localparam logic [1:0] OP_UPDATE = 2'd3;

  wire take = hix_req_valid && hix_req_ready;

  // requests of each kind
  c_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) take && hix_req_op == OP_LOOKUP);
  c_insert :
  cover property (@(posedge clk) disable iff (!rst_n) take && hix_req_op == OP_INSERT);
  c_delete :
  cover property (@(posedge clk) disable iff (!rst_n) take && hix_req_op == OP_DELETE);
  c_update :
  cover property (@(posedge clk) disable iff (!rst_n) take && hix_req_op == OP_UPDATE);
  c_lookups_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      take && hix_req_op == OP_LOOKUP ##1 take && hix_req_op == OP_LOOKUP);

  // where a key is found
  c_hit_in_bank_0 :
  cover property (@(posedge clk) disable iff (!rst_n) hix_valid_s4 && hix_way_hit_s4[3:0] != '0);
  c_hit_in_bank_1 :
  cover property (@(posedge clk) disable iff (!rst_n) hix_valid_s4 && hix_way_hit_s4[7:4] != '0);
  c_hit_in_stash :
  cover property (@(posedge clk) disable iff (!rst_n) hix_valid_s4 && hix_stash_hit_s4 != '0);
  c_miss :
  cover property (@(posedge clk) disable iff (!rst_n) hix_rsp_valid && !hix_rsp_hit && !hix_rsp_full);

  // no room for a key
  c_insert_full :
  cover property (@(posedge clk) disable iff (!rst_n) hix_rsp_valid && hix_rsp_full);

endmodule

bind mdo_hash_index hash_index_cover #(
    .TAG_W(TAG_W)
) u_hash_index_cover (.*);
