// Split-tree sequencer: the state machine, the position in the tree, the
// record counts, the bank and region operations and the regeneration
// descriptor

module gve_dec_seq
  import gve_pkg::*;
  import gve_rate_pkg::*;
  import gve_dec_pkg::*;
  import gve_dec_seq_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_flush,
    // CTUs with their source in a slot, and their pre-selected modes
    input  logic                                     i_ctu_valid,
    output logic                                     o_ctu_ready,
    input  ctu_tag_t                                 i_ctu,
    output logic                                     o_src_release,
    input  logic                                     i_presel_valid,
    input  ctu_tag_t                                 i_presel_ctu,
    // Picture size and frame type of the CTU's job
    input  logic         [PIC_DIM_W-1:0]             i_width,
    input  logic         [PIC_DIM_W-1:0]             i_height,
    input  logic                                     i_inter_slice,
    // State and position
    output dec_state_e                               o_state,
    output ctu_tag_t                                 o_ctu,
    output logic         [          1:0]             o_quad,
    output logic         [   ZIDX_W-1:0]             o_zidx,
    output logic         [   ZIDX_W-1:0]             o_next_zidx,
    output logic         [          2:0]             o_quad_cus,
    output logic         [          3:0]             o_quad_blocks,
    output logic                                     o_quad_coded,
    output logic                                     o_coded32,
    output logic         [   ZIDX_W-1:0]             o_last_zidx,
    output logic         [          1:0]             o_cand,
    output logic         [          1:0]             o_inter8,
    output logic         [          1:0]             o_ahead,
    output logic         [          1:0]             o_ahead_out,
    output logic                                     o_parity,
    output logic                                     o_active16,
    output logic         [          2:0]             o_issued16,
    output logic                                     o_active32,
    output logic         [          2:0]             o_issued32,
    // Record counts that gate the rate estimator
    output seq_t                                     o_ctu_seq,
    output seq_t                                     o_quad_seq,
    output seq_t                                     o_cu_seq,
    // Jobs taken, and the readiness of the requests that the sequencer gates
    input  logic         [ REQUESTS-1:0]             i_req_take,
    input  logic                                     i_cand8_last,
    input  logic                                     i_inter8_last,
    input  logic                                     i_cand16_last,
    input  logic                                     i_chroma16_take,
    input  logic                                     i_next_known,
    input  logic         [          1:0]             i_next_count,
    input  logic                                     i_mpm_ready,
    output logic                                     o_ahead8_valid,
    output logic                                     o_first_issued,
    // Bank operations, ahead of every job
    output logic                                     o_op_valid,
    output bank_op_t                                 o_op,
    input  logic                                     i_op_take,
    // Results and decisions
    input  logic                                     i_ahead_back,
    input  logic                                     i_decide8,
    input  logic                                     i_chroma_valid,
    input  logic                                     i_pend_valid,
    input  logic                                     i_quad_ready,
    input  logic                                     i_quad_regen,
    input  logic                                     i_best16_inter,
    input  logic                                     i_ctu_ready,
    input  logic                                     i_ctu_regen,
    input  logic                                     i_best32_inter,
    input  logic                                     i_node_room,
    input  logic                                     i_free_idle,
    input  logic         [    SLOTS-1:0]             i_slot_busy,
    // Early stop of the quadrant, and its jobs still in flight
    input  logic                                     i_quad_stop,
    input  logic                                     i_drop,
    output logic                                     o_quad_close,
    output logic                                     o_ctu_close,
    output logic                                     o_quad_node_free,
    output logic                                     o_ctu_node_free,
    // Records, commits and the syntax FIFO regions
    input  logic                                     i_record_idle,
    output logic                                     o_mark_wait,
    input  logic                                     i_commit_due,
    input  logic                                     i_commit_valid,
    input  logic                                     i_commit_ready,
    output logic                                     o_region_valid,
    output region_op_e                               o_region_op,
    // Regeneration of a 16x16 or 32x32 winner, luma then chroma
    output logic                                     o_regen_start,
    output logic                                     o_regen_quad,
    input  logic                                     i_regen_inter,
    input  logic                                     i_regen_cand,
    input  mv_t                                      i_regen_mv,
    input  mvd_t                                     i_regen_mvd,
    input  intra_mode_t                              i_mode16,
    input  intra_mode_t                              i_mode32,
    input  logic         [          2:0][MODE_W-1:0] i_quad_mpm,
    input  logic         [          2:0][MODE_W-1:0] i_ctu_mpm,
    input  logic         [          1:0]             i_quad_split_inc,
    input  logic         [          1:0]             i_ctu_split_inc,
    input  logic                                     i_regen_chroma_back,
    output logic                                     o_regen_valid,
    output logic                                     o_regen_out,
    output job_request_t                             o_regen,
    // Predictor of the next 8x8 CU for its inter candidates issued ahead
    input  mv_t                                      i_cu_mvp,
    output logic                                     o_mvp_valid,
    output mvp_hand_t                                o_mvp
);

  localparam int unsigned BLOCKS = 16;

  dec_state_e state_r;
  dec_state_e state_nxt;

  // CTU geometry
  ctu_tag_t ctu_r;
  logic [BLOCKS-1:0] in_picture;
  logic [BLOCKS-1:0] in_picture_r;
  logic [3:0] coded16_r;
  logic coded32_r;
  logic [ZIDX_W-1:0] last_z_r;

  always_comb begin
    logic [PIC_DIM_W:0] block_x;
    logic [PIC_DIM_W:0] block_y;
    for (int z = 0; z < BLOCKS; z++) begin
      block_x = (PIC_DIM_W + 1)'({ctu_r.x, 5'd0}) + (PIC_DIM_W + 1)'({zorder_x(ZIDX_W'(z)), 3'd0});
      block_y = (PIC_DIM_W + 1)'({ctu_r.y, 5'd0}) + (PIC_DIM_W + 1)'({zorder_y(ZIDX_W'(z)), 3'd0});
      in_picture[z] = (block_x < (PIC_DIM_W + 1)'(i_width)) &&
          (block_y < (PIC_DIM_W + 1)'(i_height));
    end
  end

  // Position inside the tree
  logic [1:0] quad_r;
  logic [ZIDX_W-1:0] zidx_r;
  logic [1:0] cand_r;
  logic [1:0] inter8_r;
  logic [1:0] ahead_r;
  logic [1:0] ahead_out_r;
  logic parity_r;
  logic mvp_valid_r;
  logic mvp_start_r;
  logic [ZIDX_W-1:0] next_zidx;
  logic more_in_quad;
  logic [2:0] quad_cus;
  logic [2:0] issued16_r;
  logic [2:0] issued32_r;
  logic active16_r;
  logic active32_r;
  logic first_issued_r;
  logic luma16_issued_r;
  logic chroma16_issued_r;

  always_comb begin
    next_zidx = zidx_r;
    more_in_quad = 1'b0;
    for (int i = 3; i >= 1; i--) begin
      if (ZIDX_W'(i) > {2'b00, zidx_r[1:0]} && in_picture_r[{quad_r, 2'(i)}]) begin
        next_zidx = {quad_r, 2'(i)};
        more_in_quad = 1'b1;
      end
    end
    quad_cus = 3'($countones(in_picture_r[{quad_r, 2'b00}+:4]));
  end

  // Syntax FIFO mark of the quadrant, made once the records before it are written
  logic mark_pend_r;

  assign o_mark_wait = mark_pend_r && !i_record_idle;

  // Record counts that gate the rate estimator
  seq_t alloc_seq_r;
  seq_t ctu_seq_r;
  seq_t quad_seq_r;
  seq_t cu_seq_r;

  // Regeneration jobs
  logic regen_valid_r;
  job_request_t regen_r;
  logic regen_out_r;
  logic regen_start;

  // The next CU's inter candidates may go ahead once every luma job of this
  // CU is issued, never past the quadrant. They wait in the rate estimator
  // for this CU's luma replay and the predictor hand-over at its decision.
  // Hold them behind the quadrant's 16x16 luma jobs, and those of the third
  // and fourth CU also behind the 16x16 winner's chroma job, because a
  // cost-only job behind a waiting look-ahead job finds no gap.
  logic ahead_held;

  assign ahead_held = active16_r &&
      (!luma16_issued_r || (next_zidx[1:0] >= 2'd2 && !chroma16_issued_r));
  assign o_ahead8_valid = (state_r == ST_CU_WAIT) && i_inter_slice && more_in_quad &&
      i_next_known && (ahead_r < i_next_count) && !ahead_held;

  // Bank operations
  always_comb begin
    o_op_valid = 1'b0;
    o_op = '{
        kind: BANK_GATE,
        luma: 1'b1,
        chroma: 1'b1,
        seq: alloc_seq_r,
        split_coded: 1'b0,
        split_inc: 2'd0
    };
    case (state_r)
      ST_RESET: begin
        o_op_valid = 1'b1;
        o_op.kind  = BANK_RESET;
      end
      ST_SNAP_CTU: begin
        o_op_valid = 1'b1;
        o_op.kind  = BANK_SNAP_CTU;
      end
      ST_SNAP_QUAD: begin
        o_op_valid = 1'b1;
        o_op.kind  = BANK_SNAP_QUAD;
      end
      ST_QUAD_REGEN: begin
        o_op_valid = 1'b1;
        o_op.kind  = BANK_RESTORE_QUAD;
      end
      ST_CTU_REGEN: begin
        o_op_valid = 1'b1;
        o_op.kind  = BANK_RESTORE_CTU;
      end
      default: ;
    endcase
  end

  // The commit of a regeneration goes out before its chroma cost, so the CTU
  // also waits for that cost before it releases its source. Frees name the
  // CTU in decision, so they leave before it changes.
  logic drained;

  assign drained = i_record_idle && !mark_pend_r && !i_commit_due && !i_commit_valid &&
      !i_chroma_valid && !i_pend_valid && !regen_valid_r && !regen_out_r && i_free_idle &&
      !i_drop;

  // Closes of the quadrant and the CTU, which free an inter node winner that
  // is not regenerated
  assign o_quad_node_free = coded16_r[quad_r] && !i_quad_regen && i_best16_inter;
  assign o_ctu_node_free = !i_ctu_regen && i_best32_inter;
  assign o_quad_close = ((state_r == ST_QUAD_WAIT) && i_quad_ready &&
      (!o_quad_node_free || i_node_room)) || i_quad_stop;
  assign o_ctu_close = (state_r == ST_CTU_WAIT) && coded32_r && i_ctu_ready &&
      (!o_ctu_node_free || i_node_room);

  // Sequencer
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: if (i_ctu_valid && i_presel_valid) state_nxt = ST_START;
      ST_START: state_nxt = ctu_r.first ? ST_RESET : ST_SNAP_CTU;
      ST_RESET: if (i_op_take) state_nxt = ST_SNAP_CTU;
      ST_SNAP_CTU: if (i_op_take) state_nxt = ST_MARK_CTU;
      ST_MARK_CTU: state_nxt = ST_QUAD_START;
      ST_QUAD_START: begin
        if (i_free_idle) state_nxt = in_picture_r[{quad_r, 2'b00}] ? ST_SNAP_QUAD : ST_QUAD_NEXT;
      end
      ST_SNAP_QUAD: if (i_op_take) state_nxt = ST_MARK_QUAD;
      ST_MARK_QUAD: state_nxt = ST_CU_START;
      ST_CU_START: if (i_mpm_ready && !i_commit_due) state_nxt = ST_CU_ISSUE;
      ST_CU_ISSUE: begin
        if ((i_req_take[REQ_CAND_8] && i_cand8_last) || (i_req_take[REQ_INTER_8] && i_inter8_last))
          state_nxt = ST_CU_WAIT;
      end
      ST_CU_WAIT: if (i_decide8) state_nxt = more_in_quad ? ST_CU_START : ST_QUAD_WAIT;
      ST_QUAD_WAIT: if (o_quad_close) state_nxt = i_quad_regen ? ST_QUAD_DRAIN : ST_QUAD_NEXT;
      ST_QUAD_DRAIN: if (drained) state_nxt = ST_QUAD_REGEN;
      ST_QUAD_REGEN: if (i_op_take) state_nxt = ST_QUAD_REGEN_WAIT;
      ST_QUAD_REGEN_WAIT: if (!regen_valid_r && !i_commit_due) state_nxt = ST_QUAD_NEXT;
      ST_QUAD_NEXT: state_nxt = (quad_r == 2'd3) ? ST_CTU_WAIT : ST_QUAD_START;
      ST_CTU_WAIT: begin
        if (!coded32_r) state_nxt = ST_DRAIN;
        else if (o_ctu_close) state_nxt = i_ctu_regen ? ST_CTU_DRAIN : ST_DRAIN;
      end
      ST_CTU_DRAIN: if (drained) state_nxt = ST_CTU_REGEN;
      ST_CTU_REGEN: if (i_op_take) state_nxt = ST_CTU_REGEN_WAIT;
      ST_CTU_REGEN_WAIT: if (!regen_valid_r && !i_commit_due) state_nxt = ST_DRAIN;
      ST_DRAIN: if (drained && i_slot_busy == '0) state_nxt = ST_COMMIT_REGION;
      ST_COMMIT_REGION: state_nxt = ST_COMMIT_CTU;
      ST_COMMIT_CTU: if (i_commit_valid && i_commit_ready) state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase

    // A stopped quadrant goes straight to the regeneration of its 16x16 winner
    if (i_quad_stop) state_nxt = ST_QUAD_DRAIN;
  end

  assign o_ctu_ready = (state_r == ST_IDLE) && i_presel_valid;
  assign regen_start = i_op_take && (state_r == ST_QUAD_REGEN || state_r == ST_CTU_REGEN);

  // Syntax FIFO marks, rollback and commit
  always_comb begin
    o_region_valid = 1'b1;
    case (state_r)
      ST_MARK_CTU: o_region_op = REGION_MARK_CTU;
      ST_MARK_QUAD: o_region_op = REGION_MARK_QUAD;
      ST_QUAD_REGEN: o_region_op = REGION_ROLLBACK_QUAD;
      ST_CTU_REGEN: o_region_op = REGION_ROLLBACK_CTU;
      ST_COMMIT_REGION: o_region_op = REGION_COMMIT;
      default: begin
        o_region_valid = 1'b0;
        o_region_op = REGION_NONE;
      end
    endcase
    if (state_r == ST_QUAD_REGEN || state_r == ST_CTU_REGEN) o_region_valid = regen_start;
    if (state_r == ST_MARK_QUAD || mark_pend_r) begin
      o_region_valid = i_record_idle;
      o_region_op = REGION_MARK_QUAD;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
      ctu_r <= '0;
      in_picture_r <= '0;
      coded16_r <= '0;
      coded32_r <= 1'b0;
      last_z_r <= '0;
      quad_r <= '0;
      zidx_r <= '0;
      cand_r <= '0;
      inter8_r <= '0;
      ahead_r <= '0;
      ahead_out_r <= '0;
      parity_r <= 1'b0;
      mvp_valid_r <= 1'b0;
      mvp_start_r <= 1'b0;
      mark_pend_r <= 1'b0;
      alloc_seq_r <= '0;
      ctu_seq_r <= '0;
      quad_seq_r <= '0;
      cu_seq_r <= '0;
      issued16_r <= '0;
      issued32_r <= '0;
      active16_r <= 1'b0;
      active32_r <= 1'b0;
      first_issued_r <= 1'b0;
      luma16_issued_r <= 1'b0;
      chroma16_issued_r <= 1'b0;
      regen_valid_r <= 1'b0;
      regen_out_r <= 1'b0;
      o_src_release <= 1'b0;
    end else begin
      state_r <= state_nxt;
      o_src_release <= 1'b0;

      if (state_r == ST_IDLE && i_ctu_valid && i_presel_valid) ctu_r <= i_ctu;
      if (state_r == ST_START) begin
        in_picture_r <= in_picture;
        for (int q = 0; q < 4; q++) coded16_r[q] <= &in_picture[q*4+:4];
        coded32_r <= &in_picture;
        for (int z = 0; z < BLOCKS; z++) begin
          if (in_picture[z]) last_z_r <= ZIDX_W'(z);
        end
      end

      // Tree position
      if (state_r == ST_MARK_CTU) begin
        ctu_seq_r <= alloc_seq_r;
        quad_r <= '0;
        active32_r <= coded32_r;
        issued32_r <= '0;
      end
      // The quadrant's mark waits for the records of the quadrant before it,
      // while its first CU is issued and costed; only its decision waits
      if (state_r == ST_MARK_QUAD && !i_record_idle) mark_pend_r <= 1'b1;
      else if (i_record_idle) mark_pend_r <= 1'b0;
      if (state_r == ST_MARK_QUAD) begin
        quad_seq_r <= alloc_seq_r;
        zidx_r <= {quad_r, 2'b00};
        active16_r <= coded16_r[quad_r];
        issued16_r <= '0;
      end

      // Issue milestones of the quadrant
      if (state_r == ST_MARK_QUAD) begin
        first_issued_r <= 1'b0;
        luma16_issued_r <= 1'b0;
        chroma16_issued_r <= 1'b0;
      end else begin
        if (state_r == ST_CU_WAIT) first_issued_r <= 1'b1;
        if (i_req_take[REQ_CAND_16] && i_cand16_last) luma16_issued_r <= 1'b1;
        if (i_chroma16_take) chroma16_issued_r <= 1'b1;
      end
      if (state_r == ST_CU_START && state_nxt == ST_CU_ISSUE) begin
        cu_seq_r <= alloc_seq_r;
        cand_r   <= '0;
        inter8_r <= ahead_r;
        ahead_r  <= '0;
      end
      if (i_req_take[REQ_CAND_8]) cand_r <= cand_r + 2'd1;
      if (i_req_take[REQ_INTER_8] && state_r == ST_CU_ISSUE) inter8_r <= inter8_r + 2'd1;
      if (i_req_take[REQ_INTER_8] && state_r == ST_CU_WAIT) ahead_r <= ahead_r + 2'd1;
      if (i_quad_stop) ahead_r <= '0;
      if (state_r == ST_CU_WAIT && i_decide8 && more_in_quad) zidx_r <= next_zidx;
      if (i_decide8) parity_r <= !parity_r;

      // Inter candidates issued ahead and not yet costed
      ahead_out_r <= ahead_out_r + 2'(i_req_take[REQ_INTER_8] && state_r == ST_CU_WAIT) -
          2'(i_ahead_back);

      // Hand the rate estimator the predictor of the next CU in the cycle after
      // the decision, when the neighbour state holds the decided CU. A hand-over
      // of the CU at each CTU start retires the last one of the CTU before, so a
      // later job of the same CU position never matches a stale predictor.
      mvp_valid_r <= (state_r == ST_START) || (i_decide8 && more_in_quad);
      mvp_start_r <= (state_r == ST_START);
      if (state_r == ST_QUAD_NEXT) begin
        active16_r <= 1'b0;
        quad_r <= quad_r + 2'd1;
      end
      // The 32x32 entry comes last in the packet, so its candidates may still be
      // issued while the CTU waits for their costs
      if (state_r == ST_DRAIN) active32_r <= 1'b0;
      if (i_req_take[REQ_CAND_16]) issued16_r <= issued16_r + 3'd1;
      if (i_req_take[REQ_CAND_32]) issued32_r <= issued32_r + 3'd1;

      // Records in coding order
      if (i_decide8 || regen_start) alloc_seq_r <= alloc_seq_r + 1'b1;

      // Regeneration jobs
      if (regen_start) regen_valid_r <= 1'b1;
      else if (i_req_take[REQ_REGEN] && regen_r.chroma) regen_valid_r <= 1'b0;
      if (i_req_take[REQ_REGEN] && regen_r.chroma) regen_out_r <= 1'b1;
      else if (i_regen_chroma_back) regen_out_r <= 1'b0;

      if (state_r == ST_COMMIT_CTU && i_commit_valid && i_commit_ready) o_src_release <= 1'b1;

    end
  end

  // Regeneration descriptor
  always_ff @(posedge i_clk) begin
    if (regen_start) begin
      regen_r <= '0;
      regen_r.kind <= RESULT_REGEN;
      regen_r.run <= RUN_REGEN;
      regen_r.split_coded <= 1'b1;
      regen_r.inter <= i_regen_inter;
      regen_r.cand <= i_regen_cand;
      regen_r.mv <= i_regen_inter ? i_regen_mv : '0;
      regen_r.mvd <= i_regen_inter ? i_regen_mvd : '0;
      if (state_r == ST_QUAD_REGEN) begin
        regen_r.size <= CU_16;
        regen_r.zidx <= {quad_r, 2'b00};
        regen_r.mode <= i_mode16;
        regen_r.mpm <= mpm_code(i_quad_mpm, i_mode16);
        regen_r.bank <= BANK_QUAD;
        regen_r.seq <= quad_seq_r;
        regen_r.split_inc <= i_quad_split_inc;
      end else begin
        regen_r.size <= CU_32;
        regen_r.mode <= i_mode32;
        regen_r.mpm <= mpm_code(i_ctu_mpm, i_mode32);
        regen_r.bank <= BANK_CTU;
        regen_r.seq <= ctu_seq_r;
        regen_r.split_inc <= i_ctu_split_inc;
      end
    end
    if (i_req_take[REQ_REGEN]) begin
      regen_r.chroma <= 1'b1;
      regen_r.index <= 2'd1;
      regen_r.split_coded <= 1'b0;
    end
  end

  // Outputs
  assign o_state = state_r;
  assign o_ctu = ctu_r;
  assign o_quad = quad_r;
  assign o_zidx = zidx_r;
  assign o_next_zidx = next_zidx;
  assign o_quad_cus = quad_cus;
  assign o_quad_blocks = in_picture_r[{quad_r, 2'b00}+:4];
  assign o_quad_coded = coded16_r[quad_r];
  assign o_coded32 = coded32_r;
  assign o_last_zidx = last_z_r;
  assign o_cand = cand_r;
  assign o_inter8 = inter8_r;
  assign o_ahead = ahead_r;
  assign o_ahead_out = ahead_out_r;
  assign o_parity = parity_r;
  assign o_active16 = active16_r;
  assign o_issued16 = issued16_r;
  assign o_active32 = active32_r;
  assign o_issued32 = issued32_r;
  assign o_first_issued = first_issued_r;
  assign o_ctu_seq = ctu_seq_r;
  assign o_quad_seq = quad_seq_r;
  assign o_cu_seq = cu_seq_r;
  assign o_regen_start = regen_start;
  assign o_regen_quad = (state_r == ST_QUAD_REGEN);
  assign o_regen_valid = regen_valid_r;
  assign o_regen_out = regen_out_r;
  assign o_regen = regen_r;

  // Only the address and job of the pre-selected CTU are checked
  logic unused_presel;
  assign unused_presel = ^i_presel_ctu;

  // Predictor hand-over
  assign o_mvp_valid = mvp_valid_r;
  assign o_mvp = mvp_start_r ?
      '{ctu: ctu_r, zidx: '0, mvp: '0} :
      '{ctu: ctu_r, zidx: zidx_r, mvp: i_cu_mvp};

  // Assertions
`ifndef SYNTHESIS
  a_mark_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      mark_pend_r |-> !(state_r inside {ST_MARK_CTU, ST_QUAD_REGEN, ST_CTU_REGEN, ST_COMMIT_REGION,
      ST_MARK_QUAD}))
  else $error("quadrant mark pending at another region operation");

  a_presel_ctu :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r == ST_START |-> i_presel_ctu.addr == ctu_r.addr && i_presel_ctu.job == ctu_r.job)
  else $error("pre-selection of another CTU");

  a_decide_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_decide8 |-> state_r == ST_CU_WAIT)
  else $error("8x8 decision outside its wait");

  a_luma_after_chroma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_req_take[REQ_CAND_8] || i_req_take[REQ_INTER_8] |-> !i_commit_due)
  else $error("8x8 luma job issued before the chroma job of the CU before it");

  a_ahead_in_quad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_req_take[REQ_INTER_8] && state_r == ST_CU_WAIT |-> more_in_quad &&
      next_zidx[ZIDX_W-1:2] == quad_r && i_next_known && i_inter_slice)
  else $error("inter candidate issued ahead past the quadrant or before its entry");

  a_cost_only_not_behind_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_req_take[REQ_CAND_16] || i_req_take[REQ_CAND_32] |-> ahead_out_r == 2'd0)
  else $error("cost-only job issued behind an inter candidate issued ahead");

  a_stop_no_node_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_quad_stop |-> i_quad_regen && !o_quad_node_free)
  else $error("stopped quadrant does not regenerate its 16x16 winner");

  a_ahead_after_luma16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_req_take[REQ_INTER_8] && state_r == ST_CU_WAIT && active16_r |-> luma16_issued_r &&
      (next_zidx[1:0] < 2'd2 || chroma16_issued_r))
  else $error("look-ahead job issued before the 16x16 jobs of its quadrant");

  a_ahead_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ahead_out_r <= 2'd2 && (state_r != ST_MARK_QUAD || ahead_r == 2'd0))
  else $error("inter candidates issued ahead miscounted");
`endif

endmodule
