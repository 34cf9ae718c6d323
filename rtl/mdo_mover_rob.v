// Operand mover reorder buffer

module mdo_mover_rob (
    clk,
    rst_n,
    rob_r_valid,
    rob_r_id,
    rob_r_data,
    rob_r_resp,
    rob_r_last,
    rob_alloc_valid,
    rob_alloc_sched,
    rob_alloc_owned,
    rob_free_any,
    rob_free_id,
    rob_release,
    rob_rd_valid,
    rob_rd_chunk,
    rob_rd_beat,
    rob_rd_grant,
    rob_data,
    rob_chunk_busy,
    rob_chunk_owned,
    rob_chunk_sched,
    rob_chunk_count,
    rob_chunk_done,
    rob_chunk_error,
    rob_err_valid,
    rob_err_sched
);

  `include "mdo_limits.vh"
  `include "mdo_formats.vh"
  `include "mdo_msg.vh"

  localparam CLIENTS = 4;

  input wire clk;
  input wire rst_n;
  input wire rob_r_valid;
  input wire [MDO_CHUNK_W-1:0] rob_r_id;
  input wire [MDO_BEAT_W-1:0] rob_r_data;
  input wire [1:0] rob_r_resp;
  input wire rob_r_last;
  input wire rob_alloc_valid;
  input wire [MDO_SCHED_W-1:0] rob_alloc_sched;
  input wire rob_alloc_owned;
  output reg rob_free_any;
  output reg [MDO_CHUNK_W-1:0] rob_free_id;
  input wire [MDO_CHUNK_COUNT-1:0] rob_release;
  input wire [CLIENTS-1:0] rob_rd_valid;
  input wire [CLIENTS*MDO_CHUNK_W-1:0] rob_rd_chunk;
  input wire [CLIENTS*MDO_CHUNK_BEAT_W-1:0] rob_rd_beat;
  output reg [CLIENTS-1:0] rob_rd_grant;
  output reg [MDO_BEAT_W-1:0] rob_data;
  output wire [MDO_CHUNK_COUNT-1:0] rob_chunk_busy;
  output wire [MDO_CHUNK_COUNT-1:0] rob_chunk_owned;
  output wire [MDO_CHUNK_COUNT*MDO_SCHED_W-1:0] rob_chunk_sched;
  output wire [MDO_CHUNK_COUNT*5-1:0] rob_chunk_count;
  output wire [MDO_CHUNK_COUNT-1:0] rob_chunk_done;
  output wire [MDO_CHUNK_COUNT-1:0] rob_chunk_error;
  output reg rob_err_valid;
  output reg [MDO_SCHED_W-1:0] rob_err_sched;

  integer i;
  genvar c;
  genvar b;

  // chunk state
  reg [MDO_CHUNK_COUNT-1:0] busy_q;
  reg [MDO_CHUNK_COUNT-1:0] owned_q;
  reg [MDO_CHUNK_COUNT-1:0] done_q;
  reg [MDO_CHUNK_COUNT-1:0] error_q;
  reg [MDO_CHUNK_COUNT-1:0] release_q;
  reg [4:0] count_q[0:MDO_CHUNK_COUNT-1];
  reg [MDO_SCHED_W-1:0] sched_q[0:MDO_CHUNK_COUNT-1];

  // next free chunk
  reg [MDO_CHUNK_COUNT-1:0] free_mask;
  reg next_free_any;
  reg [MDO_CHUNK_W-1:0] next_free_id;

  // R beat, first stage
  reg r1_valid_q;
  reg [MDO_CHUNK_W-1:0] r1_id_q;
  reg [MDO_BEAT_W-1:0] r1_data_q;
  reg [1:0] r1_resp_q;
  reg r1_last_q;

  // R beat with its bank
  reg r2_valid_q;
  reg [MDO_CHUNK_BEAT_W-1:0] r2_bank_q;
  reg [MDO_CHUNK_W-1:0] r2_chunk_q;
  reg [MDO_BEAT_W-1:0] r2_data_q;

  // read pick
  reg rd_any;
  reg [MDO_CHUNK_W-1:0] rd_chunk;
  reg [MDO_CHUNK_BEAT_W-1:0] rd_bank;
  reg rr_q;

  // bank ports and read data
  reg [MDO_CHUNK_BEATS-1:0] bank_en_q;
  reg [MDO_CHUNK_BEATS-1:0] bank_we_q;
  reg [MDO_BEAT_W-1:0] bank_wdata_q;
  reg [MDO_CHUNK_BEATS-1:0] bank_read_q;
  reg [MDO_CHUNK_BEATS-1:0] out_select_q;
  reg [MDO_BEAT_W-1:0] out_data;

  wire [MDO_CHUNK_BEATS*MDO_BEAT_W-1:0] bank_data;
  wire [MDO_CHUNK_BEAT_W-1:0] r1_bank = count_q[r1_id_q][MDO_CHUNK_BEAT_W-1:0];
  wire [CLIENTS-1:0] rd_candidate;

  // Pick the next free chunk a cycle ahead, leaving out the one on offer,
  // so that an allocation takes a registered number.
  always @(*) begin
    free_mask = ~busy_q;
    if (rob_free_any) begin
      free_mask[rob_free_id] = 1'b0;
    end
    next_free_any = |free_mask;
    next_free_id  = {MDO_CHUNK_W{1'b0}};
    for (i = MDO_CHUNK_COUNT - 1; i >= 0; i = i - 1) begin
      if (free_mask[i]) begin
        next_free_id = i[MDO_CHUNK_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_free_any <= 1'b0;
      rob_free_id  <= {MDO_CHUNK_W{1'b0}};
    end else if (!rob_free_any || rob_alloc_valid) begin
      rob_free_any <= next_free_any;
      rob_free_id  <= next_free_id;
    end
  end

  // register the R beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= rob_r_valid;
    end
  end

  always @(posedge clk) begin
    if (rob_r_valid) begin
      r1_id_q   <= rob_r_id;
      r1_data_q <= rob_r_data;
      r1_resp_q <= rob_r_resp;
      r1_last_q <= rob_r_last;
    end
  end

  // update chunk state
  generate
    for (c = 0; c < MDO_CHUNK_COUNT; c = c + 1) begin : g_chunk
      wire alloc_hit = rob_alloc_valid && (rob_free_id == c);
      wire r_hit = r1_valid_q && (r1_id_q == c);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q[c] <= 1'b0;
          owned_q[c] <= 1'b0;
          done_q[c] <= 1'b0;
          error_q[c] <= 1'b0;
          release_q[c] <= 1'b0;
          count_q[c] <= 5'd0;
          sched_q[c] <= {MDO_SCHED_W{1'b0}};
        end else if (alloc_hit) begin
          busy_q[c] <= 1'b1;
          owned_q[c] <= rob_alloc_owned;
          done_q[c] <= 1'b0;
          error_q[c] <= 1'b0;
          release_q[c] <= 1'b0;
          count_q[c] <= 5'd0;
          sched_q[c] <= rob_alloc_sched;
        end else begin
          if (r_hit) begin
            count_q[c] <= count_q[c] + 5'd1;
            if (r1_last_q) begin
              done_q[c] <= 1'b1;
            end
            if (r1_resp_q != 2'b00) begin
              error_q[c] <= 1'b1;
            end
          end
          if (rob_release[c]) begin
            release_q[c] <= 1'b1;
          end

          // A chunk returns to the pool only once its read is complete,
          // so no late R beat can land in a reused chunk.
          if (busy_q[c] && release_q[c] && done_q[c]) begin
            busy_q[c] <= 1'b0;
            release_q[c] <= 1'b0;
          end
        end
      end

      assign rob_chunk_sched[c*MDO_SCHED_W+:MDO_SCHED_W] = sched_q[c];
      assign rob_chunk_count[c*5+:5] = count_q[c];
    end
  endgenerate

  assign rob_chunk_busy  = busy_q;
  assign rob_chunk_owned = owned_q;
  assign rob_chunk_done  = done_q;
  assign rob_chunk_error = error_q;

  // report the first error beat of an owned chunk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_err_valid <= 1'b0;
      rob_err_sched <= {MDO_SCHED_W{1'b0}};
    end else begin
      rob_err_valid <= r1_valid_q && (r1_resp_q != 2'b00) && owned_q[r1_id_q] && !error_q[r1_id_q];
      rob_err_sched <= sched_q[r1_id_q];
    end
  end

  // find the bank of the R beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= r1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_q) begin
      r2_bank_q  <= r1_bank;
      r2_chunk_q <= r1_id_q;
      r2_data_q  <= r1_data_q;
    end
  end

  // The R beat always writes its bank in the next cycle, so R is never held
  // back. A reader of that bank waits a cycle.
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_candidate
      assign rd_candidate[c] = rob_rd_valid[c] &&
          !(r2_valid_q && (r2_bank_q == rob_rd_beat[c*MDO_CHUNK_BEAT_W+:MDO_CHUNK_BEAT_W]));
    end
  endgenerate

  // pick a reader
  always @(*) begin
    rob_rd_grant = {CLIENTS{1'b0}};
    if (rd_candidate[0]) begin
      rob_rd_grant[0] = 1'b1;
    end else if (rd_candidate[1]) begin
      rob_rd_grant[1] = 1'b1;
    end else if (rd_candidate[2] && (!rd_candidate[3] || !rr_q)) begin
      rob_rd_grant[2] = 1'b1;
    end else if (rd_candidate[3]) begin
      rob_rd_grant[3] = 1'b1;
    end
  end

  always @(*) begin
    rd_any   = |rob_rd_grant;
    rd_chunk = {MDO_CHUNK_W{1'b0}};
    rd_bank  = {MDO_CHUNK_BEAT_W{1'b0}};
    for (i = 0; i < CLIENTS; i = i + 1) begin
      if (rob_rd_grant[i]) begin
        rd_chunk = rob_rd_chunk[i*MDO_CHUNK_W+:MDO_CHUNK_W];
        rd_bank  = rob_rd_beat[i*MDO_CHUNK_BEAT_W+:MDO_CHUNK_BEAT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= 1'b0;
    end else if (rob_rd_grant[2]) begin
      rr_q <= 1'b1;
    end else if (rob_rd_grant[3]) begin
      rr_q <= 1'b0;
    end
  end

  // Drive every bank from its own registers and take its read data into a
  // register before the bank multiplexer. The multiplexer is registered
  // again because two clients write it into RAM FIFOs, so a read reaches its
  // client four cycles after the grant.
  always @(posedge clk) begin
    if (r2_valid_q) begin
      bank_wdata_q <= r2_data_q;
    end
  end

  generate
    for (b = 0; b < MDO_CHUNK_BEATS; b = b + 1) begin : g_bank
      wire write_bank = r2_valid_q && (r2_bank_q == b);
      wire read_bank = rd_any && (rd_bank == b);
      wire [MDO_BEAT_W-1:0] rdata;
      reg [MDO_CHUNK_W-1:0] addr_q;
      reg [MDO_BEAT_W-1:0] data_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_en_q[b] <= 1'b0;
          bank_we_q[b] <= 1'b0;
          bank_read_q[b] <= 1'b0;
          out_select_q[b] <= 1'b0;
        end else begin
          bank_en_q[b] <= write_bank | read_bank;
          bank_we_q[b] <= write_bank;
          bank_read_q[b] <= bank_en_q[b] & !bank_we_q[b];
          out_select_q[b] <= bank_read_q[b];
        end
      end

      always @(posedge clk) begin
        if (write_bank | read_bank) begin
          addr_q <= write_bank ? r2_chunk_q : rd_chunk;
        end
        if (bank_read_q[b]) begin
          data_q <= rdata;
        end
      end

      mdo_ram_sp #(
          .WIDTH (MDO_BEAT_W),
          .DEPTH (MDO_CHUNK_COUNT),
          .ADDR_W(MDO_CHUNK_W)
      ) u_bank (
          .clk(clk),
          .ram_en(bank_en_q[b]),
          .ram_we(bank_we_q[b]),
          .ram_addr(addr_q),
          .ram_wdata(bank_wdata_q),
          .ram_rdata(rdata)
      );

      assign bank_data[b*MDO_BEAT_W+:MDO_BEAT_W] = data_q;
    end
  endgenerate

  // select the bank read
  always @(*) begin
    out_data = {MDO_BEAT_W{1'b0}};
    for (i = 0; i < MDO_CHUNK_BEATS; i = i + 1) begin
      out_data = out_data | (bank_data[i*MDO_BEAT_W+:MDO_BEAT_W] & {MDO_BEAT_W{out_select_q[i]}});
    end
  end

  always @(posedge clk) begin
    if (|out_select_q) begin
      rob_data <= out_data;
    end
  end

endmodule
