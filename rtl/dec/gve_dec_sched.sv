// Decision sequencer

module gve_dec_sched
  import gve_pkg::*;
  import gve_job_pkg::job_desc_t;
  import gve_job_pkg::FRAME_P;
  import gve_rate_pkg::*;
  import gve_dec_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  job_desc_t                 i_job_table       [8],
    // CTUs with their source in a slot
    input  logic                      i_ctu_valid,
    output logic                      o_ctu_ready,
    input  ctu_tag_t                  i_ctu,
    output logic                      o_src_release,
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
    input  logic         [SLOT_W-1:0] i_record_done_slot,
    input  logic                      i_record_idle,
    output logic                      o_region_valid,
    output region_op_e                o_region_op
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_START,
    ST_RESET_BANKS,
    ST_SNAP_CTU,
    ST_MARK_CTU,
    ST_QUAD_WAIT,
    ST_SNAP_QUAD,
    ST_MARK_QUAD,
    ST_INFO,
    ST_LUMA_ISSUE,
    ST_LUMA_WAIT,
    ST_CHROMA_ISSUE,
    ST_CHROMA_WAIT,
    ST_RECORD,
    ST_COMMIT,
    ST_NEXT,
    ST_DRAIN,
    ST_COMMIT_REGION,
    ST_COMMIT_CTU
  } state_e;

  localparam int unsigned BLOCKS = 16;

  state_e state_r;
  state_e state_nxt;

  // CTU in decision and its geometry
  ctu_tag_t ctu_r;
  job_desc_t job;
  logic [BLOCKS-1:0] in_picture_r;
  logic [3:0] quad_whole_r;
  logic ctu_whole_r;
  logic [ZIDX_W-1:0] last_z_r;
  logic [ZIDX_W-1:0] z_r;
  logic [ZIDX_W-1:0] z_nxt;
  logic [BLOCKS-1:0] in_picture;
  logic [3:0] quad_whole;
  logic ctu_whole;
  logic [ZIDX_W-1:0] last_z;
  logic [ZIDX_W-1:0] next_z;
  logic more_cus;

  assign job = i_job_table[ctu_r.job];

  logic [PIC_DIM_W:0] pic_width;
  logic [PIC_DIM_W:0] pic_height;

  assign pic_width  = (PIC_DIM_W + 1)'(job.width);
  assign pic_height = (PIC_DIM_W + 1)'(job.height);

  always_comb begin
    logic [PIC_DIM_W:0] base_x;
    logic [PIC_DIM_W:0] base_y;
    base_x = (PIC_DIM_W + 1)'({ctu_r.x, 5'd0});
    base_y = (PIC_DIM_W + 1)'({ctu_r.y, 5'd0});
    for (int z = 0; z < BLOCKS; z++) begin
      logic [PIC_DIM_W:0] block_x;
      logic [PIC_DIM_W:0] block_y;
      block_x = base_x + (PIC_DIM_W + 1)'({zorder_x(ZIDX_W'(z)), 3'd0});
      block_y = base_y + (PIC_DIM_W + 1)'({zorder_y(ZIDX_W'(z)), 3'd0});
      in_picture[z] = (block_x < pic_width) && (block_y < pic_height);
    end
    for (int q = 0; q < 4; q++) begin
      logic [PIC_DIM_W:0] quad_x;
      logic [PIC_DIM_W:0] quad_y;
      quad_x = base_x + (PIC_DIM_W + 1)'((q % 2) * 16 + 16);
      quad_y = base_y + (PIC_DIM_W + 1)'((q / 2) * 16 + 16);
      quad_whole[q] = (quad_x <= pic_width) && (quad_y <= pic_height);
    end
    ctu_whole = quad_whole[3];
    last_z = '0;
    for (int z = 0; z < BLOCKS; z++) begin
      if (in_picture[z]) last_z = ZIDX_W'(z);
    end
  end

  // Next coded CU in z-order
  always_comb begin
    next_z   = z_r;
    more_cus = 1'b0;
    for (int z = BLOCKS - 1; z >= 0; z--) begin
      if (in_picture_r[z] && ZIDX_W'(z) > z_r) begin
        next_z   = ZIDX_W'(z);
        more_cus = 1'b1;
      end
    end
  end

  // Neighbour queries run ahead of the CU loop
  logic query_valid_r;
  nbr_query_t query_r;
  logic [ZIDX_W:0] walk_r;
  logic walk_active_r;
  logic nbr_valid;
  logic nbr_pop;
  nbr_info_t nbr;

  assign o_query_valid = query_valid_r;
  assign o_query = query_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      query_valid_r <= 1'b0;
      query_r <= '0;
      walk_r <= '0;
      walk_active_r <= 1'b0;
    end else begin
      if (state_r == ST_START) begin
        walk_r <= '0;
        walk_active_r <= 1'b1;
      end else if (walk_active_r && (!query_valid_r || i_query_ready)) begin
        if (walk_r == (ZIDX_W + 1)'(BLOCKS)) begin
          walk_active_r <= 1'b0;
          query_valid_r <= 1'b0;
        end else begin
          query_valid_r <= in_picture_r[walk_r[ZIDX_W-1:0]];
          query_r.ctu <= ctu_r;
          query_r.size <= CU_8;
          query_r.zidx <= walk_r[ZIDX_W-1:0];
          walk_r <= walk_r + 1'b1;
        end
      end else if (query_valid_r && i_query_ready) begin
        query_valid_r <= 1'b0;
      end
    end
  end

  logic [2:0] nbr_count;

  gve_fifo #(
      .WIDTH($bits(nbr_info_t)),
      .DEPTH(4)
  ) u_nbr_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_info_nbr_valid),
      .o_push_ready(o_info_nbr_ready),
      .i_push_data (i_info_nbr),
      .o_pop_valid (nbr_valid),
      .i_pop_ready (nbr_pop),
      .o_pop_data  (nbr),
      .o_count     (nbr_count)
  );

  // Decided CUs of the CTU
  block_state_t blocks_r[BLOCKS];

  // Neighbours of the CU at z_r
  nbr_cu_t left;
  nbr_cu_t above;
  intra_mode_t cand_left;
  intra_mode_t cand_above;
  logic [2:0][MODE_W-1:0] mpm;
  mpm_code_t mpm_dc;
  logic [1:0] split0_inc;
  logic [1:0] split1_inc;

  always_comb begin
    logic [1:0] bx;
    logic [1:0] by;
    block_state_t inner;
    bx = zorder_x(z_r);
    by = zorder_y(z_r);
    inner = '0;
    left = nbr.left;
    above = nbr.above;
    if (bx != 2'd0) begin
      inner = blocks_r[zorder_index(bx-2'd1, by)];
      left = '{
          available: 1'b1,
          depth: inner.depth,
          intra: inner.intra,
          mode: inner.mode,
          mv: inner.mv
      };
    end
    if (by != 2'd0) begin
      inner = blocks_r[zorder_index(bx, by-2'd1)];
      above = '{
          available: 1'b1,
          depth: inner.depth,
          intra: inner.intra,
          mode: inner.mode,
          mv: inner.mv
      };
    end
    cand_left = (left.available && left.intra) ? left.mode : MODE_W'(MODE_DC);
    cand_above = (above.available && above.intra) ? above.mode : MODE_W'(MODE_DC);
    mpm = mpm_list(cand_left, cand_above);
    mpm_dc = mpm_code(mpm, MODE_W'(MODE_DC));
    split0_inc = 2'(left.available && left.depth > 2'd0) +
        2'(above.available && above.depth > 2'd0);
    split1_inc = 2'(left.available && left.depth > 2'd1) +
        2'(above.available && above.depth > 2'd1);
  end

  // CU header fields held through the CU
  mpm_code_t mpm_r;
  logic [1:0] split0_inc_r;
  logic [1:0] split1_inc_r;

  // Slot allocation
  logic [SLOTS-1:0] slot_busy_r;
  logic [SLOTS-1:0] slot_committed_r;
  logic [SLOTS-1:0] slot_written_r;
  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] free_slot;
  logic slot_free;

  // Allocate round robin, so a slot that was just committed is reused last
  logic [SLOT_W-1:0] alloc_ptr_r;

  always_comb begin
    logic [SLOT_W-1:0] candidate;
    free_slot = '0;
    slot_free = 1'b0;
    candidate = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      candidate = alloc_ptr_r + SLOT_W'(i);
      if (!slot_busy_r[candidate]) begin
        free_slot = candidate;
        slot_free = 1'b1;
      end
    end
  end

  // Job and bank pushes are registered, at most every other cycle, so the
  // readies seen at the decision still hold when the push lands.
  logic job_push_r;
  rdo_job_t job_r;
  logic bank_push_r;
  bank_op_t bank_op_r;
  logic info_push_r;
  tag_t tag_r;
  tag_t luma_tag_r;
  tag_t chroma_tag_r;
  logic push_room;
  logic issue;
  logic send_op;
  seq_t record_seq_r;

  assign push_room = !job_push_r && !bank_push_r && !info_push_r;
  assign issue = ((state_r == ST_LUMA_ISSUE && slot_free) || state_r == ST_CHROMA_ISSUE) &&
      push_room && i_job_ready && i_bank_ready && i_info_ready;
  assign send_op = (state_r inside {ST_RESET_BANKS, ST_SNAP_CTU, ST_SNAP_QUAD}) &&
      push_room && i_bank_ready;

  rdo_job_t job_nxt;

  always_comb begin
    job_nxt = '0;
    job_nxt.tag = tag_r;
    job_nxt.ctu = ctu_r;
    job_nxt.size = CU_8;
    job_nxt.zidx = z_r;
    job_nxt.chroma = (state_r == ST_CHROMA_ISSUE);
    job_nxt.intra = 1'b1;
    job_nxt.mode = MODE_W'(MODE_DC);
    job_nxt.mpm_flag = mpm_r.flag;
    job_nxt.mpm_idx = mpm_r.index;
    job_nxt.rem_mode = mpm_r.remainder;
    job_nxt.run = RUN_STORE;
    job_nxt.slot = (state_r == ST_CHROMA_ISSUE) ? slot_r : free_slot;
    job_nxt.bank = BANK_WORK;
    job_nxt.qp = job.qp;
    job_nxt.inter_slice = (job.frame_type == FRAME_P);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      job_push_r <= 1'b0;
      job_r <= '0;
      bank_push_r <= 1'b0;
      bank_op_r <= '0;
      info_push_r <= 1'b0;
      tag_r <= '0;
    end else begin
      job_push_r  <= issue;
      bank_push_r <= issue || send_op;
      info_push_r <= issue;
      if (issue) begin
        job_r <= job_nxt;
        tag_r <= tag_r + 1'b1;
        bank_op_r <= '{
            kind: BANK_GATE,
            luma: !job_nxt.chroma,
            chroma: job_nxt.chroma,
            seq: record_seq_r,
            split_coded: 1'b0,
            split_inc: 2'd0
        };
      end else if (send_op) begin
        bank_op_r.luma <= 1'b1;
        bank_op_r.chroma <= 1'b1;
        bank_op_r.seq <= record_seq_r;
        case (state_r)
          ST_RESET_BANKS: bank_op_r.kind <= BANK_RESET;
          ST_SNAP_CTU: bank_op_r.kind <= BANK_SNAP_CTU;
          default: bank_op_r.kind <= BANK_SNAP_QUAD;
        endcase
      end
    end
  end

  assign o_job_push = job_push_r;
  assign o_job = job_r;
  assign o_bank_valid = bank_push_r;
  assign o_bank_op = bank_op_r;
  assign o_info_valid = info_push_r;
  assign o_info = '{run: job_r.run, slot: job_r.slot, chroma: job_r.chroma};
  assign o_info_tag = job_r.tag;
  assign o_clear_valid = issue && (state_r == ST_LUMA_ISSUE);
  assign o_clear_slot = free_slot;

  // Candidate costs in issue order
  logic cost_valid;
  logic cost_take;
  logic [COST_W-1:0] cost;
  tag_t cost_tag;
  logic cost_cbf;
  logic cost_cbf_cr;
  logic [COST_W-1:0] split_cost;

  assign cost_take = cost_valid && (state_r == ST_LUMA_WAIT || state_r == ST_CHROMA_WAIT);

  gve_dec_cost u_cost (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_qp        (job.qp),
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

  // Decision of the CU
  logic [COST_W-1:0] best_cost_r;
  logic [COST_W-1:0] candidate_min_r;
  logic [COST_W-1:0] chroma_cost_r;
  logic cbf_luma_r;
  logic cbf_cb_r;
  logic cbf_cr_r;

  // Record of the decided CU
  record_cmd_t record;

  always_comb begin
    record = '0;
    record.slot = slot_r;
    record.header.ctu = ctu_r;
    record.header.size = CU_8;
    record.header.zidx = z_r;
    record.header.split0_coded = (z_r == '0) && ctu_whole_r;
    record.header.split0 = 1'b1;
    record.header.split0_inc = split0_inc_r;
    record.header.split1_coded = (z_r[1:0] == 2'd0) && quad_whole_r[z_r[3:2]];
    record.header.split1 = 1'b1;
    record.header.split1_inc = split1_inc_r;
    record.header.inter_slice = (job.frame_type == FRAME_P);
    record.header.intra = 1'b1;
    record.header.mpm_flag = mpm_r.flag;
    record.header.mpm_idx = mpm_r.index;
    record.header.rem_mode = mpm_r.remainder;
    record.header.cbf_luma = cbf_luma_r;
    record.header.cbf_cb = cbf_cb_r;
    record.header.cbf_cr = cbf_cr_r;
    record.header.ctu_end = (z_r == last_z_r);
  end

  assign o_record_valid = (state_r == ST_RECORD);
  assign o_record = record;

  // Commits to the neighbour store
  logic commit_valid_r;
  commit_t commit_r;

  assign o_commit_valid = commit_valid_r;
  assign o_commit = commit_r;

  // Sequencer
  always_comb begin
    state_nxt = state_r;
    z_nxt = z_r;
    case (state_r)
      ST_IDLE: if (i_ctu_valid) state_nxt = ST_START;
      ST_START: state_nxt = ctu_r.first ? ST_RESET_BANKS : ST_SNAP_CTU;
      ST_RESET_BANKS: if (send_op) state_nxt = ST_SNAP_CTU;
      ST_SNAP_CTU: if (send_op) state_nxt = ST_MARK_CTU;
      ST_MARK_CTU: begin
        z_nxt = '0;
        state_nxt = ST_SNAP_QUAD;
      end
      ST_QUAD_WAIT: if (i_record_idle) state_nxt = ST_SNAP_QUAD;
      ST_SNAP_QUAD: if (send_op) state_nxt = ST_MARK_QUAD;
      ST_MARK_QUAD: state_nxt = ST_INFO;
      ST_INFO: if (nbr_valid) state_nxt = ST_LUMA_ISSUE;
      ST_LUMA_ISSUE: if (issue) state_nxt = ST_LUMA_WAIT;
      ST_LUMA_WAIT: if (cost_take) state_nxt = ST_CHROMA_ISSUE;
      ST_CHROMA_ISSUE: if (issue) state_nxt = ST_CHROMA_WAIT;
      ST_CHROMA_WAIT: if (cost_take) state_nxt = ST_RECORD;
      ST_RECORD: if (i_record_ready) state_nxt = ST_COMMIT;
      ST_COMMIT: if (commit_valid_r && i_commit_ready) state_nxt = ST_NEXT;
      ST_NEXT: begin
        if (more_cus) begin
          z_nxt = next_z;
          state_nxt = (next_z[1:0] == 2'd0) ? ST_QUAD_WAIT : ST_INFO;
        end else begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: if (i_record_idle && slot_busy_r == '0) state_nxt = ST_COMMIT_REGION;
      ST_COMMIT_REGION: state_nxt = ST_COMMIT_CTU;
      ST_COMMIT_CTU: if (commit_valid_r && i_commit_ready) state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
  end

  assign o_ctu_ready = (state_r == ST_IDLE);
  assign nbr_pop = (state_r == ST_INFO) && nbr_valid;
  assign o_region_valid = (state_r == ST_MARK_CTU) || (state_r == ST_MARK_QUAD) ||
      (state_r == ST_COMMIT_REGION);
  always_comb begin
    case (state_r)
      ST_MARK_CTU: o_region_op = REGION_MARK_CTU;
      ST_MARK_QUAD: o_region_op = REGION_MARK_QUAD;
      ST_COMMIT_REGION: o_region_op = REGION_COMMIT;
      default: o_region_op = REGION_NONE;
    endcase
  end

  logic cu_committed;

  assign cu_committed = (state_r == ST_COMMIT) && commit_valid_r && i_commit_ready;

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
      ctu_r <= '0;
      z_r <= '0;
      in_picture_r <= '0;
      quad_whole_r <= '0;
      ctu_whole_r <= 1'b0;
      last_z_r <= '0;
      record_seq_r <= '0;
      slot_busy_r <= '0;
      slot_committed_r <= '0;
      slot_written_r <= '0;
      slot_r <= '0;
      alloc_ptr_r <= '0;
      luma_tag_r <= '0;
      chroma_tag_r <= '0;
      commit_valid_r <= 1'b0;
      commit_r <= '0;
      o_src_release <= 1'b0;
    end else begin
      state_r <= state_nxt;
      z_r <= z_nxt;
      o_src_release <= 1'b0;

      if (state_r == ST_IDLE && i_ctu_valid) ctu_r <= i_ctu;
      if (state_r == ST_START) begin
        in_picture_r <= in_picture;
        quad_whole_r <= quad_whole;
        ctu_whole_r <= ctu_whole;
        last_z_r <= last_z;
      end

      // Slots: busy from allocation until committed and written
      if (issue && state_r == ST_LUMA_ISSUE) begin
        slot_r <= free_slot;
        alloc_ptr_r <= free_slot + 1'b1;
        luma_tag_r <= tag_r;
      end
      if (issue && state_r == ST_CHROMA_ISSUE) chroma_tag_r <= tag_r;
      for (int s = 0; s < SLOTS; s++) begin
        if (issue && state_r == ST_LUMA_ISSUE && free_slot == SLOT_W'(s)) begin
          slot_busy_r[s] <= 1'b1;
          slot_committed_r[s] <= 1'b0;
          slot_written_r[s] <= 1'b0;
        end else begin
          if (cu_committed && slot_r == SLOT_W'(s)) begin
            slot_committed_r[s] <= 1'b1;
          end
          if (i_record_done && i_record_done_slot == SLOT_W'(s)) slot_written_r[s] <= 1'b1;
          if (slot_committed_r[s] && slot_written_r[s]) slot_busy_r[s] <= 1'b0;
        end
      end

      if (state_r == ST_RECORD && i_record_ready) record_seq_r <= record_seq_r + 1'b1;

      // Commit requests
      if (commit_valid_r && i_commit_ready) begin
        commit_valid_r <= 1'b0;
      end else if (state_r == ST_RECORD && i_record_ready) begin
        commit_valid_r <= 1'b1;
        commit_r <= '{
            kind: COMMIT_CU,
            ctu: ctu_r,
            tag: chroma_tag_r,
            size: CU_8,
            zidx: z_r,
            from_slot: 1'b1,
            slot: slot_r,
            intra: 1'b1,
            mode: MODE_W'(MODE_DC),
            mv: '0
        };
      end else if (state_r == ST_COMMIT_REGION) begin
        commit_valid_r <= 1'b1;
        commit_r <= '{
            kind: COMMIT_CTU_FINAL,
            ctu: ctu_r,
            tag: '0,
            size: CU_32,
            zidx: '0,
            from_slot: 1'b0,
            slot: '0,
            intra: 1'b0,
            mode: '0,
            mv: '0
        };
      end
      if (state_r == ST_COMMIT_CTU && commit_valid_r && i_commit_ready) o_src_release <= 1'b1;
    end
  end

  // Decision state and the CU table
  always_ff @(posedge i_clk) begin
    if (state_r == ST_INFO && nbr_valid) begin
      mpm_r <= mpm_dc;
      split0_inc_r <= split0_inc;
      split1_inc_r <= split1_inc;
    end
    if (state_r == ST_INFO) candidate_min_r <= '1;
    if (state_r == ST_LUMA_WAIT && cost_take) begin
      best_cost_r <= cost;
      if (cost < candidate_min_r) candidate_min_r <= cost;
      cbf_luma_r <= cost_cbf;
    end
    if (state_r == ST_CHROMA_WAIT && cost_take) begin
      chroma_cost_r <= cost;
      cbf_cb_r <= cost_cbf;
      cbf_cr_r <= cost_cbf_cr;
    end
    if (state_r == ST_RECORD && i_record_ready) begin
      blocks_r[z_r] <= '{depth: 2'd2, intra: 1'b1, mode: MODE_W'(MODE_DC), mv: '0};
    end
  end

  // Chroma cost joins the split-path sum in the full decision
  logic unused_state;
  assign unused_state = ^{job, left.mv, above.mv, chroma_cost_r, nbr_count, split_cost};

  // Assertions
`ifndef SYNTHESIS
  a_luma_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      cost_take && state_r == ST_LUMA_WAIT |-> cost_tag == luma_tag_r)
  else $error("luma result out of issue order");

  a_chroma_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      cost_take && state_r == ST_CHROMA_WAIT |-> cost_tag == chroma_tag_r)
  else $error("chroma result out of issue order");

  a_chosen_cost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r == ST_CHROMA_ISSUE |-> best_cost_r <= candidate_min_r)
  else $error("chosen cost above an evaluated candidate");

  a_job_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_job_push |-> i_job_ready && i_bank_ready)
  else $error("job pushed while a consumer was full");

  a_commit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_commit_valid && !i_commit_ready |=> o_commit_valid && $stable(
      o_commit
  ))
  else $error("commit changed while stalled");

  a_query_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_query_valid && !i_query_ready |=> o_query_valid && $stable(
      o_query
  ))
  else $error("query changed while stalled");

  a_slot_reuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      issue && state_r == ST_LUMA_ISSUE |-> !slot_busy_r[free_slot])
  else $error("store job issued into a busy slot");

  a_ctu_end_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_record_valid && o_record.header.ctu_end |-> !more_cus)
  else $error("CTU end flagged before its last CU");
`endif

endmodule
