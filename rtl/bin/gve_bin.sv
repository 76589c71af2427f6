// Binarizer

module gve_bin
  import gve_pkg::*;
  import gve_bin_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    input  logic         i_syntax_valid,
    output logic         o_syntax_ready,
    input  syntax_beat_t i_syntax,
    output logic         o_bin_valid,
    input  logic         i_bin_ready,
    output bin_t         o_bin
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_SPLIT0,
    ST_SPLIT1,
    ST_INTER,
    ST_MPM_FLAG,
    ST_MODE_CODE,
    ST_MVD_GT0_X,
    ST_MVD_GT0_Y,
    ST_MVD_GT1_X,
    ST_MVD_GT1_Y,
    ST_MVD_CODE_X,
    ST_MVD_CODE_Y,
    ST_CBF_Y,
    ST_RESID_Y,
    ST_CBF_CB,
    ST_CBF_CR,
    ST_RESID_CB,
    ST_RESID_CR,
    ST_TERM
  } state_e;

  state_e state_r;
  state_e state_nxt;
  cu_record_t header_r;
  logic slice_start_r;
  logic slice_start_nxt;
  logic [CODE_W-1:0] code_bits_r;
  logic [CODE_W-1:0] code_bits_nxt;
  logic [CODE_LEN_W-1:0] code_len_r;
  logic [CODE_LEN_W-1:0] code_len_nxt;
  logic last_group_seen_r;
  logic last_group_seen_nxt;
  logic block_done_seen_r;
  logic block_done_seen_nxt;

  logic out_valid_r;
  bin_t out_bin_r;
  logic advance;
  logic emit;
  bin_t emit_bin;

  // Residual engine
  logic resid_group_valid;
  logic resid_group_ready;
  logic resid_bin_valid;
  logic resid_bin_ready;
  bin_t resid_bin;
  logic resid_block_done;
  logic in_resid;
  logic resid_finished;

  gve_bin_resid u_resid (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_group_valid(resid_group_valid),
      .o_group_ready(resid_group_ready),
      .i_group      (i_syntax.group),
      .o_bin_valid  (resid_bin_valid),
      .i_bin_ready  (resid_bin_ready),
      .o_bin        (resid_bin),
      .o_block_done (resid_block_done)
  );

  assign in_resid = (state_r == ST_RESID_Y) || (state_r == ST_RESID_CB) || (state_r == ST_RESID_CR);
  assign resid_group_valid = in_resid && !last_group_seen_r && i_syntax_valid && i_syntax.is_group;
  assign resid_bin_ready = in_resid && advance;
  assign resid_finished = block_done_seen_r && !resid_bin_valid;
  assign advance = !out_valid_r || i_bin_ready;

  always_comb begin
    o_syntax_ready = 1'b0;
    if (state_r == ST_IDLE) o_syntax_ready = 1'b1;
    else if (in_resid && !last_group_seen_r) o_syntax_ready = resid_group_ready;
  end

  // Codewords of the header fields
  codeword_t mode_code;
  codeword_t mvd_x_code;
  codeword_t mvd_y_code;
  logic mvd_x_nonzero;
  logic mvd_y_nonzero;
  logic mvd_x_above_one;
  logic mvd_y_above_one;
  logic [2:0] code_emit_count;
  state_e after_split1;

  assign mvd_x_nonzero = (header_r.mvd.x != '0);
  assign mvd_y_nonzero = (header_r.mvd.y != '0);
  assign mvd_x_above_one = mvd_x_nonzero && (header_r.mvd.x != mvd_comp_t'(1)) && (header_r.mvd.x != mvd_comp_t'(-1));
  assign mvd_y_above_one = mvd_y_nonzero && (header_r.mvd.y != mvd_comp_t'(1)) && (header_r.mvd.y != mvd_comp_t'(-1));
  assign mvd_x_code = mvd_code(header_r.mvd.x, mvd_x_above_one);
  assign mvd_y_code = mvd_code(header_r.mvd.y, mvd_y_above_one);
  // CU size and position are not needed to binarize
  logic unused_header_fields;
  assign unused_header_fields = ^{header_r.size, header_r.zidx};

  assign after_split1 = header_r.inter_slice ? ST_INTER : ST_MPM_FLAG;
  assign code_emit_count = (code_len_r > CODE_LEN_W'(4)) ? 3'd4 : code_len_r[2:0];

  always_comb begin
    mode_code = '0;
    if (header_r.mpm_flag) begin
      mode_code.length = (header_r.mpm_idx == 2'd0) ? 6'd1 : 6'd2;
      mode_code.bits = {header_r.mpm_idx != 2'd0, header_r.mpm_idx == 2'd2, {(CODE_W - 2) {1'b0}}};
    end else begin
      mode_code.length = 6'd5;
      mode_code.bits   = {header_r.rem_mode, {(CODE_W - 5) {1'b0}}};
    end
  end

  // Header sequencer
  always_comb begin
    state_nxt = state_r;
    emit = 1'b0;
    emit_bin = '0;
    emit_bin.kind = BIN_CTX;
    code_bits_nxt = code_bits_r;
    code_len_nxt = code_len_r;
    last_group_seen_nxt = last_group_seen_r;
    block_done_seen_nxt = block_done_seen_r || resid_block_done;
    slice_start_nxt = slice_start_r;

    case (state_r)
      ST_IDLE: ;

      ST_SPLIT0: begin
        if (!header_r.split0_coded) begin
          state_nxt = ST_SPLIT1;
        end else if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = CTX_SPLIT + ctx_idx_t'(header_r.split0_inc);
          emit_bin.value = header_r.split0;
          state_nxt = ST_SPLIT1;
        end
      end

      ST_SPLIT1: begin
        if (!header_r.split1_coded) begin
          state_nxt = after_split1;
        end else if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = CTX_SPLIT + ctx_idx_t'(header_r.split1_inc);
          emit_bin.value = header_r.split1;
          state_nxt = after_split1;
        end
      end

      ST_INTER: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = CTX_INTER;
          emit_bin.value = !header_r.intra;
          state_nxt = header_r.intra ? ST_MPM_FLAG : ST_MVD_GT0_X;
        end
      end

      ST_MPM_FLAG: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = CTX_MPM_FLAG;
          emit_bin.value = header_r.mpm_flag;
          code_bits_nxt = mode_code.bits;
          code_len_nxt = mode_code.length;
          state_nxt = ST_MODE_CODE;
        end
      end

      ST_MODE_CODE, ST_MVD_CODE_X, ST_MVD_CODE_Y: begin
        if (code_len_r == '0) begin
          if (state_r == ST_MVD_CODE_X) begin
            code_bits_nxt = mvd_y_code.bits;
            code_len_nxt = mvd_y_nonzero ? mvd_y_code.length : '0;
            state_nxt = ST_MVD_CODE_Y;
          end else begin
            state_nxt = ST_CBF_Y;
          end
        end else if (advance) begin
          emit = 1'b1;
          emit_bin.kind = BIN_BYPASS;
          emit_bin.bypass = code_bits_r[CODE_W-1-:4];
          emit_bin.bypass_count = code_emit_count;
          code_bits_nxt = code_bits_r << 4;
          code_len_nxt = code_len_r - CODE_LEN_W'(code_emit_count);
        end
      end

      ST_MVD_GT0_X: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = CTX_MVD_GT0;
          emit_bin.value = mvd_x_nonzero;
          state_nxt = ST_MVD_GT0_Y;
        end
      end

      ST_MVD_GT0_Y: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = CTX_MVD_GT0;
          emit_bin.value = mvd_y_nonzero;
          state_nxt = ST_MVD_GT1_X;
        end
      end

      ST_MVD_GT1_X: begin
        if (!mvd_x_nonzero) begin
          state_nxt = ST_MVD_GT1_Y;
        end else if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = CTX_MVD_GT1;
          emit_bin.value = mvd_x_above_one;
          state_nxt = ST_MVD_GT1_Y;
        end
      end

      ST_MVD_GT1_Y: begin
        if (!mvd_y_nonzero || advance) begin
          if (mvd_y_nonzero) begin
            emit = 1'b1;
            emit_bin.ctx = CTX_MVD_GT1;
            emit_bin.value = mvd_y_above_one;
          end
          code_bits_nxt = mvd_x_code.bits;
          code_len_nxt = mvd_x_nonzero ? mvd_x_code.length : '0;
          state_nxt = ST_MVD_CODE_X;
        end
      end

      ST_CBF_Y: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = CTX_CBF_LUMA + ctx_idx_t'(header_r.intra);
          emit_bin.value = header_r.cbf_luma;
          last_group_seen_nxt = 1'b0;
          block_done_seen_nxt = 1'b0;
          state_nxt = header_r.cbf_luma ? ST_RESID_Y : ST_CBF_CB;
        end
      end

      ST_CBF_CB, ST_CBF_CR: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = CTX_CBF_CHROMA + ctx_idx_t'(header_r.intra);
          emit_bin.value = (state_r == ST_CBF_CB) ? header_r.cbf_cb : header_r.cbf_cr;
          last_group_seen_nxt = 1'b0;
          block_done_seen_nxt = 1'b0;
          if (state_r == ST_CBF_CB) state_nxt = ST_CBF_CR;
          else if (header_r.cbf_cb) state_nxt = ST_RESID_CB;
          else if (header_r.cbf_cr) state_nxt = ST_RESID_CR;
          else state_nxt = ST_TERM;
        end
      end

      // Residual bins pass straight through until the block is drained
      ST_RESID_Y, ST_RESID_CB, ST_RESID_CR: begin
        if (resid_group_valid && resid_group_ready && i_syntax.group.last)
          last_group_seen_nxt = 1'b1;
        if (resid_bin_valid && advance) begin
          emit = 1'b1;
          emit_bin = resid_bin;
        end
        if (resid_finished) begin
          last_group_seen_nxt = 1'b0;
          block_done_seen_nxt = 1'b0;
          case (state_r)
            ST_RESID_Y: state_nxt = ST_CBF_CB;
            ST_RESID_CB: state_nxt = header_r.cbf_cr ? ST_RESID_CR : ST_TERM;
            default: state_nxt = ST_TERM;
          endcase
        end
      end

      ST_TERM: begin
        if (!header_r.ctu_end) begin
          state_nxt = ST_IDLE;
        end else if (advance) begin
          emit = 1'b1;
          emit_bin.kind = BIN_TERM;
          emit_bin.value = header_r.ctu.last;
          state_nxt = ST_IDLE;
        end
      end

      default: state_nxt = ST_IDLE;
    endcase

    if (emit) slice_start_nxt = 1'b0;
  end

  // Header capture
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_syntax_valid) header_r <= i_syntax.header;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
      slice_start_r <= 1'b0;
      code_bits_r <= '0;
      code_len_r <= '0;
      last_group_seen_r <= 1'b0;
      block_done_seen_r <= 1'b0;
      out_valid_r <= 1'b0;
      out_bin_r <= '0;
    end else begin
      code_bits_r <= code_bits_nxt;
      code_len_r <= code_len_nxt;
      last_group_seen_r <= last_group_seen_nxt;
      block_done_seen_r <= block_done_seen_nxt;
      if (state_r == ST_IDLE && i_syntax_valid) begin
        state_r <= ST_SPLIT0;
        slice_start_r <= i_syntax.header.ctu.first && (i_syntax.header.zidx == '0);
      end else begin
        state_r <= state_nxt;
        slice_start_r <= slice_start_nxt;
      end
      if (emit) begin
        out_valid_r <= 1'b1;
        out_bin_r <= emit_bin;
        out_bin_r.ctx_reset <= slice_start_r;
        out_bin_r.ctu <= header_r.ctu;
      end else if (i_bin_ready) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  assign o_bin_valid = out_valid_r;
  assign o_bin = out_bin_r;

  // Assertions
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_bin_valid && !i_bin_ready |=> o_bin_valid && $stable(
      o_bin
  ))
  else $error("bin output changed while stalled");

  a_header_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r == ST_IDLE && i_syntax_valid |-> !i_syntax.is_group)
  else $error("level group arrived without a CU header");

  a_group_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      in_resid && !last_group_seen_r && i_syntax_valid |-> i_syntax.is_group)
  else $error("CU header arrived inside a residual block");

  a_syntax_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_syntax_valid && !o_syntax_ready |=> i_syntax_valid && $stable(
      i_syntax
  ))
  else $error("syntax input changed while stalled");
`endif

endmodule
