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

  localparam int HEADER_W = $bits(cu_record_t);
  localparam int GROUP_W = $bits(syntax_group_t);
  localparam int HOLD_W = (HEADER_W > GROUP_W) ? HEADER_W : GROUP_W;

  state_e state_r;
  state_e state_step;
  state_e state_nxt;
  cu_record_t header_r;
  logic slice_start_r;
  logic slice_start_nxt;
  logic [CODE_W-1:0] code_bits_r;
  logic [CODE_W-1:0] code_bits_nxt;
  logic [CODE_LEN_W-1:0] code_len_r;
  logic [CODE_LEN_W-1:0] code_len_nxt;

  logic out_valid_r;
  bin_t out_bin_r;
  logic advance;
  logic offer_valid;
  logic emit;
  bin_t emit_bin;
  logic want_header;
  logic want_group;
  logic header_load;
  logic group_load;

  // Input hold
  logic active_r;
  logic hold_valid_r;
  logic hold_valid_nxt;
  logic hold_is_group_r;
  logic [HOLD_W-1:0] hold_bits_r;
  logic in_fire;
  logic beat_valid;
  syntax_beat_t beat;
  logic beat_take;

  // Residual engine
  logic resid_active;
  logic resid_take;
  logic resid_group_end;
  logic resid_block_end;
  logic resid_idle_next;
  bin_t resid_bin;
  logic in_resid;

  gve_bin_group u_resid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_load     (group_load),
      .i_group    (beat.group),
      .o_active   (resid_active),
      .o_bin      (resid_bin),
      .o_group_end(resid_group_end),
      .o_block_end(resid_block_end),
      .i_take     (resid_take)
  );

  function automatic logic is_resid(input state_e state);
    return (state == ST_RESID_Y) || (state == ST_RESID_CB) || (state == ST_RESID_CR);
  endfunction

  // First coded bin of a CU header
  function automatic state_e first_state(input logic split0_coded, input logic split1_coded,
                                         input logic inter_slice);
    if (split0_coded) return ST_SPLIT0;
    if (split1_coded) return ST_SPLIT1;
    return inter_slice ? ST_INTER : ST_MPM_FLAG;
  endfunction

  assign in_resid = is_resid(state_r);
  assign advance = !out_valid_r || i_bin_ready;
  assign offer_valid = (state_r != ST_IDLE) && (!in_resid || resid_active);
  assign emit = offer_valid && advance;
  assign resid_take = emit && in_resid;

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
  state_e after_cu;

  assign mvd_x_nonzero = (header_r.mvd.x != '0);
  assign mvd_y_nonzero = (header_r.mvd.y != '0);
  assign mvd_x_above_one = mvd_x_nonzero && (header_r.mvd.x != mvd_comp_t'(1)) && (header_r.mvd.x != mvd_comp_t'(-1));
  assign mvd_y_above_one = mvd_y_nonzero && (header_r.mvd.y != mvd_comp_t'(1)) && (header_r.mvd.y != mvd_comp_t'(-1));
  assign mvd_x_code = mvd_code(header_r.mvd.x, mvd_x_above_one);
  assign mvd_y_code = mvd_code(header_r.mvd.y, mvd_y_above_one);
  // CU size and position are not needed to binarize, and the first split flag is read on capture
  logic unused_header_fields;
  assign unused_header_fields = ^{header_r.size, header_r.zidx, header_r.split0_coded};

  assign after_split1 = header_r.inter_slice ? ST_INTER : ST_MPM_FLAG;
  assign after_cu = header_r.ctu_end ? ST_TERM : ST_IDLE;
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

  // Step through the coded header elements, one bin per state
  always_comb begin
    state_step = state_r;
    emit_bin = '0;
    emit_bin.kind = BIN_CTX;

    case (state_r)
      ST_IDLE: ;

      ST_SPLIT0: begin
        emit_bin.ctx = CTX_SPLIT + ctx_idx_t'(header_r.split0_inc);
        emit_bin.value = header_r.split0;
        state_step = header_r.split1_coded ? ST_SPLIT1 : after_split1;
      end

      ST_SPLIT1: begin
        emit_bin.ctx = CTX_SPLIT + ctx_idx_t'(header_r.split1_inc);
        emit_bin.value = header_r.split1;
        state_step = after_split1;
      end

      ST_INTER: begin
        emit_bin.ctx = CTX_INTER;
        emit_bin.value = !header_r.intra;
        state_step = header_r.intra ? ST_MPM_FLAG : ST_MVD_GT0_X;
      end

      ST_MPM_FLAG: begin
        emit_bin.ctx = CTX_MPM_FLAG;
        emit_bin.value = header_r.mpm_flag;
        state_step = ST_MODE_CODE;
      end

      ST_MODE_CODE, ST_MVD_CODE_X, ST_MVD_CODE_Y: begin
        emit_bin.kind = BIN_BYPASS;
        emit_bin.bypass = code_bits_r[CODE_W-1-:4];
        emit_bin.bypass_count = code_emit_count;
        if (code_len_r <= CODE_LEN_W'(4))
          state_step = (state_r == ST_MVD_CODE_X && mvd_y_nonzero) ? ST_MVD_CODE_Y : ST_CBF_Y;
      end

      ST_MVD_GT0_X: begin
        emit_bin.ctx = CTX_MVD_GT0;
        emit_bin.value = mvd_x_nonzero;
        state_step = ST_MVD_GT0_Y;
      end

      ST_MVD_GT0_Y: begin
        emit_bin.ctx   = CTX_MVD_GT0;
        emit_bin.value = mvd_y_nonzero;
        if (mvd_x_nonzero) state_step = ST_MVD_GT1_X;
        else if (mvd_y_nonzero) state_step = ST_MVD_GT1_Y;
        else state_step = ST_CBF_Y;
      end

      ST_MVD_GT1_X: begin
        emit_bin.ctx = CTX_MVD_GT1;
        emit_bin.value = mvd_x_above_one;
        state_step = mvd_y_nonzero ? ST_MVD_GT1_Y : ST_MVD_CODE_X;
      end

      ST_MVD_GT1_Y: begin
        emit_bin.ctx = CTX_MVD_GT1;
        emit_bin.value = mvd_y_above_one;
        state_step = mvd_x_nonzero ? ST_MVD_CODE_X : ST_MVD_CODE_Y;
      end

      ST_CBF_Y: begin
        emit_bin.ctx = CTX_CBF_LUMA + ctx_idx_t'(header_r.intra);
        emit_bin.value = header_r.cbf_luma;
        state_step = header_r.cbf_luma ? ST_RESID_Y : ST_CBF_CB;
      end

      ST_CBF_CB: begin
        emit_bin.ctx = CTX_CBF_CHROMA + ctx_idx_t'(header_r.intra);
        emit_bin.value = header_r.cbf_cb;
        state_step = ST_CBF_CR;
      end

      ST_CBF_CR: begin
        emit_bin.ctx   = CTX_CBF_CHROMA + ctx_idx_t'(header_r.intra);
        emit_bin.value = header_r.cbf_cr;
        if (header_r.cbf_cb) state_step = ST_RESID_CB;
        else if (header_r.cbf_cr) state_step = ST_RESID_CR;
        else state_step = after_cu;
      end

      // Pass residual bins through until the block's last one
      ST_RESID_Y, ST_RESID_CB, ST_RESID_CR: begin
        emit_bin = resid_bin;
        if (resid_block_end) begin
          case (state_r)
            ST_RESID_Y: state_step = ST_CBF_CB;
            ST_RESID_CB: state_step = header_r.cbf_cr ? ST_RESID_CR : after_cu;
            default: state_step = after_cu;
          endcase
        end
      end

      ST_TERM: begin
        emit_bin.kind = BIN_TERM;
        emit_bin.value = header_r.ctu.last;
        state_step = ST_IDLE;
      end

      default: state_step = ST_IDLE;
    endcase

    if (!emit) state_step = state_r;
  end

  // Hold off transfers while in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // Take beats into a one-beat hold so that the ready is registered
  // The engine reads the held beat first and otherwise the port, so a beat
  // that arrives while the engine wants one costs no cycle. The hold keeps
  // only the part of the beat that its kind uses.
  assign o_syntax_ready = active_r && !hold_valid_r;
  assign in_fire = i_syntax_valid && o_syntax_ready;
  assign beat_valid = hold_valid_r || in_fire;

  always_comb begin
    beat = i_syntax;
    if (hold_valid_r) begin
      beat.is_group = hold_is_group_r;
      beat.header = cu_record_t'(hold_bits_r[HEADER_W-1:0]);
      beat.group = syntax_group_t'(hold_bits_r[GROUP_W-1:0]);
    end
  end

  // Fetch the next beat behind the last bin of the current one
  assign resid_idle_next = !resid_active || (resid_take && resid_group_end);
  assign want_header = (state_step == ST_IDLE);
  assign want_group = is_resid(state_step) && resid_idle_next;
  assign header_load = want_header && beat_valid;
  assign group_load = want_group && beat_valid;
  assign beat_take = header_load || group_load;
  assign state_nxt = header_load ? first_state(
      beat.header.split0_coded, beat.header.split1_coded, beat.header.inter_slice
  ) : state_step;

  always_comb begin
    hold_valid_nxt = hold_valid_r;
    if (beat_take) hold_valid_nxt = 1'b0;
    if (in_fire && !beat_take) hold_valid_nxt = 1'b1;
    if (i_flush) hold_valid_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_fire) begin
      hold_is_group_r <= i_syntax.is_group;
      hold_bits_r <= i_syntax.is_group ? HOLD_W'(i_syntax.group) : HOLD_W'(i_syntax.header);
    end
  end

  // Load the codeword of a bypass state on entry
  always_comb begin
    code_bits_nxt = code_bits_r;
    code_len_nxt  = code_len_r;
    if (emit && state_step != state_r) begin
      case (state_step)
        ST_MODE_CODE: begin
          code_bits_nxt = mode_code.bits;
          code_len_nxt  = mode_code.length;
        end
        ST_MVD_CODE_X: begin
          code_bits_nxt = mvd_x_code.bits;
          code_len_nxt  = mvd_x_code.length;
        end
        ST_MVD_CODE_Y: begin
          code_bits_nxt = mvd_y_code.bits;
          code_len_nxt  = mvd_y_code.length;
        end
        default: ;
      endcase
    end else if (emit) begin
      code_bits_nxt = code_bits_r << 4;
      code_len_nxt  = code_len_r - CODE_LEN_W'(code_emit_count);
    end
  end

  always_comb begin
    slice_start_nxt = slice_start_r;
    if (emit) slice_start_nxt = 1'b0;
    if (header_load) slice_start_nxt = beat.header.ctu.first && (beat.header.zidx == '0);
  end

  // Header capture
  always_ff @(posedge i_clk) begin
    if (header_load) header_r <= beat.header;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
      slice_start_r <= 1'b0;
      code_bits_r <= '0;
      code_len_r <= '0;
      out_valid_r <= 1'b0;
      out_bin_r <= '0;
    end else begin
      state_r <= state_nxt;
      slice_start_r <= slice_start_nxt;
      code_bits_r <= code_bits_nxt;
      code_len_r <= code_len_nxt;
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

  a_header_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      header_load |-> !beat.is_group)
  else $error("level group arrived without a CU header");

  a_group_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) group_load |-> beat.is_group)
  else $error("CU header arrived inside a residual block");

  a_code_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r inside {ST_MODE_CODE, ST_MVD_CODE_X, ST_MVD_CODE_Y} |-> code_len_r != '0)
  else $error("empty header codeword in emission");

  a_syntax_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_syntax_valid && !o_syntax_ready |=> i_syntax_valid && $stable(
      i_syntax
  ))
  else $error("syntax input changed while stalled");

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_syntax_ready)
  else $error("syntax ready high in reset");

  a_hold_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      hold_valid_r && !beat_take |=> hold_valid_r && $stable(
      hold_bits_r
  ))
  else $error("held syntax beat lost");
`endif

endmodule
