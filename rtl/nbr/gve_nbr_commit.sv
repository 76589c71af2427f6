// Neighbor store commits

module gve_nbr_commit
  import gve_pkg::*;
  import gve_nbr_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_flush,
    input  logic                                    i_commit_valid,
    input  commit_t                                 i_commit,
    output logic                                    o_commit_ready,
    input  logic                                    i_job_push,
    input  tag_t                                    i_job_tag,
    input  logic                                    i_done_valid,
    input  tag_t                                    i_done_tag,
    output logic                                    o_plane_req,
    output logic                                    o_plane_we,
    output plane_addr_t                             o_plane_addr,
    output pix_row_t                                o_plane_wdata,
    input  pix_row_t                                i_plane_rdata,
    output logic                                    o_top_req,
    output logic                                    o_top_we,
    output top_addr_t                               o_top_addr,
    output pix_row_t                                o_top_wdata,
    input  pix_row_t                                i_top_rdata,
    output logic                                    o_info_we,
    output logic        [          INFO_ADDR_W-1:0] o_info_addr,
    output cu_info_t                                o_info_wdata,
    input  logic        [                      3:0] i_quad_free,
    output logic                                    o_quad_take,
    input  logic                                    i_wout_idle,
    output logic                                    o_wout_start,
    output ctu_tag_t                                o_wout_ctu,
    output logic                                    o_load_left,
    output logic                                    o_corner_valid,
    output pix_t        [                      2:0] o_corner,
    output cu_info_t    [CTU_BLOCKS*CTU_BLOCKS-1:0] o_ctu_info,
    output cu_info_t    [           CTU_BLOCKS-1:0] o_left_info,
    output logic                                    o_final_valid,
    output job_idx_t                                o_final_job,
    output logic        [           CTU_ADDR_W-1:0] o_final_addr,
    output logic                                    o_pending_valid,
    output commit_t                                 o_pending,
    output logic                                    o_pending_more,
    output commit_seq_t                             o_commits_accepted,
    output commit_seq_t                             o_commits_done
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned TAGS = 1 << TAG_W;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WAIT_RECON,
    ST_WAIT_QUAD,
    ST_COPY_READ,
    ST_COPY_WRITE,
    ST_WAIT_WOUT,
    ST_CORNER,
    ST_LUMA,
    ST_CHROMA,
    ST_INFO,
    ST_RELEASE
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] step_nxt;
  commit_t commit_r;
  logic [TAGS-1:0] recon_done_r;
  pix_row_t held_r;
  logic read_pending_r;
  pix_t [2:0] corner_r;
  logic corner_valid_r;
  cu_info_t [CTU_BLOCKS*CTU_BLOCKS-1:0] ctu_info_r;
  cu_info_t [CTU_BLOCKS-1:0] left_info_r;
  logic final_valid_r;
  job_idx_t final_job_r;
  logic [CTU_ADDR_W-1:0] final_addr_r;
  commit_seq_t accepted_r;
  commit_seq_t done_r;

  logic fifo_valid;
  commit_t fifo_commit;
  logic fifo_pop;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic accept;
  logic finish;
  block_coord_t cbx;
  block_coord_t cby;
  cu_info_t new_info;
  logic [CTU_BLOCKS*CTU_BLOCKS-1:0] covered;
  pix_row_t read_word;
  logic [TOP_ADDR_W-1:0] chroma_base;

  // Commit queue
  gve_fifo #(
      .WIDTH($bits(commit_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_commit_valid),
      .o_push_ready(o_commit_ready),
      .i_push_data (i_commit),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (fifo_pop),
      .o_pop_data  (fifo_commit),
      .o_count     (fifo_count)
  );

  assign fifo_pop = (state_r == ST_IDLE) && fifo_valid;
  assign accept = i_commit_valid && o_commit_ready;
  assign finish = (state_r != ST_IDLE) && (state_nxt == ST_IDLE);
  assign cbx = zidx_x(commit_r.zidx);
  assign cby = zidx_y(commit_r.zidx);
  assign chroma_base = step_r[2] ? TOP_ADDR_W'(TOP_CR_BASE) : TOP_ADDR_W'(TOP_CB_BASE);

  // Read data is valid the cycle after the read and held afterwards
  assign read_word = read_pending_r ? i_plane_rdata : held_r;

  // Track which jobs have written all their recon
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      recon_done_r <= '0;
    end else begin
      if (i_job_push) begin
        recon_done_r[i_job_tag] <= 1'b0;
      end
      if (i_done_valid) begin
        recon_done_r[i_done_tag] <= 1'b1;
      end
    end
  end

  // Sequence the commit
  always_comb begin
    state_nxt = state_r;
    step_nxt = step_r;
    o_plane_req = 1'b0;
    o_plane_we = 1'b0;
    o_plane_addr = '0;
    o_plane_wdata = read_word;
    o_top_req = 1'b0;
    o_top_we = 1'b0;
    o_top_addr = '0;
    o_top_wdata = read_word;
    o_info_we = 1'b0;
    o_info_addr = '0;
    o_info_wdata = ctu_info_r[block_zidx(step_r[1:0], 2'd3)];
    o_quad_take = 1'b0;
    o_wout_start = 1'b0;
    o_load_left = 1'b0;

    case (state_r)
      ST_IDLE: begin
        if (fifo_valid) begin
          state_nxt = (fifo_commit.kind == COMMIT_CTU_FINAL) ? ST_WAIT_WOUT : ST_WAIT_RECON;
          step_nxt  = (fifo_commit.part == COMMIT_PART_CHROMA) ? STEP_W'(SLOT_CB_WORD) : '0;
        end
      end

      ST_WAIT_RECON: begin
        if (recon_done_r[commit_r.tag]) begin
          state_nxt = commit_r.from_slot ? ST_WAIT_QUAD : ST_IDLE;
        end
      end

      ST_WAIT_QUAD: begin
        if (i_quad_free[{cby[1], cbx[1]}]) begin
          state_nxt = ST_COPY_READ;
        end
      end

      // Copy the winner's slot word by word
      ST_COPY_READ: begin
        o_plane_req = 1'b1;
        o_plane_addr = slot_word(commit_r.slot, step_r);
        state_nxt = ST_COPY_WRITE;
      end

      ST_COPY_WRITE: begin
        o_plane_req = 1'b1;
        o_plane_we  = 1'b1;
        if (step_r < STEP_W'(SLOT_CB_WORD)) begin
          o_plane_addr = luma_word({cby, 3'b000} + 5'(step_r), cbx);
        end else begin
          o_plane_addr =
              chroma_word(step_r >= STEP_W'(SLOT_CR_WORD), {cby, 1'b0} + 3'(step_r[0]), cbx);
        end
        step_nxt = step_r + 1'b1;
        if (step_r == STEP_W'(SLOT_WORDS - 1) ||
            (commit_r.part == COMMIT_PART_LUMA && step_r == STEP_W'(SLOT_CB_WORD - 1))) begin
          state_nxt = ST_IDLE;
        end else begin
          state_nxt = ST_COPY_READ;
        end
      end

      ST_WAIT_WOUT: begin
        if (i_wout_idle) begin
          state_nxt = ST_CORNER;
        end
      end

      // Save the top-line samples above the right column for the next CTU
      ST_CORNER: begin
        o_top_req = (step_r < STEP_W'(3));
        case (step_r[1:0])
          2'd0: o_top_addr = TOP_ADDR_W'({commit_r.ctu.x, 2'b11});
          2'd1: o_top_addr = TOP_ADDR_W'(TOP_CB_BASE) + TOP_ADDR_W'({commit_r.ctu.x, 1'b1});
          default: o_top_addr = TOP_ADDR_W'(TOP_CR_BASE) + TOP_ADDR_W'({commit_r.ctu.x, 1'b1});
        endcase
        step_nxt = step_r + 1'b1;
        if (step_r == STEP_W'(3)) begin
          state_nxt = ST_LUMA;
          step_nxt  = '0;
        end
      end

      // Move the bottom luma row to the top line
      ST_LUMA: begin
        o_plane_req = (step_r < STEP_W'(CTU_BLOCKS));
        o_plane_addr = luma_word(5'(CTU_ROWS_LUMA - 1), step_r[1:0]);
        o_top_req = (step_r != '0);
        o_top_we = 1'b1;
        o_top_addr = TOP_ADDR_W'({commit_r.ctu.x, 2'b00}) + TOP_ADDR_W'(step_r - 1'b1);
        o_top_wdata = i_plane_rdata;
        step_nxt = step_r + 1'b1;
        if (step_r == STEP_W'(CTU_BLOCKS)) begin
          state_nxt = ST_CHROMA;
          step_nxt  = '0;
        end
      end

      // Join the odd rows of two tiles into one chroma word per step
      ST_CHROMA: begin
        if (step_r[1:0] != 2'd2) begin
          o_plane_req = 1'b1;
          o_plane_addr =
              chroma_word(step_r[2], 3'(CTU_ROWS_CHROMA / 2 - 1), {step_r[3], step_r[0]});
        end else begin
          o_top_req = 1'b1;
          o_top_we = 1'b1;
          o_top_addr = chroma_base + TOP_ADDR_W'({commit_r.ctu.x, step_r[3]});
          o_top_wdata = {i_plane_rdata[7:4], held_r[7:4]};
        end
        step_nxt = (step_r[1:0] == 2'd2) ? step_r + STEP_W'(2) : step_r + 1'b1;
        if (step_r == 4'b1110) begin
          state_nxt = ST_INFO;
          step_nxt  = '0;
        end
      end

      // Move the bottom row information to the top line
      ST_INFO: begin
        o_info_we = 1'b1;
        o_info_addr = {commit_r.ctu.x, step_r[1:0]};
        step_nxt = step_r + 1'b1;
        if (step_r == STEP_W'(CTU_BLOCKS - 1)) begin
          state_nxt = ST_RELEASE;
        end
      end

      default: begin
        o_load_left = 1'b1;
        o_quad_take = 1'b1;
        o_wout_start = 1'b1;
        state_nxt = ST_IDLE;
      end
    endcase

    if (i_flush) begin
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      step_r <= '0;
      read_pending_r <= 1'b0;
      corner_valid_r <= 1'b0;
      final_valid_r <= 1'b0;
      final_job_r <= '0;
      final_addr_r <= '0;
      accepted_r <= '0;
      done_r <= '0;
    end else begin
      state_r <= state_nxt;
      step_r <= step_nxt;
      read_pending_r <= o_plane_req && !o_plane_we;
      corner_valid_r <= (state_r == ST_CORNER) && (step_r == STEP_W'(3));
      if (state_r == ST_RELEASE) begin
        final_valid_r <= !commit_r.ctu.last;
        final_job_r   <= commit_r.ctu.job;
        final_addr_r  <= commit_r.ctu.addr;
      end
      if (accept) begin
        accepted_r <= accepted_r + 1'b1;
      end
      if (finish) begin
        done_r <= done_r + 1'b1;
      end
      if (i_flush) begin
        final_valid_r <= 1'b0;
        accepted_r <= '0;
        done_r <= '0;
      end
    end
  end

  // Hold the commit, the last plane read and the corner samples
  always_ff @(posedge i_clk) begin
    if (fifo_pop) begin
      commit_r <= fifo_commit;
    end
    if (read_pending_r) begin
      held_r <= i_plane_rdata;
    end
    if (state_r == ST_CORNER && step_r != '0) begin
      corner_r[step_r[1:0]-1'b1] <= i_top_rdata[LANES-1];
    end
  end

  // Record the information of every block the CU covers
  assign new_info.depth = 2'd2 - 2'(fifo_commit.size);
  assign new_info.intra = fifo_commit.intra;
  assign new_info.mode = fifo_commit.mode;
  assign new_info.mv = fifo_commit.mv;

  always_comb begin
    for (int block = 0; block < CTU_BLOCKS * CTU_BLOCKS; block++) begin
      case (fifo_commit.size)
        CU_8: covered[block] = (ZIDX_W'(block) == fifo_commit.zidx);
        CU_16: covered[block] = (ZIDX_W'(block) >> 2) == (fifo_commit.zidx >> 2);
        default: covered[block] = 1'b1;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop && fifo_commit.kind == COMMIT_CU && fifo_commit.part != COMMIT_PART_CHROMA) begin
      for (int block = 0; block < CTU_BLOCKS * CTU_BLOCKS; block++) begin
        if (covered[block]) begin
          ctu_info_r[block] <= new_info;
        end
      end
    end
    if (state_r == ST_RELEASE) begin
      for (int row = 0; row < CTU_BLOCKS; row++) begin
        left_info_r[row] <= ctu_info_r[block_zidx(2'd3, 2'(row))];
      end
    end
  end

  assign o_corner_valid = corner_valid_r;
  assign o_corner = corner_r;
  assign o_wout_ctu = commit_r.ctu;
  assign o_ctu_info = ctu_info_r;
  assign o_left_info = left_info_r;
  assign o_final_valid = final_valid_r;
  assign o_final_job = final_job_r;
  assign o_final_addr = final_addr_r;

  // Offer the oldest commit not yet applied. Commits leave the queue in coding
  // order, so this one alone decides whether a read must wait.
  assign o_pending_valid = (state_r != ST_IDLE) || fifo_valid;
  assign o_pending = (state_r != ST_IDLE) ? commit_r : fifo_commit;
  assign o_pending_more = (state_r != ST_IDLE) ? fifo_valid : (fifo_count > 3'd1);

  // Count accepted and applied commits for the recon writer. A commit accepted
  // in the same cycle as a job counts as earlier than the job.
  assign o_commits_accepted = accepted_r + commit_seq_t'(accept);
  assign o_commits_done = done_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_pop && fifo_commit.kind == COMMIT_CU && fifo_commit.from_slot |-> fifo_commit.size == CU_8)
  else $error("gve_nbr_commit: slot copy of a CU larger than 8x8");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid && !o_commit_ready && !i_flush |=> i_flush || (i_commit_valid && $stable(
      i_commit
  )))
  else $error("gve_nbr_commit: commit withdrawn or changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wout_start |-> i_wout_idle)
  else $error("gve_nbr_commit: write-out started while busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= 3'(FIFO_DEPTH))
  else $error("gve_nbr_commit: queue count out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accepted_r - done_r) <= commit_seq_t'(FIFO_DEPTH + 1))
  else $error("gve_nbr_commit: more commits outstanding than the queue holds");

  logic popped_r;
  logic same_ctu;
  logic [ZIDX_W:0] pop_end;
  logic [ZIDX_W:0] last_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      popped_r <= 1'b0;
    end else if (fifo_pop) begin
      popped_r <= 1'b1;
    end
  end

  assign same_ctu = (fifo_commit.ctu.job == commit_r.ctu.job)
      && (fifo_commit.ctu.addr == commit_r.ctu.addr);
  assign pop_end = commit_end(fifo_commit);
  assign last_end = commit_end(commit_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_pop && popped_r && same_ctu && (fifo_commit.kind == COMMIT_CU)
      && (commit_r.kind == COMMIT_CU) |-> pop_end >= last_end)
  else $error("gve_nbr_commit: commits of a CTU out of coding order");
`endif

endmodule
