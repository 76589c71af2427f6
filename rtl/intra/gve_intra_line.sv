// Intra reference line

module gve_intra_line
  import gve_pkg::*;
  import gve_nbr_pkg::*;
  import gve_intra_pkg::*;
#(
    parameter int unsigned REPLY_ROOM = 6
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_job_valid,
    // Only the fields that place and predict the block are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  rdo_job_t                   i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_job_pop,
    output logic                       o_ref_req_valid,
    output ref_req_t                   o_ref_req,
    input  logic                       i_ref_req_ready,
    input  logic                       i_ref_valid,
    input  ref_beat_t                  i_ref,
    output logic                       o_ref_ready,
    input  logic                       i_lines_free,
    output logic                       o_block_valid,
    output tag_t                       o_block_tag,
    output intra_mode_t                o_block_mode,
    output logic        [         2:0] o_block_log2_size,
    output logic                       o_block_smooth,
    output pix_t                       o_block_dc,
    input  logic                       i_block_ready,
    output pix_t        [SIDE_MAX-1:0] o_left,
    output pix_t        [SIDE_MAX-1:0] o_top,
    output pix_t                       o_corner
);

  localparam int unsigned MISSING_FILL = 128;
  // Availability is decided per 8x8 luma block, which is 4 chroma samples, so
  // the line keeps one flag for each group of 4 samples
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = SIDE_MAX / GROUP;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_REQUEST,
    ST_FETCH
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic hand_r;
  logic hand_nxt;
  logic cr_pending_r;
  logic cr_pending_nxt;
  logic kept_r;
  logic kept_nxt;
  logic [CHUNK_W-1:0] walk_r;
  logic [CHUNK_W-1:0] walk_nxt;
  pix_t carry_r;
  logic [DC_SUM_W-1:0] dc_sum_r;
  logic [DC_SUM_W-1:0] dc_sum_nxt;
  ref_req_t req_r;
  tag_t tag_r;
  intra_mode_t mode_r;
  logic [2:0] log2_size_r;
  logic [2:0] line_log2_size_r;
  logic [3:0] side_beats_r;
  logic last_block_r;
  logic smooth_r;
  logic luma_line_r;

  pix_t [SIDE_MAX-1:0] left_r;
  pix_t [SIDE_MAX-1:0] top_r;
  pix_t corner_r;
  logic [GROUPS-1:0] left_avail_r;
  logic [GROUPS-1:0] top_avail_r;
  logic corner_avail_r;
  logic left_found_r;
  logic top_found_r;
  pix_t left_first_r;
  pix_t top_first_r;

  logic job_reuse;
  logic job_fetch;
  logic [3:0] job_side_beats;
  logic job_fits;
  logic job_take;
  logic [CHUNK_W-1:0] walk_last;
  logic beat_take;
  logic all_captured;
  logic [CHUNK_W-1:0] beats_needed;
  logic walk_go;
  logic [CHUNK_W-1:0] beat_count_r;
  logic walk_is_left;
  logic walk_is_corner;
  logic [2:0] chunk;
  pix_row_t visit;
  logic [LANES-1:0] visit_avail;
  pix_t start;
  pix_row_t visit_out;
  pix_t carry_nxt;
  logic [DC_SUM_W-1:0] chunk_sum;
  logic [LANES-1:0][CHUNK_W+3:0] visit_position;
  logic [6:0] block_size;
  logic [6:0] line_size;

  assign walk_last  = {side_beats_r, 1'b0};
  assign block_size = 7'(1) << log2_size_r;
  assign line_size  = 7'(1) << line_log2_size_r;

  // Decide what the job at the head needs
  always_comb begin
    job_side_beats = i_job.chroma ? 4'd1 << i_job.size : 4'd2 << i_job.size;
    job_reuse = i_job.intra && !i_job.chroma && kept_r && (i_job.ctu == req_r.ctu)
        && (i_job.size == req_r.size) && (i_job.zidx == req_r.zidx);
    job_fetch = i_job.intra && !job_reuse;

    // Ask early only when the whole reply fits in the queues in front of the
    // line. A larger reply would hold the shared reference port while the
    // predictor still reads the line, so it waits for the line to be free.
    job_fits = ({1'b0, job_side_beats, 1'b1} <= 6'(REPLY_ROOM));
    job_take = (state_r == ST_IDLE) && !hand_r && i_job_valid && i_job.intra
        && (job_reuse || job_fits || i_lines_free);
  end

  // Gather one chunk in visiting order
  always_comb begin
    walk_is_left = (walk_r < CHUNK_W'(side_beats_r));
    walk_is_corner = (walk_r == CHUNK_W'(side_beats_r));
    chunk = walk_is_left ? 3'(CHUNK_W'(side_beats_r) - 1'b1 - walk_r)
        : 3'(walk_r - CHUNK_W'(side_beats_r) - 1'b1);
    visit = '0;
    visit_avail = '0;
    visit_position = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (walk_is_left) begin
        visit[lane] = left_r[{chunk, 3'(LANES-1-lane)}];
        visit_avail[lane] = left_avail_r[{chunk, 1'((LANES-1-lane)/GROUP)}];
        visit_position[lane] = (CHUNK_W + 4)'({chunk, 3'(LANES - 1 - lane)});
      end else if (walk_is_corner) begin
        visit[lane] = corner_r;
        visit_avail[lane] = corner_avail_r;
      end else begin
        visit[lane] = top_r[{chunk, 3'(lane)}];
        visit_avail[lane] = top_avail_r[{chunk, 1'(lane/GROUP)}];
        visit_position[lane] = (CHUNK_W + 4)'({chunk, 3'(lane)});
      end
    end
  end

  // Pick the first available sample in visiting order
  always_comb begin
    if (left_found_r) begin
      start = left_first_r;
    end else if (corner_avail_r) begin
      start = corner_r;
    end else if (top_found_r) begin
      start = top_first_r;
    end else begin
      start = pix_t'(MISSING_FILL);
    end
  end

  // Substitute the chunk and add it to the DC sum
  always_comb begin
    pix_t running;

    visit_out = visit;
    chunk_sum = '0;
    running   = (walk_r == '0) ? start : carry_r;

    for (int lane = 0; lane < LANES; lane++) begin
      if (!visit_avail[lane]) begin
        visit_out[lane] = running;
      end
      running = visit_out[lane];
      if (!walk_is_corner && visit_position[lane] < (CHUNK_W + 4)'(line_size)) begin
        chunk_sum = chunk_sum + DC_SUM_W'(visit_out[lane]);
      end
    end
    carry_nxt = walk_is_corner ? visit_out[0] : visit_out[LANES-1];
  end

  // Walk a chunk as soon as it, the sample after it and the first available
  // sample are captured. The left column arrives before the above row, so the
  // walk overlaps the capture of the above row.
  always_comb begin
    all_captured = (beat_count_r > walk_last);
    if (walk_r < CHUNK_W'(side_beats_r)) begin
      beats_needed = CHUNK_W'(side_beats_r) + 1'b1;
    end else if (walk_r + CHUNK_W'(2) > walk_last) begin
      beats_needed = walk_last + 1'b1;
    end else begin
      beats_needed = walk_r + CHUNK_W'(2);
    end
    walk_go = (state_r == ST_FETCH) && (beat_count_r >= beats_needed)
        && (walk_r != '0 || left_found_r || corner_avail_r || all_captured);
  end

  // Sequence the fetch and the hand-over of each block
  assign beat_take = (state_r == ST_FETCH) && !all_captured && i_ref_valid && i_lines_free;
  assign o_ref_ready = beat_take;
  assign o_ref_req_valid = (state_r == ST_REQUEST);
  assign o_ref_req = req_r;
  assign o_block_valid = hand_r;

  always_comb begin
    state_nxt = state_r;
    hand_nxt = hand_r;
    cr_pending_nxt = cr_pending_r;
    kept_nxt = kept_r;
    walk_nxt = walk_r;
    dc_sum_nxt = dc_sum_r;
    o_job_pop = 1'b0;

    case (state_r)
      ST_IDLE: begin
        if (!hand_r && i_job_valid && !i_job.intra) begin
          o_job_pop = 1'b1;
          if (i_job.ctu != req_r.ctu) begin
            kept_nxt = 1'b0;
          end
        end else if (job_take && job_reuse) begin
          hand_nxt = 1'b1;
        end else if (job_take) begin
          state_nxt = ST_REQUEST;
          kept_nxt  = 1'b0;
        end
      end
      ST_REQUEST: begin
        if (i_ref_req_ready) begin
          state_nxt  = ST_FETCH;
          walk_nxt   = '0;
          dc_sum_nxt = '0;
        end
      end
      default: begin
        if (walk_go) begin
          walk_nxt   = walk_r + 1'b1;
          dc_sum_nxt = dc_sum_r + chunk_sum;
          if (walk_r == walk_last) begin
            state_nxt = ST_IDLE;
            hand_nxt  = 1'b1;
            kept_nxt  = luma_line_r;
          end
        end
      end
    endcase

    // Release the job with its last block
    if (hand_r && i_block_ready) begin
      hand_nxt = 1'b0;
      cr_pending_nxt = !last_block_r;
      o_job_pop = last_block_r;
    end

    if (i_flush) begin
      state_nxt = ST_IDLE;
      hand_nxt = 1'b0;
      cr_pending_nxt = 1'b0;
      kept_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      hand_r <= 1'b0;
      cr_pending_r <= 1'b0;
      kept_r <= 1'b0;
      walk_r <= '0;
      dc_sum_r <= '0;
      beat_count_r <= '0;
    end else begin
      state_r <= state_nxt;
      hand_r <= hand_nxt;
      cr_pending_r <= cr_pending_nxt;
      kept_r <= kept_nxt;
      walk_r <= walk_nxt;
      dc_sum_r <= dc_sum_nxt;
      if (state_r == ST_REQUEST) begin
        beat_count_r <= '0;
      end else if (beat_take) begin
        beat_count_r <= beat_count_r + 1'b1;
      end
    end
  end

  // Load the block from the job, and the line geometry when it is fetched
  always_ff @(posedge i_clk) begin
    if (job_take) begin
      tag_r <= i_job.tag;
      mode_r <= i_job.mode;
      log2_size_r <= 3'(i_job.size) + (i_job.chroma ? 3'd2 : 3'd3);
      last_block_r <= !i_job.chroma || cr_pending_r;
      smooth_r <= !i_job.chroma && smoothing_needed(i_job.mode, 3'(i_job.size) + 3'd3);
    end
    if (job_take && job_fetch) begin
      req_r.ctu <= i_job.ctu;
      req_r.size <= i_job.size;
      req_r.zidx <= i_job.zidx;
      req_r.comp <= !i_job.chroma ? COMP_Y : cr_pending_r ? COMP_CR : COMP_CB;
      line_log2_size_r <= 3'(i_job.size) + (i_job.chroma ? 3'd2 : 3'd3);
      side_beats_r <= job_side_beats;
      luma_line_r <= !i_job.chroma;
    end
  end

  // Capture the reference beats
  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      if (beat_count_r == '0) begin
        corner_r <= i_ref.samples[0];
        corner_avail_r <= i_ref.avail[0];
      end else if (beat_count_r <= CHUNK_W'(side_beats_r)) begin
        for (int lane = 0; lane < LANES; lane++) begin
          left_r[{3'(beat_count_r-1'b1), 3'(lane)}] <= i_ref.samples[lane];
        end
        for (int group = 0; group < LANES / GROUP; group++) begin
          left_avail_r[{3'(beat_count_r-1'b1), 1'(group)}] <= i_ref.avail[group*GROUP];
        end
      end else begin
        for (int lane = 0; lane < LANES; lane++) begin
          top_r[{3'(beat_count_r-CHUNK_W'(side_beats_r)-1'b1), 3'(lane)}] <= i_ref.samples[lane];
        end
        for (int group = 0; group < LANES / GROUP; group++) begin
          top_avail_r[{
            3'(beat_count_r-CHUNK_W'(side_beats_r)-1'b1), 1'(group)
          }] <= i_ref.avail[group*GROUP];
        end
      end
    end

    // Write the substituted chunk back
    if (walk_go) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (walk_is_left) begin
          left_r[{chunk, 3'(LANES-1-lane)}] <= visit_out[lane];
        end else if (!walk_is_corner) begin
          top_r[{chunk, 3'(lane)}] <= visit_out[lane];
        end
      end
      if (walk_is_corner) begin
        corner_r <= visit_out[0];
      end
    end
  end

  // Track the first available sample in visiting order while capturing: the
  // lowest available left sample, else the corner, else the first above sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ST_REQUEST) begin
      left_found_r <= 1'b0;
      top_found_r  <= 1'b0;
    end else if (beat_take && beat_count_r != '0) begin
      if (beat_count_r <= CHUNK_W'(side_beats_r)) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (i_ref.avail[lane]) begin
            left_found_r <= 1'b1;
            left_first_r <= i_ref.samples[lane];
          end
        end
      end else if (!top_found_r) begin
        for (int lane = LANES - 1; lane >= 0; lane--) begin
          if (i_ref.avail[lane]) begin
            top_found_r <= 1'b1;
            top_first_r <= i_ref.samples[lane];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_go) begin
      carry_r <= carry_nxt;
    end
  end

  assign o_block_tag = tag_r;
  assign o_block_mode = mode_r;
  assign o_block_log2_size = log2_size_r;
  assign o_block_smooth = smooth_r;
  assign o_block_dc = pix_t'((dc_sum_r + DC_SUM_W'(block_size)) >> (log2_size_r + 1'b1));
  assign o_left = left_r;
  assign o_top = top_r;
  assign o_corner = corner_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take && i_ref.last |-> beat_count_r == {side_beats_r, 1'b0})
  else $error("gve_intra_line: reference block ended at an unexpected beat");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ref_req_valid && !i_ref_req_ready && !i_flush |=> i_flush || (o_ref_req_valid && $stable(
      o_ref_req
  )))
  else $error("gve_intra_line: request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_block_valid && !i_block_ready && !i_flush |=> i_flush || o_block_valid)
  else $error("gve_intra_line: block withdrawn while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hand_r |-> (log2_size_r == line_log2_size_r))
  else $error("gve_intra_line: block handed over a line of another size");

  logic groups_uniform;

  always_comb begin
    groups_uniform = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_ref.avail[lane] != i_ref.avail[lane/GROUP*GROUP]) begin
        groups_uniform = 1'b0;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take && beat_count_r != '0 |-> groups_uniform)
  else $error("gve_intra_line: availability changes inside a group of 4 samples");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_take |-> !hand_r)
  else $error("gve_intra_line: line overwritten under a block being handed over");
`endif

endmodule
