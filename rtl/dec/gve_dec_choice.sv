// Candidate winners and split comparison

module gve_dec_choice
  import gve_pkg::*;
  import gve_rate_pkg::seq_t;
  import gve_dec_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_flush,
    input  qp_t                                      i_qp,
    // Results in issue order, with the kind of each
    input  logic                                     i_dist_valid,
    output logic                                     o_dist_ready,
    input  dist_result_t                             i_dist,
    input  logic                                     i_rate_valid,
    output logic                                     o_rate_ready,
    input  rate_result_t                             i_rate,
    input  logic                                     i_result_valid,
    input  result_tag_t                              i_result,
    output logic                                     o_result_pop,
    // An 8x8 decision, which writes the CU's luma part, and a chroma result of
    // an 8x8 CU or of a regeneration wait for these
    input  logic                                     i_record_room,
    input  logic                                     i_regen_room,
    // An 8x8 decision also waits for the mark of its quadrant
    input  logic                                     i_decide_room,
    // The last luma result of a CU waits for room to free its losers
    input  logic                                     i_free_room,
    // Quadrant and CTU starts
    input  logic                                     i_quad_start,
    input  logic                                     i_ctu_start,
    input  logic                                     i_quad_coded,
    input  logic         [          2:0]             i_quad_cus,
    input  logic                                     i_quad_close,
    // Early stop: the split comparison is already lost, and 8x8 results are
    // dropped
    output logic                                     o_stop_ready,
    input  logic                                     i_drop,
    // Regeneration of the quadrant (i_regen_quad) or CTU winner
    input  logic                                     i_regen_start,
    input  logic                                     i_regen_quad,
    // Result events
    output logic                                     o_decide8,
    output logic                                     o_chroma8,
    output logic                                     o_regen_chroma,
    output logic         [          2:0]             o_winner_index,
    output logic                                     o_winner_cbf,
    output logic                                     o_cbf,
    output logic                                     o_cbf_cr,
    output logic                                     o_pend_valid,
    output logic                                     o_loser8_valid,
    output logic         [          2:0]             o_loser8_index,
    // Winners of the quadrant and the CTU
    output logic         [          1:0]             o_best16_index,
    output logic                                     o_best16_cbf,
    output logic         [          1:0]             o_chroma16_cbf,
    output logic         [          1:0]             o_best32_index,
    output logic                                     o_best32_cbf,
    output logic         [          1:0]             o_chroma32_cbf,
    // Chroma jobs of the winners
    input  logic         [   ZIDX_W-1:0]             i_zidx,
    input  logic         [          1:0]             i_quad,
    input  logic         [          2:0][MODE_W-1:0] i_modes8,
    input  logic         [PRESEL_16-1:0][MODE_W-1:0] i_modes16,
    input  logic         [PRESEL_32-1:0][MODE_W-1:0] i_modes32,
    input  logic         [          2:0][SLOT_W-1:0] i_cand_slot,
    input  logic         [          1:0][SLOT_W-1:0] i_inter_slot,
    input  seq_t                                     i_cu_seq,
    input  seq_t                                     i_quad_seq,
    input  seq_t                                     i_ctu_seq,
    output logic                                     o_chroma_valid,
    input  logic                                     i_chroma_pop,
    output job_request_t                             o_chroma,
    // Split comparison
    output logic                                     o_quad_ready,
    output logic                                     o_quad_regen,
    output logic                                     o_ctu_ready,
    output logic                                     o_ctu_regen
);

  // Costs in issue order
  logic cost_valid;
  logic cost_take;
  logic [COST_W-1:0] cost;
  tag_t cost_tag;
  logic cost_cbf;
  logic cost_cbf_cr;
  logic [COST_W-1:0] split_cost;

  gve_dec_cost u_cost (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_qp        (i_qp),
      .i_dist_valid(i_dist_valid),
      .o_dist_ready(o_dist_ready),
      .i_dist      (i_dist),
      .i_rate_valid(i_rate_valid),
      .o_rate_ready(o_rate_ready),
      .i_rate      (i_rate),
      .o_cost_valid(cost_valid),
      .i_cost_ready(cost_take),
      .o_cost      (cost),
      .o_cost_tag  (cost_tag),
      .o_cbf       (cost_cbf),
      .o_cbf_cr    (cost_cbf_cr),
      .o_split_cost(split_cost)
  );

  // Candidates and winners of the CU, quadrant and CTU
  logic [COST_W-1:0] best8_cost_r;
  logic [2:0] best8_index_r;
  logic best8_cbf_r;
  logic [COST_W-1:0] best16_cost_r;
  logic [1:0] best16_index_r;
  logic best16_cbf_r;
  logic [COST_W-1:0] flag16_cost_r;
  logic [COST_W-1:0] chroma16_cost_r;
  logic [1:0] chroma16_cbf_r;
  logic done16_r;
  logic [COST_W-1:0] best32_cost_r;
  logic [1:0] best32_index_r;
  logic best32_cbf_r;
  logic [COST_W-1:0] flag32_cost_r;
  logic [COST_W-1:0] chroma32_cost_r;
  logic [1:0] chroma32_cbf_r;
  logic done32_r;

  // Decided 8x8 CU waiting for its chroma cost, and the quadrant sums
  logic pend_valid_r;
  logic [COST_W-1:0] pend_cost_r;
  logic [COST_W-1:0] sum8_r;
  logic [2:0] done8_r;
  logic [COST_W-1:0] ctu_split_r;
  logic quad_add_r;
  logic [COST_W-1:0] quad_total_r;

  // Winner of the result at the head, the lower rank on equal cost. Inter
  // candidates issued ahead return before the intra modes of their CU.
  logic better;
  logic first;
  logic [2:0] rank;
  logic [COST_W-1:0] winner_cost;
  logic [2:0] winner_index;
  logic winner_cbf;

  assign rank  = {i_result.inter, i_result.index};
  assign first = i_result.first;

  always_comb begin
    winner_cost  = best8_cost_r;
    winner_index = best8_index_r;
    winner_cbf   = best8_cbf_r;
    case (i_result.kind)
      RESULT_LUMA_16: begin
        winner_cost  = best16_cost_r;
        winner_index = {best16_index_r[1], 1'b0, best16_index_r[0]};
        winner_cbf   = best16_cbf_r;
      end
      RESULT_LUMA_32: begin
        winner_cost  = best32_cost_r;
        winner_index = {best32_index_r[1], 1'b0, best32_index_r[0]};
        winner_cbf   = best32_cbf_r;
      end
      default: ;
    endcase
    better = first || (cost < winner_cost) || (cost == winner_cost && rank < winner_index);
    if (better) begin
      winner_cost  = cost;
      winner_index = rank;
      winner_cbf   = cost_cbf;
    end
  end

  // Result events
  logic take_luma8;
  logic take_luma16;
  logic take_luma32;
  logic take_chroma16;
  logic take_chroma32;

  // A dropped result is popped at once and changes nothing
  logic dropped;
  logic cost_use;

  assign dropped = i_drop && (i_result.kind == RESULT_LUMA_8 || i_result.kind == RESULT_CHROMA_8);
  assign cost_take = cost_valid && i_result_valid && (dropped || (
      (i_result.kind != RESULT_CHROMA_8 || i_record_room) &&
      (i_result.kind != RESULT_LUMA_8 || !i_result.last || (i_record_room && i_decide_room)) &&
      (i_result.kind != RESULT_REGEN || i_regen_room) &&
      (!i_result.last || i_free_room)));
  assign cost_use = cost_take && !dropped;
  assign take_luma8 = cost_use && i_result.kind == RESULT_LUMA_8;
  assign o_decide8 = take_luma8 && i_result.last;
  assign o_chroma8 = cost_use && i_result.kind == RESULT_CHROMA_8;
  assign take_luma16 = cost_use && i_result.kind == RESULT_LUMA_16;
  assign take_chroma16 = cost_use && i_result.kind == RESULT_CHROMA_16;
  assign take_luma32 = cost_use && i_result.kind == RESULT_LUMA_32;
  assign take_chroma32 = cost_use && i_result.kind == RESULT_CHROMA_32;

  assign o_regen_chroma = cost_use && i_result.kind == RESULT_REGEN && i_result.index == 2'd1;
  assign o_result_pop = cost_take;
  assign o_winner_index = winner_index;
  assign o_winner_cbf = winner_cbf;
  assign o_cbf = cost_cbf;
  assign o_cbf_cr = cost_cbf_cr;
  assign o_pend_valid = pend_valid_r;
  assign o_loser8_valid = take_luma8 && !first;
  assign o_loser8_index = better ? best8_index_r : rank;

  // Chroma of decided CUs, in the order of their decisions
  logic chroma_push;
  job_request_t chroma_in;
  logic chroma_ready;
  logic [2:0] chroma_count;

  always_comb begin
    chroma_push = o_decide8 || ((take_luma16 || take_luma32) && i_result.last);
    chroma_in = '0;
    chroma_in.chroma = 1'b1;
    chroma_in.inter = winner_index[2];
    chroma_in.cand = winner_index[0];
    chroma_in.run = RUN_COST;
    if (i_result.kind == RESULT_LUMA_8) begin
      chroma_in.kind = RESULT_CHROMA_8;
      chroma_in.size = CU_8;
      chroma_in.zidx = i_zidx;
      chroma_in.mode = i_modes8[winner_index[1:0]];
      chroma_in.run = RUN_STORE;
      chroma_in.slot = winner_index[2] ? i_inter_slot[winner_index[0]] :
          i_cand_slot[winner_index[1:0]];
      chroma_in.bank = BANK_WORK;
      chroma_in.seq = i_cu_seq;
    end else if (i_result.kind == RESULT_LUMA_16) begin
      chroma_in.kind = RESULT_CHROMA_16;
      chroma_in.size = CU_16;
      chroma_in.zidx = {i_quad, 2'b00};
      chroma_in.mode = i_modes16[winner_index[0]];
      chroma_in.bank = BANK_QUAD;
      chroma_in.seq  = i_quad_seq;
    end else begin
      chroma_in.kind = RESULT_CHROMA_32;
      chroma_in.size = CU_32;
      chroma_in.mode = i_modes32[winner_index[0]];
      chroma_in.bank = BANK_CTU;
      chroma_in.seq  = i_ctu_seq;
    end
  end

  gve_fifo #(
      .WIDTH($bits(job_request_t)),
      .DEPTH(4)
  ) u_chroma_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(chroma_push),
      .o_push_ready(chroma_ready),
      .i_push_data (chroma_in),
      .o_pop_valid (o_chroma_valid),
      .i_pop_ready (i_chroma_pop),
      .o_pop_data  (o_chroma),
      .o_count     (chroma_count)
  );

  // Split and unsplit totals of the quadrant and the CTU
  logic [COST_W-1:0] quad_split;
  logic [COST_W-1:0] quad_whole;
  logic [COST_W-1:0] ctu_split;
  logic [COST_W-1:0] ctu_whole;

  assign quad_split = sum8_r + (i_quad_coded ? flag16_cost_r : '0);
  assign quad_whole = best16_cost_r + chroma16_cost_r;
  assign o_quad_ready = (done8_r == i_quad_cus) && !pend_valid_r && (!i_quad_coded || done16_r);
  assign o_quad_regen = i_quad_coded && !(quad_split < quad_whole);
  assign ctu_split = ctu_split_r + flag32_cost_r;
  assign ctu_whole = best32_cost_r + chroma32_cost_r;
  assign o_ctu_ready = done32_r && !quad_add_r;

  // Early stop
  // The split path has lost once the CUs decided so far and the split flag
  // cost at least the 16x16 winner's full J, because no cost is negative. The
  // test is registered, so a CU decided in the cycle before is checked live.
  logic stop_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stop_ready_r <= 1'b0;
    end else begin
      stop_ready_r <= i_quad_coded && done16_r && !pend_valid_r && (done8_r != i_quad_cus) &&
          o_quad_regen && !i_quad_start;
    end
  end

  assign o_stop_ready = stop_ready_r && !pend_valid_r;
  assign o_ctu_regen = !(ctu_split < ctu_whole);

  assign o_best16_index = best16_index_r;
  assign o_best16_cbf = best16_cbf_r;
  assign o_chroma16_cbf = chroma16_cbf_r;
  assign o_best32_index = best32_index_r;
  assign o_best32_cbf = best32_cbf_r;
  assign o_chroma32_cbf = chroma32_cbf_r;

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      done16_r <= 1'b0;
      done32_r <= 1'b0;
      pend_valid_r <= 1'b0;
      done8_r <= '0;
      quad_add_r <= 1'b0;
    end else begin
      quad_add_r <= i_quad_close;
      if (i_quad_start) begin
        done16_r <= 1'b0;
        done8_r  <= '0;
      end
      if (i_ctu_start) done32_r <= 1'b0;
      if (take_chroma16) done16_r <= 1'b1;
      if (take_chroma32) done32_r <= 1'b1;
      if (o_decide8) pend_valid_r <= 1'b1;
      else if (o_chroma8) pend_valid_r <= 1'b0;
      if (o_chroma8) done8_r <= done8_r + 3'd1;
    end
  end

  // Costs and winners
  always_ff @(posedge i_clk) begin
    if (take_luma8) begin
      best8_cost_r  <= winner_cost;
      best8_index_r <= winner_index;
      best8_cbf_r   <= winner_cbf;
    end
    if (o_decide8) pend_cost_r <= winner_cost;
    if (take_luma16) begin
      best16_cost_r  <= winner_cost;
      best16_index_r <= {winner_index[2], winner_index[0]};
      best16_cbf_r   <= winner_cbf;
      if (first) flag16_cost_r <= split_cost;
    end
    if (take_chroma16) begin
      chroma16_cost_r <= cost;
      chroma16_cbf_r  <= {cost_cbf, cost_cbf_cr};
    end
    if (take_luma32) begin
      best32_cost_r  <= winner_cost;
      best32_index_r <= {winner_index[2], winner_index[0]};
      best32_cbf_r   <= winner_cbf;
      if (first) flag32_cost_r <= split_cost;
    end
    if (take_chroma32) begin
      chroma32_cost_r <= cost;
      chroma32_cbf_r  <= {cost_cbf, cost_cbf_cr};
    end
    if (i_quad_start) sum8_r <= '0;
    if (o_chroma8) sum8_r <= sum8_r + pend_cost_r + cost;
    if (i_quad_close) quad_total_r <= o_quad_regen ? quad_whole : quad_split;

    // Add the closed quadrant to the CTU total one cycle later to take the
    // quadrant comparison off the path of the sum
    if (i_ctu_start) ctu_split_r <= '0;
    if (quad_add_r) ctu_split_r <= ctu_split_r + quad_total_r;
  end

  logic unused_tag;
  assign unused_tag = ^{cost_tag, chroma_ready, i_result.ahead};

  // Assertions
`ifndef SYNTHESIS
  // Winner's luma J never above an evaluated candidate's
  a_chosen_cost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      take_luma8 || take_luma16 || take_luma32 |-> winner_cost <= cost &&
      (first || winner_cost <= (i_result.kind == RESULT_LUMA_8 ? best8_cost_r :
      i_result.kind == RESULT_LUMA_16 ? best16_cost_r : best32_cost_r)))
  else $error("chosen cost above an evaluated candidate");

  // One chroma cost per 16x16 and 32x32 CU
  a_chroma16_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) take_chroma16 |-> !done16_r)
  else $error("second chroma cost of a 16x16 CU");

  a_chroma32_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) take_chroma32 |-> !done32_r)
  else $error("second chroma cost of a 32x32 CU");

  a_result_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) cost_valid |-> i_result_valid)
  else $error("cost without an issued job");

  a_chroma_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      chroma_push |-> chroma_count < 3'd4)
  else $error("chroma request queue overflow");

  a_quad_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      quad_add_r |-> !i_quad_close && !i_ctu_start)
  else $error("quadrant total added while another quadrant closes or the CTU starts");

  a_drop_split_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      cost_take && dropped |-> !o_decide8 && !o_chroma8 && !take_luma8 && !o_loser8_valid)
  else $error("dropped result used");

  // Node of the regeneration in flight
  logic regen_node_quad_r;

  always_ff @(posedge i_clk) begin
    if (i_regen_start) regen_node_quad_r <= i_regen_quad;
  end

  // A regenerated winner must cost what its cost-only run cost, since both
  // are costed against the same snapshot bank
  a_regen_luma_cost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      cost_take && i_result.kind == RESULT_REGEN && i_result.index == 2'd0 |->
      cost == (regen_node_quad_r ? best16_cost_r : best32_cost_r))
  else
    $error(
        "regenerated %0s luma cost %0d differs from its cost-only run, %0d",
        regen_node_quad_r ? "16x16" : "32x32",
        cost,
        regen_node_quad_r ? best16_cost_r : best32_cost_r
    );

  a_regen_chroma_cost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_regen_chroma |-> cost == (regen_node_quad_r ? chroma16_cost_r : chroma32_cost_r))
  else
    $error(
        "regenerated %0s chroma cost %0d differs from its cost-only run, %0d",
        regen_node_quad_r ? "16x16" : "32x32",
        cost,
        regen_node_quad_r ? chroma16_cost_r : chroma32_cost_r
    );

  a_record_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_chroma8 |-> pend_valid_r)
  else $error("chroma cost without a decided CU");
`endif

endmodule
