// Fetch source job queue

module gve_fetch_src_jobs
  import gve_pkg::*;
  import gve_fetch_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_flush,
    input  logic       i_job_push,
    input  rdo_job_t   i_job,
    output logic       o_job_ready,
    output logic       o_cmd_valid,
    output block_cmd_t o_cmd,
    input  logic       i_cmd_ready
);

  localparam int JOB_DEPTH = 4;
  localparam word_addr_t CR_OFFSET = CR_BASE - CB_BASE;

  src_job_t push_job;
  logic job_valid;
  src_job_t job;
  logic job_pop;
  logic second_r;
  logic [1:0] x8;
  logic [1:0] y8;
  logic cmd_fire;
  logic [2:0] job_count;
  logic unused_job;

  // Keep the fields the source read needs
  assign push_job.tag = i_job.tag;
  assign push_job.key.job = i_job.ctu.job;
  assign push_job.key.addr = i_job.ctu.addr;
  assign push_job.size = i_job.size;
  assign push_job.zidx = i_job.zidx;
  assign push_job.chroma = i_job.chroma;

  gve_fifo #(
      .WIDTH($bits(src_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_job_push),
      .o_push_ready(o_job_ready),
      .i_push_data (push_job),
      .o_pop_valid (job_valid),
      .i_pop_ready (job_pop),
      .o_pop_data  (job),
      .o_count     (job_count)
  );

  // Turn a job into its blocks, Cb then Cr for chroma
  assign x8 = {job.zidx[2], job.zidx[0]};
  assign y8 = {job.zidx[3], job.zidx[1]};
  assign cmd_fire = o_cmd_valid && i_cmd_ready;
  assign job_pop = cmd_fire && (!job.chroma || second_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= 1'b0;
    end else if (i_flush) begin
      second_r <= 1'b0;
    end else if (cmd_fire && job.chroma) begin
      second_r <= !second_r;
    end
  end

  always_comb begin
    o_cmd.key = job.key;
    o_cmd.tag = job.tag;
    o_cmd.half = 1'b0;
    o_cmd.quarter = 1'b0;
    if (!job.chroma) begin
      o_cmd.base = LUMA_BASE + {1'b0, y8, 1'b0, x8};
      o_cmd.chroma_pitch = 1'b0;
      o_cmd.width_log2 = job.size;
      o_cmd.strips_minus1 = (3'd2 << job.size) - 3'd1;
    end else begin
      o_cmd.base = CB_BASE + {3'b000, y8, x8[1]} + (second_r ? CR_OFFSET : '0);
      o_cmd.chroma_pitch = 1'b1;
      case (job.size)
        CU_8: begin
          o_cmd.width_log2 = 2'd0;
          o_cmd.strips_minus1 = 3'd0;
          o_cmd.quarter = 1'b1;
          o_cmd.half = x8[0];
        end
        CU_16: begin
          o_cmd.width_log2 = 2'd0;
          o_cmd.strips_minus1 = 3'd1;
        end
        default: begin
          o_cmd.width_log2 = 2'd1;
          o_cmd.strips_minus1 = 3'd3;
        end
      endcase
    end
  end

  assign o_cmd_valid = job_valid;
  assign unused_job = ^{job_count, i_job.ctu.x, i_job.ctu.y, i_job.ctu.first, i_job.ctu.last,
      i_job.intra, i_job.mode, i_job.cand, i_job.mv, i_job.mvd, i_job.mvp_late, i_job.mpm_flag, i_job.mpm_idx,
      i_job.rem_mode, i_job.run, i_job.slot, i_job.bank, i_job.qp, i_job.inter_slice};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && !i_cmd_ready && !i_flush |=> o_cmd_valid && $stable(
      o_cmd
  ))
  else $error("gve_fetch_src_jobs: block changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid && job.size == CU_16 |-> job.zidx[1:0] == 2'd0)
  else $error("gve_fetch_src_jobs: 16x16 block off its grid");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid && job.size == CU_32 |-> job.zidx == '0)
  else $error("gve_fetch_src_jobs: 32x32 block off its grid");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_valid |-> job.size != 2'd3)
  else $error("gve_fetch_src_jobs: unknown block size");
`endif

endmodule
