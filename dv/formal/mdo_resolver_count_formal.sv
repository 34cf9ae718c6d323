// Resolver counter proof harness

`include "mdo_limits.vh"

module mdo_resolver_count_formal (
    input logic clk,
    input logic edge_valid,
    input logic [MDO_VERTEX_W-1:0] edge_vertex,
    input logic [MDO_SCHED_W-1:0] edge_sched,
    input logic [MDO_EPOCH_W-1:0] edge_epoch,
    input logic ldr_valid,
    input logic [1:0] ldr_type,
    input logic [MDO_VERTEX_W-1:0] ldr_vertex,
    input logic next_run
);

  localparam OP_DEC = 2'd0;
  localparam OP_INC = 2'd1;
  localparam OP_SET = 2'd2;
  localparam OP_REWRITE = 2'd3;
  localparam [MDO_EPOCH_W-1:0] EPOCH_LAST = {MDO_EPOCH_W{1'b1}};
  localparam [MDO_INDEG_W-1:0] INDEG_MAX = {MDO_INDEG_W{1'b1}};
  localparam INDEX_W = MDO_VERTEX_W - MDO_COUNTER_BANK_W;
  localparam WORD_W = 2 * MDO_INDEG_W + MDO_EPOCH_W;

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic release_valid;
  logic [MDO_SCHED_W-1:0] release_sched;
  logic [MDO_VERTEX_W-1:0] release_vertex;
  logic ack_valid;
  logic ack_first;
  logic [MDO_SCHED_COUNT-1:0] busy;

  mdo_resolver_count u_count (
      .clk(clk),
      .rst_n(rst_n),
      .cnt_edge_valid(edge_valid),
      .cnt_edge_vertex(edge_vertex),
      .cnt_edge_sched(edge_sched),
      .cnt_edge_epoch(edge_epoch),
      .cnt_ldr_valid(ldr_valid),
      .cnt_ldr_type(ldr_type),
      .cnt_ldr_vertex(ldr_vertex),
      .cnt_release_valid(release_valid),
      .cnt_release_sched(release_sched),
      .cnt_release_vertex(release_vertex),
      .cnt_ack_valid(ack_valid),
      .cnt_ack_first(ack_first),
      .cnt_busy(busy)
  );

  // One watched vertex of one schedule, any values. Updates of every other
  // vertex are left free.
  logic [31:0] free_vertex;
  logic [31:0] free_sched;
  wire [MDO_VERTEX_W-1:0] vertex = free_vertex[MDO_VERTEX_W-1:0];
  wire [MDO_SCHED_W-1:0] sched = free_sched[MDO_SCHED_W-1:0];

  mdo_formal_const u_vertex (.value(free_vertex));
  mdo_formal_const u_sched (.value(free_sched));

  logic loaded;
  logic [MDO_INDEG_W-1:0] indeg;
  logic [MDO_EPOCH_W-1:0] run_epoch;
  logic [MDO_INDEG_W-1:0] decrements;
  logic released;

  // one update per cycle, from the edge walk or the loader
  wire op_valid = edge_valid || ldr_valid;
  wire [1:0] op_type = ldr_valid ? ldr_type : OP_DEC;
  wire [MDO_VERTEX_W-1:0] op_vertex = ldr_valid ? ldr_vertex : edge_vertex;
  wire [MDO_SCHED_W-1:0] op_sched = edge_sched;
  wire [MDO_EPOCH_W-1:0] op_epoch = edge_epoch;
  wire touch = op_valid && op_vertex == vertex;
  wire quiet = !busy[sched];
  wire released_now = release_valid && release_vertex == vertex;

  // Loads and run starts wait until the vertex has no decrement in flight,
  // a decrement carries its run epoch, and a run sends at most one
  // decrement per in-degree.
  always_comb begin
    assume (rst_n || !op_valid);
    assume (!(edge_valid && ldr_valid));
    assume (!ldr_valid || ldr_type != OP_DEC);
    if (touch) begin
      assume (loaded || op_type == OP_SET);
      assume (op_type == OP_DEC || quiet);
      if (op_type == OP_DEC) begin
        assume (op_sched == sched);
        assume (op_epoch == run_epoch);
        assume (run_epoch != '0);
        assume (decrements < indeg);
        assume (!next_run);
      end
      if (op_type == OP_INC) begin
        assume (run_epoch == '0);
        assume (indeg != INDEG_MAX);
      end
    end
    if (next_run) begin
      assume (rst_n && quiet && loaded && run_epoch != EPOCH_LAST);
      assume (!(touch && op_type != OP_DEC));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else begin
      if (touch && op_type == OP_SET) begin
        loaded <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (touch && op_type == OP_SET) begin
      indeg <= '0;
    end else if (touch && op_type == OP_INC) begin
      indeg <= indeg + 1'b1;
    end

    if (touch && (op_type == OP_SET || op_type == OP_REWRITE)) begin
      run_epoch <= '0;
    end else if (next_run) begin
      run_epoch <= run_epoch + 1'b1;
    end

    if (next_run || (touch && op_type != OP_DEC)) begin
      decrements <= '0;
      released <= 1'b0;
    end else begin
      if (touch) begin
        decrements <= decrements + 1'b1;
      end
      if (released_now) begin
        released <= 1'b1;
      end
    end
  end

  // check the releases
  always_comb begin
    if (rst_n && loaded) begin
      // released once, in a run, after its last predecessor
      if (released_now) begin
        assert (run_epoch != '0);
        assert (indeg != '0);
        assert (decrements == indeg);
        assert (!released);
        assert (release_sched == sched);
      end

      // and released once every predecessor has completed
      if (quiet && run_epoch != '0 && indeg != '0 && decrements == indeg) begin
        assert (released || released_now);
      end
    end
  end

  // Reference counter word {indeg, live, epoch} after every update issued
  // so far, and before and after each update still in the pipeline
  function automatic [WORD_W-1:0] apply_update(input [WORD_W-1:0] word, input [1:0] kind,
                                               input [MDO_EPOCH_W-1:0] epoch);
    logic [MDO_INDEG_W-1:0] word_indeg;
    logic [MDO_INDEG_W-1:0] word_live;
    logic [MDO_INDEG_W-1:0] count;
    word_indeg = word[WORD_W-1-:MDO_INDEG_W];
    word_live = word[MDO_EPOCH_W+:MDO_INDEG_W];
    count = (word[MDO_EPOCH_W-1:0] == epoch) ? word_live : word_indeg;
    case (kind)
      OP_SET: apply_update = '0;
      OP_INC: apply_update = {word_indeg + 1'b1, word_indeg + 1'b1, {MDO_EPOCH_W{1'b0}}};
      OP_REWRITE: apply_update = {word_indeg, word_indeg, {MDO_EPOCH_W{1'b0}}};
      default: apply_update = {word_indeg, count - 1'b1, epoch};
    endcase
  endfunction

  localparam STAGES = 4;

  logic [WORD_W-1:0] expect_word;
  wire [WORD_W-1:0] expect_next = apply_update(expect_word, op_type, op_epoch);
  logic [STAGES-1:0] stage_vertex;
  logic [STAGES-1:0] stage_dec;
  logic [STAGES-1:0] stage_loaded;
  logic [WORD_W-1:0] stage_before[STAGES];
  logic [WORD_W-1:0] stage_after[STAGES];

  always_ff @(posedge clk) begin
    if (touch) begin
      expect_word <= expect_next;
    end
    stage_vertex <= rst_n ? {stage_vertex[STAGES-2:0], touch} : '0;
    stage_dec <= {stage_dec[STAGES-2:0], op_type == OP_DEC};
    stage_loaded <= {stage_loaded[STAGES-2:0], loaded};
    stage_before[0] <= expect_word;
    stage_after[0] <= expect_next;
    for (int k = 1; k < STAGES; k++) begin
      stage_before[k] <= stage_before[k-1];
      stage_after[k] <= stage_after[k-1];
    end
  end

  // Invariants for the induction step. The copy that the live table names
  // holds the word as it was before the oldest update in flight, counting
  // a write still in the registered macro inputs, each update in flight
  // starts from the result of the one ahead of it, and the word used in
  // the update stage is the newest.
  wire [MDO_COUNTER_BANK_W-1:0] bank_id = vertex[MDO_COUNTER_BANK_W-1:0];
  wire [INDEX_W-1:0] index = vertex[MDO_VERTEX_W-1:MDO_COUNTER_BANK_W];
  logic [MDO_COUNTER_BANKS-1:0][WORD_W-1:0] bank_word;

  for (genvar b = 0; b < MDO_COUNTER_BANKS; b++) begin : g_bank
    wire write0 = u_count.g_bank[b].u_bank.bank_en0_q && u_count.g_bank[b].u_bank.bank_we0_q
        && u_count.g_bank[b].u_bank.bank_addr0_q == index;
    wire write1 = u_count.g_bank[b].u_bank.bank_en1_q && u_count.g_bank[b].u_bank.bank_we1_q
        && u_count.g_bank[b].u_bank.bank_addr1_q == index;
    wire [WORD_W-1:0] copy0 = write0 ? u_count.g_bank[b].u_bank.bank_wdata_q :
        u_count.g_bank[b].u_bank.u_copy0.mem[index];
    wire [WORD_W-1:0] copy1 = write1 ? u_count.g_bank[b].u_bank.bank_wdata_q :
        u_count.g_bank[b].u_bank.u_copy1.mem[index];
    assign bank_word[b] = u_count.g_bank[b].u_bank.bank_live_q[index] ? copy1 : copy0;
  end

  wire [WORD_W-1:0] stored_word = bank_word[bank_id];
  wire [MDO_INDEG_W-1:0] expect_indeg = expect_word[WORD_W-1-:MDO_INDEG_W];
  wire [MDO_INDEG_W-1:0] expect_live = expect_word[MDO_EPOCH_W+:MDO_INDEG_W];
  wire [MDO_EPOCH_W-1:0] expect_epoch = expect_word[MDO_EPOCH_W-1:0];
  wire [STAGES-1:0] design_vertex = {
    u_count.cnt_valid_c && u_count.cnt_vertex_c == vertex,
    u_count.cnt_valid_d && u_count.cnt_vertex_d == vertex,
    u_count.cnt_valid_r && u_count.cnt_vertex_r == vertex,
    u_count.cnt_valid_a && u_count.cnt_vertex_a == vertex
  };
  wire [STAGES-1:0] design_dec = {
    u_count.cnt_type_c == OP_DEC,
    u_count.cnt_type_d == OP_DEC,
    u_count.cnt_type_r == OP_DEC,
    u_count.cnt_type_a == OP_DEC
  };
  wire dec_in_flight = |(stage_vertex & stage_dec);
  logic oldest_found;
  logic [WORD_W-1:0] oldest_before;
  logic oldest_loaded;
  logic youngest_found;
  logic [WORD_W-1:0] youngest_after;

  // find the oldest and youngest updates of the vertex in flight
  always_comb begin
    oldest_found = 1'b0;
    oldest_before = '0;
    oldest_loaded = 1'b0;
    youngest_found = 1'b0;
    youngest_after = '0;
    for (int k = STAGES - 1; k >= 0; k--) begin
      if (stage_vertex[k] && !oldest_found) begin
        oldest_found = 1'b1;
        oldest_before = stage_before[k];
        oldest_loaded = stage_loaded[k];
      end
    end
    for (int k = 0; k < STAGES; k++) begin
      if (stage_vertex[k] && !youngest_found) begin
        youngest_found = 1'b1;
        youngest_after = stage_after[k];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (design_vertex == stage_vertex);
      for (int k = 0; k < STAGES; k++) begin
        if (stage_vertex[k]) assert (design_dec[k] == stage_dec[k]);
      end

      if (oldest_found) begin
        if (oldest_loaded) assert (stored_word == oldest_before);
      end else if (loaded) begin
        assert (stored_word == expect_word);
      end
      if (youngest_found) assert (expect_word == youngest_after);

      // each update starts from the result of the next older one
      for (int k = 0; k < STAGES - 1; k++) begin
        if (stage_vertex[k]) begin
          for (int older = k + 1; older < STAGES; older++) begin
            if (stage_vertex[older] && (stage_vertex >> (k + 1)) % (1 << (older - k - 1)) == 0) begin
              assert (stage_before[k] == stage_after[older]);
              assert (stage_loaded[k]);
            end
          end
        end
      end
      if (stage_vertex[STAGES-1] && stage_loaded[STAGES-1]) begin
        assert (u_count.cnt_base_c == stage_before[STAGES-1]);
      end

      if (stage_vertex[STAGES-1] && stage_dec[STAGES-1]) assert (u_count.cnt_epoch_c == run_epoch);
      for (int k = 0; k < STAGES; k++) begin
        if (stage_vertex[k] && stage_dec[k]) assert (run_epoch != '0);
      end
      if (dec_in_flight) assert (!quiet);
    end

    if (rst_n && loaded) begin
      assert (expect_indeg == indeg);
      if (decrements != '0) begin
        assert (expect_epoch == run_epoch);
        assert (expect_live == indeg - decrements);
      end else if (run_epoch != '0) begin
        assert (expect_epoch != run_epoch);
      end
      if (run_epoch == '0) assert (expect_epoch == '0 && decrements == '0);
      assert (decrements <= indeg);
      assert (expect_epoch <= run_epoch);
      if (released) assert (decrements == indeg && !released_now);
      if (!dec_in_flight && run_epoch != '0 && indeg != '0 && decrements == indeg) begin
        assert (released || released_now);
      end
    end
  end

endmodule
