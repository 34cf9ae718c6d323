// Receive slot word update

module mdo_recv_update (
    op_s4,
    slot_s4,
    word_s4,
    abt_aborting,
    csr_incarnation,
    pay_sched_s4,
    pay_run_s4,
    pay_vertex_s4,
    pay_peer_s4,
    pay_comm_s4,
    pay_rank_s4,
    pay_tag_s4,
    pay_length_s4,
    pay_reduce_s4,
    pay_format_s4,
    pay_ok_s4,
    pay_forwarded_s4,
    pay_send_slot_s4,
    pay_gen_s4,
    pay_send_gen_s4,
    pay_dst_s4,
    pay_issued_s4,
    pay_any_source_s4,
    pay_any_tag_s4,
    pay_size_s4,
    pay_base_s4,
    pay_src_s4,
    pay_tag_start_s4,
    abort_visit_s4,
    withdraw_found_s4,
    withdraw_rank_s4,
    withdraw_past_first_s4,
    withdraw_past_cancel_s4,
    first_copy_s4,
    start_cancel_s4,
    word_new_s4,
    do_free,
    do_chunk_free,
    do_delete,
    do_back,
    do_cpl,
    do_stale,
    do_abort,
    abort_code,
    do_insert,
    do_retire,
    do_unpost,
    do_ctl,
    do_withdraw,
    do_xfer_write,
    owe_push_s4,
    issue_push_s4,
    ctl_data_s4,
    ctl_peer_s4,
    ctl_lookup_s4,
    ctl_index_s4
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  // slot states
  localparam ST_FREE = 3'd0;
  localparam ST_POSTING = 3'd1;
  localparam ST_POSTED = 3'd2;
  localparam ST_UNPOSTING = 3'd3;
  localparam ST_STARTED = 3'd4;
  localparam ST_FINWAIT = 3'd5;
  localparam ST_CLOSING = 3'd6;

  // pending message of a slot
  localparam OWE_NONE = 2'd0;
  localparam OWE_RCV_RDY = 2'd1;
  localparam OWE_FIN = 2'd2;
  localparam OWE_CANCEL = 2'd3;

  // slot pipeline operations
  localparam OP_INIT = 4'd0;
  localparam OP_POST = 4'd1;
  localparam OP_POST_DONE = 4'd2;
  localparam OP_START = 4'd3;
  localparam OP_FIN_ACK = 4'd4;
  localparam OP_FULL = 4'd5;
  localparam OP_READ_DONE = 4'd6;
  localparam OP_WRITE_DONE = 4'd7;
  localparam OP_END = 4'd8;
  localparam OP_UNPOSTED = 4'd9;
  localparam OP_DRAIN = 4'd10;
  localparam OP_SWEEP = 4'd11;

  // slot word
  localparam SW_ST = 0;
  localparam SW_OWE = 3;
  localparam SW_SCHED = 5;
  localparam SW_VERTEX = 11;
  localparam SW_GEN = 26;
  localparam SW_PEER = 38;
  localparam SW_SPEER = 54;
  localparam SW_COMM = 70;
  localparam SW_RANK = 76;
  localparam SW_DST = 92;
  localparam SW_TAG = 108;
  localparam SW_LENGTH = 140;
  localparam SW_REDUCE = 172;
  localparam SW_FORMAT = 173;
  localparam SW_SSLOT = 176;
  localparam SW_SGEN = 188;
  localparam SW_ISSUED = 200;
  localparam SW_END = 212;
  localparam SW_RDONE = 213;
  localparam SW_WDONE = 225;
  localparam SW_FWD = 237;
  localparam SW_ANY_SOURCE = 249;
  localparam SW_ANY_TAG = 250;
  localparam SW_WALK = 251;
  localparam SW_SIZE = 252;
  localparam SW_BASE = 268;
  localparam SW_COPY = 282;
  localparam SW_CANCEL = 298;
  localparam SW_LOCAL = 314;
  localparam SW_QUEUED = 330;
  localparam SW_RUN = 331;
  localparam SLOT_WORD_W = 339;

  input wire [3:0] op_s4;
  input wire [MDO_SLOT_W-1:0] slot_s4;
  input wire [SLOT_WORD_W-1:0] word_s4;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  input wire [MDO_INCARNATION_W-1:0] csr_incarnation;
  input wire [MDO_SCHED_W-1:0] pay_sched_s4;
  input wire [MDO_RUN_W-1:0] pay_run_s4;
  input wire [MDO_VERTEX_W-1:0] pay_vertex_s4;
  input wire [MDO_PEER_W-1:0] pay_peer_s4;
  input wire [MDO_COMM_W-1:0] pay_comm_s4;
  input wire [MDO_RANK_W-1:0] pay_rank_s4;
  input wire [MDO_TAG_W-1:0] pay_tag_s4;
  input wire [MDO_LEN_W-1:0] pay_length_s4;
  input wire pay_reduce_s4;
  input wire [MDO_FMT_W-1:0] pay_format_s4;
  input wire pay_ok_s4;
  input wire pay_forwarded_s4;
  input wire [MDO_SLOT_W-1:0] pay_send_slot_s4;
  input wire [MDO_GEN_W-1:0] pay_gen_s4;
  input wire [MDO_GEN_W-1:0] pay_send_gen_s4;
  input wire [MDO_RANK_W-1:0] pay_dst_s4;
  input wire [MDO_SLOT_W-1:0] pay_issued_s4;
  input wire pay_any_source_s4;
  input wire pay_any_tag_s4;
  input wire [MDO_RANK_W-1:0] pay_size_s4;
  input wire [MDO_RANKMAP_W-1:0] pay_base_s4;
  input wire [MDO_RANK_W-1:0] pay_src_s4;
  input wire [MDO_TAG_W-1:0] pay_tag_start_s4;
  input wire abort_visit_s4;
  input wire withdraw_found_s4;
  input wire [MDO_RANK_W-1:0] withdraw_rank_s4;
  input wire withdraw_past_first_s4;
  input wire withdraw_past_cancel_s4;
  output wire [MDO_RANK_W-1:0] first_copy_s4;
  output wire [MDO_RANK_W-1:0] start_cancel_s4;
  output reg [SLOT_WORD_W-1:0] word_new_s4;
  output wire do_free;
  output reg do_chunk_free;
  output reg do_delete;
  output reg do_back;
  output reg do_cpl;
  output reg do_stale;
  output reg do_abort;
  output reg [MDO_ERR_W-1:0] abort_code;
  output reg do_insert;
  output reg do_retire;
  output reg do_unpost;
  output reg do_ctl;
  output reg do_withdraw;
  output reg do_xfer_write;
  output reg owe_push_s4;
  output reg issue_push_s4;
  output reg [255:0] ctl_data_s4;
  output reg [MDO_PEER_W-1:0] ctl_peer_s4;
  output reg ctl_lookup_s4;
  output reg [MDO_RANKMAP_W-1:0] ctl_index_s4;

  // first rank at or above a rank that is neither of two skipped ranks
  function [MDO_RANK_W-1:0] rank_past;
    input [MDO_RANK_W-1:0] rank;
    input [MDO_RANK_W-1:0] skip_a;
    input [MDO_RANK_W-1:0] skip_b;
    reg [MDO_RANK_W-1:0] next;
    begin
      next = rank;
      if ((next == skip_a) || (next == skip_b)) begin
        next = next + 1'b1;
      end
      if ((next == skip_a) || (next == skip_b)) begin
        next = next + 1'b1;
      end
      rank_past = next;
    end
  endfunction

  wire [2:0] old_st = word_s4[SW_ST+:3];
  wire [1:0] old_owe = word_s4[SW_OWE+:2];
  wire [MDO_SCHED_W-1:0] old_sched = word_s4[SW_SCHED+:MDO_SCHED_W];
  wire [MDO_GEN_W-1:0] old_gen = word_s4[SW_GEN+:MDO_GEN_W];
  wire [MDO_LEN_W-1:0] old_length = word_s4[SW_LENGTH+:MDO_LEN_W];
  wire old_reduce = word_s4[SW_REDUCE];
  wire [MDO_FMT_W-1:0] old_format = word_s4[SW_FORMAT+:MDO_FMT_W];
  wire [MDO_SLOT_W-1:0] old_send_slot = word_s4[SW_SSLOT+:MDO_SLOT_W];
  wire [MDO_GEN_W-1:0] old_send_gen = word_s4[SW_SGEN+:MDO_GEN_W];
  wire [MDO_PEER_W-1:0] old_speer = word_s4[SW_SPEER+:MDO_PEER_W];
  wire old_aborting = abt_aborting[old_sched];
  wire old_any_source = word_s4[SW_ANY_SOURCE];
  wire old_any_tag = word_s4[SW_ANY_TAG];
  wire old_walk = word_s4[SW_WALK];
  wire [MDO_RANK_W-1:0] old_size = word_s4[SW_SIZE+:MDO_RANK_W];
  wire [MDO_RANKMAP_W-1:0] old_base = word_s4[SW_BASE+:MDO_RANKMAP_W];
  wire [MDO_RANK_W-1:0] old_copy = word_s4[SW_COPY+:MDO_RANK_W];
  wire [MDO_RANK_W-1:0] old_cancel = word_s4[SW_CANCEL+:MDO_RANK_W];
  wire [MDO_RANK_W-1:0] old_local = word_s4[SW_LOCAL+:MDO_RANK_W];
  wire [MDO_RANK_W-1:0] old_rank = word_s4[SW_RANK+:MDO_RANK_W];
  wire old_queued = word_s4[SW_QUEUED];

  // Copies still queued for control credit are withdrawn at a start or an
  // unpost, so the copies that left end at the first withdrawn one.
  wire [MDO_RANK_W-1:0] copy_end = withdraw_found_s4 ? withdraw_rank_s4 : old_copy;

  // ANY_SOURCE copies go to every rank but the local one in ascending order,
  // and the cancel walk covers the copies that left, [0, copy), less the
  // rank in SW_RANK (the starting sender, or the local rank after an abort).
  wire [MDO_RANK_W-1:0] first_copy = rank_past({MDO_RANK_W{1'b0}}, old_local, old_local);
  wire [MDO_RANK_W-1:0] next_copy = rank_past(old_copy + 1'b1, old_local, old_local);
  wire [MDO_RANK_W-1:0] start_cancel = rank_past({MDO_RANK_W{1'b0}}, old_local, pay_src_s4);

  // The withdrawal lookup compares its own ranks with the first copy and the
  // cancel start, because its result arrives last.
  assign first_copy_s4   = first_copy;
  assign start_cancel_s4 = start_cancel;
  wire copies_left = withdraw_found_s4 ? withdraw_past_first_s4 : (old_copy != first_copy);
  wire start_walk = withdraw_found_s4 ? withdraw_past_cancel_s4 : (start_cancel < old_copy);
  wire [MDO_RANK_W-1:0] abort_cancel = first_copy;
  wire [MDO_RANK_W-1:0] next_cancel = rank_past(old_cancel + 1'b1, old_local, old_rank);

  // A sender length above the receive length, or not a whole number of
  // elements of a reduce, moves no data and aborts the receiving schedule.
  reg misaligned;
  always @(*) begin
    case (old_format)
      MDO_FMT_BF16, MDO_FMT_FP16: misaligned = pay_length_s4[0];
      MDO_FMT_FP32, MDO_FMT_INT32: misaligned = |pay_length_s4[1:0];
      MDO_FMT_FP64, MDO_FMT_INT64: misaligned = |pay_length_s4[2:0];
      default: misaligned = 1'b0;
    endcase
  end
  wire truncated = (pay_length_s4 > old_length) | (old_reduce & misaligned);

  // Decide the free from the old word directly, as one term per operation,
  // because it steers the list removal at the end of stage 4. The updates
  // below follow the same rules.
  wire fin_ack_match = (old_st == ST_FINWAIT) && (old_owe == OWE_NONE) && (old_gen == pay_gen_s4) &&
      (old_send_slot == pay_send_slot_s4) && (old_send_gen == pay_send_gen_s4);
  wire unposted_match = (old_st == ST_UNPOSTING) && (old_gen == pay_gen_s4);
  wire unposted_free = old_any_source ? ~copies_left :
      ((old_owe == OWE_RCV_RDY) | withdraw_found_s4);
  wire drain_free = (old_owe == OWE_CANCEL) |
      ((old_owe == OWE_FIN) & old_aborting & ~old_walk) |
      ((old_owe == OWE_NONE) & old_walk & (next_cancel >= old_copy) & (old_st == ST_CLOSING));
  reg case_free;

  always @(*) begin
    case (op_s4)
      OP_POST_DONE: case_free = (old_st == ST_POSTING) & ~pay_ok_s4;
      OP_FIN_ACK: case_free = fin_ack_match & ~old_walk;
      OP_UNPOSTED: case_free = unposted_match & unposted_free;
      OP_DRAIN: case_free = drain_free;
      default: case_free = 1'b0;
    endcase
  end

  // An abort visit finds the other states unchanged, so only a slot left
  // in FINWAIT with nothing owed is freed by it.
  wire abort_free = abort_visit_s4 && (op_s4 == OP_SWEEP) && old_aborting &&
      (old_st == ST_FINWAIT) && (old_owe == OWE_NONE) && !old_walk;
  assign do_free = case_free | abort_free;

  // effects of stage 1
  reg [2:0] new_st;
  reg [1:0] new_owe;
  reg [MDO_GEN_W-1:0] new_gen;
  reg [MDO_SLOT_W-1:0] new_issued;
  reg new_end;
  reg [MDO_SLOT_W-1:0] new_rdone;
  reg [MDO_SLOT_W-1:0] new_wdone;
  reg [MDO_SLOT_W-1:0] new_fwd;
  reg [1:0] ctl_kind;
  reg ctl_walk;
  reg live_slot;
  reg new_walk;
  reg [MDO_RANK_W-1:0] new_copy;
  reg [MDO_RANK_W-1:0] new_cancel;
  reg new_queued;
  reg owes;

  always @(*) begin
    word_new_s4 = word_s4;
    new_st = old_st;
    new_owe = old_owe;
    new_gen = old_gen;
    new_issued = word_s4[SW_ISSUED+:MDO_SLOT_W];
    new_end = word_s4[SW_END];
    new_rdone = word_s4[SW_RDONE+:MDO_SLOT_W];
    new_wdone = word_s4[SW_WDONE+:MDO_SLOT_W];
    new_fwd = word_s4[SW_FWD+:MDO_SLOT_W];
    new_walk = old_walk;
    new_copy = old_copy;
    new_cancel = old_cancel;
    new_queued = old_queued;
    do_chunk_free = 1'b0;
    do_delete = 1'b0;
    do_back = 1'b0;
    do_cpl = 1'b0;
    do_stale = 1'b0;
    do_abort = 1'b0;
    abort_code = MDO_ERR_TRUNCATED;
    do_insert = 1'b0;
    do_retire = 1'b0;
    do_unpost = 1'b0;
    do_ctl = 1'b0;
    do_withdraw = 1'b0;
    ctl_kind = OWE_NONE;
    ctl_walk = 1'b0;
    do_xfer_write = 1'b0;
    owe_push_s4 = 1'b0;
    issue_push_s4 = 1'b0;
    live_slot = 1'b1;

    case (op_s4)
      OP_INIT: begin
        word_new_s4 = {SLOT_WORD_W{1'b0}};
        new_st = ST_FREE;
        new_owe = OWE_NONE;
        new_gen = {MDO_GEN_W{1'b0}};
        new_end = 1'b0;
        new_issued = {MDO_SLOT_W{1'b0}};
        new_rdone = {MDO_SLOT_W{1'b0}};
        new_wdone = {MDO_SLOT_W{1'b0}};
        new_fwd = {MDO_SLOT_W{1'b0}};
        new_walk = 1'b0;
        new_copy = {MDO_RANK_W{1'b0}};
        new_cancel = {MDO_RANK_W{1'b0}};
        new_queued = 1'b0;
        live_slot = 1'b0;
      end

      OP_POST: begin
        new_st = ST_POSTING;
        new_owe = OWE_NONE;
        new_gen = {csr_incarnation, old_gen[MDO_GEN_COUNT_W-1:0]};
        word_new_s4[SW_SCHED+:MDO_SCHED_W] = pay_sched_s4;
        word_new_s4[SW_RUN+:MDO_RUN_W] = pay_run_s4;
        word_new_s4[SW_VERTEX+:MDO_VERTEX_W] = pay_vertex_s4;
        word_new_s4[SW_PEER+:MDO_PEER_W] = pay_peer_s4;
        word_new_s4[SW_COMM+:MDO_COMM_W] = pay_comm_s4;
        word_new_s4[SW_RANK+:MDO_RANK_W] = pay_rank_s4;
        word_new_s4[SW_TAG+:MDO_TAG_W] = pay_tag_s4;
        word_new_s4[SW_DST+:MDO_RANK_W] = pay_dst_s4;
        word_new_s4[SW_LENGTH+:MDO_LEN_W] = pay_length_s4;
        word_new_s4[SW_REDUCE] = pay_reduce_s4;
        word_new_s4[SW_FORMAT+:MDO_FMT_W] = pay_format_s4;
        word_new_s4[SW_ANY_SOURCE] = pay_any_source_s4;
        word_new_s4[SW_ANY_TAG] = pay_any_tag_s4;
        word_new_s4[SW_SIZE+:MDO_RANK_W] = pay_size_s4;
        word_new_s4[SW_BASE+:MDO_RANKMAP_W] = pay_base_s4;
        word_new_s4[SW_LOCAL+:MDO_RANK_W] = pay_dst_s4;
        new_walk = 1'b0;
        new_copy = rank_past({MDO_RANK_W{1'b0}}, pay_dst_s4, pay_dst_s4);
        new_cancel = {MDO_RANK_W{1'b0}};
        new_end = 1'b0;
        new_issued = {MDO_SLOT_W{1'b0}};
        new_rdone = {MDO_SLOT_W{1'b0}};
        new_wdone = {MDO_SLOT_W{1'b0}};
        new_fwd = {MDO_SLOT_W{1'b0}};
        live_slot = 1'b0;
      end

      OP_POST_DONE: begin
        if (old_st == ST_POSTING) begin
          if (pay_ok_s4) begin
            new_st = ST_POSTED;
            if (!old_any_source || (old_copy < old_size)) begin
              new_owe = OWE_RCV_RDY;
            end
          end else begin
            do_back = 1'b1;
          end
        end
      end

      OP_START: begin
        if ((old_st == ST_POSTED) || (old_st == ST_UNPOSTING)) begin
          new_st = ST_STARTED;
          do_withdraw = 1'b1;
          if (old_owe == OWE_RCV_RDY) begin
            new_owe = OWE_NONE;
          end

          // cancel the copies that other ranks may have answered
          if (old_any_source) begin
            new_copy   = copy_end;
            new_cancel = start_cancel;
            new_walk   = start_walk;
          end
          word_new_s4[SW_RANK+:MDO_RANK_W] = pay_src_s4;
          word_new_s4[SW_TAG+:MDO_TAG_W] = pay_tag_start_s4;
          word_new_s4[SW_SPEER+:MDO_PEER_W] = pay_peer_s4;
          word_new_s4[SW_SSLOT+:MDO_SLOT_W] = pay_send_slot_s4;
          word_new_s4[SW_SGEN+:MDO_GEN_W] = pay_send_gen_s4;
          word_new_s4[SW_DST+:MDO_RANK_W] = pay_dst_s4;
          do_insert = 1'b1;
          do_xfer_write = 1'b1;
          if (truncated) begin
            do_abort   = 1'b1;
            abort_code = MDO_ERR_TRUNCATED;
          end
          if (truncated || old_aborting || (pay_length_s4 == {MDO_LEN_W{1'b0}})) begin
            new_end = 1'b1;
            new_issued = {MDO_SLOT_W{1'b0}};
          end else begin
            issue_push_s4 = 1'b1;
          end
        end else begin
          do_retire = 1'b1;
        end
      end

      OP_FIN_ACK: begin
        if (fin_ack_match) begin
          do_delete = 1'b1;
          do_cpl = ~old_aborting;
          if (old_walk) begin
            new_st = ST_CLOSING;
          end
        end else begin
          do_stale = 1'b1;
        end
      end

      OP_FULL: begin
        if ((old_st != ST_FREE) && (old_gen == pay_gen_s4)) begin
          do_abort   = 1'b1;
          abort_code = MDO_ERR_INDEX_FULL;
        end
      end

      OP_READ_DONE: begin
        if (old_st == ST_STARTED) begin
          new_rdone = new_rdone + 1'b1;
          if (pay_forwarded_s4) begin
            new_fwd = new_fwd + 1'b1;
          end
          // return the chunk of a reduce piece that never reached the mover
          do_chunk_free = old_reduce & ~pay_forwarded_s4;
        end
      end

      OP_WRITE_DONE: begin
        if (old_st == ST_STARTED) begin
          new_wdone = new_wdone + 1'b1;
        end
      end

      OP_END: begin
        if (old_st == ST_STARTED) begin
          new_end = 1'b1;
          new_issued = pay_issued_s4;
        end
      end

      OP_UNPOSTED: begin
        if (unposted_match) begin
          do_withdraw = 1'b1;
          if (old_any_source) begin
            if (copies_left) begin
              new_owe = OWE_NONE;
              new_st = ST_CLOSING;
              new_walk = 1'b1;
              new_copy = copy_end;
              new_cancel = abort_cancel;
              word_new_s4[SW_RANK+:MDO_RANK_W] = old_local;
            end
          end else if (!unposted_free) begin
            new_owe = OWE_CANCEL;
          end
        end
      end

      OP_DRAIN: begin
        if (old_owe != OWE_NONE) begin
          do_ctl   = 1'b1;
          ctl_kind = old_owe;
          new_owe  = OWE_NONE;
          if ((old_owe == OWE_RCV_RDY) && old_any_source) begin
            new_copy = next_copy;
            if (next_copy < old_size) begin
              new_owe = OWE_RCV_RDY;
            end
          end
          if ((old_owe == OWE_FIN) && old_aborting) begin
            do_delete = 1'b1;
            if (old_walk) begin
              new_st = ST_CLOSING;
            end
          end
        end else if (old_walk) begin
          do_ctl = 1'b1;
          ctl_kind = OWE_CANCEL;
          ctl_walk = 1'b1;
          new_cancel = next_cancel;
          if (next_cancel >= old_copy) begin
            new_walk = 1'b0;
          end
        end
      end

      default: begin
      end
    endcase

    // Record FIN once every read has completed and every write has its
    // B response. An aborting receive expects writes only for the pieces
    // whose beats reached the mover, and must still wait for them, because
    // a late response would otherwise count toward the next use of the slot.
    if (live_slot && !case_free && (new_st == ST_STARTED) && new_end &&
        (new_rdone == new_issued) && (new_wdone == (old_aborting ? new_fwd : new_issued))) begin
      new_st  = ST_FINWAIT;
      new_owe = OWE_FIN;
    end

    // Apply the abort to a slot in a state that waits for nothing else. Only
    // a visit of the abort walk does this, because it holds room in the
    // unpost and index queues from its grant.
    if (live_slot && !case_free && old_aborting && abort_visit_s4) begin
      if (new_st == ST_POSTED) begin
        new_st = ST_UNPOSTING;
        do_unpost = 1'b1;
      end
      if ((new_st == ST_FINWAIT) && (new_owe == OWE_NONE)) begin
        do_delete = 1'b1;
        if (new_walk) begin
          new_st = ST_CLOSING;
        end
      end
    end

    // free the slot and advance its reuse count
    if (do_free) begin
      new_st   = ST_FREE;
      new_owe  = OWE_NONE;
      new_walk = 1'b0;
      new_gen  = {old_gen[MDO_GEN_W-1:MDO_GEN_COUNT_W], old_gen[MDO_GEN_COUNT_W-1:0] + 1'b1};
    end

    // Queue a slot that owes a message once. The queued mark outlives a
    // free and a reuse of the slot, and the entry serves whoever holds the
    // slot when it reaches the head. A head check puts its entry back while
    // the slot still owes.
    owes = (new_owe != OWE_NONE) | new_walk;
    if (op_s4 == OP_DRAIN) begin
      owe_push_s4 = owes;
      new_queued  = owes;
    end else if (live_slot && owes && !old_queued) begin
      owe_push_s4 = 1'b1;
      new_queued  = 1'b1;
    end

    word_new_s4[SW_ST+:3] = new_st;
    word_new_s4[SW_OWE+:2] = new_owe;
    word_new_s4[SW_GEN+:MDO_GEN_W] = new_gen;
    word_new_s4[SW_ISSUED+:MDO_SLOT_W] = new_issued;
    word_new_s4[SW_END] = new_end;
    word_new_s4[SW_RDONE+:MDO_SLOT_W] = new_rdone;
    word_new_s4[SW_WDONE+:MDO_SLOT_W] = new_wdone;
    word_new_s4[SW_FWD+:MDO_SLOT_W] = new_fwd;
    word_new_s4[SW_WALK] = new_walk;
    word_new_s4[SW_COPY+:MDO_RANK_W] = new_copy;
    word_new_s4[SW_CANCEL+:MDO_RANK_W] = new_cancel;
    word_new_s4[SW_QUEUED] = new_queued;
  end


  always @(*) begin
    ctl_data_s4 = 256'd0;
    ctl_peer_s4 = word_s4[SW_PEER+:MDO_PEER_W];
    ctl_lookup_s4 = 1'b0;
    ctl_index_s4 = old_base + old_copy[MDO_RANKMAP_W-1:0];
    ctl_data_s4[MDO_MSG_RCV_SLOT_LSB+:MDO_SLOT_W] = slot_s4;
    ctl_data_s4[MDO_MSG_RCV_GEN_LSB+:MDO_GEN_W] = old_gen;
    case (ctl_kind)
      OWE_RCV_RDY: begin
        ctl_data_s4[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W] = MDO_MSG_RCV_RDY;
        ctl_data_s4[MDO_MSG_WILDCARD_BIT] = old_any_source | old_any_tag;
        ctl_data_s4[MDO_MSG_ANY_SOURCE_BIT] = old_any_source;
        ctl_data_s4[MDO_MSG_ANY_TAG_BIT] = old_any_tag;
        ctl_data_s4[MDO_MSG_COMM_LSB+:MDO_COMM_W] = word_s4[SW_COMM+:MDO_COMM_W];
        ctl_data_s4[MDO_MSG_SRC_RANK_LSB+:MDO_RANK_W] = old_any_source ? old_copy : old_rank;
        ctl_data_s4[MDO_MSG_DST_RANK_LSB+:MDO_RANK_W] = word_s4[SW_DST+:MDO_RANK_W];
        ctl_data_s4[MDO_MSG_TAG_LSB+:MDO_TAG_W] = old_any_tag ? {MDO_TAG_W{1'b0}} :
            word_s4[SW_TAG+:MDO_TAG_W];
        ctl_lookup_s4 = old_any_source;
      end
      OWE_FIN: begin
        ctl_peer_s4 = old_speer;
        ctl_data_s4[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W] = MDO_MSG_FIN;
        ctl_data_s4[MDO_MSG_COMM_LSB+:MDO_COMM_W] = word_s4[SW_COMM+:MDO_COMM_W];
        ctl_data_s4[MDO_MSG_SRC_RANK_LSB+:MDO_RANK_W] = word_s4[SW_RANK+:MDO_RANK_W];
        ctl_data_s4[MDO_MSG_DST_RANK_LSB+:MDO_RANK_W] = word_s4[SW_DST+:MDO_RANK_W];
        ctl_data_s4[MDO_MSG_TAG_LSB+:MDO_TAG_W] = word_s4[SW_TAG+:MDO_TAG_W];
        ctl_data_s4[MDO_MSG_SND_SLOT_LSB+:MDO_SLOT_W] = old_send_slot;
        ctl_data_s4[MDO_MSG_SND_GEN_LSB+:MDO_GEN_W] = old_send_gen;
      end
      default: begin
        ctl_data_s4[MDO_MSG_TYPE_LSB+:MDO_MSG_TYPE_W] = MDO_MSG_RCV_CANCEL;
        ctl_lookup_s4 = ctl_walk;
        ctl_index_s4 = old_base + old_cancel[MDO_RANKMAP_W-1:0];
      end
    endcase
  end


endmodule
