// Residual and block sequencer

module gve_xfm_resid
  import gve_pkg::*;
  import gve_xfm_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_flush,
    input  logic       i_job_valid,
    output logic       o_job_ready,
    input  rdo_job_t   i_job,
    input  logic       i_src_valid,
    output logic       o_src_ready,
    input  pix_row_t   i_src,
    input  logic       i_pred_valid,
    output logic       o_pred_ready,
    input  pix_row_t   i_pred,
    output logic       o_beat_valid,
    input  logic       i_beat_ready,
    output res_beat_t  o_beat,
    output beat_meta_t o_beat_meta
);

  logic        [BLOCK_BEAT_W-1:0] beat_count_r;
  logic        [BLOCK_BEAT_W-1:0] beat_count_nxt;
  logic                           second_block_r;
  logic                           second_block_nxt;

  logic                           out_valid_r;
  logic                           out_valid_nxt;
  res_beat_t                      out_beat_r;
  beat_meta_t                     out_meta_r;

  block_meta_t                    block;
  beat_meta_t                     meta;
  res_beat_t                      residual;
  logic        [BLOCK_BEAT_W-1:0] last_count;
  logic                           last_block;
  logic                           block_end;
  logic                           out_free;
  logic                           fire;

  // Derive the block parameters of the job at the head
  always_comb begin
    block        = '0;
    block.tag    = i_job.tag;
    block.intra  = i_job.intra;
    block.qp_div = gve_xfm_coef_pkg::QP_DIV[i_job.qp];
    block.qp_mod = gve_xfm_coef_pkg::QP_MOD[i_job.qp];

    if (i_job.chroma) begin
      block.comp = second_block_r ? COMP_CR : COMP_CB;
      case (i_job.size)
        CU_8:    block.size = TB_4;
        CU_16:   block.size = TB_8;
        default: block.size = TB_16;
      endcase
    end else begin
      block.comp = COMP_Y;
      case (i_job.size)
        CU_8:    block.size = TB_8;
        CU_16:   block.size = TB_16;
        default: block.size = TB_32;
      endcase
    end

    last_block     = !i_job.chroma || second_block_r;
    block.job_last = last_block;
  end

  // Size the block in beats
  always_comb begin
    case (block.size)
      TB_4:    last_count = BLOCK_BEAT_W'(1);
      TB_8:    last_count = BLOCK_BEAT_W'(7);
      TB_16:   last_count = BLOCK_BEAT_W'(31);
      default: last_count = BLOCK_BEAT_W'(127);
    endcase
  end

  // Place the beat in its line
  always_comb begin
    meta                 = '0;
    meta.line.block      = block;
    meta.line.first_line = 1'b0;
    case (block.size)
      TB_32: begin
        meta.line.line = LINE_W'(beat_count_r >> 2);
        meta.beat      = beat_count_r[1:0];
      end
      TB_16: begin
        meta.line.line = LINE_W'(beat_count_r >> 1);
        meta.beat      = {1'b0, beat_count_r[0]};
      end
      default: begin
        meta.line.line = LINE_W'(beat_count_r);
        meta.beat      = '0;
      end
    endcase
    meta.last_beat       = (meta.beat == last_beat_of(block.size));
    meta.line.first_line = (meta.line.line == '0);
    meta.line.last_line  = (meta.line.line == last_line_of(block.size, 1'b0));
  end

  // Subtract the prediction
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      residual[lane] = {1'b0, i_src[lane]} - {1'b0, i_pred[lane]};
    end
  end

  // Join source and prediction
  assign out_free     = !out_valid_r || i_beat_ready;
  assign fire         = i_job_valid && i_src_valid && i_pred_valid && out_free;
  assign block_end    = (beat_count_r == last_count);
  assign o_src_ready  = i_job_valid && i_pred_valid && out_free;
  assign o_pred_ready = i_job_valid && i_src_valid && out_free;
  assign o_job_ready  = fire && block_end && last_block;

  // Count beats and blocks
  always_comb begin
    beat_count_nxt   = beat_count_r;
    second_block_nxt = second_block_r;
    out_valid_nxt    = out_valid_r && !i_beat_ready;

    if (fire) begin
      out_valid_nxt = 1'b1;
      if (block_end) begin
        beat_count_nxt   = '0;
        second_block_nxt = !last_block;
      end else begin
        beat_count_nxt = beat_count_r + 1'b1;
      end
    end

    if (i_flush) begin
      beat_count_nxt   = '0;
      second_block_nxt = 1'b0;
      out_valid_nxt    = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r   <= '0;
      second_block_r <= 1'b0;
      out_valid_r    <= 1'b0;
    end else begin
      beat_count_r   <= beat_count_nxt;
      second_block_r <= second_block_nxt;
      out_valid_r    <= out_valid_nxt;
    end
  end

  // Register the residual beat
  always_ff @(posedge i_clk) begin
    if (fire) begin
      out_beat_r <= residual;
      out_meta_r <= meta;
    end
  end

  assign o_beat_valid = out_valid_r;
  assign o_beat       = out_beat_r;
  assign o_beat_meta  = out_meta_r;

  // Descriptor fields that other units use
  logic unused_job;
  assign unused_job = ^i_job;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready && !i_flush |=> o_beat_valid && $stable(
      o_beat
  ) && $stable(
      o_beat_meta
  ))
  else $error("gve_xfm_resid: residual beat changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_src_valid && !o_src_ready && !i_flush |=> i_src_valid && $stable(
      i_src
  ))
  else $error("gve_xfm_resid: source beat changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pred_valid && !o_pred_ready && !i_flush |=> i_pred_valid && $stable(
      i_pred
  ))
  else $error("gve_xfm_resid: prediction beat changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid |-> i_job.size == CU_8 || i_job.size == CU_16 || i_job.size == CU_32)
  else $error("gve_xfm_resid: CU size out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> i_job.qp <= QP_W'(QP_MAX))
  else $error("gve_xfm_resid: QP above the specification's limit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (beat_count_r != '0 || second_block_r) |-> i_job_valid)
  else $error("gve_xfm_resid: job left the descriptor FIFO in mid-block");
`endif

endmodule
