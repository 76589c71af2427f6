// Candidate read port

module gve_fetch_cand_port
  import gve_pkg::*;
  import gve_fetch_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_job_push,
    input  cand_job_t          i_job,
    output logic               o_job_ready,
    output logic               o_retire,
    output ctu_key_t           o_lookup_key,
    output record_idx_t        o_lookup_record,
    output logic               o_lookup_cand,
    output logic               o_lookup_chroma,
    input  logic               i_lookup_found,
    input  cand_block_t        i_lookup_head,
    output cand_block_t        o_next_block,
    input  cand_block_t        i_next_block,
    input  logic        [ 1:0] i_phase,
    output logic               o_read_valid,
    output cand_block_t        o_read_block,
    output logic        [ 2:0] o_read_beat,
    input  logic        [63:0] i_read_data,
    output logic               o_beat_valid,
    output row_beat_t          o_beat,
    input  logic               i_beat_ready
);

  localparam int JOB_DEPTH = 4;
  localparam int OUT_DEPTH = 4;
  localparam logic [1:0] BANK_OFFSET = 2'(PORT + 1);

  logic job_valid;
  cand_job_t job;
  logic job_pop;
  logic streaming_r;
  cand_block_t block_r;
  logic [2:0] beat_r;
  logic [6:0] count_r;
  logic [6:0] count_last;
  logic [6:0] half_last;
  logic [3:0] position;
  logic [1:0] bank;
  logic [1:0] my_bank;
  logic [2:0] out_count;
  logic request;
  logic request_last;
  logic pending_r;
  logic pending_last_r;
  tag_t pending_tag_r;
  row_beat_t out_beat;
  logic [1:0] quadrant;
  logic [2:0] job_count;
  logic out_ready;
  logic unused_count;

  // Queue every job so that retirement follows job order
  gve_fifo #(
      .WIDTH($bits(cand_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_job_push),
      .o_push_ready(o_job_ready),
      .i_push_data (i_job),
      .o_pop_valid (job_valid),
      .i_pop_ready (job_pop),
      .o_pop_data  (job),
      .o_count     (job_count)
  );

  // Find the record and chain of the job
  assign quadrant = job.zidx[3:2];
  assign o_lookup_key = job.key;
  assign o_lookup_cand = job.cand;
  assign o_lookup_chroma = job.chroma;

  always_comb begin
    case (job.size)
      CU_32: o_lookup_record = record_idx_t'(RECORD_32);
      CU_16: o_lookup_record = {1'b0, quadrant, 2'b00} + record_idx_t'(quadrant);
      default:
      o_lookup_record = {1'b0, quadrant, 2'b00} + record_idx_t'(quadrant) + 5'd1
          + record_idx_t'(job.zidx[1:0]);
    endcase
  end

  // Beats of the chain: luma N*N/8, chroma Cb then Cr
  always_comb begin
    case (job.size)
      CU_8: begin
        count_last = job.chroma ? 7'd3 : 7'd7;
        half_last  = 7'd1;
      end
      CU_16: begin
        count_last = job.chroma ? 7'd15 : 7'd31;
        half_last  = 7'd7;
      end
      default: begin
        count_last = job.chroma ? 7'd63 : 7'd127;
        half_last  = 7'd31;
      end
    endcase
  end

  // Read a beat when its bank is this port's bank for the cycle
  assign position = {2'b00, BLOCK_PHASE[block_r]} + {1'b0, beat_r};
  assign bank = stripe_bank(position);
  assign my_bank = add_mod3(i_phase, BANK_OFFSET);
  assign request = streaming_r && (bank == my_bank)
      && ({1'b0, out_count} + {3'b000, pending_r} < 4'(OUT_DEPTH));
  assign request_last = (count_r == count_last) || (job.chroma && count_r == half_last);
  assign job_pop = job_valid && ((!streaming_r && job.intra) || (request && count_r == count_last));
  assign o_retire = job_pop;

  assign o_read_valid = request;
  assign o_read_block = block_r;
  assign o_read_beat = beat_r;
  assign o_next_block = block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      streaming_r <= 1'b0;
    end else if (i_flush) begin
      streaming_r <= 1'b0;
    end else if (!streaming_r && job_valid && !job.intra && i_lookup_found) begin
      streaming_r <= 1'b1;
    end else if (request && count_r == count_last) begin
      streaming_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= '0;
      beat_r  <= '0;
      count_r <= '0;
    end else if (!streaming_r) begin
      block_r <= i_lookup_head;
      beat_r  <= '0;
      count_r <= '0;
    end else if (request) begin
      beat_r  <= beat_r + 1'b1;
      count_r <= count_r + 1'b1;
      if (beat_r == 3'd7) begin
        block_r <= i_next_block;
      end
    end
  end

  // Collect the word the cycle after its read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (i_flush) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= request;
    end
  end

  always_ff @(posedge i_clk) begin
    if (request) begin
      pending_last_r <= request_last;
      pending_tag_r  <= job.tag;
    end
  end

  assign out_beat.tag = pending_tag_r;
  assign out_beat.samples = i_read_data;
  assign out_beat.last = pending_last_r;

  gve_fifo #(
      .WIDTH($bits(row_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(pending_r),
      .o_push_ready(out_ready),
      .i_push_data (out_beat),
      .o_pop_valid (o_beat_valid),
      .i_pop_ready (i_beat_ready),
      .o_pop_data  (o_beat),
      .o_count     (out_count)
  );

  assign unused_count = ^{job_count, out_ready};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> out_count < 3'(OUT_DEPTH))
  else $error("gve_fetch_cand_port: output queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) streaming_r |-> job_valid && !job.intra)
  else $error("gve_fetch_cand_port: streaming without an inter job");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready && !i_flush |=> o_beat_valid && $stable(
      o_beat
  ))
  else $error("gve_fetch_cand_port: beat changed while stalled");
`endif

endmodule
