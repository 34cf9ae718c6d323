// Ordered store proof harness

`include "mdo_limits.vh"

module mdo_matcher_store_formal #(
    parameter SEQ_W = 3,
    parameter ENTRY_COUNT = 4
) (
    input logic clk,
    input logic find_valid_s4,
    input logic find_by_slot_s4,
    input logic [MDO_SLOT_W-1:0] find_slot_s4,
    input logic [MDO_COMM_W-1:0] find_comm_s4,
    input logic [MDO_RANK_W-1:0] find_rank_s4,
    input logic [MDO_TAG_W-1:0] find_tag_s4,
    input logic post_s4,
    input logic append_s7,
    input logic [MDO_SLOT_W-1:0] append_slot_s7,
    input logic [MDO_COMM_W-1:0] append_comm_s7,
    input logic [MDO_RANK_W-1:0] append_rank_s7,
    input logic [MDO_TAG_W-1:0] append_tag_s7,
    input logic append_any_source_s7,
    input logic append_any_tag_s7,
    input logic [SEQ_W-1:0] append_seq_s7,
    input logic remove_s7
);

  localparam WATCHED = 2;

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic found_s7;
  logic [MDO_SLOT_W-1:0] found_slot_s7;
  logic [SEQ_W-1:0] found_seq_s7;
  logic full_s7;

  mdo_matcher_store #(
      .SEQ_W(SEQ_W)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .sto_find_valid_s4(find_valid_s4),
      .sto_find_by_slot_s4(find_by_slot_s4),
      .sto_find_slot_s4(find_slot_s4),
      .sto_find_comm_s4(find_comm_s4),
      .sto_find_rank_s4(find_rank_s4),
      .sto_find_tag_s4(find_tag_s4),
      .sto_found_s7(found_s7),
      .sto_found_slot_s7(found_slot_s7),
      .sto_found_seq_s7(found_seq_s7),
      .sto_full_s7(full_s7),
      .sto_append_s7(append_s7),
      .sto_append_slot_s7(append_slot_s7),
      .sto_append_comm_s7(append_comm_s7),
      .sto_append_rank_s7(append_rank_s7),
      .sto_append_tag_s7(append_tag_s7),
      .sto_append_any_source_s7(append_any_source_s7),
      .sto_append_any_tag_s7(append_any_tag_s7),
      .sto_append_seq_s7(append_seq_s7),
      .sto_remove_s7(remove_s7)
  );

  // Operations enter at most once per 4 cycles, as the matcher issues them.
  logic [1:0] gap_q;
  logic find_s5, find_s6, find_s7;
  logic post_s5, post_s6, post_s7;
  wire op_s4 = find_valid_s4 | post_s4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q <= 2'd0;
      {find_s5, find_s6, find_s7} <= 3'b000;
      {post_s5, post_s6, post_s7} <= 3'b000;
    end else begin
      gap_q <= op_s4 ? 2'd3 : (gap_q != 2'd0) ? gap_q - 2'd1 : 2'd0;
      {find_s5, find_s6, find_s7} <= {find_valid_s4, find_s5, find_s6};
      {post_s5, post_s6, post_s7} <= {post_s4, post_s5, post_s6};
    end
  end

  always_comb begin
    assume (rst_n || !op_s4);
    assume (!(find_valid_s4 && post_s4));
    assume (!op_s4 || gap_q == 2'd0);
    assume (!append_s7 || (post_s7 && !full_s7));
    assume (!remove_s7 || (find_s7 && found_s7));
  end

  // Two watched slots, any values
  logic [MDO_SLOT_W-1:0] watch_slot[WATCHED];
  logic watch_present[WATCHED];
  logic [MDO_COMM_W-1:0] watch_comm[WATCHED];
  logic [MDO_RANK_W-1:0] watch_rank[WATCHED];
  logic [MDO_TAG_W-1:0] watch_tag[WATCHED];
  logic watch_any_source[WATCHED];
  logic watch_any_tag[WATCHED];
  logic [SEQ_W-1:0] watch_seq[WATCHED];
  logic first_older;
  logic leaving[WATCHED];

  always_comb assume (watch_slot[0] != watch_slot[1]);

  // A slot is posted again only after it has left the store.
  for (genvar w = 0; w < WATCHED; w++) begin : g_watch
    logic [31:0] free_slot;
    mdo_formal_const u_slot (.value(free_slot));
    assign watch_slot[w] = free_slot[MDO_SLOT_W-1:0];

    wire appended = append_s7 && append_slot_s7 == watch_slot[w];
    wire removed = remove_s7 && found_slot_s7 == watch_slot[w];

    always_comb assume (!(appended && watch_present[w]));

    // the entry leaves the store one cycle after its removal
    always_ff @(posedge clk) leaving[w] <= rst_n && removed;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        watch_present[w] <= 1'b0;
      end else if (appended) begin
        watch_present[w] <= 1'b1;
      end else if (removed) begin
        watch_present[w] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (appended) begin
        watch_comm[w] <= append_comm_s7;
        watch_rank[w] <= append_rank_s7;
        watch_tag[w] <= append_tag_s7;
        watch_any_source[w] <= append_any_source_s7;
        watch_any_tag[w] <= append_any_tag_s7;
        watch_seq[w] <= append_seq_s7;
      end
    end
  end

  // track which watched slot was posted first
  always_ff @(posedge clk) begin
    if (g_watch[1].appended && watch_present[0]) begin
      first_older <= 1'b1;
    end else if (g_watch[0].appended && watch_present[1]) begin
      first_older <= 1'b0;
    end
  end

  // Eligibility of each watched slot, decided against the store contents
  // that the lookup sees in stage 4
  logic [WATCHED-1:0] eligible_s4;
  logic [WATCHED-1:0] eligible_s5, eligible_s6, eligible_s7;
  logic first_older_s5, first_older_s6, first_older_s7;

  for (genvar w = 0; w < WATCHED; w++) begin : g_eligible
    wire rank_ok = watch_any_source[w] || watch_rank[w] == find_rank_s4;
    wire tag_ok = watch_any_tag[w] || watch_tag[w] == find_tag_s4;
    wire envelope_ok = watch_comm[w] == find_comm_s4 && rank_ok && tag_ok;
    wire slot_ok = watch_slot[w] == find_slot_s4;
    assign eligible_s4[w] = watch_present[w] && (find_by_slot_s4 ? slot_ok : envelope_ok);
  end

  always_ff @(posedge clk) begin
    eligible_s5 <= eligible_s4;
    eligible_s6 <= eligible_s5;
    eligible_s7 <= eligible_s6;
    first_older_s5 <= first_older;
    first_older_s6 <= first_older_s5;
    first_older_s7 <= first_older_s6;
  end

  // check the decision
  always_comb begin
    if (rst_n && find_s7) begin
      for (int w = 0; w < WATCHED; w++) begin
        // an eligible entry is found
        if (eligible_s7[w]) assert (found_s7);

        // the entry found is eligible and carries its own sequence number
        if (found_s7 && found_slot_s7 == watch_slot[w]) begin
          assert (eligible_s7[w]);
          assert (found_seq_s7 == watch_seq[w]);
        end
      end

      // of two eligible entries the one posted later never wins
      if (&eligible_s7) begin
        assert (found_slot_s7 != watch_slot[first_older_s7 ? 1 : 0]);
      end
    end
  end

  // Invariants for the induction step: each watched slot that is present
  // sits in exactly one store entry, with the payload it was posted with,
  // and the one posted first sits lower.
  localparam PAYLOAD_W = MDO_SLOT_W + MDO_COMM_W + MDO_RANK_W + MDO_TAG_W + 2 + SEQ_W;

  logic entry_valid[ENTRY_COUNT];
  logic [PAYLOAD_W-1:0] entry_payload[ENTRY_COUNT];

  for (genvar p = 0; p < ENTRY_COUNT; p++) begin : g_entry
    assign entry_valid[p] = u_store.g_entry[p].valid_q;
    assign entry_payload[p] = u_store.g_entry[p].payload_q;
  end

  always_comb begin
    if (rst_n) begin
      for (int p = 1; p < ENTRY_COUNT; p++) begin
        if (entry_valid[p]) assert (entry_valid[p-1]);
      end

      for (int w = 0; w < WATCHED; w++) begin
        automatic int copies = 0;
        for (int p = 0; p < ENTRY_COUNT; p++) begin
          if (entry_valid[p] && entry_payload[p][PAYLOAD_W-1-:MDO_SLOT_W] == watch_slot[w]) begin
            copies++;
            assert (entry_payload[p] == {watch_slot[w], watch_comm[w], watch_rank[w], watch_tag[w],
                                         watch_any_source[w], watch_any_tag[w], watch_seq[w]});
            for (int q = 0; q < ENTRY_COUNT; q++) begin
              if (entry_valid[q] && entry_payload[q][PAYLOAD_W-1-:MDO_SLOT_W] == watch_slot[1-w]) begin
                assert ((p < q) == ((w == 0) == first_older));
              end
            end
          end
        end
        assert (copies == ((watch_present[w] || leaving[w]) ? 1 : 0));
      end
    end
  end

endmodule
