// Winners of the split path: the slots and tags of the 8x8 candidates, the
// 8x8 and regenerated winners, slot releases, candidate frees and the
// neighbour state of decided CUs

module gve_dec_winner
  import gve_pkg::*;
  import gve_dec_pkg::*;
(
    input  logic                                    i_clk,
    // Slots and tags of the 8x8 luma jobs as they are taken
    input  logic         [REQUESTS-1:0]             i_req_take,
    input  tag_t                                    i_take_tag,
    input  logic         [  SLOT_W-1:0]             i_take_slot,
    input  logic                                    i_cu_issue,
    input  logic                                    i_cu_wait,
    input  logic         [         1:0]             i_cand,
    input  logic         [         1:0]             i_inter8,
    input  logic         [         1:0]             i_ahead,
    input  logic                                    i_parity,
    output logic         [         2:0][SLOT_W-1:0] o_cand_slot,
    output logic         [         1:0][SLOT_W-1:0] o_inter_slot,
    // Winner and loser of the 8x8 CU
    input  logic         [         2:0]             i_winner_index,
    input  logic                                    i_loser8_valid,
    input  logic         [         2:0]             i_loser8_index,
    input  cand_set_t                               i_cu_cands,
    input  mv_t                                     i_cu_mvp,
    output logic                                    o_winner8_inter,
    output mv_t                                     o_winner8_mv,
    output mvd_t                                    o_winner8_mvd,
    output logic         [  SLOT_W-1:0]             o_winner8_slot,
    output tag_t                                    o_winner8_tag,
    // Slots: a loser as soon as a better or earlier candidate is costed, a
    // winner once committed and written
    input  logic         [   SLOTS-1:0]             i_winner_release,
    output logic         [   SLOTS-1:0]             o_slot_release,
    // Winners of the quadrant and the CTU at their regeneration
    input  logic                                    i_regen_quad,
    input  logic         [         1:0]             i_best16_index,
    input  logic         [         1:0]             i_best32_index,
    input  cand_set_t                               i_quad_cands,
    input  cand_set_t                               i_ctu_cands,
    input  mv_t                                     i_quad_mvp,
    input  mv_t                                     i_ctu_mvp,
    output logic                                    o_regen_inter,
    output logic                                    o_regen_cand,
    output mv_t                                     o_regen_mv,
    output mvd_t                                    o_regen_mvd,
    // Frees of inter candidates: losers at each decision, 8x8 and regenerated
    // winners once their chroma job is taken, node winners at the close
    input  logic                                    i_decide8,
    input  logic                                    i_decide16,
    input  logic                                    i_decide32,
    input  logic         [  ZIDX_W-1:0]             i_zidx,
    input  logic         [         1:0]             i_quad,
    input  logic         [         1:0]             i_cu_count,
    input  logic         [         1:0]             i_quad_count,
    input  logic         [         1:0]             i_ctu_count,
    input  job_request_t                            i_chroma_head,
    input  job_request_t                            i_regen,
    input  logic                                    i_quad_close,
    input  logic                                    i_quad_node_free,
    input  logic                                    i_ctu_close,
    input  logic                                    i_ctu_node_free,
    output logic                                    o_lose_valid,
    output free_req_t                               o_lose,
    output logic                                    o_win_valid,
    output free_req_t                               o_win,
    output logic                                    o_node_valid,
    output free_req_t                               o_node,
    // Neighbour state of decided CUs
    input  logic                                    i_regen_start,
    input  intra_mode_t                             i_mode8,
    input  intra_mode_t                             i_mode16,
    input  intra_mode_t                             i_mode32,
    output logic                                    o_set_valid,
    output cu_size_e                                o_set_size,
    output logic         [  ZIDX_W-1:0]             o_set_zidx,
    output logic                                    o_set_intra,
    output intra_mode_t                             o_set_mode,
    output mv_t                                     o_set_mv
);

  function automatic logic [CAND_MAX-1:0] count_mask(input logic [1:0] count);
    return {count == 2'd2, count != 2'd0};
  endfunction

  function automatic logic [CAND_MAX-1:0] cand_bit(input logic inter, input logic cand);
    return inter ? {cand, !cand} : 2'b00;
  endfunction

  // Slots and tags of the CU's candidates. The inter candidates of two CUs
  // are kept, the CU in decision and the next one whose candidates go ahead.
  logic [2:0][SLOT_W-1:0] cand_slot_r;
  tag_t [2:0] cand_tag_r;
  logic [1:0][1:0][SLOT_W-1:0] inter_slot_r;
  tag_t [1:0][1:0] inter_tag_r;

  always_ff @(posedge i_clk) begin
    if (i_req_take[REQ_CAND_8]) begin
      cand_slot_r[i_cand] <= i_take_slot;
      cand_tag_r[i_cand]  <= i_take_tag;
    end
    if (i_req_take[REQ_INTER_8] && i_cu_issue) begin
      inter_slot_r[i_parity][i_inter8[0]] <= i_take_slot;
      inter_tag_r[i_parity][i_inter8[0]]  <= i_take_tag;
    end
    if (i_req_take[REQ_INTER_8] && i_cu_wait) begin
      inter_slot_r[!i_parity][i_ahead[0]] <= i_take_slot;
      inter_tag_r[!i_parity][i_ahead[0]]  <= i_take_tag;
    end
  end

  assign o_cand_slot = cand_slot_r;
  assign o_inter_slot = inter_slot_r[i_parity];

  // Winner of the 8x8 CU at its decision
  assign o_winner8_inter = i_winner_index[2];
  assign o_winner8_mv = i_cu_cands.mv[i_winner_index[0]];
  assign o_winner8_mvd = mvd_of(o_winner8_mv, i_cu_mvp);
  assign o_winner8_slot = o_winner8_inter ? inter_slot_r[i_parity][i_winner_index[0]] :
      cand_slot_r[i_winner_index[1:0]];
  assign o_winner8_tag = o_winner8_inter ? inter_tag_r[i_parity][i_winner_index[0]] :
      cand_tag_r[i_winner_index[1:0]];

  // Slot releases
  logic [ SLOTS-1:0] losers;
  logic [SLOT_W-1:0] loser_slot;

  assign loser_slot = i_loser8_index[2] ? inter_slot_r[i_parity][i_loser8_index[0]] :
      cand_slot_r[i_loser8_index[1:0]];

  always_comb begin
    losers = '0;
    if (i_loser8_valid) losers[loser_slot] = 1'b1;
    o_slot_release = losers | i_winner_release;
  end

  // Winners of the quadrant and the CTU at their regeneration
  always_comb begin
    if (i_regen_quad) begin
      o_regen_inter = i_best16_index[1];
      o_regen_cand  = i_best16_index[0];
      o_regen_mv    = i_quad_cands.mv[i_best16_index[0]];
      o_regen_mvd   = mvd_of(o_regen_mv, i_quad_mvp);
    end else begin
      o_regen_inter = i_best32_index[1];
      o_regen_cand  = i_best32_index[0];
      o_regen_mv    = i_ctu_cands.mv[i_best32_index[0]];
      o_regen_mvd   = mvd_of(o_regen_mv, i_ctu_mvp);
    end
  end

  // Frees of inter candidates
  always_comb begin
    o_lose = '{size: CU_8, zidx: i_zidx, cands: count_mask(i_cu_count)};
    if (i_decide16)
      o_lose = '{size: CU_16, zidx: {i_quad, 2'b00}, cands: count_mask(i_quad_count)};
    if (i_decide32) o_lose = '{size: CU_32, zidx: '0, cands: count_mask(i_ctu_count)};
    o_lose.cands = o_lose.cands & ~cand_bit(i_winner_index[2], i_winner_index[0]);
    o_lose_valid = (i_decide8 || i_decide16 || i_decide32) && (o_lose.cands != '0);

    o_win = '{size: CU_8, zidx: i_chroma_head.zidx, cands: cand_bit(1'b1, i_chroma_head.cand)};
    o_win_valid = i_req_take[REQ_CHROMA] && i_chroma_head.kind == RESULT_CHROMA_8 &&
        i_chroma_head.inter;
    if (i_req_take[REQ_REGEN] && i_regen.chroma && i_regen.inter) begin
      o_win = '{size: i_regen.size, zidx: i_regen.zidx, cands: cand_bit(1'b1, i_regen.cand)};
      o_win_valid = 1'b1;
    end

    o_node = '{size: CU_16, zidx: {i_quad, 2'b00}, cands: cand_bit(1'b1, i_best16_index[0])};
    o_node_valid = i_quad_close && i_quad_node_free;
    if (i_ctu_close && i_ctu_node_free) begin
      o_node = '{size: CU_32, zidx: '0, cands: cand_bit(1'b1, i_best32_index[0])};
      o_node_valid = 1'b1;
    end
  end

  // Neighbour state of decided CUs
  always_comb begin
    o_set_valid = i_decide8;
    o_set_size  = CU_8;
    o_set_zidx  = i_zidx;
    o_set_intra = !o_winner8_inter;
    o_set_mode  = o_winner8_inter ? MODE_W'(MODE_DC) : i_mode8;
    o_set_mv    = o_winner8_inter ? o_winner8_mv : '0;
    if (i_regen_start) begin
      o_set_valid = 1'b1;
      o_set_size  = i_regen_quad ? CU_16 : CU_32;
      o_set_zidx  = {i_quad, 2'b00};
      o_set_intra = !o_regen_inter;
      o_set_mode  = o_regen_inter ? MODE_W'(MODE_DC) : i_regen_quad ? i_mode16 : i_mode32;
      o_set_mv    = o_regen_inter ? o_regen_mv : '0;
    end
  end

  // Only the motion vectors of the candidate sets and a few descriptor fields
  // are read here
  logic unused_fields;
  assign unused_fields = ^{i_cu_cands.known, i_cu_cands.count, i_quad_cands.known,
                           i_quad_cands.count, i_ctu_cands.known, i_ctu_cands.count,
                           i_req_take[REQ_CAND_16], i_req_take[REQ_CAND_32], i_inter8[1], i_ahead[1],
                           i_chroma_head, i_regen};

endmodule
