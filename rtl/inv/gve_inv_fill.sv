// Inverse path block intake

module gve_inv_fill
  import gve_pkg::*;
  import gve_inv_pkg::*;
  import gve_xfm_coef_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_flush,
    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  rdo_job_t i_job,
    input  logic     i_block_valid,
    input  logic     i_block_empty,
    input  tag_t     i_block_tag,
    input  comp_e    i_block_comp,
    output logic     o_block_release,
    output logic     o_blk_valid,
    input  logic     i_blk_ready,
    output blk_t     o_blk,
    output logic     o_store_full,
    output blk_t     o_store_blk,
    input  logic     i_store_release
);

  logic  second_block_r;
  logic  second_block_nxt;
  logic  held_r;
  logic  held_nxt;
  blk_t  store_blk_r;

  logic  blk_fire;
  logic  job_last;
  blk_t  beat_blk;
  comp_e expected_comp;

  // Block of the job at the head
  assign job_last = !i_job.chroma || second_block_r;
  assign expected_comp = !i_job.chroma ? COMP_Y : (second_block_r ? COMP_CR : COMP_CB);

  always_comb begin
    beat_blk          = '0;
    beat_blk.tag      = i_job.tag;
    beat_blk.empty    = i_block_empty;
    beat_blk.job_last = job_last;
    beat_blk.intra    = i_job.intra;
    beat_blk.keep     = (i_job.run != RUN_COST);
    beat_blk.qp_div   = QP_DIV[i_job.qp];
    beat_blk.qp_mod   = QP_MOD[i_job.qp];
    case (i_job.size)
      CU_32:   beat_blk.size = i_job.chroma ? TB_16 : TB_32;
      CU_16:   beat_blk.size = i_job.chroma ? TB_8 : TB_16;
      default: beat_blk.size = i_job.chroma ? TB_4 : TB_8;
    endcase
  end

  // Push the block record once the transform unit offers the block. A coded
  // block is then held for the first pass, and an empty one is let go at once.
  assign o_blk_valid = i_block_valid && i_job_valid && !held_r;
  assign o_blk = beat_blk;
  assign blk_fire = o_blk_valid && i_blk_ready;
  assign o_job_ready = blk_fire && job_last;
  assign o_block_release = (blk_fire && i_block_empty) || i_store_release;

  always_comb begin
    second_block_nxt = second_block_r;
    held_nxt         = held_r;

    if (i_store_release) begin
      held_nxt = 1'b0;
    end

    if (blk_fire) begin
      second_block_nxt = i_job.chroma && !second_block_r;
      held_nxt         = !i_block_empty;
    end

    if (i_flush) begin
      second_block_nxt = 1'b0;
      held_nxt         = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_block_r <= 1'b0;
      held_r         <= 1'b0;
    end else begin
      second_block_r <= second_block_nxt;
      held_r         <= held_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (blk_fire) begin
      store_blk_r <= beat_blk;
    end
  end

  assign o_store_full = held_r;
  assign o_store_blk  = store_blk_r;

  logic unused_fields;
  assign unused_fields = ^{i_job};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      blk_fire |-> i_block_tag == i_job.tag)
  else $error("gve_inv_fill: block tag differs from the job at the head");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      blk_fire |-> i_block_comp == expected_comp)
  else $error("gve_inv_fill: component out of order");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_store_release |-> held_r)
  else $error("gve_inv_fill: release of a block that is not held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      held_r |-> i_block_valid && !i_block_empty)
  else $error("gve_inv_fill: held block withdrawn by the transform unit");
`endif

endmodule
