// Split-tree decision sequencer

module gve_dec_tree
  import gve_pkg::*;
  import gve_job_pkg::job_desc_t;
  import gve_job_pkg::FRAME_P;
  import gve_rate_pkg::*;
  import gve_dec_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  job_desc_t                 i_job_table         [8],
    // CTUs with their source in a slot, and their pre-selected modes
    input  logic                      i_ctu_valid,
    output logic                      o_ctu_ready,
    input  ctu_tag_t                  i_ctu,
    output logic                      o_src_release,
    input  logic                      i_presel_valid,
    output logic                      o_presel_ready,
    input  presel_t                   i_presel,
    // RDO job broadcast and its gate
    output logic                      o_job_push,
    output rdo_job_t                  o_job,
    input  logic                      i_job_ready,
    output logic                      o_bank_valid,
    output bank_op_t                  o_bank_op,
    input  logic                      i_bank_ready,
    // Issued jobs to the level slots
    output logic                      o_info_valid,
    input  logic                      i_info_ready,
    output job_info_t                 o_info,
    output tag_t                      o_info_tag,
    output logic                      o_clear_valid,
    output logic                      o_clear_chroma,
    output logic         [SLOT_W-1:0] o_clear_slot,
    // Results in issue order
    input  logic                      i_dist_valid,
    output logic                      o_dist_ready,
    input  dist_result_t              i_dist,
    input  logic                      i_rate_valid,
    output logic                      o_rate_ready,
    input  rate_result_t              i_rate,
    // Neighbour store
    output logic                      o_query_valid,
    input  logic                      i_query_ready,
    output nbr_query_t                o_query,
    input  logic                      i_info_nbr_valid,
    output logic                      o_info_nbr_ready,
    input  nbr_info_t                 i_info_nbr,
    output logic                      o_commit_valid,
    input  logic                      i_commit_ready,
    output commit_t                   o_commit,
    // Record writer and syntax FIFO
    output logic                      o_record_valid,
    input  logic                      i_record_ready,
    output record_cmd_t               o_record,
    input  logic                      i_record_done,
    input  logic                      i_record_done_chroma,
    input  logic         [SLOT_W-1:0] i_record_done_slot,
    input  logic                      i_record_idle,
    output logic                      o_region_valid,
    output region_op_e                o_region_op,
    // Inter candidates from fetch, their frees and the 32x32 luma winner
    input  logic                      i_cu_cand_valid,
    output logic                      o_cu_cand_ready,
    input  cu_cand_t                  i_cu_cand,
    output logic                      o_cand_free_valid,
    output cand_free_t                o_cand_free,
    input  logic                      i_cand_free_ready,
    output logic                      o_cand_winner_valid,
    output cand_winner_t              o_cand_winner,
    // Predictor of the next 8x8 CU for its inter candidates issued ahead
    output logic                      o_mvp_valid,
    output mvp_hand_t                 o_mvp
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_START,
    ST_RESET,
    ST_SNAP_CTU,
    ST_MARK_CTU,
    ST_QUAD_START,
    ST_SNAP_QUAD,
    ST_MARK_QUAD,
    ST_CU_START,
    ST_CU_ISSUE,
    ST_CU_WAIT,
    ST_QUAD_WAIT,
    ST_QUAD_DRAIN,
    ST_QUAD_REGEN,
    ST_QUAD_REGEN_WAIT,
    ST_QUAD_NEXT,
    ST_CTU_WAIT,
    ST_CTU_DRAIN,
    ST_CTU_REGEN,
    ST_CTU_REGEN_WAIT,
    ST_DRAIN,
    ST_COMMIT_REGION,
    ST_COMMIT_CTU
  } state_e;

  localparam int unsigned BLOCKS = 16;
  localparam int unsigned REQUESTS = 6;
  localparam int unsigned REQ_CHROMA = 0;
  localparam int unsigned REQ_REGEN = 1;
  localparam int unsigned REQ_CAND_8 = 2;
  // Inter candidates of the current CU after its intra modes, or of the next
  // CU while the current one waits for its decision
  localparam int unsigned REQ_INTER_8 = 3;
  localparam int unsigned REQ_CAND_16 = 4;
  localparam int unsigned REQ_CAND_32 = 5;

  state_e state_r;
  state_e state_nxt;

  // CTU geometry
  ctu_tag_t ctu_r;
  job_desc_t job;
  logic inter_slice;
  logic [BLOCKS-1:0] in_picture;
  logic [BLOCKS-1:0] in_picture_r;
  logic [3:0] coded16_r;
  logic coded32_r;
  logic [ZIDX_W-1:0] last_z_r;

  assign job = i_job_table[ctu_r.job];
  assign inter_slice = (job.frame_type == FRAME_P);

  always_comb begin
    logic [PIC_DIM_W:0] block_x;
    logic [PIC_DIM_W:0] block_y;
    for (int z = 0; z < BLOCKS; z++) begin
      block_x = (PIC_DIM_W + 1)'({ctu_r.x, 5'd0}) + (PIC_DIM_W + 1)'({zorder_x(ZIDX_W'(z)), 3'd0});
      block_y = (PIC_DIM_W + 1)'({ctu_r.y, 5'd0}) + (PIC_DIM_W + 1)'({zorder_y(ZIDX_W'(z)), 3'd0});
      in_picture[z] = (block_x < (PIC_DIM_W + 1)'(job.width)) &&
          (block_y < (PIC_DIM_W + 1)'(job.height));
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
  logic mark_wait;

  assign mark_wait = mark_pend_r && !i_record_idle;

  // Record counts that gate the rate estimator
  seq_t alloc_seq_r;
  seq_t ctu_seq_r;
  seq_t quad_seq_r;
  seq_t cu_seq_r;

  // Neighbours and most probable modes
  logic mpm_start;
  logic mpm_ready;
  logic set_valid;
  cu_size_e set_size;
  logic [ZIDX_W-1:0] set_zidx;
  logic set_intra;
  intra_mode_t set_mode;
  mv_t set_mv;
  mv_t cu_mvp;
  mv_t quad_mvp;
  mv_t ctu_mvp;
  logic [2:0][MODE_W-1:0] cu_mpm;
  logic [2:0][MODE_W-1:0] quad_mpm;
  logic [2:0][MODE_W-1:0] ctu_mpm;
  logic [1:0] quad_split_inc;
  logic [1:0] ctu_split_inc;

  assign mpm_start = (state_r == ST_START);

  gve_dec_mpm u_mpm (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_start         (mpm_start),
      .i_ctu           (ctu_r),
      .o_ready         (mpm_ready),
      .o_query_valid   (o_query_valid),
      .i_query_ready   (i_query_ready),
      .o_query         (o_query),
      .i_info_valid    (i_info_nbr_valid),
      .o_info_ready    (o_info_nbr_ready),
      .i_info          (i_info_nbr),
      .i_set_valid     (set_valid),
      .i_set_size      (set_size),
      .i_set_zidx      (set_zidx),
      .i_set_intra     (set_intra),
      .i_set_mode      (set_mode),
      .i_set_mv        (set_mv),
      .i_cu_zidx       (zidx_r),
      .i_quad          (quad_r),
      .o_cu_mpm        (cu_mpm),
      .o_quad_mpm      (quad_mpm),
      .o_ctu_mpm       (ctu_mpm),
      .o_cu_mvp        (cu_mvp),
      .o_quad_mvp      (quad_mvp),
      .o_ctu_mvp       (ctu_mvp),
      .o_quad_split_inc(quad_split_inc),
      .o_ctu_split_inc (ctu_split_inc)
  );

  // Winners and the split comparison
  logic decide8;
  logic take_chroma8;
  logic take_regen_chroma;
  logic [2:0] winner_index;
  logic winner_cbf;
  logic cost_cbf;
  logic cost_cbf_cr;
  logic pend_valid;
  logic [1:0] best16_index;
  logic best16_cbf;
  logic [1:0] chroma16_cbf;
  logic [1:0] best32_index;
  logic best32_cbf;
  logic [1:0] chroma32_cbf;
  logic quad_ready;
  logic quad_regen;
  logic ctu_ready;
  logic ctu_regen;
  logic result_valid;
  logic result_pop;
  result_tag_t result;
  logic [2:0][SLOT_W-1:0] cand_slot_r;
  tag_t [2:0] cand_tag_r;
  logic [1:0][1:0][SLOT_W-1:0] inter_slot_r;
  tag_t [1:0][1:0] inter_tag_r;
  logic loser8_valid;
  logic [2:0] loser8_index;
  logic [2:0] issued16_r;
  logic [2:0] issued32_r;
  logic active16_r;
  logic active32_r;

  // Commits to the neighbour store
  logic commit_valid;
  logic commit_due;
  logic [SLOTS-1:0] winner_release;

  // Result events
  logic regen_record;
  intra_mode_t mode8;
  intra_mode_t mode16;
  intra_mode_t mode32;

  assign mode8  = i_presel.modes_8[zidx_r][winner_index[1:0]];
  assign mode16 = i_presel.modes_16[quad_r][best16_index[0]];
  assign mode32 = i_presel.modes_32[best32_index[0]];

  // Inter candidates of the CTU; an I slice has none
  cand_set_t cu_cands;
  cand_set_t next_cands;
  cand_set_t quad_cands;
  cand_set_t ctu_cands;
  logic cu_known;
  logic [1:0] cu_count;
  logic quad_known;
  logic [1:0] quad_count;
  logic ctu_known;
  logic [1:0] ctu_count;
  logic lose_valid;
  free_req_t lose;
  logic lose_room;
  logic win_valid;
  free_req_t win;
  logic win_room;
  logic node_valid;
  free_req_t node;
  logic node_room;
  logic free_idle;
  logic decide16;
  logic decide32;
  logic quad_node_free;
  logic ctu_node_free;
  logic quad_close;
  logic ctu_close;

  gve_dec_cand u_cand (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (i_flush),
      .i_ctu              (ctu_r),
      .i_start            (state_r == ST_START),
      .i_active           (state_r != ST_IDLE && state_r != ST_START),
      .i_cu_cand_valid    (i_cu_cand_valid),
      .o_cu_cand_ready    (o_cu_cand_ready),
      .i_cu_cand          (i_cu_cand),
      .i_cu_zidx          (zidx_r),
      .i_next_zidx        (next_zidx),
      .i_quad             (quad_r),
      .o_cu               (cu_cands),
      .o_next             (next_cands),
      .o_quad             (quad_cands),
      .o_ctu              (ctu_cands),
      .i_lose_valid       (lose_valid),
      .i_lose             (lose),
      .o_lose_room        (lose_room),
      .i_win_valid        (win_valid),
      .i_win              (win),
      .o_win_room         (win_room),
      .i_node_valid       (node_valid),
      .i_node             (node),
      .o_node_room        (node_room),
      .o_free_idle        (free_idle),
      .o_cand_free_valid  (o_cand_free_valid),
      .o_cand_free        (o_cand_free),
      .i_cand_free_ready  (i_cand_free_ready),
      .i_winner_valid     (decide32 && inter_slice),
      .i_winner_inter     (winner_index[2]),
      .i_winner_cand      (winner_index[0]),
      .o_cand_winner_valid(o_cand_winner_valid),
      .o_cand_winner      (o_cand_winner)
  );

  assign cu_known   = !inter_slice || cu_cands.known;
  assign cu_count   = inter_slice ? cu_cands.count : 2'd0;
  assign quad_known = !inter_slice || quad_cands.known;
  assign quad_count = inter_slice ? quad_cands.count : 2'd0;
  assign ctu_known  = !inter_slice || ctu_cands.known;
  assign ctu_count  = inter_slice ? ctu_cands.count : 2'd0;

  function automatic logic [CAND_MAX-1:0] count_mask(input logic [1:0] count);
    return {count == 2'd2, count != 2'd0};
  endfunction

  function automatic logic [CAND_MAX-1:0] cand_bit(input logic inter, input logic cand);
    return inter ? {cand, !cand} : 2'b00;
  endfunction

  // Winner of the 8x8 CU at its decision
  logic winner8_inter;
  mv_t winner8_mv;
  mvd_t winner8_mvd;
  logic [SLOT_W-1:0] winner8_slot;
  tag_t winner8_tag;

  assign winner8_inter = winner_index[2];
  assign winner8_mv = cu_cands.mv[winner_index[0]];
  assign winner8_mvd = mvd_of(winner8_mv, cu_mvp);
  assign winner8_slot = winner8_inter ? inter_slot_r[parity_r][winner_index[0]] :
      cand_slot_r[winner_index[1:0]];
  assign winner8_tag = winner8_inter ? inter_tag_r[parity_r][winner_index[0]] :
      cand_tag_r[winner_index[1:0]];

  // Winners of the quadrant and the CTU at their regeneration
  logic regen_inter;
  logic regen_cand;
  mv_t  regen_mv;
  mvd_t regen_mvd;

  always_comb begin
    if (state_r == ST_QUAD_REGEN) begin
      regen_inter = best16_index[1];
      regen_cand  = best16_index[0];
      regen_mv    = quad_cands.mv[best16_index[0]];
      regen_mvd   = mvd_of(regen_mv, quad_mvp);
    end else begin
      regen_inter = best32_index[1];
      regen_cand  = best32_index[0];
      regen_mv    = ctu_cands.mv[best32_index[0]];
      regen_mvd   = mvd_of(regen_mv, ctu_mvp);
    end
  end

  // Chroma of decided CUs, in the order of their decisions
  logic chroma_valid;
  logic chroma_pop;
  job_request_t chroma_head;

  // Regeneration of a 16x16 or 32x32 winner, luma then chroma
  logic regen_valid_r;
  job_request_t regen_r;
  logic regen_start;
  logic regen_out_r;


  // Job requests
  logic op_valid;
  bank_op_t op;
  logic op_take;
  logic [REQUESTS-1:0] req_valid;
  job_request_t req[REQUESTS];
  logic [REQUESTS-1:0] req_take;
  tag_t take_tag;
  logic [SLOT_W-1:0] take_slot;
  logic [SLOTS-1:0] slot_release;
  logic [SLOTS-1:0] chroma_release;
  logic [SLOTS-1:0] slot_busy;
  logic ahead8_valid;

  // The next CU's inter candidates may go ahead once every luma job of this
  // CU is issued, never past the quadrant. They wait in the rate estimator
  // for this CU's luma replay and the predictor hand-over at its decision.
  assign ahead8_valid = (state_r == ST_CU_WAIT) && inter_slice && more_in_quad &&
      next_cands.known && (ahead_r < next_cands.count);

  always_comb begin
    op_valid = 1'b0;
    op = '{
        kind: BANK_GATE,
        luma: 1'b1,
        chroma: 1'b1,
        seq: alloc_seq_r,
        split_coded: 1'b0,
        split_inc: 2'd0
    };
    case (state_r)
      ST_RESET: begin
        op_valid = 1'b1;
        op.kind  = BANK_RESET;
      end
      ST_SNAP_CTU: begin
        op_valid = 1'b1;
        op.kind  = BANK_SNAP_CTU;
      end
      ST_SNAP_QUAD: begin
        op_valid = 1'b1;
        op.kind  = BANK_SNAP_QUAD;
      end
      ST_QUAD_REGEN: begin
        op_valid = 1'b1;
        op.kind  = BANK_RESTORE_QUAD;
      end
      ST_CTU_REGEN: begin
        op_valid = 1'b1;
        op.kind  = BANK_RESTORE_CTU;
      end
      default: ;
    endcase
  end

  gve_dec_request #(
      .REQUESTS(REQUESTS)
  ) u_request (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_cu_issue      (state_r == ST_CU_ISSUE),
      .i_cu_wait       (state_r == ST_CU_WAIT),
      .i_ctu_wait      (state_r == ST_CTU_WAIT),
      .i_inter_slice   (inter_slice),
      .i_mpm_ready     (mpm_ready),
      .i_chroma_valid  (chroma_valid),
      .i_chroma        (chroma_head),
      .i_free_idle     (free_idle),
      .i_regen_valid   (regen_valid_r),
      .i_regen         (regen_r),
      .i_win_room      (win_room),
      .i_zidx          (zidx_r),
      .i_next_zidx     (next_zidx),
      .i_cand          (cand_r),
      .i_inter8        (inter8_r),
      .i_ahead         (ahead_r),
      .i_ahead_valid   (ahead8_valid),
      .i_ahead_out     (ahead_out_r),
      .i_modes8        (i_presel.modes_8[zidx_r]),
      .i_cu_mpm        (cu_mpm),
      .i_cu_mvp        (cu_mvp),
      .i_cu_cands      (cu_cands),
      .i_next_cands    (next_cands),
      .i_cu_known      (cu_known),
      .i_cu_count      (cu_count),
      .i_cu_seq        (cu_seq_r),
      .i_quad          (quad_r),
      .i_active16      (active16_r),
      .i_issued16      (issued16_r),
      .i_quad_known    (quad_known),
      .i_quad_count    (quad_count),
      .i_quad_cands    (quad_cands),
      .i_modes16       (i_presel.modes_16[quad_r]),
      .i_quad_mpm      (quad_mpm),
      .i_quad_mvp      (quad_mvp),
      .i_quad_seq      (quad_seq_r),
      .i_quad_split_inc(quad_split_inc),
      .i_active32      (active32_r),
      .i_issued32      (issued32_r),
      .i_ctu_known     (ctu_known),
      .i_ctu_count     (ctu_count),
      .i_ctu_cands     (ctu_cands),
      .i_modes32       (i_presel.modes_32),
      .i_ctu_mpm       (ctu_mpm),
      .i_ctu_mvp       (ctu_mvp),
      .i_ctu_seq       (ctu_seq_r),
      .i_ctu_split_inc (ctu_split_inc),
      .o_req_valid     (req_valid),
      .o_req           (req)
  );

  assign chroma_pop = req_take[REQ_CHROMA];

  gve_dec_issue #(
      .REQUESTS(REQUESTS)
  ) u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_ctu           (ctu_r),
      .i_qp            (job.qp),
      .i_inter_slice   (job.frame_type == FRAME_P),
      .i_op_valid      (op_valid),
      .i_op            (op),
      .o_op_take       (op_take),
      .i_req_valid     (req_valid),
      .i_req           (req),
      .o_req_take      (req_take),
      .o_take_tag      (take_tag),
      .o_take_slot     (take_slot),
      .i_slot_release  (slot_release),
      .i_chroma_release(chroma_release),
      .o_slot_busy     (slot_busy),
      .o_job_push      (o_job_push),
      .o_job           (o_job),
      .i_job_ready     (i_job_ready),
      .o_bank_valid    (o_bank_valid),
      .o_bank_op       (o_bank_op),
      .i_bank_ready    (i_bank_ready),
      .o_info_valid    (o_info_valid),
      .i_info_ready    (i_info_ready),
      .o_info          (o_info),
      .o_info_tag      (o_info_tag),
      .o_clear_valid   (o_clear_valid),
      .o_clear_chroma  (o_clear_chroma),
      .o_clear_slot    (o_clear_slot),
      .o_result_valid  (result_valid),
      .i_result_pop    (result_pop),
      .o_result        (result)
  );

  // Winners and totals
  logic drained;

  gve_dec_choice u_choice (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_qp          (job.qp),
      .i_dist_valid  (i_dist_valid),
      .o_dist_ready  (o_dist_ready),
      .i_dist        (i_dist),
      .i_rate_valid  (i_rate_valid),
      .o_rate_ready  (o_rate_ready),
      .i_rate        (i_rate),
      .i_result_valid(result_valid),
      .i_result      (result),
      .o_result_pop  (result_pop),
      .i_record_room (i_record_ready && !regen_record),
      .i_regen_room  (!commit_valid),
      .i_decide_room (!mark_wait),
      .i_free_room   (lose_room),
      .i_quad_start  (state_r == ST_MARK_QUAD),
      .i_ctu_start   (state_r == ST_MARK_CTU),
      .i_quad_coded  (coded16_r[quad_r]),
      .i_quad_cus    (quad_cus),
      .i_quad_close  (quad_close),
      .o_decide8     (decide8),
      .o_chroma8     (take_chroma8),
      .o_regen_chroma(take_regen_chroma),
      .o_winner_index(winner_index),
      .o_winner_cbf  (winner_cbf),
      .o_cbf         (cost_cbf),
      .o_cbf_cr      (cost_cbf_cr),
      .o_pend_valid  (pend_valid),
      .o_loser8_valid(loser8_valid),
      .o_loser8_index(loser8_index),
      .o_best16_index(best16_index),
      .o_best16_cbf  (best16_cbf),
      .o_chroma16_cbf(chroma16_cbf),
      .o_best32_index(best32_index),
      .o_best32_cbf  (best32_cbf),
      .o_chroma32_cbf(chroma32_cbf),
      .i_zidx        (zidx_r),
      .i_quad        (quad_r),
      .i_modes8      (i_presel.modes_8[zidx_r]),
      .i_modes16     (i_presel.modes_16[quad_r]),
      .i_modes32     (i_presel.modes_32),
      .i_cand_slot   (cand_slot_r),
      .i_inter_slot  (inter_slot_r[parity_r]),
      .i_cu_seq      (cu_seq_r),
      .i_quad_seq    (quad_seq_r),
      .i_ctu_seq     (ctu_seq_r),
      .o_chroma_valid(chroma_valid),
      .i_chroma_pop  (chroma_pop),
      .o_chroma      (chroma_head),
      .o_quad_ready  (quad_ready),
      .o_quad_regen  (quad_regen),
      .o_ctu_ready   (ctu_ready),
      .o_ctu_regen   (ctu_regen)
  );

  // The commit of a regeneration goes out before its chroma cost, so the CTU
  // also waits for that cost before it releases its source. Frees name the
  // CTU in decision, so they leave before it changes.
  assign drained = i_record_idle && !mark_pend_r && !commit_due && !commit_valid && !chroma_valid &&
      !pend_valid && !regen_valid_r && !regen_out_r && free_idle;

  // Decisions of the 16x16 and 32x32 CUs, and frees of inter candidates
  assign decide16 = result_pop && result.kind == RESULT_LUMA_16 && result.last;
  assign decide32 = result_pop && result.kind == RESULT_LUMA_32 && result.last;
  assign quad_node_free = coded16_r[quad_r] && !quad_regen && best16_index[1];
  assign ctu_node_free = !ctu_regen && best32_index[1];
  assign quad_close = (state_r == ST_QUAD_WAIT) && quad_ready && (!quad_node_free || node_room);
  assign ctu_close = (state_r == ST_CTU_WAIT) && coded32_r && ctu_ready &&
      (!ctu_node_free || node_room);

  always_comb begin
    lose = '{size: CU_8, zidx: zidx_r, cands: count_mask(cu_count)};
    if (decide16) lose = '{size: CU_16, zidx: {quad_r, 2'b00}, cands: count_mask(quad_count)};
    if (decide32) lose = '{size: CU_32, zidx: '0, cands: count_mask(ctu_count)};
    lose.cands = lose.cands & ~cand_bit(winner_index[2], winner_index[0]);
    lose_valid = (decide8 || decide16 || decide32) && (lose.cands != '0);

    win = '{size: CU_8, zidx: chroma_head.zidx, cands: cand_bit(1'b1, chroma_head.cand)};
    win_valid = req_take[REQ_CHROMA] && chroma_head.kind == RESULT_CHROMA_8 && chroma_head.inter;
    if (req_take[REQ_REGEN] && regen_r.chroma && regen_r.inter) begin
      win = '{size: regen_r.size, zidx: regen_r.zidx, cands: cand_bit(1'b1, regen_r.cand)};
      win_valid = 1'b1;
    end

    node = '{size: CU_16, zidx: {quad_r, 2'b00}, cands: cand_bit(1'b1, best16_index[0])};
    node_valid = quad_close && quad_node_free;
    if (ctu_close && ctu_node_free) begin
      node = '{size: CU_32, zidx: '0, cands: cand_bit(1'b1, best32_index[0])};
      node_valid = 1'b1;
    end
  end

  // Sequencer
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: if (i_ctu_valid && i_presel_valid) state_nxt = ST_START;
      ST_START: state_nxt = ctu_r.first ? ST_RESET : ST_SNAP_CTU;
      ST_RESET: if (op_take) state_nxt = ST_SNAP_CTU;
      ST_SNAP_CTU: if (op_take) state_nxt = ST_MARK_CTU;
      ST_MARK_CTU: state_nxt = ST_QUAD_START;
      ST_QUAD_START: begin
        if (free_idle) state_nxt = in_picture_r[{quad_r, 2'b00}] ? ST_SNAP_QUAD : ST_QUAD_NEXT;
      end
      ST_SNAP_QUAD: if (op_take) state_nxt = ST_MARK_QUAD;
      ST_MARK_QUAD: state_nxt = ST_CU_START;
      ST_CU_START: if (mpm_ready && !commit_due) state_nxt = ST_CU_ISSUE;
      ST_CU_ISSUE: begin
        if ((req_take[REQ_CAND_8] && req[REQ_CAND_8].last) ||
            (req_take[REQ_INTER_8] && req[REQ_INTER_8].last))
          state_nxt = ST_CU_WAIT;
      end
      ST_CU_WAIT: if (decide8) state_nxt = more_in_quad ? ST_CU_START : ST_QUAD_WAIT;
      ST_QUAD_WAIT: if (quad_close) state_nxt = quad_regen ? ST_QUAD_DRAIN : ST_QUAD_NEXT;
      ST_QUAD_DRAIN: if (drained) state_nxt = ST_QUAD_REGEN;
      ST_QUAD_REGEN: if (op_take) state_nxt = ST_QUAD_REGEN_WAIT;
      ST_QUAD_REGEN_WAIT: if (!regen_valid_r && !commit_due) state_nxt = ST_QUAD_NEXT;
      ST_QUAD_NEXT: state_nxt = (quad_r == 2'd3) ? ST_CTU_WAIT : ST_QUAD_START;
      ST_CTU_WAIT: begin
        if (!coded32_r) state_nxt = ST_DRAIN;
        else if (ctu_close) state_nxt = ctu_regen ? ST_CTU_DRAIN : ST_DRAIN;
      end
      ST_CTU_DRAIN: if (drained) state_nxt = ST_CTU_REGEN;
      ST_CTU_REGEN: if (op_take) state_nxt = ST_CTU_REGEN_WAIT;
      ST_CTU_REGEN_WAIT: if (!regen_valid_r && !commit_due) state_nxt = ST_DRAIN;
      ST_DRAIN: if (drained && slot_busy == '0) state_nxt = ST_COMMIT_REGION;
      ST_COMMIT_REGION: state_nxt = ST_COMMIT_CTU;
      ST_COMMIT_CTU: if (commit_valid && i_commit_ready) state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
  end

  assign o_ctu_ready = (state_r == ST_IDLE) && i_presel_valid;
  assign regen_start = op_take && (state_r == ST_QUAD_REGEN || state_r == ST_CTU_REGEN);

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

  // Records and commits
  assign regen_record = regen_start;

  gve_dec_commit u_commit (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_flush             (i_flush),
      .i_ctu               (ctu_r),
      .i_inter_slice       (job.frame_type == FRAME_P),
      .i_zidx              (zidx_r),
      .i_quad              (quad_r),
      .i_coded32           (coded32_r),
      .i_quad_coded        (coded16_r[quad_r]),
      .i_last_zidx         (last_z_r),
      .i_ctu_split_inc     (ctu_split_inc),
      .i_quad_split_inc    (quad_split_inc),
      .i_decide8           (decide8),
      .i_winner_slot       (winner8_slot),
      .i_winner_tag        (winner8_tag),
      .i_winner_cbf        (winner_cbf),
      .i_winner_inter      (winner8_inter),
      .i_winner_mv         (winner8_mv),
      .i_winner_mvd        (winner8_mvd),
      .i_mode8             (mode8),
      .i_cu_mpm            (cu_mpm),
      .i_chroma8_issue     (req_take[REQ_CHROMA] && chroma_head.kind == RESULT_CHROMA_8),
      .i_issue_tag         (take_tag),
      .i_chroma8           (take_chroma8),
      .i_cbf               (cost_cbf),
      .i_cbf_cr            (cost_cbf_cr),
      .i_regen_start       (regen_start),
      .i_regen_quad        (state_r == ST_QUAD_REGEN),
      .i_regen_inter       (regen_inter),
      .i_regen_mv          (regen_mv),
      .i_regen_mvd         (regen_mvd),
      .i_mode16            (mode16),
      .i_mode32            (mode32),
      .i_quad_mpm          (quad_mpm),
      .i_ctu_mpm           (ctu_mpm),
      .i_best16_cbf        (best16_cbf),
      .i_chroma16_cbf      (chroma16_cbf),
      .i_best32_cbf        (best32_cbf),
      .i_chroma32_cbf      (chroma32_cbf),
      .i_regen_chroma_issue(req_take[REQ_REGEN] && regen_r.chroma),
      .i_final             (state_r == ST_COMMIT_REGION),
      .o_record_valid      (o_record_valid),
      .o_record            (o_record),
      .i_record_done       (i_record_done),
      .i_record_done_chroma(i_record_done_chroma),
      .i_record_done_slot  (i_record_done_slot),
      .o_commit_valid      (commit_valid),
      .i_commit_ready      (i_commit_ready),
      .o_commit            (o_commit),
      .o_commit_due        (commit_due),
      .o_slot_release      (winner_release),
      .o_chroma_release    (chroma_release)
  );

  // Neighbour state of decided CUs
  always_comb begin
    set_valid = decide8;
    set_size  = CU_8;
    set_zidx  = zidx_r;
    set_intra = !winner8_inter;
    set_mode  = winner8_inter ? MODE_W'(MODE_DC) : mode8;
    set_mv    = winner8_inter ? winner8_mv : '0;
    if (regen_start) begin
      set_valid = 1'b1;
      set_size  = (state_r == ST_QUAD_REGEN) ? CU_16 : CU_32;
      set_zidx  = {quad_r, 2'b00};
      set_intra = !regen_inter;
      set_mode  = regen_inter ? MODE_W'(MODE_DC) : (state_r == ST_QUAD_REGEN) ? mode16 : mode32;
      set_mv    = regen_inter ? regen_mv : '0;
    end
  end

  // Slots: a loser as soon as a better or earlier candidate is costed, a
  // winner once committed and written
  logic [ SLOTS-1:0] losers;
  logic [SLOT_W-1:0] loser_slot;

  assign loser_slot = loser8_index[2] ? inter_slot_r[parity_r][loser8_index[0]] :
      cand_slot_r[loser8_index[1:0]];

  always_comb begin
    losers = '0;
    if (loser8_valid) losers[loser_slot] = 1'b1;
    slot_release = losers | winner_release;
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
      if (state_r == ST_CU_START && state_nxt == ST_CU_ISSUE) begin
        cu_seq_r <= alloc_seq_r;
        cand_r   <= '0;
        inter8_r <= ahead_r;
        ahead_r  <= '0;
      end
      if (req_take[REQ_CAND_8]) cand_r <= cand_r + 2'd1;
      if (req_take[REQ_INTER_8] && state_r == ST_CU_ISSUE) inter8_r <= inter8_r + 2'd1;
      if (req_take[REQ_INTER_8] && state_r == ST_CU_WAIT) ahead_r <= ahead_r + 2'd1;
      if (state_r == ST_CU_WAIT && decide8 && more_in_quad) zidx_r <= next_zidx;
      if (decide8) parity_r <= !parity_r;

      // Inter candidates issued ahead and not yet costed
      ahead_out_r <= ahead_out_r + 2'(req_take[REQ_INTER_8] && state_r == ST_CU_WAIT) -
          2'(result_pop && result.ahead);

      // Hand the rate estimator the predictor of the next CU in the cycle after
      // the decision, when the neighbour state holds the decided CU. A hand-over
      // of the CU at each CTU start retires the last one of the CTU before, so a
      // later job of the same CU position never matches a stale predictor.
      mvp_valid_r <= (state_r == ST_START) || (decide8 && more_in_quad);
      mvp_start_r <= (state_r == ST_START);
      if (state_r == ST_QUAD_NEXT) begin
        active16_r <= 1'b0;
        quad_r <= quad_r + 2'd1;
      end
      // The 32x32 entry comes last in the packet, so its candidates may still be
      // issued while the CTU waits for their costs
      if (state_r == ST_DRAIN) active32_r <= 1'b0;
      if (req_take[REQ_CAND_16]) issued16_r <= issued16_r + 3'd1;
      if (req_take[REQ_CAND_32]) issued32_r <= issued32_r + 3'd1;

      // Records in coding order
      if (decide8 || regen_start) alloc_seq_r <= alloc_seq_r + 1'b1;

      // Regeneration jobs
      if (regen_start) regen_valid_r <= 1'b1;
      else if (req_take[REQ_REGEN] && regen_r.chroma) regen_valid_r <= 1'b0;
      if (req_take[REQ_REGEN] && regen_r.chroma) regen_out_r <= 1'b1;
      else if (take_regen_chroma) regen_out_r <= 1'b0;

      if (state_r == ST_COMMIT_CTU && commit_valid && i_commit_ready) o_src_release <= 1'b1;

    end
  end

  // Costs, winners and the descriptors they feed
  always_ff @(posedge i_clk) begin
    if (req_take[REQ_CAND_8]) begin
      cand_slot_r[cand_r] <= take_slot;
      cand_tag_r[cand_r]  <= take_tag;
    end
    if (req_take[REQ_INTER_8] && state_r == ST_CU_ISSUE) begin
      inter_slot_r[parity_r][inter8_r[0]] <= take_slot;
      inter_tag_r[parity_r][inter8_r[0]]  <= take_tag;
    end
    if (req_take[REQ_INTER_8] && state_r == ST_CU_WAIT) begin
      inter_slot_r[!parity_r][ahead_r[0]] <= take_slot;
      inter_tag_r[!parity_r][ahead_r[0]]  <= take_tag;
    end
    // Regeneration descriptor
    if (regen_start) begin
      regen_r <= '0;
      regen_r.kind <= RESULT_REGEN;
      regen_r.run <= RUN_REGEN;
      regen_r.split_coded <= 1'b1;
      regen_r.inter <= regen_inter;
      regen_r.cand <= regen_cand;
      regen_r.mv <= regen_inter ? regen_mv : '0;
      regen_r.mvd <= regen_inter ? regen_mvd : '0;
      if (state_r == ST_QUAD_REGEN) begin
        regen_r.size <= CU_16;
        regen_r.zidx <= {quad_r, 2'b00};
        regen_r.mode <= mode16;
        regen_r.mpm <= mpm_code(quad_mpm, mode16);
        regen_r.bank <= BANK_QUAD;
        regen_r.seq <= quad_seq_r;
        regen_r.split_inc <= quad_split_inc;
      end else begin
        regen_r.size <= CU_32;
        regen_r.mode <= mode32;
        regen_r.mpm <= mpm_code(ctu_mpm, mode32);
        regen_r.bank <= BANK_CTU;
        regen_r.seq <= ctu_seq_r;
        regen_r.split_inc <= ctu_split_inc;
      end
    end
    if (req_take[REQ_REGEN]) begin
      regen_r.chroma <= 1'b1;
      regen_r.index <= 2'd1;
      regen_r.split_coded <= 1'b0;
    end

  end

  assign o_commit_valid = commit_valid;
  assign o_presel_ready = o_src_release;

  // Predictor hand-over
  assign o_mvp_valid = mvp_valid_r;
  assign o_mvp = mvp_start_r ?
      '{ctu: ctu_r, zidx: '0, mvp: '0} :
      '{ctu: ctu_r, zidx: zidx_r, mvp: cu_mvp};

  logic unused_state;
  assign unused_state = ^{job, i_presel.ctu};

  // Assertions
`ifndef SYNTHESIS
  a_mark_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      mark_pend_r |-> !(state_r inside {ST_MARK_CTU, ST_QUAD_REGEN, ST_CTU_REGEN, ST_COMMIT_REGION,
      ST_MARK_QUAD}))
  else $error("quadrant mark pending at another region operation");

  a_presel_ctu :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r == ST_START |-> i_presel.ctu.addr == ctu_r.addr && i_presel.ctu.job == ctu_r.job)
  else $error("pre-selection of another CTU");

  a_regen_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      regen_record |-> i_record_ready)
  else $error("regenerated record pushed into a full queue");

  a_decide_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      decide8 |-> state_r == ST_CU_WAIT)
  else $error("8x8 decision outside its wait");

  a_luma_after_chroma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      req_take[REQ_CAND_8] || req_take[REQ_INTER_8] |-> !commit_due)
  else $error("8x8 luma job issued before the chroma job of the CU before it");

  a_entry_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (req_take[REQ_CAND_8] && cand_r == 2'd2) || (req_take[REQ_INTER_8] && state_r == ST_CU_ISSUE)
      |-> cu_known)
  else $error("8x8 CU closed before its candidate entry arrived");

  a_ahead_in_quad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      req_take[REQ_INTER_8] && state_r == ST_CU_WAIT |-> more_in_quad &&
      next_zidx[ZIDX_W-1:2] == quad_r && next_cands.known && inter_slice)
  else $error("inter candidate issued ahead past the quadrant or before its entry");

  a_cost_only_not_behind_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      req_take[REQ_CAND_16] || req_take[REQ_CAND_32] |-> ahead_out_r == 2'd0)
  else $error("cost-only job issued behind an inter candidate issued ahead");

  a_ahead_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ahead_out_r <= 2'd2 && (state_r != ST_MARK_QUAD || ahead_r == 2'd0))
  else $error("inter candidates issued ahead miscounted");

  a_winner_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) decide32 |-> ctu_known)
  else $error("32x32 luma winner named before its candidate entry arrived");

`endif

endmodule
