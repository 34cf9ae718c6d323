// Transport tag ownership proof harness

`include "mdo_limits.vh"
`include "mdo_formats.vh"

module mdo_xport_issue_formal #(
    parameter RDMA_CONTEXT_W = 4,
    parameter CONTEXT_W = MDO_ADDR_W + MDO_PIECE_BYTES_W + 1 + 1 + MDO_CHUNK_W + MDO_FMT_W + MDO_ROP_W + 1,
    parameter CTL_POOL = 4,
    parameter BULK_POOL = 4
) (
    input logic clk,
    input logic issue_enable,
    input logic [MDO_CREDIT_W-1:0] csr_ctl_credits,
    input logic [MDO_CREDIT_W-1:0] csr_bulk_credits,
    input logic csr_credit_load,
    input logic snd_ctl_valid,
    input logic [MDO_PEER_W-1:0] snd_ctl_peer,
    input logic [MDO_SCHED_W-1:0] snd_ctl_sched,
    input logic [MDO_CTL_DATA_W-1:0] snd_ctl_data,
    input logic [MDO_RUN_W-1:0] snd_ctl_run,
    input logic rcv_ctl_valid,
    input logic [MDO_PEER_W-1:0] rcv_ctl_peer,
    input logic [MDO_SCHED_W-1:0] rcv_ctl_sched,
    input logic [MDO_CTL_DATA_W-1:0] rcv_ctl_data,
    input logic [MDO_RUN_W-1:0] rcv_ctl_run,
    input logic rcv_rd_valid,
    input logic [MDO_PEER_W-1:0] rcv_rd_peer,
    input logic [MDO_SCHED_W-1:0] rcv_rd_sched,
    input logic [MDO_SLOT_W-1:0] rcv_rd_slot,
    input logic [63:0] rcv_rd_remote_addr,
    input logic [63:0] rcv_rd_local_addr,
    input logic [MDO_PIECE_BYTES_W:0] rcv_rd_bytes,
    input logic rcv_rd_reduce,
    input logic [MDO_CHUNK_W-1:0] rcv_rd_chunk,
    input logic [MDO_FMT_W-1:0] rcv_rd_format,
    input logic [MDO_ROP_W-1:0] rcv_rd_operator,
    input logic rcv_rd_saturate,
    input logic [MDO_RUN_W-1:0] rcv_rd_run,
    input logic piece_valid,
    input logic piece_write,
    input logic [MDO_PEER_W-1:0] piece_peer,
    input logic [MDO_SCHED_W-1:0] piece_sched,
    input logic [MDO_RUN_W-1:0] piece_run,
    input logic [RDMA_CONTEXT_W-1:0] piece_context,
    input logic [MDO_LEN_W-1:0] piece_length,
    input logic [63:0] piece_local_addr,
    input logic [63:0] piece_remote_addr,
    input logic credit_valid,
    input logic [MDO_WR_TAG_W-1:0] credit_tag,
    input logic free_valid,
    input logic [MDO_WR_TAG_W-1:0] free_tag,
    input logic m_axis_wr_tready,
    input logic m_axis_ctl_tready
);

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic xp_snd_ctl_ready;
  logic xp_rcv_ctl_ready;
  logic xp_rcv_rd_ready;
  logic piece_ready;
  logic alloc_valid;
  logic [MDO_WR_TAG_W-1:0] alloc_tag;
  logic [1:0] alloc_owner;
  logic [MDO_SCHED_W-1:0] alloc_sched;
  logic [MDO_RUN_W-1:0] alloc_run;
  logic [MDO_SLOT_W-1:0] alloc_id;
  logic [CONTEXT_W-1:0] alloc_context;
  logic accept_valid;
  logic [MDO_WR_TAG_W-1:0] accept_tag;
  logic [1:0] accept_owner;
  logic [MDO_SCHED_W-1:0] accept_sched;
  logic [MDO_SLOT_W-1:0] accept_id;
  logic issue_idle;
  logic m_axis_wr_tvalid;
  logic [MDO_WR_DATA_W-1:0] m_axis_wr_tdata;
  logic m_axis_ctl_tvalid;
  logic [MDO_CTL_DATA_W-1:0] m_axis_ctl_tdata;

  mdo_xport_issue u_issue (.*);

  // One watched tag, any value
  logic [31:0] free_value;
  wire [MDO_WR_TAG_W-1:0] tag = free_value[MDO_WR_TAG_W-1:0];

  mdo_formal_const u_tag (.value(free_value));

  wire tag_ctl = tag < CTL_POOL;
  wire alloc_ctl = alloc_tag < CTL_POOL;
  wire free_ctl = free_tag < CTL_POOL;
  wire credit_ctl = credit_tag < CTL_POOL;
  wire allocated = alloc_valid && alloc_tag == tag;
  wire freed = free_valid && free_tag == tag;

  // Tags out with the transport, the watched one and each pool's count, and
  // of those the tags whose credit has not yet returned
  logic out;
  logic [7:0] ctl_out;
  logic [7:0] bulk_out;
  logic [7:0] ctl_owed;
  logic [7:0] bulk_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out <= 1'b0;
      ctl_out <= '0;
      bulk_out <= '0;
      ctl_owed <= '0;
      bulk_owed <= '0;
    end else begin
      if (allocated) out <= 1'b1;
      else if (freed) out <= 1'b0;
      ctl_out <= ctl_out + (alloc_valid && alloc_ctl) - (free_valid && free_ctl);
      bulk_out <= bulk_out + (alloc_valid && !alloc_ctl) - (free_valid && !free_ctl);
      ctl_owed <= ctl_owed + (alloc_valid && alloc_ctl) - (credit_valid && credit_ctl);
      bulk_owed <= bulk_owed + (alloc_valid && !alloc_ctl) - (credit_valid && !credit_ctl);
    end
  end

  // The table returns a credit only for a tag that still owes one, and frees
  // only a tag that is out, once per allocation, with or after its credit.
  wire [7:0] ctl_held = ctl_out - ctl_owed + (credit_valid && credit_ctl);
  wire [7:0] bulk_held = bulk_out - bulk_owed + (credit_valid && !credit_ctl);

  always_comb begin
    assume (rst_n || !(free_valid || credit_valid || csr_credit_load));
    if (credit_valid) begin
      assume (credit_ctl ? ctl_owed != '0 : bulk_owed != '0);
      assume (credit_tag < CTL_POOL + BULK_POOL);
    end
    if (free_valid) begin
      assume (free_ctl ? ctl_held != '0 : bulk_held != '0);
      assume (free_tag < CTL_POOL + BULK_POOL);
      assume (!(alloc_valid && alloc_tag == free_tag));
    end
    if (free_valid && free_tag == tag) assume (out);
  end

  // Where the watched tag is: still fresh, or queued in its pool
  wire fresh = tag_ctl ? tag >= u_issue.ctl_fresh_q :
      (tag < CTL_POOL + BULK_POOL) && (tag - CTL_POOL >= u_issue.bulk_fresh_q);
  logic [2:0] queued;

  always_comb begin
    queued = '0;
    for (int k = 0; k < CTL_POOL; k++) begin
      if (tag_ctl && k < u_issue.u_ctl_free.count_q
          && u_issue.u_ctl_free.mem[(u_issue.u_ctl_free.rd_ptr_q + k) % CTL_POOL] == tag) begin
        queued++;
      end
    end
    for (int k = 0; k < BULK_POOL; k++) begin
      if (!tag_ctl && k < u_issue.u_bulk_free.count_q
          && u_issue.u_bulk_free.mem[(u_issue.u_bulk_free.rd_ptr_q + k) % BULK_POOL] == tag) begin
        queued++;
      end
    end
  end

  // check the ownership
  always_comb begin
    if (rst_n) begin
      // a tag goes out only while it is in its pool
      if (allocated) assert (!out);
      if (alloc_valid) assert (alloc_tag < CTL_POOL + BULK_POOL);

      // every tag of the pools is out, fresh or queued, exactly once
      if (tag < CTL_POOL + BULK_POOL) assert (out + fresh + queued == 3'd1);
    end
  end

  // Invariants for the induction step: credits never exceed the tags in
  // their pool, and a tag holds its credit only while it is out.
  always_comb begin
    if (rst_n) begin
      assert (u_issue.ctl_credit_q <= u_issue.ctl_load_q);
      assert (u_issue.bulk_credit_q <= u_issue.bulk_load_q);
      assert (ctl_out <= u_issue.ctl_fresh_q);
      assert (bulk_out <= u_issue.bulk_fresh_q);
      assert (u_issue.ctl_load_q <= CTL_POOL);
      assert (u_issue.bulk_load_q <= BULK_POOL);
      assert (u_issue.ctl_clamp_q <= CTL_POOL);
      assert (u_issue.bulk_clamp_q <= BULK_POOL);
      assert (ctl_owed <= ctl_out);
      assert (bulk_owed <= bulk_out);
      assert (ctl_owed == u_issue.ctl_load_q - u_issue.ctl_credit_q);
      assert (bulk_owed == u_issue.bulk_load_q - u_issue.bulk_credit_q);
      assert (u_issue.u_ctl_free.count_q + ctl_out == u_issue.ctl_fresh_q);
      assert (u_issue.u_bulk_free.count_q + bulk_out == u_issue.bulk_fresh_q);
      assert (u_issue.ctl_fresh_q <= CTL_POOL);
      assert (u_issue.bulk_fresh_q <= BULK_POOL);
      for (int k = 0; k < BULK_POOL; k++) begin
        if (k < u_issue.u_bulk_free.count_q) begin
          assert (u_issue.u_bulk_free.mem[(u_issue.u_bulk_free.rd_ptr_q + k) % BULK_POOL] >= CTL_POOL);
          assert (u_issue.u_bulk_free.mem[(u_issue.u_bulk_free.rd_ptr_q + k) % BULK_POOL] < CTL_POOL + BULK_POOL);
        end
      end
      assert (u_issue.u_ctl_free.count_q <= CTL_POOL);
      assert (u_issue.u_bulk_free.count_q <= BULK_POOL);
      assert (u_issue.u_ctl_free.wr_ptr_q == (u_issue.u_ctl_free.rd_ptr_q + u_issue.u_ctl_free.count_q) % CTL_POOL);
      assert (u_issue.u_bulk_free.wr_ptr_q == (u_issue.u_bulk_free.rd_ptr_q + u_issue.u_bulk_free.count_q) % BULK_POOL);
    end
  end

endmodule
