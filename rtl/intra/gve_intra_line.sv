// Intra reference line

module gve_intra_line
  import gve_pkg::*;
  import gve_nbr_pkg::*;
  import gve_intra_pkg::*;
(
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
    output pix_t                       o_block_dc,
    input  logic                       i_block_ready,
    output pix_t        [SIDE_MAX-1:0] o_left,
    output pix_t        [SIDE_MAX-1:0] o_top,
    output pix_t                       o_corner
);

  localparam int unsigned MISSING_FILL = 128;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_REQUEST,
    ST_FETCH,
    ST_PICK,
    ST_SUBSTITUTE,
    ST_SMOOTH,
    ST_HAND
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic cr_pending_r;
  logic cr_pending_nxt;
  logic [CHUNK_W-1:0] walk_r;
  logic [CHUNK_W-1:0] walk_nxt;
  pix_t carry_r;
  pix_t carry_nxt;
  logic [DC_SUM_W-1:0] dc_sum_r;
  logic [DC_SUM_W-1:0] dc_sum_nxt;
  ref_req_t req_r;
  tag_t tag_r;
  intra_mode_t mode_r;
  logic [2:0] log2_size_r;
  logic [3:0] side_beats_r;
  logic last_block_r;
  logic smooth_r;

  pix_t [SIDE_MAX-1:0] left_r;
  pix_t [SIDE_MAX-1:0] top_r;
  pix_t corner_r;
  logic [SIDE_MAX-1:0] left_avail_r;
  logic [SIDE_MAX-1:0] top_avail_r;
  logic corner_avail_r;
  logic left_found_r;
  logic top_found_r;
  pix_t left_first_r;
  pix_t top_first_r;

  logic [CHUNK_W-1:0] walk_last;
  logic beat_take;
  logic [CHUNK_W-1:0] beat_count_r;
  logic walk_is_left;
  logic walk_is_corner;
  logic [2:0] chunk;
  pix_row_t visit;
  logic [LANES-1:0] visit_avail;
  pix_t visit_next;
  pix_row_t visit_out;
  logic [DC_SUM_W-1:0] chunk_sum;
  logic [LANES-1:0][CHUNK_W+3:0] visit_position;
  logic [6:0] block_size;

  assign walk_last  = {side_beats_r, 1'b0};
  assign block_size = 7'(1) << log2_size_r;

  // Gather one chunk in visiting order
  always_comb begin
    walk_is_left = (walk_r < CHUNK_W'(side_beats_r));
    walk_is_corner = (walk_r == CHUNK_W'(side_beats_r));
    chunk = walk_is_left ? 3'(CHUNK_W'(side_beats_r) - 1'b1 - walk_r)
        : 3'(walk_r - CHUNK_W'(side_beats_r) - 1'b1);
    visit = '0;
    visit_avail = '0;
    visit_next = '0;
    visit_position = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (walk_is_left) begin
        visit[lane] = left_r[{chunk, 3'(LANES-1-lane)}];
        visit_avail[lane] = left_avail_r[{chunk, 3'(LANES-1-lane)}];
        visit_position[lane] = (CHUNK_W + 4)'({chunk, 3'(LANES - 1 - lane)});
      end else if (walk_is_corner) begin
        visit[lane] = corner_r;
        visit_avail[lane] = corner_avail_r;
      end else begin
        visit[lane] = top_r[{chunk, 3'(lane)}];
        visit_avail[lane] = top_avail_r[{chunk, 3'(lane)}];
        visit_position[lane] = (CHUNK_W + 4)'({chunk, 3'(lane)});
      end
    end
    if (walk_is_left) begin
      visit_next = (chunk == '0) ? corner_r : left_r[{chunk-1'b1, 3'd7}];
    end else if (walk_is_corner) begin
      visit_next = top_r[0];
    end else begin
      visit_next = top_r[{chunk+1'b1, 3'd0}];
    end
  end

  // Substitute or smooth the chunk
  always_comb begin
    pix_t running;
    pix_t previous_sample;
    pix_t next_sample;
    logic [PIX_W+1:0] filtered;

    visit_out = visit;
    carry_nxt = carry_r;
    chunk_sum = '0;
    running = carry_r;
    previous_sample = '0;
    next_sample = '0;
    filtered = '0;

    if (state_r == ST_SUBSTITUTE) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (!visit_avail[lane]) begin
          visit_out[lane] = running;
        end
        running = visit_out[lane];
        if (!walk_is_corner && visit_position[lane] < (CHUNK_W + 4)'(block_size)) begin
          chunk_sum = chunk_sum + DC_SUM_W'(visit_out[lane]);
        end
      end
      carry_nxt = running;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        previous_sample = (lane == 0) ? carry_r : visit[lane-1];
        next_sample = (lane == LANES - 1 || walk_is_corner) ? visit_next : visit[lane+1];
        filtered = (PIX_W + 2)'(previous_sample) + {1'b0, visit[lane], 1'b0}
            + (PIX_W + 2)'(next_sample) + (PIX_W + 2)'(2);
        visit_out[lane] = PIX_W'(filtered >> 2);
      end
      if (walk_r == '0) begin
        visit_out[0] = visit[0];
      end
      if (walk_r == walk_last) begin
        visit_out[LANES-1] = visit[LANES-1];
      end
      carry_nxt = walk_is_corner ? visit[0] : visit[LANES-1];
    end
  end

  // Sequence the block
  assign beat_take = (state_r == ST_FETCH) && i_ref_valid && i_lines_free;
  assign o_ref_ready = beat_take;
  assign o_ref_req_valid = (state_r == ST_REQUEST);
  assign o_ref_req = req_r;
  assign o_block_valid = (state_r == ST_HAND);

  always_comb begin
    state_nxt = state_r;
    cr_pending_nxt = cr_pending_r;
    walk_nxt = walk_r;
    dc_sum_nxt = dc_sum_r;
    o_job_pop = 1'b0;

    case (state_r)
      ST_IDLE: begin
        if (i_job_valid && !i_job.intra) begin
          o_job_pop = 1'b1;
        end else if (i_job_valid) begin
          state_nxt = ST_REQUEST;
        end
      end
      ST_REQUEST: begin
        if (i_ref_req_ready) begin
          state_nxt = ST_FETCH;
        end
      end
      ST_FETCH: begin
        if (beat_take && i_ref.last) begin
          state_nxt = ST_PICK;
        end
      end
      ST_PICK: begin
        state_nxt  = ST_SUBSTITUTE;
        walk_nxt   = '0;
        dc_sum_nxt = '0;
      end
      ST_SUBSTITUTE: begin
        walk_nxt   = walk_r + 1'b1;
        dc_sum_nxt = dc_sum_r + chunk_sum;
        if (walk_r == walk_last) begin
          walk_nxt  = '0;
          state_nxt = smooth_r ? ST_SMOOTH : ST_HAND;
        end
      end
      ST_SMOOTH: begin
        walk_nxt = walk_r + 1'b1;
        if (walk_r == walk_last) begin
          state_nxt = ST_HAND;
        end
      end
      default: begin
        if (i_block_ready) begin
          state_nxt = ST_IDLE;
          cr_pending_nxt = !last_block_r;
          o_job_pop = last_block_r;
        end
      end
    endcase

    if (i_flush) begin
      state_nxt = ST_IDLE;
      cr_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      cr_pending_r <= 1'b0;
      walk_r <= '0;
      dc_sum_r <= '0;
      beat_count_r <= '0;
    end else begin
      state_r <= state_nxt;
      cr_pending_r <= cr_pending_nxt;
      walk_r <= walk_nxt;
      dc_sum_r <= dc_sum_nxt;
      if (state_r == ST_REQUEST) begin
        beat_count_r <= '0;
      end else if (beat_take) begin
        beat_count_r <= beat_count_r + 1'b1;
      end
    end
  end

  // Load the block parameters from the job
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_job_valid && i_job.intra) begin
      req_r.ctu <= i_job.ctu;
      req_r.size <= i_job.size;
      req_r.zidx <= i_job.zidx;
      req_r.comp <= !i_job.chroma ? COMP_Y : cr_pending_r ? COMP_CR : COMP_CB;
      tag_r <= i_job.tag;
      mode_r <= i_job.mode;
      log2_size_r <= 3'(i_job.size) + (i_job.chroma ? 3'd2 : 3'd3);
      side_beats_r <= i_job.chroma ? 4'd1 << i_job.size : 4'd2 << i_job.size;
      last_block_r <= !i_job.chroma || cr_pending_r;
      smooth_r <= !i_job.chroma && smoothing_needed(i_job.mode, 3'(i_job.size) + 3'd3);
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
          left_avail_r[{3'(beat_count_r-1'b1), 3'(lane)}] <= i_ref.avail[lane];
        end
      end else begin
        for (int lane = 0; lane < LANES; lane++) begin
          top_r[{3'(beat_count_r-CHUNK_W'(side_beats_r)-1'b1), 3'(lane)}] <= i_ref.samples[lane];
          top_avail_r[{
            3'(beat_count_r-CHUNK_W'(side_beats_r)-1'b1), 3'(lane)
          }] <= i_ref.avail[lane];
        end
      end
    end

    // Write the processed chunk back
    if (state_r == ST_SUBSTITUTE || state_r == ST_SMOOTH) begin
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
    if (state_r == ST_PICK) begin
      if (left_found_r) begin
        carry_r <= left_first_r;
      end else if (corner_avail_r) begin
        carry_r <= corner_r;
      end else if (top_found_r) begin
        carry_r <= top_first_r;
      end else begin
        carry_r <= pix_t'(MISSING_FILL);
      end
    end else if (state_r == ST_SUBSTITUTE || state_r == ST_SMOOTH) begin
      carry_r <= carry_nxt;
      if (state_r == ST_SUBSTITUTE && walk_r == walk_last) begin
        carry_r <= '0;
      end
    end
  end

  assign o_block_tag = tag_r;
  assign o_block_mode = mode_r;
  assign o_block_log2_size = log2_size_r;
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
`endif

endmodule
