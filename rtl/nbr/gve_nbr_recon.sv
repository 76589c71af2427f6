// Neighbor store recon writer

module gve_nbr_recon
  import gve_pkg::*;
  import gve_nbr_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush,
    input  logic              i_job_valid,
    input  recon_job_t        i_job,
    output logic              o_job_pop,
    input  commit_seq_t       i_commits_done,
    input  logic              i_recon_valid,
    input  row_beat_t         i_recon,
    output logic              o_recon_ready,
    output logic              o_plane_req,
    output plane_addr_t       o_plane_addr,
    output pix_row_t          o_plane_wdata,
    input  logic              i_plane_gnt,
    input  logic        [3:0] i_quad_free,
    output logic              o_done_valid,
    output tag_t              o_done_tag
);

  localparam int unsigned BEAT_W = 7;
  localparam int unsigned HALF_LANES = LANES / 2;

  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] beat_nxt;
  logic cr_r;
  logic cr_nxt;
  logic half_r;
  logic half_nxt;
  pix_row_t [1:0] even_row_r;
  logic done_valid_r;
  tag_t done_tag_r;

  logic skip_job;
  commit_seq_t commits_ahead;
  logic commits_applied;
  logic to_slot;
  logic chroma_regen;
  logic even_row;
  logic [4:0] row;
  logic [1:0] segment;
  block_coord_t cbx;
  block_coord_t cby;
  plane_addr_t write_addr;
  pix_row_t write_data;
  logic write_allowed;
  logic beat_take;
  logic block_end;
  logic job_end;

  // Jobs without recon leave at once
  assign skip_job = i_job_valid && (i_job.run == RUN_COST);

  // Hold the recon until every commit accepted before the job is applied. A
  // freed slot may still be waiting for its copy, and a regeneration must
  // land on top of the slot copies of its node.
  assign commits_ahead = i_job.commits - i_commits_done;
  assign commits_applied = (commits_ahead == '0) || commits_ahead[COMMIT_SEQ_W-1];

  assign to_slot = (i_job.run == RUN_STORE);
  assign chroma_regen = !to_slot && i_job.chroma;
  assign cbx = zidx_x(i_job.zidx);
  assign cby = zidx_y(i_job.zidx);

  // Row and segment of the beat inside its block
  always_comb begin
    row = '0;
    segment = '0;
    if (!i_job.chroma) begin
      if (i_job.size == CU_32) begin
        row = beat_r[6:2];
        segment = beat_r[1:0];
      end else begin
        row = beat_r[5:1];
        segment = {1'b0, beat_r[0]};
      end
    end else if (i_job.size == CU_32) begin
      row = beat_r[5:1];
      segment = {1'b0, beat_r[0]};
    end else begin
      row = beat_r[4:0];
    end
  end

  assign even_row = chroma_regen && !row[0];

  // Target word and data
  always_comb begin
    write_addr = '0;
    write_data = i_recon.samples;
    if (to_slot) begin
      if (i_job.chroma) begin
        write_addr =
            slot_word(i_job.slot, SLOT_WORD_W'(SLOT_CB_WORD) + SLOT_WORD_W'({cr_r, beat_r[0]}));
      end else begin
        write_addr = slot_word(i_job.slot, SLOT_WORD_W'(beat_r[2:0]));
      end
    end else if (!i_job.chroma) begin
      write_addr = luma_word({cby, 3'b000} + row, cbx + segment);
    end else begin
      write_addr = chroma_word(cr_r, {cby, 1'b0} + 3'(row[4:1]), 2'(cbx + {segment[0], half_r}));
      for (int lane = 0; lane < HALF_LANES; lane++) begin
        write_data[lane] = even_row_r[segment[0]][HALF_LANES*half_r+lane];
        write_data[HALF_LANES+lane] = i_recon.samples[HALF_LANES*half_r+lane];
      end
    end
  end

  // Split-path writes wait until the write-out has read the quadrant
  assign write_allowed = to_slot || i_quad_free[plane_quadrant(write_addr)];
  assign o_plane_req = i_job_valid && !skip_job && commits_applied && i_recon_valid && !even_row
      && write_allowed;
  assign o_plane_addr = write_addr;
  assign o_plane_wdata = write_data;

  // Take the beat once its last write is granted
  assign beat_take = i_job_valid && !skip_job && commits_applied && i_recon_valid
      && (even_row || (o_plane_req && i_plane_gnt && (!chroma_regen || half_r)));
  assign o_recon_ready = beat_take;
  assign block_end = beat_take && i_recon.last;
  assign job_end = block_end && (!i_job.chroma || cr_r);
  assign o_job_pop = skip_job || job_end;

  // Step through the beats of the block
  always_comb begin
    beat_nxt = beat_r;
    cr_nxt   = cr_r;
    half_nxt = half_r;

    if (o_plane_req && i_plane_gnt && chroma_regen) begin
      half_nxt = !half_r;
    end
    if (beat_take) begin
      beat_nxt = beat_r + 1'b1;
    end
    if (block_end) begin
      beat_nxt = '0;
      cr_nxt   = !cr_r && i_job.chroma;
    end
    if (i_flush) begin
      beat_nxt = '0;
      cr_nxt   = 1'b0;
      half_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      cr_r <= 1'b0;
      half_r <= 1'b0;
      done_valid_r <= 1'b0;
      done_tag_r <= '0;
    end else begin
      beat_r <= beat_nxt;
      cr_r <= cr_nxt;
      half_r <= half_nxt;
      done_valid_r <= job_end && !i_flush;
      if (job_end) begin
        done_tag_r <= i_job.tag;
      end
    end
  end

  // Keep the even chroma row until its odd partner arrives
  always_ff @(posedge i_clk) begin
    if (beat_take && even_row) begin
      even_row_r[segment[0]] <= i_recon.samples;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done_tag   = done_tag_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_recon_valid && i_job_valid && !skip_job |-> i_recon.tag == i_job.tag)
  else $error("gve_nbr_recon: recon beat does not belong to the oldest job");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && i_job.run == RUN_STORE |-> i_job.size == CU_8)
  else $error("gve_nbr_recon: store job larger than 8x8");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_recon_valid && !o_recon_ready && !i_flush |=> i_flush || (i_recon_valid && $stable(
      i_recon
  )))
  else $error("gve_nbr_recon: recon beat withdrawn or changed while stalled");
`endif

endmodule
