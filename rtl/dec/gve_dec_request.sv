// Split-path job requests

module gve_dec_request
  import gve_pkg::*;
  import gve_rate_pkg::seq_t;
  import gve_dec_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_flush,
    // Sequencer position
    input  logic                                     i_cu_issue,
    input  logic                                     i_cu_wait,
    input  logic                                     i_ctu_wait,
    input  logic                                     i_quad_boundary,
    input  logic                                     i_inter_slice,
    input  logic                                     i_mpm_ready,
    // Chroma jobs of decided CUs and the regeneration descriptor
    input  logic                                     i_chroma_valid,
    input  job_request_t                             i_chroma,
    input  logic                                     i_free_idle,
    input  logic                                     i_regen_valid,
    input  job_request_t                             i_regen,
    input  logic                                     i_win_room,
    // 8x8 CU in decision and the next CU of its quadrant
    input  logic         [   ZIDX_W-1:0]             i_zidx,
    input  logic         [   ZIDX_W-1:0]             i_next_zidx,
    input  logic         [          1:0]             i_cand,
    input  logic         [          1:0]             i_inter8,
    input  logic         [          1:0]             i_ahead,
    input  logic                                     i_ahead_valid,
    input  logic                                     i_first_issued,
    input  logic         [          1:0]             i_ahead_out,
    input  logic         [ PRESEL_8-1:0][MODE_W-1:0] i_modes8,
    input  logic         [          2:0][MODE_W-1:0] i_cu_mpm,
    input  mv_t                                      i_cu_mvp,
    input  cand_set_t                                i_cu_cands,
    input  cand_set_t                                i_next_cands,
    input  logic                                     i_cu_known,
    input  logic         [          1:0]             i_cu_count,
    input  seq_t                                     i_cu_seq,
    // 16x16 CU of the quadrant
    input  logic         [          1:0]             i_quad,
    input  logic                                     i_active16,
    input  logic         [          2:0]             i_issued16,
    input  logic                                     i_quad_known,
    input  logic         [          1:0]             i_quad_count,
    input  cand_set_t                                i_quad_cands,
    input  logic         [PRESEL_16-1:0][MODE_W-1:0] i_modes16,
    input  logic         [          2:0][MODE_W-1:0] i_quad_mpm,
    input  mv_t                                      i_quad_mvp,
    input  seq_t                                     i_quad_seq,
    input  logic         [          1:0]             i_quad_split_inc,
    // 32x32 CU
    input  logic                                     i_active32,
    input  logic         [          2:0]             i_issued32,
    input  logic                                     i_ctu_known,
    input  logic         [          1:0]             i_ctu_count,
    input  cand_set_t                                i_ctu_cands,
    input  logic         [PRESEL_32-1:0][MODE_W-1:0] i_modes32,
    input  logic         [          2:0][MODE_W-1:0] i_ctu_mpm,
    input  mv_t                                      i_ctu_mvp,
    input  seq_t                                     i_ctu_seq,
    input  logic         [          1:0]             i_ctu_split_inc,
    // Requests, the lowest index first
    output logic         [ REQUESTS-1:0]             o_req_valid,
    output job_request_t                             o_req           [REQUESTS]
);

  // Cost-only job of the 16x16 or 32x32 CU: its intra modes, then its inter
  // candidates, all ranked on luma J
  function automatic job_request_t cost_request(
      input cu_size_e size, input logic [ZIDX_W-1:0] zidx, input bank_e bank,
      input logic [2:0] issued, input logic [2:0] total, input logic known, input intra_mode_t mode,
      input logic [2:0][MODE_W-1:0] mpm, input mv_t mv, input mv_t mvp, input seq_t seq,
      input logic [1:0] split_inc);
    job_request_t request;
    request = '0;
    request.kind = (size == CU_16) ? RESULT_LUMA_16 : RESULT_LUMA_32;
    request.index = {1'b0, issued[0]};
    request.size = size;
    request.zidx = zidx;
    request.mode = mode;
    request.mpm = mpm_code(mpm, mode);
    request.inter = issued[1];
    request.cand = issued[0];
    request.mv = mv;
    request.mvd = mvd_of(mv, mvp);
    request.first = (issued == 3'd0);
    request.last = known && (issued + 3'd1 == total);
    request.run = RUN_COST;
    request.bank = bank;
    request.seq = seq;
    request.split_coded = 1'b1;
    request.split_inc = split_inc;
    return request;
  endfunction

  logic [2:0] total16;
  logic [2:0] total32;
  logic [ZIDX_W-1:0] zidx16;
  mv_t inter8_mv;
  mv_t ahead8_mv;
  logic last_quad_decided;
  logic gap32;

  assign total16 = 3'(PRESEL_16) + 3'(i_quad_count);
  assign total32 = 3'(PRESEL_32) + 3'(i_ctu_count);
  assign zidx16 = {i_quad, 2'b00};
  assign last_quad_decided = (i_quad_boundary && i_quad == 2'd3) || i_ctu_wait;

  // An I-slice 32x32 luma job is longer than any wait of the 8x8 chain, so
  // only the first goes into the wait of a quadrant's last CU, and the other
  // waits for the quadrant's close
  assign gap32 = (i_cu_wait && i_zidx[1:0] == 2'd3 && i_issued32 == 3'd0) ||
      i_quad_boundary || i_ctu_wait;
  assign inter8_mv = i_cu_cands.mv[i_inter8[0]];
  assign ahead8_mv = i_next_cands.mv[i_ahead[0]];

  always_comb begin
    for (int r = 0; r < REQUESTS; r++) o_req[r] = '0;

    // The chroma of an inter winner may still be on the stream, and it reaches
    // the buffer only through frees that fetch applies before this job, so
    // the job waits until every free has left
    o_req_valid[REQ_CHROMA] = i_chroma_valid && (i_free_idle || !i_chroma.inter);
    o_req[REQ_CHROMA] = i_chroma;

    o_req_valid[REQ_REGEN] = i_regen_valid && (i_win_room || !(i_regen.inter && i_regen.chroma));
    o_req[REQ_REGEN] = i_regen;

    // The last intra mode waits for the CU's entry, which tells whether it
    // closes the CU
    o_req_valid[REQ_CAND_8] = i_cu_issue && (i_cand != 2'd3) && (i_cand != 2'd2 || i_cu_known);
    o_req[REQ_CAND_8].kind = RESULT_LUMA_8;
    o_req[REQ_CAND_8].index = i_cand;
    o_req[REQ_CAND_8].size = CU_8;
    o_req[REQ_CAND_8].zidx = i_zidx;
    o_req[REQ_CAND_8].mode = i_modes8[i_cand];
    o_req[REQ_CAND_8].mpm = mpm_code(i_cu_mpm, i_modes8[i_cand]);
    o_req[REQ_CAND_8].first = (i_cand == 2'd0) && (i_inter8 == 2'd0);
    o_req[REQ_CAND_8].last = (i_cand == 2'd2) && (i_inter8 == i_cu_count);
    o_req[REQ_CAND_8].run = RUN_STORE;
    o_req[REQ_CAND_8].bank = BANK_WORK;
    o_req[REQ_CAND_8].seq = i_cu_seq;

    // Inter candidates follow the intra modes. They pass through the pipe
    // fastest, so the one that waits for a slot freed by its own CU delays the
    // decision least.
    o_req_valid[REQ_INTER_8] = (i_cu_issue && (i_cand == 2'd3) && i_cu_known &&
        (i_inter8 < i_cu_count)) || i_ahead_valid;
    o_req[REQ_INTER_8].kind = RESULT_LUMA_8;
    o_req[REQ_INTER_8].index = {1'b0, i_inter8[0]};
    o_req[REQ_INTER_8].size = CU_8;
    o_req[REQ_INTER_8].zidx = i_zidx;
    o_req[REQ_INTER_8].inter = 1'b1;
    o_req[REQ_INTER_8].cand = i_inter8[0];
    o_req[REQ_INTER_8].mv = inter8_mv;
    o_req[REQ_INTER_8].mvd = mvd_of(inter8_mv, i_cu_mvp);
    o_req[REQ_INTER_8].last = (i_inter8 + 2'd1 == i_cu_count);
    o_req[REQ_INTER_8].run = RUN_STORE;
    o_req[REQ_INTER_8].bank = BANK_WORK;
    o_req[REQ_INTER_8].seq = i_cu_seq;
    if (i_cu_wait) begin
      o_req[REQ_INTER_8].index = {1'b0, i_ahead[0]};
      o_req[REQ_INTER_8].zidx = i_next_zidx;
      o_req[REQ_INTER_8].cand = i_ahead[0];
      o_req[REQ_INTER_8].mv = ahead8_mv;
      o_req[REQ_INTER_8].mvd = '0;
      o_req[REQ_INTER_8].mvp_late = 1'b1;
      o_req[REQ_INTER_8].first = (i_ahead == 2'd0);
      o_req[REQ_INTER_8].last = 1'b0;
      o_req[REQ_INTER_8].ahead = 1'b1;
      o_req[REQ_INTER_8].seq = i_cu_seq + 1'b1;
    end

    // Cost-only jobs stay behind no inter candidate issued ahead, so that the
    // chroma job of the CU in decision does not wait for its luma replay. The
    // 16x16 jobs follow the luma jobs of the quadrant's first CU and go ahead
    // of its look-ahead jobs.
    o_req_valid[REQ_CAND_16] = i_active16 && i_mpm_ready && (i_ahead_out == 2'd0) &&
        i_first_issued && (i_issued16 == 3'd0 || (i_quad_known && i_issued16 < total16));
    o_req[REQ_CAND_16] = cost_request(
      CU_16,
      zidx16,
      BANK_QUAD,
      i_issued16,
      total16,
      i_quad_known,
      i_modes16[i_issued16[0]],
      i_quad_mpm,
      i_quad_cands.mv[i_issued16[0]],
      i_quad_mvp,
      i_quad_seq,
      i_quad_split_inc
    );

    // In a P slice the last 32x32 luma job waits until the 8x8 CUs of the
    // last quadrant are decided. Its luma is in the buffer with its entry, but
    // once it names the winner, the winner's chroma needs room on the stream
    // that only the frees of decided CUs leave.
    o_req_valid[REQ_CAND_32] = i_active32 && i_mpm_ready && (i_ahead_out == 2'd0) &&
        (i_issued32 == 3'd0 || (i_ctu_known && i_issued32 < total32)) &&
        (i_inter_slice ? (last_quad_decided || i_issued32 + 3'd1 != total32) : gap32);
    o_req[REQ_CAND_32] = cost_request(
      CU_32,
      '0,
      BANK_CTU,
      i_issued32,
      total32,
      i_ctu_known,
      i_modes32[i_issued32[0]],
      i_ctu_mpm,
      i_ctu_cands.mv[i_issued32[0]],
      i_ctu_mvp,
      i_ctu_seq,
      i_ctu_split_inc
    );
  end

  // Only the motion vectors of the candidate sets are read here
  logic unused_sets;
  assign unused_sets = ^{i_cu_cands.known, i_cu_cands.count, i_next_cands.known,
                         i_next_cands.count, i_quad_cands.known, i_quad_cands.count,
                         i_ctu_cands.known, i_ctu_cands.count};

  // Assertions
  // A 16x16 or 32x32 job takes its kind of candidate from issued[1] and its
  // mode or inter candidate from issued[0], which names two modes at most
  if (PRESEL_16 != 2 || PRESEL_32 != 2) begin : g_kept_check
    $error("gve_dec_request: a 16x16 or 32x32 CU must keep two intra modes");
  end

`ifndef SYNTHESIS
  a_ahead_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_ahead_valid |-> i_cu_wait && i_inter_slice && !i_cu_issue)
  else $error("inter candidate requested ahead outside the wait for a decision");

  a_last_inter32_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_req_valid[REQ_CAND_32] && i_inter_slice && o_req[REQ_CAND_32].last |-> last_quad_decided)
  else $error("last 32x32 luma job requested before the last quadrant's 8x8 decisions");

  // An I-slice 16x16 or 32x32 CU costs its two kept modes and nothing else
  a_intra16_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_req_valid[REQ_CAND_16] && !i_inter_slice |-> !o_req[REQ_CAND_16].inter &&
      o_req[REQ_CAND_16].last == (i_issued16 == 3'd1))
  else $error("I-slice 16x16 CU costs other than its two kept modes");

  a_intra32_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_req_valid[REQ_CAND_32] && !i_inter_slice |-> !o_req[REQ_CAND_32].inter &&
      o_req[REQ_CAND_32].last == (i_issued32 == 3'd1))
  else $error("I-slice 32x32 CU costs other than its two kept modes");

  a_cost_only_after_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_req_valid[REQ_CAND_16] || o_req_valid[REQ_CAND_32] |-> i_ahead_out == 2'd0)
  else $error("cost-only job requested behind an inter candidate issued ahead");
`endif

endmodule
