// Inverse transform pass scheduler

module gve_inv_sched
  import gve_pkg::*;
  import gve_inv_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic                   i_store_full,
    input  blk_t                   i_store_blk,
    output logic                   o_store_release,
    input  logic [ROB_COUNT_W-1:0] i_rob_free,
    input  logic [  ROB_PTR_W-1:0] i_rob_alloc_beat,
    output logic                   o_rob_alloc,
    output logic [            2:0] o_rob_alloc_beats,
    input  op_t                    i_done_op,
    output op_t                    o_op
);

  // Current sequence
  logic                     run_r;
  logic                     run_nxt;
  pass_e                    pass_r;
  pass_e                    pass_nxt;
  tb_size_e                 size_r;
  tb_size_e                 size_nxt;
  logic     [SLOT_ID_W-1:0] slot_r;
  logic     [SLOT_ID_W-1:0] slot_nxt;
  logic     [ QP_DIV_W-1:0] qp_div_r;
  logic     [ QP_DIV_W-1:0] qp_div_nxt;
  logic     [ QP_MOD_W-1:0] qp_mod_r;
  logic     [ QP_MOD_W-1:0] qp_mod_nxt;
  logic     [VEC_IDX_W-1:0] vec_r;
  logic     [VEC_IDX_W-1:0] vec_nxt;
  logic     [  PHASE_W-1:0] phase_r;
  logic     [  PHASE_W-1:0] phase_nxt;
  logic     [ROB_PTR_W-1:0] rob_base_r;
  logic     [ROB_PTR_W-1:0] rob_base_nxt;
  logic                     prefer_row_r;
  logic                     prefer_row_nxt;

  // Transpose slots
  logic     [    SLOTS-1:0] busy_r;
  logic     [    SLOTS-1:0] busy_nxt;
  logic     [    SLOTS-1:0] written_r;
  logic     [    SLOTS-1:0] written_nxt;
  logic                     small_written_r;
  logic     [SLOT_ID_W-1:0] small_slot_r;

  logic                     rob_ok;
  logic                     emit;
  logic                     vec_end;
  logic                     last_vec;
  logic                     large_written;
  logic                     last_op;
  logic                     choose;
  logic     [    SLOTS-1:0] release_mask;
  logic     [    SLOTS-1:0] busy_after;
  logic                     col_slot_ok;
  logic     [SLOT_ID_W-1:0] col_slot;
  logic     [    SLOTS-1:0] col_mask;
  logic                     can_col;
  logic                     can_row;
  logic                     start_col;
  logic                     start_row;

  logic                     pend_push_ready;
  logic                     pend_valid;
  pend_t                    pend_head;
  pend_t                    pend_in;
  logic     [          3:0] pend_count;

  // Issue of the current cycle
  assign rob_ok = (pass_r == PASS_COL) || (phase_r != '0) ||
      (i_rob_free >= ROB_COUNT_W'(last_phase_of(
      size_r
  )) + 1'b1);
  assign emit = run_r && rob_ok;
  assign vec_end = (phase_r == last_phase_of(size_r));
  assign last_vec = (vec_r == last_vec_of(size_r, pass_r));
  assign last_op = emit && vec_end && last_vec;

  always_comb begin
    o_op          = '0;
    o_op.valid    = emit;
    o_op.pass     = pass_r;
    o_op.size     = size_r;
    o_op.vec      = vec_r;
    o_op.phase    = phase_r;
    o_op.last     = last_op;
    o_op.slot     = slot_r;
    o_op.qp_div   = qp_div_r;
    o_op.qp_mod   = qp_mod_r;
    o_op.rob_beat = (phase_r == '0) ? i_rob_alloc_beat : rob_base_r;
  end

  assign o_rob_alloc = emit && (pass_r == PASS_ROW) && (phase_r == '0);
  assign o_rob_alloc_beats = 3'(last_phase_of(size_r)) + 3'd1;
  assign o_store_release = last_op && (pass_r == PASS_COL);
  assign large_written = last_op && phase_major(pass_r, size_r);

  // Slots freed by the last read of a block can be taken in the same cycle,
  // to avoid a bubble between 8x8 blocks
  always_comb begin
    release_mask = '0;
    if (last_op && pass_r == PASS_ROW) begin
      release_mask[slot_r] = 1'b1;
      if (size_r == TB_8) begin
        release_mask[slot_r+1'b1] = 1'b1;
      end
      if (is_large(size_r)) begin
        release_mask[tail_half_of(slot_r)] = 1'b1;
        release_mask[tail_half_of(slot_r)+1'b1] = 1'b1;
      end
    end
  end

  // First half of the tail buffer of a large block
  function automatic logic [SLOT_ID_W-1:0] tail_half_of(logic [SLOT_ID_W-1:0] slot);
    return (slot == SLOT_RAM_ALT) ? SLOT_ID_W'(2) : SLOT_ID_W'(0);
  endfunction

  assign busy_after = busy_r & ~release_mask;

  // Slot for the first pass of the stored block. A large block also takes
  // the two halves of the flip-flop buffer that holds its tail.
  always_comb begin
    col_slot_ok = 1'b0;
    col_slot    = '0;
    col_mask    = '0;
    case (i_store_blk.size)
      TB_16, TB_32: begin
        if (!busy_after[SLOT_RAM] && !busy_after[SLOT_RAM_ALT]) begin
          if (busy_after[1:0] == 2'b00) begin
            col_slot_ok = 1'b1;
            col_slot    = SLOT_RAM;
          end else if (busy_after[3:2] == 2'b00) begin
            col_slot_ok = 1'b1;
            col_slot    = SLOT_RAM_ALT;
          end
        end
      end
      TB_8: begin
        if (busy_after[1:0] == 2'b00) begin
          col_slot_ok = 1'b1;
          col_slot    = 3'd0;
        end else if (busy_after[3:2] == 2'b00) begin
          col_slot_ok = 1'b1;
          col_slot    = 3'd2;
        end
      end
      default: begin
        for (int s = FF_HALVES - 1; s >= 0; s--) begin
          if (!busy_after[s]) begin
            col_slot_ok = 1'b1;
            col_slot    = SLOT_ID_W'(s);
          end
        end
      end
    endcase
    col_mask[col_slot] = 1'b1;
    if (i_store_blk.size == TB_8) begin
      col_mask[col_slot+1'b1] = 1'b1;
    end
    if (is_large(i_store_blk.size)) begin
      col_mask[tail_half_of(col_slot)] = 1'b1;
      col_mask[tail_half_of(col_slot)+1'b1] = 1'b1;
    end
  end

  // Choose the next sequence. First and second passes alternate when both are
  // ready, so back-to-back 8x8 blocks keep the datapath busy.
  assign choose = !run_r || last_op;
  assign can_col = i_store_full && !(run_r && pass_r == PASS_COL) && col_slot_ok && pend_push_ready;
  assign can_row = pend_valid
      && (written_r[pend_head.slot] || (large_written && (pend_head.slot == slot_r)));
  assign start_col = choose && can_col && (!can_row || !prefer_row_r);
  assign start_row = choose && can_row && !start_col;

  assign pend_in.size = i_store_blk.size;
  assign pend_in.slot = col_slot;

  gve_fifo #(
      .WIDTH($bits(pend_t)),
      .DEPTH(8)
  ) u_pend (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(start_col),
      .o_push_ready(pend_push_ready),
      .i_push_data (pend_in),
      .o_pop_valid (pend_valid),
      .i_pop_ready (start_row),
      .o_pop_data  (pend_head),
      .o_count     (pend_count)
  );

  // Sequence state
  always_comb begin
    run_nxt        = run_r;
    pass_nxt       = pass_r;
    size_nxt       = size_r;
    slot_nxt       = slot_r;
    qp_div_nxt     = qp_div_r;
    qp_mod_nxt     = qp_mod_r;
    vec_nxt        = vec_r;
    phase_nxt      = phase_r;
    rob_base_nxt   = rob_base_r;
    prefer_row_nxt = prefer_row_r;
    busy_nxt       = busy_after;
    written_nxt    = written_r & ~release_mask;

    if (o_rob_alloc) begin
      rob_base_nxt = i_rob_alloc_beat;
    end

    if (emit) begin
      if (phase_major(pass_r, size_r)) begin
        if (last_vec) begin
          vec_nxt   = '0;
          phase_nxt = phase_r + 1'b1;
        end else begin
          vec_nxt = vec_r + 1'b1;
        end
      end else if (vec_end) begin
        phase_nxt = '0;
        vec_nxt   = vec_r + 1'b1;
      end else begin
        phase_nxt = phase_r + 1'b1;
      end
    end

    if (last_op) begin
      run_nxt = 1'b0;
    end

    if (start_col) begin
      run_nxt        = 1'b1;
      pass_nxt       = PASS_COL;
      size_nxt       = i_store_blk.size;
      slot_nxt       = col_slot;
      qp_div_nxt     = i_store_blk.qp_div;
      qp_mod_nxt     = i_store_blk.qp_mod;
      vec_nxt        = '0;
      phase_nxt      = '0;
      prefer_row_nxt = 1'b1;
      busy_nxt       = busy_after | col_mask;
      written_nxt    = written_nxt & ~col_mask;
    end else if (start_row) begin
      run_nxt        = 1'b1;
      pass_nxt       = PASS_ROW;
      size_nxt       = pend_head.size;
      slot_nxt       = pend_head.slot;
      vec_nxt        = '0;
      phase_nxt      = '0;
      prefer_row_nxt = 1'b0;
    end

    // First pass written back. A large block's second pass may start right
    // after its last first-pass cycle: its first rows were written long before,
    // and the tail that is still in the pipe is read last.
    if (small_written_r) begin
      written_nxt[small_slot_r] = 1'b1;
    end
    if (large_written) begin
      written_nxt[slot_r] = 1'b1;
    end

    if (i_flush) begin
      run_nxt        = 1'b0;
      prefer_row_nxt = 1'b0;
      busy_nxt       = '0;
      written_nxt    = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= 1'b0;
      pass_r       <= PASS_COL;
      size_r       <= TB_4;
      slot_r       <= '0;
      qp_div_r     <= '0;
      qp_mod_r     <= '0;
      vec_r        <= '0;
      phase_r      <= '0;
      rob_base_r   <= '0;
      prefer_row_r <= 1'b0;
      busy_r       <= '0;
      written_r    <= '0;
    end else begin
      run_r        <= run_nxt;
      pass_r       <= pass_nxt;
      size_r       <= size_nxt;
      slot_r       <= slot_nxt;
      qp_div_r     <= qp_div_nxt;
      qp_mod_r     <= qp_mod_nxt;
      vec_r        <= vec_nxt;
      phase_r      <= phase_nxt;
      rob_base_r   <= rob_base_nxt;
      prefer_row_r <= prefer_row_nxt;
      busy_r       <= busy_nxt;
      written_r    <= written_nxt;
    end
  end

  // Mark a small block written one cycle after its last write. On time, the
  // second pass of a 4x4 block becomes ready in the cycle in which the next
  // block's first pass can start, the second pass wins, and back-to-back 4x4
  // blocks settle at 5 cycles each instead of 4.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      small_written_r <= 1'b0;
    end else begin
      small_written_r <= i_done_op.valid && i_done_op.pass == PASS_COL && i_done_op.last
          && !is_large(i_done_op.size) && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    small_slot_r <= i_done_op.slot;
  end

  logic unused_store_fields;
  assign unused_store_fields = ^{i_store_blk.tag, i_store_blk.empty, i_store_blk.job_last, i_store_blk.intra, i_store_blk.keep, pend_count,
                                i_done_op};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_col |-> (busy_r & ~release_mask & col_mask) == '0)
  else $error("gve_inv_sched: transpose slot allocated twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_row |-> busy_r[pend_head.slot])
  else $error("gve_inv_sched: second pass of a free slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_op.valid && i_done_op.pass == PASS_COL |-> busy_r[i_done_op.slot])
  else $error("gve_inv_sched: first pass written to a free slot");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rob_alloc |-> i_rob_free >= ROB_COUNT_W'(o_rob_alloc_beats))
  else $error("gve_inv_sched: reorder buffer overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_col |-> !start_row)
  else $error("gve_inv_sched: two sequences started at once");
`endif

endmodule
