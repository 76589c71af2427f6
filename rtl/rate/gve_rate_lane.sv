// Replay lane

module gve_rate_lane
  import gve_pkg::*;
  import gve_rate_pkg::*;
#(
    parameter bit          CHROMA = 1'b0,
    parameter int unsigned BINS   = 2
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    // Record beats of this half
    input  logic                    i_beat_valid,
    output logic                    o_beat_ready,
    input  syntax_beat_t            i_beat,
    // Bank operations of this half
    input  logic                    i_op_valid,
    output logic                    o_op_ready,
    input  bank_op_t                i_op,
    output logic                    o_op_apply,
    output bank_kind_e              o_op_kind,
    // Working bank updates, applied in slot order
    output logic         [BINS-1:0] o_update_valid,
    output ctx_bin_t     [BINS-1:0] o_update,
    // A regenerated record goes past its header only once the regeneration
    // job of this half has frozen its bank
    input  logic                    i_whole_ready,
    output logic                    o_whole_take,
    // Records replayed so far
    output seq_t                    o_count
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_HEAD,
    ST_RESID,
    ST_RESID_CR
  } state_e;

  localparam int unsigned HEAD_BINS = 9;

  state_e state_r;
  state_e state_nxt;
  cu_record_t header_r;
  logic [HEAD_BINS-1:0] head_left_r;
  logic [HEAD_BINS-1:0] head_left_nxt;
  seq_t count_r;
  logic last_group_seen_r;

  // Context walker of the residual blocks
  logic resid_group_valid;
  logic resid_group_ready;
  logic [BINS-1:0] resid_bin_valid;
  ctx_bin_t [BINS-1:0] resid_bin;
  logic resid_block_done;
  logic in_resid;

  gve_rate_walk #(
      .BINS(BINS)
  ) u_walk (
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

  // Header bins that the record codes, in syntax order
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HEAD_BINS-1:0] head_coded(input cu_record_t header);
    logic inter;
    logic x_nonzero;
    logic y_nonzero;
    if (CHROMA) return HEAD_BINS'(2'b11);
    inter = !header.intra;
    x_nonzero = (header.mvd.x != '0);
    y_nonzero = (header.mvd.y != '0);
    return {
      1'b1,
      inter && y_nonzero,
      inter && x_nonzero,
      inter,
      inter,
      header.intra,
      header.inter_slice,
      header.split1_coded,
      header.split0_coded
    };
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

  // List the header bins of the held record
  logic mvd_x_nonzero;
  logic mvd_y_nonzero;
  logic mvd_x_above_one;
  logic mvd_y_above_one;
  ctx_bin_t head_bin[HEAD_BINS];

  assign mvd_x_nonzero = (header_r.mvd.x != '0);
  assign mvd_y_nonzero = (header_r.mvd.y != '0);
  assign mvd_x_above_one = mvd_x_nonzero && (header_r.mvd.x != mvd_comp_t'(1)) &&
      (header_r.mvd.x != mvd_comp_t'(-1));
  assign mvd_y_above_one = mvd_y_nonzero && (header_r.mvd.y != mvd_comp_t'(1)) &&
      (header_r.mvd.y != mvd_comp_t'(-1));

  always_comb begin
    for (int b = 0; b < HEAD_BINS; b++) head_bin[b] = '0;
    if (CHROMA) begin
      head_bin[0] = '{ctx: CTX_CBF_CHROMA + ctx_idx_t'(header_r.intra), value: header_r.cbf_cb};
      head_bin[1] = '{ctx: CTX_CBF_CHROMA + ctx_idx_t'(header_r.intra), value: header_r.cbf_cr};
    end else begin
      head_bin[0] = '{ctx: CTX_SPLIT + ctx_idx_t'(header_r.split0_inc), value: header_r.split0};
      head_bin[1] = '{ctx: CTX_SPLIT + ctx_idx_t'(header_r.split1_inc), value: header_r.split1};
      head_bin[2] = '{ctx: CTX_INTER, value: !header_r.intra};
      head_bin[3] = '{ctx: CTX_MPM_FLAG, value: header_r.mpm_flag};
      head_bin[4] = '{ctx: CTX_MVD_GT0, value: mvd_x_nonzero};
      head_bin[5] = '{ctx: CTX_MVD_GT0, value: mvd_y_nonzero};
      head_bin[6] = '{ctx: CTX_MVD_GT1, value: mvd_x_above_one};
      head_bin[7] = '{ctx: CTX_MVD_GT1, value: mvd_y_above_one};
      head_bin[8] = '{ctx: CTX_CBF_LUMA + ctx_idx_t'(header_r.intra), value: header_r.cbf_luma};
    end
  end

  // Pick the next header bins, lowest first
  logic [BINS-1:0] head_valid;
  ctx_bin_t [BINS-1:0] head_pick;

  always_comb begin
    logic [HEAD_BINS-1:0] left;
    logic [HEAD_BINS-1:0] lowest;
    left = head_left_r;
    for (int s = 0; s < BINS; s++) begin
      lowest = left & (~left + HEAD_BINS'(1));
      head_valid[s] = |left;
      head_pick[s] = '0;
      for (int b = 0; b < HEAD_BINS; b++) begin
        if (lowest[b]) head_pick[s] = head_bin[b];
      end
      left = left & ~lowest;
    end
    head_left_nxt = left;
  end

  // Hold a regenerated record after its header until its half's job has
  // frozen its bank. A record without groups in this half would close at
  // once, and the next quadrant's snapshot would overwrite the bank that the
  // job is costed against.
  logic whole;
  logic head_done;

  assign whole = (header_r.size != CU_8);
  assign head_done = (head_left_nxt == '0) && (!whole || i_whole_ready);
  assign o_whole_take = (state_r == ST_HEAD) && head_done && whole;

  // Choose the residual state after the header
  state_e resid_first;

  always_comb begin
    if (CHROMA)
      resid_first = header_r.cbf_cb ? ST_RESID : (header_r.cbf_cr ? ST_RESID_CR : ST_IDLE);
    else resid_first = header_r.cbf_luma ? ST_RESID : ST_IDLE;
  end

  always_comb begin
    state_nxt = state_r;
    o_update_valid = '0;
    o_update = '0;
    case (state_r)
      ST_IDLE: begin
        if (o_beat_ready) state_nxt = ST_HEAD;
      end
      ST_HEAD: begin
        o_update_valid = head_valid;
        o_update = head_pick;
        if (head_done) state_nxt = resid_first;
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
      head_left_r <= '0;
      count_r <= '0;
      last_group_seen_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (state_r == ST_IDLE && o_beat_ready) head_left_r <= head_coded(i_beat.header);
      else if (state_r == ST_HEAD) head_left_r <= head_left_nxt;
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
  logic update_outside;

  always_comb begin
    update_outside = 1'b0;
    for (int s = 0; s < BINS; s++) begin
      if (o_update_valid[s] && ((o_update[s].ctx >= ctx_idx_t'(NUM_CTX_LUMA)) != CHROMA)) begin
        update_outside = 1'b1;
      end
    end
  end

  a_header_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r == ST_IDLE && i_beat_valid && !o_op_apply |-> !i_beat.is_group)
  else $error("replay group without a CU header");

  a_group_component :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      resid_group_valid |-> (i_beat.group.comp == COMP_Y) == !CHROMA)
  else $error("replay group of the other half");

  a_update_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !update_outside)
  else $error("replay bin outside the lane's half");

  a_update_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ((o_update_valid + 1'b1) & o_update_valid) == '0)
  else $error("replay bin slot used after an empty one");

  a_op_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_op_valid |-> seq_reached(
      i_op.seq, count_r
  ))
  else $error("bank operation behind the replay count");
`endif

endmodule
