// Dependency resolver

module mdo_resolver (
    clk,
    rst_n,
    rsv_ldr_ready,
    ldr_sched_wr_valid,
    ldr_sched_wr_handle,
    ldr_sched_wr_vertex_count,
    ldr_sched_wr_root_start,
    ldr_sched_wr_root_count,
    ldr_vtx_wr_valid,
    ldr_vtx_wr_vertex,
    ldr_vtx_wr_sched,
    ldr_vtx_wr_edge_start,
    ldr_vtx_wr_edge_count,
    ldr_edge_wr_valid,
    ldr_edge_wr_addr,
    ldr_edge_wr_vertex,
    ldr_link_wr_valid,
    ldr_link_wr_block,
    ldr_link_wr_next,
    ldr_indeg_valid,
    ldr_indeg_vertex,
    rsv_indeg_ack_valid,
    rsv_indeg_ack_first,
    ldr_cnt_wr_valid,
    ldr_cnt_wr_vertex,
    rsv_rewrite_valid,
    ldr_rewrite_ready,
    rsv_rewrite_sched,
    ldr_rewrite_done,
    hq_run_valid,
    rsv_run_ready,
    hq_run_handle,
    rsv_run_done_valid,
    rsv_run_done_handle,
    dsp_cpl_valid,
    rsv_dsp_cpl_ready,
    dsp_cpl_sched,
    dsp_cpl_vertex,
    snd_cpl_valid,
    rsv_snd_cpl_ready,
    snd_cpl_sched,
    snd_cpl_vertex,
    rcv_cpl_valid,
    rsv_rcv_cpl_ready,
    rcv_cpl_sched,
    rcv_cpl_vertex,
    xp_cpl_valid,
    rsv_xp_cpl_ready,
    xp_cpl_sched,
    xp_cpl_vertex,
    mov_cpl_valid,
    rsv_mov_cpl_ready,
    mov_cpl_sched,
    mov_cpl_vertex,
    rsv_release_valid,
    rsv_release_sched,
    rsv_release_vertex,
    rsv_cpl_taken_valid,
    rsv_cpl_taken_sched,
    abt_aborting,
    rsv_busy
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  input wire clk;
  input wire rst_n;
  output wire rsv_ldr_ready;
  input wire ldr_sched_wr_valid;
  input wire [MDO_SCHED_W-1:0] ldr_sched_wr_handle;
  input wire [MDO_VCOUNT_W-1:0] ldr_sched_wr_vertex_count;
  input wire [MDO_EDGE_W-1:0] ldr_sched_wr_root_start;
  input wire [MDO_ECOUNT_W-1:0] ldr_sched_wr_root_count;
  input wire ldr_vtx_wr_valid;
  input wire [MDO_VERTEX_W-1:0] ldr_vtx_wr_vertex;
  input wire [MDO_SCHED_W-1:0] ldr_vtx_wr_sched;
  input wire [MDO_EDGE_W-1:0] ldr_vtx_wr_edge_start;
  input wire [MDO_ECOUNT_W-1:0] ldr_vtx_wr_edge_count;
  input wire ldr_edge_wr_valid;
  input wire [MDO_EDGE_W-1:0] ldr_edge_wr_addr;
  input wire [MDO_VERTEX_W-1:0] ldr_edge_wr_vertex;
  input wire ldr_link_wr_valid;
  input wire [MDO_BLOCK_W-1:0] ldr_link_wr_block;
  input wire [MDO_BLOCK_W-1:0] ldr_link_wr_next;
  input wire ldr_indeg_valid;
  input wire [MDO_VERTEX_W-1:0] ldr_indeg_vertex;
  output wire rsv_indeg_ack_valid;
  output wire rsv_indeg_ack_first;
  input wire ldr_cnt_wr_valid;
  input wire [MDO_VERTEX_W-1:0] ldr_cnt_wr_vertex;
  output wire rsv_rewrite_valid;
  input wire ldr_rewrite_ready;
  output wire [MDO_SCHED_W-1:0] rsv_rewrite_sched;
  input wire ldr_rewrite_done;
  input wire hq_run_valid;
  output wire rsv_run_ready;
  input wire [MDO_SCHED_W-1:0] hq_run_handle;
  output wire rsv_run_done_valid;
  output wire [MDO_SCHED_W-1:0] rsv_run_done_handle;
  input wire dsp_cpl_valid;
  output wire rsv_dsp_cpl_ready;
  input wire [MDO_SCHED_W-1:0] dsp_cpl_sched;
  input wire [MDO_VERTEX_W-1:0] dsp_cpl_vertex;
  input wire snd_cpl_valid;
  output wire rsv_snd_cpl_ready;
  input wire [MDO_SCHED_W-1:0] snd_cpl_sched;
  input wire [MDO_VERTEX_W-1:0] snd_cpl_vertex;
  input wire rcv_cpl_valid;
  output wire rsv_rcv_cpl_ready;
  input wire [MDO_SCHED_W-1:0] rcv_cpl_sched;
  input wire [MDO_VERTEX_W-1:0] rcv_cpl_vertex;
  input wire xp_cpl_valid;
  output wire rsv_xp_cpl_ready;
  input wire [MDO_SCHED_W-1:0] xp_cpl_sched;
  input wire [MDO_VERTEX_W-1:0] xp_cpl_vertex;
  input wire mov_cpl_valid;
  output wire rsv_mov_cpl_ready;
  input wire [MDO_SCHED_W-1:0] mov_cpl_sched;
  input wire [MDO_VERTEX_W-1:0] mov_cpl_vertex;
  output wire rsv_release_valid;
  output wire [MDO_SCHED_W-1:0] rsv_release_sched;
  output wire [MDO_VERTEX_W-1:0] rsv_release_vertex;
  output wire rsv_cpl_taken_valid;
  output wire [MDO_SCHED_W-1:0] rsv_cpl_taken_sched;
  input wire [MDO_SCHED_COUNT-1:0] abt_aborting;
  output wire [MDO_SCHED_COUNT-1:0] rsv_busy;

  localparam OP_INC = 2'd1;
  localparam OP_SET = 2'd2;
  localparam OP_REWRITE = 2'd3;

  localparam PORT_COUNT = 5;
  localparam PORT_W = 3;
  localparam ARRIVAL_DEPTH = 4;
  localparam ARRIVAL_W = 2;
  localparam ARRIVAL_ENTRY_W = MDO_VERTEX_W + MDO_SCHED_W + MDO_EPOCH_W;
  localparam ARRIVAL_EPOCH_LSB = 0;
  localparam ARRIVAL_SCHED_LSB = MDO_EPOCH_W;
  localparam ARRIVAL_VERTEX_LSB = MDO_EPOCH_W + MDO_SCHED_W;
  localparam VTX_W = MDO_SCHED_W + MDO_EDGE_W + MDO_ECOUNT_W;
  localparam VTX_COUNT_LSB = 0;
  localparam VTX_START_LSB = MDO_ECOUNT_W;
  localparam VTX_SCHED_LSB = MDO_ECOUNT_W + MDO_EDGE_W;
  localparam [MDO_EPOCH_W-1:0] EPOCH_LAST = {MDO_EPOCH_W{1'b1}};

  localparam RUN_IDLE = 2'd0;
  localparam RUN_REWRITE_REQ = 2'd1;
  localparam RUN_REWRITE_WAIT = 2'd2;
  localparam RUN_ROOT = 2'd3;

  function [MDO_SCHED_COUNT-1:0] sched_bit;
    input [MDO_SCHED_W-1:0] sched_id;
    begin
      sched_bit = {{(MDO_SCHED_COUNT - 1) {1'b0}}, 1'b1} << sched_id;
    end
  endfunction

  // schedule table
  reg [MDO_VCOUNT_W-1:0] sched_last_q[0:MDO_SCHED_COUNT-1];
  reg [MDO_EDGE_W-1:0] sched_root_start_q[0:MDO_SCHED_COUNT-1];
  reg [MDO_ECOUNT_W-1:0] sched_root_count_q[0:MDO_SCHED_COUNT-1];
  reg [MDO_EPOCH_W-1:0] sched_epoch_q[0:MDO_SCHED_COUNT-1];
  reg [MDO_VCOUNT_W-1:0] sched_done_q[0:MDO_SCHED_COUNT-1];
  reg [MDO_SCHED_COUNT-1:0] sched_running_q;

  // run start
  reg [1:0] rsv_run_state_q;
  reg [MDO_SCHED_W-1:0] rsv_run_handle_q;

  // loader share of the tables
  reg rsv_ldr_used_q;
  reg rsv_run_work_q;
  reg rsv_ldr_op_valid_q;
  reg [1:0] rsv_ldr_op_type_q;
  reg [MDO_VERTEX_W-1:0] rsv_ldr_op_vertex_q;
  reg rsv_ldr_op_valid_q2;
  reg [1:0] rsv_ldr_op_type_q2;
  reg [MDO_VERTEX_W-1:0] rsv_ldr_op_vertex_q2;

  reg [MDO_SCHED_COUNT-1:0] rsv_busy_q;

  // vertex table inputs
  reg rsv_vtx_en_q;
  reg rsv_vtx_we_q;
  reg [MDO_VERTEX_W-1:0] rsv_vtx_addr_q;
  reg [VTX_W-1:0] rsv_vtx_wdata_q;

  // vertex read, read data and span stages
  reg rsv_valid_r;
  reg rsv_root_r;
  reg [MDO_SCHED_W-1:0] rsv_sched_r;
  reg [MDO_EPOCH_W-1:0] rsv_epoch_r;
  reg rsv_valid_d;
  reg rsv_root_d;
  reg [MDO_SCHED_W-1:0] rsv_sched_d;
  reg [MDO_EPOCH_W-1:0] rsv_epoch_d;
  reg [MDO_EDGE_W-1:0] rsv_root_start_d;
  reg [MDO_ECOUNT_W-1:0] rsv_root_count_d;
  reg rsv_valid_v;
  reg rsv_root_v;
  reg [MDO_SCHED_W-1:0] rsv_sched_v;
  reg [VTX_W-1:0] rsv_vtx_v;

  // schedule table lookups for the span stage, made in the data stage
  reg rsv_keep_v;
  reg rsv_count_v;
  reg rsv_last_v;
  reg [MDO_EPOCH_W-1:0] rsv_sched_epoch_v;
  reg [MDO_EDGE_W-1:0] rsv_root_start_v;
  reg [MDO_ECOUNT_W-1:0] rsv_root_count_v;
  reg rsv_root_some_v;

  // outputs
  reg rsv_run_done_valid_q;
  reg [MDO_SCHED_W-1:0] rsv_run_done_handle_q;
  reg rsv_cpl_taken_valid_q;
  reg [MDO_SCHED_W-1:0] rsv_cpl_taken_sched_q;

  wire [MDO_SCHED_W-1:0] walk_next_sched;
  wire walk_edge_valid;
  wire [MDO_VERTEX_W-1:0] walk_edge_vertex;
  wire [MDO_SCHED_W-1:0] walk_edge_sched;
  wire [MDO_EPOCH_W-1:0] walk_edge_epoch;
  wire [MDO_SCHED_COUNT-1:0] walk_busy;
  wire [MDO_SCHED_COUNT-1:0] cnt_busy;
  wire [VTX_W-1:0] vtx_rdata;

  // Loader writes take whole cycles in which the walker holds. While run
  // work is pending the loader gets every other cycle.
  wire ldr_table_valid = ldr_vtx_wr_valid | ldr_edge_wr_valid | ldr_link_wr_valid |
                         ldr_indeg_valid | ldr_cnt_wr_valid;
  wire ldr_cycle = rsv_ldr_ready & ldr_table_valid;
  wire run_go = ~ldr_cycle;
  wire sched_wr_go = rsv_ldr_ready & ldr_sched_wr_valid;
  wire vtx_wr_go = rsv_ldr_ready & ldr_vtx_wr_valid;

  assign rsv_ldr_ready = ~(rsv_ldr_used_q & rsv_run_work_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_ldr_used_q <= 1'b0;
      rsv_ldr_op_valid_q <= 1'b0;
      rsv_ldr_op_valid_q2 <= 1'b0;
    end else begin
      rsv_ldr_used_q <= ldr_cycle;
      rsv_ldr_op_valid_q <= rsv_ldr_ready & (ldr_vtx_wr_valid | ldr_indeg_valid | ldr_cnt_wr_valid);
      rsv_ldr_op_valid_q2 <= rsv_ldr_op_valid_q;
    end
  end

  // Queue loader counter writes two cycles, into the slot of the edge that the
  // walker held back for the loader cycle.
  always @(posedge clk) begin
    rsv_ldr_op_type_q2   <= rsv_ldr_op_type_q;
    rsv_ldr_op_vertex_q2 <= rsv_ldr_op_vertex_q;
  end

  always @(posedge clk) begin
    if (ldr_vtx_wr_valid) begin
      rsv_ldr_op_type_q   <= OP_SET;
      rsv_ldr_op_vertex_q <= ldr_vtx_wr_vertex;
    end else if (ldr_cnt_wr_valid) begin
      rsv_ldr_op_type_q   <= OP_REWRITE;
      rsv_ldr_op_vertex_q <= ldr_cnt_wr_vertex;
    end else begin
      rsv_ldr_op_type_q   <= OP_INC;
      rsv_ldr_op_vertex_q <= ldr_indeg_vertex;
    end
  end

  // completion ports
  wire [PORT_COUNT-1:0] port_valid = {
    mov_cpl_valid, xp_cpl_valid, rcv_cpl_valid, snd_cpl_valid, dsp_cpl_valid
  };
  wire [PORT_COUNT-1:0] port_grant;
  wire [PORT_W-1:0] port_index;
  wire port_any;
  reg [MDO_SCHED_W-1:0] port_sched;
  reg [MDO_VERTEX_W-1:0] port_vertex;

  // arrival buffer, for completions that meet a loader write of the vertex table
  reg [ARRIVAL_ENTRY_W-1:0] rsv_arrival_q[0:ARRIVAL_DEPTH-1];
  reg [ARRIVAL_W-1:0] rsv_arrival_rd_q;
  reg [ARRIVAL_W-1:0] rsv_arrival_wr_q;
  reg [ARRIVAL_W:0] rsv_arrival_count_q;

  wire arrival_any = (rsv_arrival_count_q != {(ARRIVAL_W + 1) {1'b0}});
  wire arrival_room = (rsv_arrival_count_q != ARRIVAL_DEPTH[ARRIVAL_W:0]);
  wire port_take = port_any & arrival_room;

  // Round-robin over the ports. The ports above the last one taken come
  // first, then every port from the lowest. The mask of the ports above the
  // last one taken sits in flops, so a valid reaches its ready through one
  // priority pick.
  reg [PORT_COUNT-1:0] rsv_port_above_q;
  reg [PORT_COUNT-1:0] port_grant_r;
  reg [PORT_COUNT-1:0] port_above_r;
  reg [PORT_W-1:0] port_index_r;
  reg port_seen;
  integer port;

  wire [PORT_COUNT-1:0] valid_above = port_valid & rsv_port_above_q;
  wire [PORT_COUNT-1:0] port_pool = (|valid_above) ? valid_above : port_valid;

  always @(*) begin
    port_grant_r = {PORT_COUNT{1'b0}};
    port_above_r = {PORT_COUNT{1'b0}};
    port_index_r = {PORT_W{1'b0}};
    port_seen = 1'b0;
    for (port = 0; port < PORT_COUNT; port = port + 1) begin
      port_above_r[port] = port_seen;
      port_grant_r[port] = port_pool[port] & ~port_seen;
      if (port_grant_r[port]) begin
        port_index_r = port[PORT_W-1:0];
      end
      port_seen = port_seen | port_pool[port];
    end
  end

  assign port_grant = port_grant_r;
  assign port_index = port_index_r;
  assign port_any   = |port_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_port_above_q <= {PORT_COUNT{1'b0}};
    end else if (port_take) begin
      rsv_port_above_q <= port_above_r;
    end
  end

  always @(*) begin
    case (port_index)
      3'd1: begin
        port_sched  = snd_cpl_sched;
        port_vertex = snd_cpl_vertex;
      end
      3'd2: begin
        port_sched  = rcv_cpl_sched;
        port_vertex = rcv_cpl_vertex;
      end
      3'd3: begin
        port_sched  = xp_cpl_sched;
        port_vertex = xp_cpl_vertex;
      end
      3'd4: begin
        port_sched  = mov_cpl_sched;
        port_vertex = mov_cpl_vertex;
      end
      default: begin
        port_sched  = dsp_cpl_sched;
        port_vertex = dsp_cpl_vertex;
      end
    endcase
  end

  assign rsv_dsp_cpl_ready = port_grant[0] & arrival_room;
  assign rsv_snd_cpl_ready = port_grant[1] & arrival_room;
  assign rsv_rcv_cpl_ready = port_grant[2] & arrival_room;
  assign rsv_xp_cpl_ready  = port_grant[3] & arrival_room;
  assign rsv_mov_cpl_ready = port_grant[4] & arrival_room;

  // report transfers taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_cpl_taken_valid_q <= 1'b0;
    end else begin
      rsv_cpl_taken_valid_q <= port_take & ~port_grant[0];
    end
  end

  always @(posedge clk) begin
    rsv_cpl_taken_sched_q <= port_sched;
  end

  assign rsv_cpl_taken_valid = rsv_cpl_taken_valid_q;
  assign rsv_cpl_taken_sched = rsv_cpl_taken_sched_q;

  // Give the vertex table read to the root walk of a starting run first, then
  // to buffered arrivals, then to a new arrival. A loader write of the vertex
  // table takes the cycle from all of them.
  wire [ARRIVAL_ENTRY_W-1:0] port_entry = {port_vertex, port_sched, sched_epoch_q[port_sched]};
  wire [ARRIVAL_ENTRY_W-1:0] arrival_head = rsv_arrival_q[rsv_arrival_rd_q];
  wire root_take = (rsv_run_state_q == RUN_ROOT) & ~vtx_wr_go;
  wire arrival_pop = ~vtx_wr_go & ~root_take & arrival_any;
  wire arrival_bypass = ~vtx_wr_go & ~root_take & ~arrival_any & port_take;
  wire arrival_push = port_take & ~arrival_bypass;
  wire vtx_rd_go = arrival_pop | arrival_bypass;
  wire [ARRIVAL_ENTRY_W-1:0] vtx_rd_entry = arrival_any ? arrival_head : port_entry;
  wire [MDO_VERTEX_W-1:0] vtx_rd_vertex = vtx_rd_entry[ARRIVAL_VERTEX_LSB+:MDO_VERTEX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_arrival_rd_q <= {ARRIVAL_W{1'b0}};
      rsv_arrival_wr_q <= {ARRIVAL_W{1'b0}};
      rsv_arrival_count_q <= {(ARRIVAL_W + 1) {1'b0}};
    end else begin
      if (arrival_push) begin
        rsv_arrival_wr_q <= rsv_arrival_wr_q + 1'b1;
      end
      if (arrival_pop) begin
        rsv_arrival_rd_q <= rsv_arrival_rd_q + 1'b1;
      end
      if (arrival_push & ~arrival_pop) begin
        rsv_arrival_count_q <= rsv_arrival_count_q + 1'b1;
      end else if (arrival_pop & ~arrival_push) begin
        rsv_arrival_count_q <= rsv_arrival_count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (arrival_push) begin
      rsv_arrival_q[rsv_arrival_wr_q] <= port_entry;
    end
  end

  // schedules with completions in the arrival buffer
  reg [MDO_SCHED_COUNT-1:0] arrival_busy;
  reg [ARRIVAL_W:0] arrival_age;
  integer entry;
  always @(*) begin
    arrival_busy = {MDO_SCHED_COUNT{1'b0}};
    for (entry = 0; entry < ARRIVAL_DEPTH; entry = entry + 1) begin
      arrival_age = {1'b0, entry[ARRIVAL_W-1:0] - rsv_arrival_rd_q};
      if (arrival_age < rsv_arrival_count_q) begin
        arrival_busy = arrival_busy |
            sched_bit(rsv_arrival_q[entry][ARRIVAL_SCHED_LSB+:MDO_SCHED_W]);
      end
    end
  end

  // vertex table inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_vtx_en_q <= 1'b0;
      rsv_vtx_we_q <= 1'b0;
    end else begin
      rsv_vtx_en_q <= vtx_rd_go | vtx_wr_go;
      rsv_vtx_we_q <= vtx_wr_go;
    end
  end

  always @(posedge clk) begin
    rsv_vtx_addr_q  <= vtx_wr_go ? ldr_vtx_wr_vertex : vtx_rd_vertex;
    rsv_vtx_wdata_q <= {ldr_vtx_wr_sched, ldr_vtx_wr_edge_start, ldr_vtx_wr_edge_count};
  end

  // vertex table
  mdo_ram_sp #(
      .WIDTH (VTX_W),
      .DEPTH (MDO_VERTEX_PHYS),
      .ADDR_W(MDO_VERTEX_W)
  ) u_vtx_ram (
      .clk(clk),
      .ram_en(rsv_vtx_en_q),
      .ram_we(rsv_vtx_we_q),
      .ram_addr(rsv_vtx_addr_q),
      .ram_wdata(rsv_vtx_wdata_q),
      .ram_rdata(vtx_rdata)
  );

  // advance the completion or root walk to the span stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_valid_r <= 1'b0;
      rsv_valid_d <= 1'b0;
      rsv_valid_v <= 1'b0;
    end else begin
      rsv_valid_r <= root_take | vtx_rd_go;
      rsv_valid_d <= rsv_valid_r;
      rsv_valid_v <= rsv_valid_d;
    end
  end

  always @(posedge clk) begin
    rsv_root_r  <= root_take;
    rsv_sched_r <= root_take ? rsv_run_handle_q : vtx_rd_entry[ARRIVAL_SCHED_LSB+:MDO_SCHED_W];
    rsv_epoch_r <= vtx_rd_entry[ARRIVAL_EPOCH_LSB+:MDO_EPOCH_W];
    rsv_root_d  <= rsv_root_r;
    rsv_sched_d <= rsv_sched_r;
    rsv_epoch_d <= rsv_epoch_r;
    rsv_root_v  <= rsv_root_d;
    rsv_sched_v <= rsv_sched_d;
    rsv_vtx_v   <= vtx_rdata;
  end

  // drop stale and aborted completions, count the rest
  wire count_v = rsv_count_v;
  wire last_v = rsv_last_v;
  wire [MDO_ECOUNT_W-1:0] vtx_count_v = rsv_vtx_v[VTX_COUNT_LSB+:MDO_ECOUNT_W];

  wire [MDO_EDGE_W-1:0] span_start_v = rsv_root_v ? rsv_root_start_v :
                                       rsv_vtx_v[VTX_START_LSB+:MDO_EDGE_W];
  wire [MDO_ECOUNT_W-1:0] span_count_v = rsv_root_v ? rsv_root_count_v : vtx_count_v;
  wire [MDO_SCHED_W-1:0] span_sched_v = rsv_root_v ? rsv_sched_v : rsv_vtx_v[VTX_SCHED_LSB+:MDO_SCHED_W];
  wire span_some_v = rsv_root_v ? rsv_root_some_v : (vtx_count_v != {MDO_ECOUNT_W{1'b0}});
  wire span_valid_v = rsv_keep_v & span_some_v;

  // run start and epoch wrap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_run_state_q  <= RUN_IDLE;
      rsv_run_handle_q <= {MDO_SCHED_W{1'b0}};
    end else begin
      case (rsv_run_state_q)
        RUN_IDLE: begin
          if (hq_run_valid) begin
            rsv_run_handle_q <= hq_run_handle;
            rsv_run_state_q  <= (sched_epoch_q[hq_run_handle] == EPOCH_LAST) ? RUN_REWRITE_REQ : RUN_ROOT;
          end
        end
        RUN_REWRITE_REQ: begin
          if (ldr_rewrite_ready) begin
            rsv_run_state_q <= RUN_REWRITE_WAIT;
          end
        end
        RUN_REWRITE_WAIT: begin
          if (ldr_rewrite_done) begin
            rsv_run_state_q <= RUN_ROOT;
          end
        end
        default: begin
          if (root_take) begin
            rsv_run_state_q <= RUN_IDLE;
          end
        end
      endcase
    end
  end

  assign rsv_run_ready = (rsv_run_state_q == RUN_IDLE);
  assign rsv_rewrite_valid = (rsv_run_state_q == RUN_REWRITE_REQ);
  assign rsv_rewrite_sched = rsv_run_handle_q;

  wire rewrite_end = (rsv_run_state_q == RUN_REWRITE_WAIT) & ldr_rewrite_done;

  // The schedule table is read in the data stage, a cycle ahead of its use,
  // so the span stage starts from flops. Table writes of this cycle to the
  // same schedule are forwarded, which makes every lookup equal to a read of
  // the table in the span stage. The aborting flags are taken here straight
  // from the port, so they are still registered once before the span stage.
  wire load_hit_d = sched_wr_go & (ldr_sched_wr_handle == rsv_sched_d);
  wire start_hit_d = root_take & (rsv_run_handle_q == rsv_sched_d);
  wire rewrite_hit_d = rewrite_end & (rsv_run_handle_q == rsv_sched_d);
  wire done_hit_d = count_v & (rsv_sched_v == rsv_sched_d);
  wire [MDO_EPOCH_W-1:0] table_epoch_d = sched_epoch_q[rsv_sched_d];
  wire [MDO_VCOUNT_W-1:0] table_done_d = sched_done_q[rsv_sched_d];

  // forward the epoch, running flag and counts of this cycle
  wire epoch_clear_d = rewrite_hit_d | load_hit_d;
  wire [MDO_EPOCH_W-1:0] epoch_d = start_hit_d ? table_epoch_d + 1'b1 :
                                   epoch_clear_d ? {MDO_EPOCH_W{1'b0}} : table_epoch_d;
  wire running_d = ~(done_hit_d & last_v) &
                   (start_hit_d | (~load_hit_d & sched_running_q[rsv_sched_d]));
  wire [MDO_VCOUNT_W-1:0] done_d = done_hit_d ? table_done_d + 1'b1 :
                                   start_hit_d ? {MDO_VCOUNT_W{1'b0}} : table_done_d;
  wire [MDO_VCOUNT_W-1:0] last_d = load_hit_d ? ldr_sched_wr_vertex_count - 1'b1 :
                                   sched_last_q[rsv_sched_d];
  wire [MDO_EDGE_W-1:0] root_start_d = load_hit_d ? ldr_sched_wr_root_start : rsv_root_start_d;
  wire [MDO_ECOUNT_W-1:0] root_count_d = load_hit_d ? ldr_sched_wr_root_count : rsv_root_count_d;

  // Read the root span in the read stage and register it twice. Synthesis
  // folds a register that follows a table read into the read port and moves
  // it to the address, so a single register would leave the table's
  // multiplexer ahead of the span stage.
  wire load_hit_r = sched_wr_go & (ldr_sched_wr_handle == rsv_sched_r);

  always @(posedge clk) begin
    rsv_root_start_d <= load_hit_r ? ldr_sched_wr_root_start : sched_root_start_q[rsv_sched_r];
    rsv_root_count_d <= load_hit_r ? ldr_sched_wr_root_count : sched_root_count_q[rsv_sched_r];
  end

  // decide the drop and the count a cycle early
  wire abort_d = abt_aborting[rsv_sched_d];
  wire live_d = running_d & (rsv_epoch_d == epoch_d);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_keep_v  <= 1'b0;
      rsv_count_v <= 1'b0;
    end else begin
      rsv_keep_v  <= rsv_valid_d & ~abort_d & (rsv_root_d | live_d);
      rsv_count_v <= rsv_valid_d & ~rsv_root_d & ~abort_d & live_d;
    end
  end

  always @(posedge clk) begin
    rsv_last_v <= (done_d == last_d);
    rsv_sched_epoch_v <= epoch_d;
    rsv_root_start_v <= root_start_d;
    rsv_root_count_v <= root_count_d;
    rsv_root_some_v <= (root_count_d != {MDO_ECOUNT_W{1'b0}});
  end

  // schedule table writes
  always @(posedge clk) begin
    if (sched_wr_go) begin
      sched_last_q[ldr_sched_wr_handle] <= ldr_sched_wr_vertex_count - 1'b1;
      sched_root_start_q[ldr_sched_wr_handle] <= ldr_sched_wr_root_start;
      sched_root_count_q[ldr_sched_wr_handle] <= ldr_sched_wr_root_count;
      sched_epoch_q[ldr_sched_wr_handle] <= {MDO_EPOCH_W{1'b0}};
    end
    if (rewrite_end) begin
      sched_epoch_q[rsv_run_handle_q] <= {MDO_EPOCH_W{1'b0}};
    end
    if (root_take) begin
      sched_epoch_q[rsv_run_handle_q] <= sched_epoch_q[rsv_run_handle_q] + 1'b1;
      sched_done_q[rsv_run_handle_q]  <= {MDO_VCOUNT_W{1'b0}};
    end
    if (count_v) begin
      sched_done_q[rsv_sched_v] <= sched_done_q[rsv_sched_v] + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_running_q <= {MDO_SCHED_COUNT{1'b0}};
      rsv_run_done_valid_q <= 1'b0;
    end else begin
      if (sched_wr_go) begin
        sched_running_q[ldr_sched_wr_handle] <= 1'b0;
      end
      if (root_take) begin
        sched_running_q[rsv_run_handle_q] <= 1'b1;
      end
      if (count_v & last_v) begin
        sched_running_q[rsv_sched_v] <= 1'b0;
      end
      rsv_run_done_valid_q <= count_v & last_v;
    end
  end

  always @(posedge clk) begin
    rsv_run_done_handle_q <= rsv_sched_v;
  end

  assign rsv_run_done_valid  = rsv_run_done_valid_q;
  assign rsv_run_done_handle = rsv_run_done_handle_q;

  // edge walker
  mdo_resolver_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .walk_go(run_go),
      .walk_span_valid(span_valid_v),
      .walk_span_start(span_start_v),
      .walk_span_count(span_count_v),
      .walk_span_sched(span_sched_v),
      .walk_span_epoch(rsv_sched_epoch_v),
      .walk_next_sched(walk_next_sched),
      .walk_next_epoch(sched_epoch_q[walk_next_sched]),
      .walk_next_running(sched_running_q[walk_next_sched]),
      .walk_edge_wr_en(rsv_ldr_ready & ldr_edge_wr_valid),
      .walk_edge_wr_addr(ldr_edge_wr_addr),
      .walk_edge_wr_vertex(ldr_edge_wr_vertex),
      .walk_link_wr_en(rsv_ldr_ready & ldr_link_wr_valid),
      .walk_link_wr_block(ldr_link_wr_block),
      .walk_link_wr_next(ldr_link_wr_next),
      .abt_aborting(abt_aborting),
      .walk_edge_valid(walk_edge_valid),
      .walk_edge_vertex(walk_edge_vertex),
      .walk_edge_sched(walk_edge_sched),
      .walk_edge_epoch(walk_edge_epoch),
      .walk_busy(walk_busy)
  );

  // Walker edges and loader counter writes never share a cycle here,
  // because the walker holds in every loader cycle.
  mdo_resolver_count u_count (
      .clk(clk),
      .rst_n(rst_n),
      .cnt_edge_valid(walk_edge_valid),
      .cnt_edge_vertex(walk_edge_vertex),
      .cnt_edge_sched(walk_edge_sched),
      .cnt_edge_epoch(walk_edge_epoch),
      .cnt_ldr_valid(rsv_ldr_op_valid_q2),
      .cnt_ldr_type(rsv_ldr_op_type_q2),
      .cnt_ldr_vertex(rsv_ldr_op_vertex_q2),
      .cnt_release_valid(rsv_release_valid),
      .cnt_release_sched(rsv_release_sched),
      .cnt_release_vertex(rsv_release_vertex),
      .cnt_ack_valid(rsv_indeg_ack_valid),
      .cnt_ack_first(rsv_indeg_ack_first),
      .cnt_busy(cnt_busy)
  );

  // schedules with completions queued or walking
  wire [MDO_SCHED_COUNT-1:0] stage_busy = (rsv_valid_r ? sched_bit(
      rsv_sched_r
  ) : {MDO_SCHED_COUNT{1'b0}}) | (rsv_valid_d ? sched_bit(
      rsv_sched_d
  ) : {MDO_SCHED_COUNT{1'b0}}) | (rsv_valid_v ? sched_bit(
      rsv_sched_v
  ) : {MDO_SCHED_COUNT{1'b0}}) | ((rsv_run_state_q != RUN_IDLE) ? sched_bit(
      rsv_run_handle_q
  ) : {MDO_SCHED_COUNT{1'b0}});

  // register the busy vector once before the abort unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_busy_q <= {MDO_SCHED_COUNT{1'b0}};
      rsv_run_work_q <= 1'b0;
    end else begin
      rsv_busy_q <= arrival_busy | stage_busy | walk_busy | cnt_busy;
      rsv_run_work_q <= |(arrival_busy | stage_busy | walk_busy | cnt_busy);
    end
  end

  assign rsv_busy = rsv_busy_q;

endmodule
