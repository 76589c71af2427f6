// CU records and commits

module gve_dec_commit
  import gve_pkg::*;
  import gve_rate_pkg::*;
  import gve_dec_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    // CTU and position in the tree
    input  ctu_tag_t                             i_ctu,
    input  logic                                 i_inter_slice,
    input  logic        [ZIDX_W-1:0]             i_zidx,
    input  logic        [       1:0]             i_quad,
    input  logic                                 i_coded32,
    input  logic                                 i_quad_coded,
    input  logic        [ZIDX_W-1:0]             i_last_zidx,
    input  logic        [       1:0]             i_ctu_split_inc,
    input  logic        [       1:0]             i_quad_split_inc,
    // 8x8 decision and its chroma cost
    input  logic                                 i_decide8,
    input  logic        [SLOT_W-1:0]             i_winner_slot,
    input  tag_t                                 i_winner_tag,
    input  logic                                 i_winner_cbf,
    input  logic                                 i_winner_inter,
    input  mv_t                                  i_winner_mv,
    input  mvd_t                                 i_winner_mvd,
    input  intra_mode_t                          i_mode8,
    input  logic        [       2:0][MODE_W-1:0] i_cu_mpm,
    input  logic                                 i_chroma8_issue,
    input  tag_t                                 i_issue_tag,
    input  logic                                 i_chroma8,
    input  logic                                 i_cbf,
    input  logic                                 i_cbf_cr,
    // Regeneration of the quadrant (i_regen_quad) or CTU winner
    input  logic                                 i_regen_start,
    input  logic                                 i_regen_quad,
    input  logic                                 i_regen_inter,
    input  mv_t                                  i_regen_mv,
    input  mvd_t                                 i_regen_mvd,
    input  intra_mode_t                          i_mode16,
    input  intra_mode_t                          i_mode32,
    input  logic        [       2:0][MODE_W-1:0] i_quad_mpm,
    input  logic        [       2:0][MODE_W-1:0] i_ctu_mpm,
    input  logic                                 i_best16_cbf,
    input  logic        [       1:0]             i_chroma16_cbf,
    input  logic                                 i_best32_cbf,
    input  logic        [       1:0]             i_chroma32_cbf,
    input  logic                                 i_regen_chroma_issue,
    // CTU end
    input  logic                                 i_final,
    // Records to the record writer
    output logic                                 o_record_valid,
    output record_cmd_t                          o_record,
    input  logic                                 i_record_done,
    input  logic                                 i_record_done_chroma,
    input  logic        [SLOT_W-1:0]             i_record_done_slot,
    // Neighbour store
    output logic                                 o_commit_valid,
    input  logic                                 i_commit_ready,
    output commit_t                              o_commit,
    output logic                                 o_commit_due,
    // Winner slot halves that are committed and written, and the luma halves
    // held by decided winners until then
    output logic        [ SLOTS-1:0]             o_slot_release,
    output logic        [ SLOTS-1:0]             o_chroma_release,
    output logic        [ SLOTS-1:0]             o_winner_held
);

  // Luma part of the decided 8x8 CU
  record_cmd_t luma_cmd;

  always_comb begin
    luma_cmd = '0;
    luma_cmd.part = PART_LUMA;
    luma_cmd.slot = i_winner_slot;
    luma_cmd.header.ctu = i_ctu;
    luma_cmd.header.size = CU_8;
    luma_cmd.header.zidx = i_zidx;
    luma_cmd.header.split0_coded = (i_zidx == '0) && i_coded32;
    luma_cmd.header.split0 = 1'b1;
    luma_cmd.header.split0_inc = i_ctu_split_inc;
    luma_cmd.header.split1_coded = (i_zidx[1:0] == 2'd0) && i_quad_coded;
    luma_cmd.header.split1 = 1'b1;
    luma_cmd.header.split1_inc = i_quad_split_inc;
    luma_cmd.header.inter_slice = i_inter_slice;
    luma_cmd.header.intra = !i_winner_inter;
    if (!i_winner_inter) begin
      {luma_cmd.header.mpm_flag, luma_cmd.header.mpm_idx, luma_cmd.header.rem_mode} =
          mpm_code(i_cu_mpm, i_mode8);
    end else begin
      luma_cmd.header.mvd = i_winner_mvd;
    end
    luma_cmd.header.cbf_luma = i_winner_cbf;
    luma_cmd.header.ctu_end  = (i_zidx == i_last_zidx);
  end

  // Decided 8x8 CU until its chroma is costed
  record_cmd_t pend_record_r;
  intra_mode_t pend_mode_r;
  mv_t pend_mv_r;
  tag_t chroma_tag_r;

  always_ff @(posedge i_clk) begin
    if (i_decide8) begin
      pend_record_r <= luma_cmd;
      pend_mode_r <= i_winner_inter ? MODE_W'(MODE_DC) : i_mode8;
      pend_mv_r <= i_winner_inter ? i_winner_mv : '0;
    end
    if (i_chroma8_issue) chroma_tag_r <= i_issue_tag;
  end

  // Record of a regenerated winner
  record_cmd_t regen_cmd;
  record_cmd_t regen_record_r;
  mv_t regen_mv_r;
  tag_t regen_tag_r;

  always_comb begin
    regen_cmd = '0;
    regen_cmd.part = PART_WHOLE;
    regen_cmd.header.ctu = i_ctu;
    regen_cmd.header.inter_slice = i_inter_slice;
    regen_cmd.header.intra = !i_regen_inter;
    regen_cmd.header.split0_inc = i_ctu_split_inc;
    if (i_regen_quad) begin
      regen_cmd.header.size = CU_16;
      regen_cmd.header.zidx = {i_quad, 2'b00};
      regen_cmd.header.split0_coded = (i_quad == 2'd0) && i_coded32;
      regen_cmd.header.split0 = 1'b1;
      regen_cmd.header.split1_coded = 1'b1;
      regen_cmd.header.split1 = 1'b0;
      regen_cmd.header.split1_inc = i_quad_split_inc;
      {regen_cmd.header.mpm_flag, regen_cmd.header.mpm_idx, regen_cmd.header.rem_mode} =
          mpm_code(i_quad_mpm, i_mode16);
      regen_cmd.header.cbf_luma = i_best16_cbf;
      {regen_cmd.header.cbf_cb, regen_cmd.header.cbf_cr} = i_chroma16_cbf;
      regen_cmd.header.ctu_end = (i_quad == i_last_zidx[3:2]);
    end else begin
      regen_cmd.header.size = CU_32;
      regen_cmd.header.split0_coded = 1'b1;
      regen_cmd.header.split0 = 1'b0;
      {regen_cmd.header.mpm_flag, regen_cmd.header.mpm_idx, regen_cmd.header.rem_mode} =
          mpm_code(i_ctu_mpm, i_mode32);
      regen_cmd.header.cbf_luma = i_best32_cbf;
      {regen_cmd.header.cbf_cb, regen_cmd.header.cbf_cr} = i_chroma32_cbf;
      regen_cmd.header.ctu_end = 1'b1;
    end
    if (i_regen_inter) begin
      regen_cmd.header.mpm_flag = 1'b0;
      regen_cmd.header.mpm_idx = '0;
      regen_cmd.header.rem_mode = '0;
      regen_cmd.header.mvd = i_regen_mvd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_regen_start) begin
      regen_record_r <= regen_cmd;
      regen_mv_r <= i_regen_inter ? i_regen_mv : '0;
    end
    if (i_regen_chroma_issue) regen_tag_r <= i_issue_tag;
  end

  // Records: the luma part of an 8x8 CU at its decision and the chroma part
  // once its chroma is costed, a regenerated CU at once
  assign o_record_valid = i_decide8 || i_chroma8 || i_regen_start;

  always_comb begin
    o_record = regen_cmd;
    if (i_decide8) begin
      o_record = luma_cmd;
    end else if (i_chroma8) begin
      o_record = pend_record_r;
      o_record.part = PART_CHROMA;
      o_record.header.cbf_cb = i_cbf;
      o_record.header.cbf_cr = i_cbf_cr;
    end
  end

  // Commits in coding order. An 8x8 winner commits its luma, which is already
  // in its slot, at the decision and its chroma in the cycle after the chroma
  // job is pushed, so the neighbour store holds only the next CU's chroma reads
  // for the chroma recon. A regenerated CU commits both after its chroma push.
  logic commit_valid_r;
  commit_t commit_r;
  logic commit_due_r;
  logic commit_take;
  logic luma8_due_r;
  logic chroma8_due_r;
  logic regen_due_r;
  logic load_luma8;
  logic load_chroma8;
  logic load_regen;
  logic load_final;
  tag_t winner_tag_r;

  assign commit_take  = commit_valid_r && i_commit_ready;
  assign load_luma8   = !commit_valid_r && luma8_due_r;
  assign load_chroma8 = !commit_valid_r && !luma8_due_r && chroma8_due_r;
  assign load_regen   = !commit_valid_r && !luma8_due_r && !chroma8_due_r && regen_due_r;
  assign load_final   = !commit_valid_r && i_final;

  always_ff @(posedge i_clk) begin
    if (i_decide8) winner_tag_r <= i_winner_tag;
  end

  // An inter CU records DC as its mode, as the format's neighbour rule reads it
  intra_mode_t regen_mode;

  always_comb begin
    regen_mode = (regen_record_r.header.size == CU_16) ? i_mode16 : i_mode32;
    if (!regen_record_r.header.intra) regen_mode = MODE_W'(MODE_DC);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      commit_valid_r <= 1'b0;
      commit_due_r <= 1'b0;
      luma8_due_r <= 1'b0;
      chroma8_due_r <= 1'b0;
      regen_due_r <= 1'b0;
    end else begin
      if (i_decide8) luma8_due_r <= 1'b1;
      else if (load_luma8) luma8_due_r <= 1'b0;
      if (i_chroma8_issue) chroma8_due_r <= 1'b1;
      else if (load_chroma8) chroma8_due_r <= 1'b0;
      if (i_regen_chroma_issue) regen_due_r <= 1'b1;
      else if (load_regen) regen_due_r <= 1'b0;

      // The next CU waits until the last commit of this one is accepted
      if (i_decide8 || i_regen_start) commit_due_r <= 1'b1;
      else if (commit_take && commit_r.kind == COMMIT_CU && commit_r.part != COMMIT_PART_LUMA)
        commit_due_r <= 1'b0;

      if (commit_take) commit_valid_r <= 1'b0;
      else if (load_luma8 || load_chroma8 || load_regen || load_final) commit_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_luma8 || load_chroma8) begin
      commit_r <= '{
          kind: COMMIT_CU,
          ctu: i_ctu,
          tag: load_luma8 ? winner_tag_r : chroma_tag_r,
          size: CU_8,
          zidx: pend_record_r.header.zidx,
          from_slot: 1'b1,
          slot: pend_record_r.slot,
          intra: pend_record_r.header.intra,
          mode: pend_mode_r,
          mv: pend_mv_r,
          part: load_luma8 ? COMMIT_PART_LUMA : COMMIT_PART_CHROMA
      };
    end else if (load_regen) begin
      commit_r <= '{
          kind: COMMIT_CU,
          ctu: i_ctu,
          tag: regen_tag_r,
          size: regen_record_r.header.size,
          zidx: regen_record_r.header.zidx,
          from_slot: 1'b0,
          slot: '0,
          intra: regen_record_r.header.intra,
          mode: regen_mode,
          mv: regen_mv_r,
          part: COMMIT_PART_BOTH
      };
    end else if (load_final) begin
      commit_r <= '{
          kind: COMMIT_CTU_FINAL,
          ctu: i_ctu,
          tag: '0,
          size: CU_32,
          zidx: '0,
          from_slot: 1'b0,
          slot: '0,
          intra: 1'b0,
          mode: '0,
          mv: '0,
          part: COMMIT_PART_BOTH
      };
    end
  end

  assign o_commit_valid = commit_valid_r;
  assign o_commit = commit_r;
  assign o_commit_due = commit_due_r;

  // Winner slot halves: committed and written, the luma half at the luma
  // commit and luma part, the chroma half at the chroma commit and part
  logic [1:0][SLOTS-1:0] committed_r;
  logic [1:0][SLOTS-1:0] written_r;
  logic [1:0][SLOTS-1:0] release_half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      committed_r <= '0;
      written_r   <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (release_half[h][s]) begin
            committed_r[h][s] <= 1'b0;
            written_r[h][s]   <= 1'b0;
          end else begin
            if (commit_take && commit_r.kind == COMMIT_CU && commit_r.from_slot &&
                (commit_r.part == COMMIT_PART_CHROMA) == (h == 1) && commit_r.slot == SLOT_W'(s))
            begin
              committed_r[h][s] <= 1'b1;
            end
            if (i_record_done && i_record_done_chroma == (h == 1) &&
                i_record_done_slot == SLOT_W'(s)) begin
              written_r[h][s] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign release_half = committed_r & written_r;
  assign o_slot_release = release_half[0];
  assign o_chroma_release = release_half[1];

  // Follow a winner's luma half from its decision through the luma commit
  always_comb begin
    o_winner_held = committed_r[0] | written_r[0];
    if (luma8_due_r) o_winner_held[pend_record_r.slot] = 1'b1;
    if (commit_valid_r && commit_r.part == COMMIT_PART_LUMA) o_winner_held[commit_r.slot] = 1'b1;
  end

  // Only the size and position of a regenerated record are read back
  logic unused_regen;
  assign unused_regen = ^regen_record_r;

  // Assertions
`ifndef SYNTHESIS
  a_commit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_commit_valid && !i_commit_ready |=> o_commit_valid && $stable(
      o_commit
  ))
  else $error("commit changed while stalled");

  a_final_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_final |-> !commit_valid_r && !luma8_due_r && !chroma8_due_r && !regen_due_r)
  else $error("CTU final commit with another commit waiting");

  a_chroma_after_luma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_decide8 |-> !luma8_due_r && !chroma8_due_r)
  else $error("8x8 decision with the previous CU's commit still waiting");

  a_record_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(
      {i_decide8, i_chroma8, i_regen_start}
  ))
  else $error("two records in one cycle");
`endif

endmodule
