// Replay lane

module gve_rate_lane
  import gve_pkg::*;
  import gve_rate_pkg::*;
#(
    parameter bit CHROMA = 1'b0
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    // Record beats of this half
    input  logic         i_beat_valid,
    output logic         o_beat_ready,
    input  syntax_beat_t i_beat,
    // Bank operations of this half
    input  logic         i_op_valid,
    output logic         o_op_ready,
    input  bank_op_t     i_op,
    output logic         o_op_apply,
    output bank_kind_e   o_op_kind,
    // Working bank update
    output logic         o_update_valid,
    output ctx_bin_t     o_update,
    // Records replayed so far
    output seq_t         o_count
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SPLIT0,
    ST_SPLIT1,
    ST_INTER,
    ST_MPM,
    ST_MVD_GT0_X,
    ST_MVD_GT0_Y,
    ST_MVD_GT1_X,
    ST_MVD_GT1_Y,
    ST_CBF,
    ST_CBF_CR,
    ST_RESID,
    ST_RESID_CR
  } state_e;

  state_e state_r;
  state_e state_nxt;
  cu_record_t header_r;
  seq_t count_r;
  logic last_group_seen_r;

  // Context walker of the residual blocks
  logic resid_group_valid;
  logic resid_group_ready;
  logic resid_bin_valid;
  ctx_bin_t resid_bin;
  logic resid_block_done;
  logic in_resid;

  gve_rate_walk u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_group_valid(resid_group_valid),
      .o_group_ready(resid_group_ready),
      .i_group      (i_beat.group),
      .o_bin_valid  (resid_bin_valid),
      .o_bin        (resid_bin),
      .o_block_done (resid_block_done)
  );

  assign in_resid = (state_r == ST_RESID) || (state_r == ST_RESID_CR);
  assign resid_group_valid = in_resid && !last_group_seen_r && i_beat_valid && i_beat.is_group;

  // First header state after the split flags: bins that are not coded take
  // no cycle
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic state_e header_next(input cu_record_t header, input state_e from);
    if (from == ST_IDLE && header.split0_coded) return ST_SPLIT0;
    if ((from == ST_IDLE || from == ST_SPLIT0) && header.split1_coded) return ST_SPLIT1;
    if (header.inter_slice) return ST_INTER;
    return header.intra ? ST_MPM : ST_MVD_GT0_X;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bank operations wait for the record count they name
  assign o_op_apply = (state_r == ST_IDLE) && i_op_valid && (i_op.seq == count_r);
  assign o_op_ready = o_op_apply;
  assign o_op_kind  = i_op.kind;

  always_comb begin
    o_beat_ready = 1'b0;
    if (state_r == ST_IDLE) o_beat_ready = !o_op_apply && i_beat_valid && !i_beat.is_group;
    else if (in_resid && !last_group_seen_r) o_beat_ready = resid_group_ready;
  end

  // Header bins
  logic mvd_x_nonzero;
  logic mvd_y_nonzero;
  logic mvd_x_above_one;
  logic mvd_y_above_one;

  assign mvd_x_nonzero = (header_r.mvd.x != '0);
  assign mvd_y_nonzero = (header_r.mvd.y != '0);
  assign mvd_x_above_one = mvd_x_nonzero && (header_r.mvd.x != mvd_comp_t'(1)) &&
      (header_r.mvd.x != mvd_comp_t'(-1));
  assign mvd_y_above_one = mvd_y_nonzero && (header_r.mvd.y != mvd_comp_t'(1)) &&
      (header_r.mvd.y != mvd_comp_t'(-1));

  always_comb begin
    state_nxt = state_r;
    o_update_valid = 1'b0;
    o_update = '0;
    case (state_r)
      ST_IDLE: begin
        if (o_beat_ready) state_nxt = CHROMA ? ST_CBF : header_next(i_beat.header, ST_IDLE);
      end
      ST_SPLIT0: begin
        o_update_valid = 1'b1;
        o_update = '{ctx: CTX_SPLIT + ctx_idx_t'(header_r.split0_inc), value: header_r.split0};
        state_nxt = header_next(header_r, ST_SPLIT0);
      end
      ST_SPLIT1: begin
        o_update_valid = 1'b1;
        o_update = '{ctx: CTX_SPLIT + ctx_idx_t'(header_r.split1_inc), value: header_r.split1};
        state_nxt = header_next(header_r, ST_SPLIT1);
      end
      ST_INTER: begin
        o_update_valid = header_r.inter_slice;
        o_update = '{ctx: CTX_INTER, value: !header_r.intra};
        state_nxt = header_r.intra ? ST_MPM : ST_MVD_GT0_X;
      end
      ST_MPM: begin
        o_update_valid = 1'b1;
        o_update = '{ctx: CTX_MPM_FLAG, value: header_r.mpm_flag};
        state_nxt = ST_CBF;
      end
      ST_MVD_GT0_X: begin
        o_update_valid = 1'b1;
        o_update = '{ctx: CTX_MVD_GT0, value: mvd_x_nonzero};
        state_nxt = ST_MVD_GT0_Y;
      end
      ST_MVD_GT0_Y: begin
        o_update_valid = 1'b1;
        o_update = '{ctx: CTX_MVD_GT0, value: mvd_y_nonzero};
        state_nxt = ST_MVD_GT1_X;
      end
      ST_MVD_GT1_X: begin
        o_update_valid = mvd_x_nonzero;
        o_update = '{ctx: CTX_MVD_GT1, value: mvd_x_above_one};
        state_nxt = ST_MVD_GT1_Y;
      end
      ST_MVD_GT1_Y: begin
        o_update_valid = mvd_y_nonzero;
        o_update = '{ctx: CTX_MVD_GT1, value: mvd_y_above_one};
        state_nxt = ST_CBF;
      end
      ST_CBF: begin
        o_update_valid = 1'b1;
        if (CHROMA) begin
          o_update  = '{ctx: CTX_CBF_CHROMA + ctx_idx_t'(header_r.intra), value: header_r.cbf_cb};
          state_nxt = ST_CBF_CR;
        end else begin
          o_update  = '{ctx: CTX_CBF_LUMA + ctx_idx_t'(header_r.intra), value: header_r.cbf_luma};
          state_nxt = header_r.cbf_luma ? ST_RESID : ST_IDLE;
        end
      end
      ST_CBF_CR: begin
        o_update_valid = 1'b1;
        o_update = '{ctx: CTX_CBF_CHROMA + ctx_idx_t'(header_r.intra), value: header_r.cbf_cr};
        if (header_r.cbf_cb) state_nxt = ST_RESID;
        else if (header_r.cbf_cr) state_nxt = ST_RESID_CR;
        else state_nxt = ST_IDLE;
      end
      ST_RESID, ST_RESID_CR: begin
        o_update_valid = resid_bin_valid;
        o_update = resid_bin;
        if (resid_block_done) begin
          if (CHROMA && state_r == ST_RESID && header_r.cbf_cr) state_nxt = ST_RESID_CR;
          else state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && o_beat_ready) header_r <= i_beat.header;
  end

  // A record is done in the cycle that applies its last bin
  logic record_done;

  assign record_done = (state_r != ST_IDLE) && (state_nxt == ST_IDLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
      count_r <= '0;
      last_group_seen_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (record_done) count_r <= count_r + 1'b1;
      if (in_resid && resid_block_done) begin
        last_group_seen_r <= 1'b0;
      end else if (resid_group_valid && resid_group_ready && i_beat.group.last) begin
        last_group_seen_r <= 1'b1;
      end
    end
  end

  assign o_count = count_r;

  // Other header fields and bin fields are not replayed
  logic unused_fields;
  assign unused_fields = ^{i_op.luma, i_op.chroma, i_op.split_coded, i_op.split_inc, header_r};

  // Assertions
`ifndef SYNTHESIS
  a_header_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r == ST_IDLE && i_beat_valid && !o_op_apply |-> !i_beat.is_group)
  else $error("replay group without a CU header");

  a_group_component :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      resid_group_valid |-> (i_beat.group.comp == COMP_Y) == !CHROMA)
  else $error("replay group of the other half");

  a_update_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_update_valid |-> (o_update.ctx >= ctx_idx_t'(NUM_CTX_LUMA)) == CHROMA)
  else $error("replay bin outside the lane's half");

  a_op_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_op_valid |-> seq_reached(
      i_op.seq, count_r
  ))
  else $error("bank operation behind the replay count");
`endif

endmodule
