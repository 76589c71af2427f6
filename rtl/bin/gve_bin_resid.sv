// Residual block binarizer

module gve_bin_resid
  import gve_pkg::*;
  import gve_bin_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    input  logic         i_group_valid,
    output logic         o_group_ready,
    input  level_group_t i_group,
    output logic         o_bin_valid,
    input  logic         i_bin_ready,
    output bin_t         o_bin,
    output logic         o_block_done
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PREP,
    ST_LAST_X,
    ST_LAST_Y,
    ST_LAST_SUFFIX,
    ST_CSBF,
    ST_SIG,
    ST_GT1,
    ST_GT2,
    ST_SIGN,
    ST_REM_LOAD,
    ST_REM_EMIT
  } state_e;

  localparam int unsigned ABS_W = LEVEL_W - 1;

  state_e state_r;
  state_e state_nxt;

  // Group held while its bins are emitted
  logic [GROUP_SIZE-1:0] sig_r;
  logic [GROUP_SIZE-1:0][ABS_W-1:0] packed_abs_r;
  logic [GROUP_SIZE-1:0] packed_neg_r;
  logic [4:0] sig_count_r;
  logic chroma_r;
  tb_size_e coded_r;
  logic [3:0] group_r;
  logic first_r;
  logic last_r;

  // Block state
  logic [3:0] last_x_r;
  logic [3:0] last_y_r;
  logic [3:0] last_group_r;
  logic [3:0] last_pos_r;
  logic [15:0] csbf_map_r;
  logic [1:0] c1_r;

  // Group state
  logic infer_dc_r;
  logic [3:0] position_r;
  logic [1:0] ctx_set_r;
  logic [3:0] coeff_r;
  logic [4:0] gt2_coeff_r;
  logic [2:0] rice_r;
  logic [2:0] bin_count_r;
  logic [CODE_W-1:0] code_bits_r;
  logic [CODE_LEN_W-1:0] code_len_r;

  // Output register
  logic out_valid_r;
  bin_t out_bin_r;
  logic advance;
  logic emit;
  bin_t emit_bin;

  // Next-state registers written by the sequencer
  logic [3:0] position_nxt;
  logic [3:0] coeff_nxt;
  logic [2:0] bin_count_nxt;
  logic [1:0] c1_nxt;
  logic [1:0] ctx_set_nxt;
  logic [4:0] gt2_coeff_nxt;
  logic [2:0] rice_nxt;
  logic infer_dc_nxt;
  logic [15:0] csbf_map_nxt;
  logic [CODE_W-1:0] code_bits_nxt;
  logic [CODE_LEN_W-1:0] code_len_nxt;
  logic block_done_nxt;
  logic block_done_r;

  // Derived values of the held group
  pos4_t group_xy;
  logic [3:0] group_raster;
  logic csbf_right;
  logic csbf_below;
  logic [1:0] prev_csbf;
  logic [2:0] x_prefix;
  logic [2:0] y_prefix;
  logic [2:0] cmax;
  logic [1:0] x_suffix_len;
  logic [1:0] y_suffix_len;
  logic [3:0] x_suffix;
  logic [3:0] y_suffix;
  logic [ABS_W-1:0] coeff_abs;
  logic [ABS_W-1:0] base_level;
  logic [ABS_W-1:0] remainder;
  codeword_t rem_code;
  logic [4:0] gt1_limit;
  logic [3:0] sig_start;
  logic [2:0] emit_count;
  logic [3:0] suffix_bits;

  assign group_xy = group_pos(group_r, coded_r);
  assign group_raster = {group_xy.y, group_xy.x};
  assign csbf_right = (group_xy.x < groups_max(coded_r)) ? csbf_map_r[group_raster+4'd1] : 1'b0;
  assign csbf_below = (group_xy.y < groups_max(coded_r)) ? csbf_map_r[group_raster+4'd4] : 1'b0;
  assign prev_csbf = {csbf_below, csbf_right};
  assign x_prefix = last_prefix(last_x_r);
  assign y_prefix = last_prefix(last_y_r);
  assign cmax = last_cmax(coded_r);
  assign x_suffix_len = (x_prefix > 3'd3) ? 2'((x_prefix >> 1) - 3'd1) : 2'd0;
  assign y_suffix_len = (y_prefix > 3'd3) ? 2'((y_prefix >> 1) - 3'd1) : 2'd0;
  assign x_suffix = last_x_r - last_min(x_prefix);
  assign y_suffix = last_y_r - last_min(y_prefix);
  assign suffix_bits = ((x_suffix & ((4'd1 << x_suffix_len) - 4'd1)) << y_suffix_len) |
      (y_suffix & ((4'd1 << y_suffix_len) - 4'd1));
  assign coeff_abs = packed_abs_r[coeff_r];
  assign gt1_limit = (sig_count_r > 5'd8) ? 5'd8 : sig_count_r;
  assign sig_start = (group_r == last_group_r && first_r) ? last_pos_r - 4'd1 : 4'd15;

  always_comb begin
    if ({1'b0, coeff_r} >= 5'd8) base_level = ABS_W'(1);
    else if ({1'b0, coeff_r} == gt2_coeff_r) base_level = ABS_W'(3);
    else base_level = ABS_W'(2);
  end

  assign remainder = coeff_abs - base_level;
  assign rem_code = remainder_code(remainder, rice_r);
  assign emit_count = (code_len_r > CODE_LEN_W'(4)) ? 3'd4 : code_len_r[2:0];

  assign advance = !out_valid_r || i_bin_ready;

  // Sequencer
  always_comb begin
    state_nxt = state_r;
    emit = 1'b0;
    emit_bin = '0;
    emit_bin.kind = BIN_CTX;
    position_nxt = position_r;
    coeff_nxt = coeff_r;
    bin_count_nxt = bin_count_r;
    c1_nxt = c1_r;
    ctx_set_nxt = ctx_set_r;
    gt2_coeff_nxt = gt2_coeff_r;
    rice_nxt = rice_r;
    infer_dc_nxt = infer_dc_r;
    csbf_map_nxt = csbf_map_r;
    code_bits_nxt = code_bits_r;
    code_len_nxt = code_len_r;
    block_done_nxt = 1'b0;

    case (state_r)
      ST_IDLE: ;

      // Start of group: block state on the first beat
      ST_PREP: begin
        if (first_r) begin
          csbf_map_nxt = '0;
          c1_nxt = 2'd1;
          bin_count_nxt = 3'd0;
          state_nxt = ST_LAST_X;
        end else begin
          state_nxt = ST_CSBF;
        end
      end

      ST_LAST_X: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = last_ctx(chroma_r, 1'b0, coded_r, bin_count_r);
          emit_bin.value = (bin_count_r < x_prefix);
          if (bin_count_r == x_prefix || bin_count_r + 3'd1 == cmax) begin
            bin_count_nxt = 3'd0;
            state_nxt = ST_LAST_Y;
          end else begin
            bin_count_nxt = bin_count_r + 3'd1;
          end
        end
      end

      ST_LAST_Y: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = last_ctx(chroma_r, 1'b1, coded_r, bin_count_r);
          emit_bin.value = (bin_count_r < y_prefix);
          if (bin_count_r == y_prefix || bin_count_r + 3'd1 == cmax) begin
            bin_count_nxt = 3'd0;
            state_nxt = (x_suffix_len != 2'd0 || y_suffix_len != 2'd0) ? ST_LAST_SUFFIX : ST_CSBF;
          end else begin
            bin_count_nxt = bin_count_r + 3'd1;
          end
        end
      end

      // Both suffixes fit in one bypass beat of at most four bins
      ST_LAST_SUFFIX: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.kind = BIN_BYPASS;
          emit_bin.bypass_count = 3'(x_suffix_len) + 3'(y_suffix_len);
          emit_bin.bypass = suffix_bits << (3'd4 - emit_bin.bypass_count);
          state_nxt = ST_CSBF;
        end
      end

      // Coded group flag, coded only between the last group and group 0
      ST_CSBF: begin
        position_nxt = sig_start;
        coeff_nxt = 4'd0;
        if (group_r != 4'd0 && !(first_r && group_r == last_group_r)) begin
          if (advance) begin
            emit = 1'b1;
            emit_bin.ctx = (chroma_r ? CTX_CSBF_CHROMA : CTX_CSBF_LUMA) + ctx_idx_t'({csbf_right | csbf_below});
            emit_bin.value = |sig_r;
            infer_dc_nxt = |sig_r;
            csbf_map_nxt[group_raster] = |sig_r;
            state_nxt = (|sig_r) ? ST_SIG : ST_IDLE;
            block_done_nxt = !(|sig_r) && last_r;
          end
        end else begin
          infer_dc_nxt = 1'b0;
          csbf_map_nxt[group_raster] = 1'b1;
          if (first_r && group_r == last_group_r && last_pos_r == 4'd0) state_nxt = ST_GT1;
          else state_nxt = ST_SIG;
        end
      end

      // Significance flags in reverse scan order
      ST_SIG: begin
        if (position_r == 4'd0 && infer_dc_r) begin
          state_nxt = ST_GT1;
        end else if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = sig_ctx(chroma_r, coded_r, group_xy, group_r, position_r, prev_csbf);
          emit_bin.value = sig_r[position_r];
          if (sig_r[position_r]) infer_dc_nxt = 1'b0;
          if (position_r == 4'd0) state_nxt = ST_GT1;
          else position_nxt = position_r - 4'd1;
        end
      end

      // Greater-than-one flags of the first eight coefficients
      ST_GT1: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = (chroma_r ? CTX_GT1_CHROMA : CTX_GT1_LUMA) + ctx_idx_t'({ctx_set_r, c1_r});
          emit_bin.value = (coeff_abs > ABS_W'(1));
          if (coeff_abs > ABS_W'(1)) begin
            c1_nxt = 2'd0;
            if (gt2_coeff_r == 5'd16) gt2_coeff_nxt = {1'b0, coeff_r};
          end else if (c1_r == 2'd1 || c1_r == 2'd2) begin
            c1_nxt = c1_r + 2'd1;
          end
          if ({1'b0, coeff_r} + 5'd1 == gt1_limit) begin
            coeff_nxt = 4'd0;
            state_nxt = (gt2_coeff_nxt != 5'd16) ? ST_GT2 : ST_SIGN;
          end else begin
            coeff_nxt = coeff_r + 4'd1;
          end
        end
      end

      ST_GT2: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.ctx = (chroma_r ? CTX_GT2_CHROMA : CTX_GT2_LUMA) + ctx_idx_t'(ctx_set_r);
          emit_bin.value = (packed_abs_r[gt2_coeff_r[3:0]] > ABS_W'(2));
          state_nxt = ST_SIGN;
        end
      end

      // Signs, four per beat
      ST_SIGN: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.kind = BIN_BYPASS;
          emit_bin.bypass = {
            packed_neg_r[coeff_r],
            packed_neg_r[coeff_r+4'd1],
            packed_neg_r[coeff_r+4'd2],
            packed_neg_r[coeff_r+4'd3]
          };
          if ({1'b0, coeff_r} + 5'd4 >= sig_count_r) begin
            emit_bin.bypass_count = 3'(sig_count_r - {1'b0, coeff_r});
            coeff_nxt = 4'd0;
            rice_nxt = 3'd0;
            state_nxt = ST_REM_LOAD;
          end else begin
            emit_bin.bypass_count = 3'd4;
            coeff_nxt = coeff_r + 4'd4;
          end
        end
      end

      // Remainders: load one codeword, then emit it four bins at a time
      ST_REM_LOAD: begin
        if (coeff_abs >= base_level) begin
          code_bits_nxt = rem_code.bits;
          code_len_nxt  = rem_code.length;
          if (coeff_abs > (ABS_W'(3) << rice_r) && rice_r != 3'd4) rice_nxt = rice_r + 3'd1;
          state_nxt = ST_REM_EMIT;
        end else if ({1'b0, coeff_r} + 5'd1 == sig_count_r) begin
          state_nxt = ST_IDLE;
          block_done_nxt = last_r;
        end else begin
          coeff_nxt = coeff_r + 4'd1;
        end
      end

      ST_REM_EMIT: begin
        if (advance) begin
          emit = 1'b1;
          emit_bin.kind = BIN_BYPASS;
          emit_bin.bypass = code_bits_r[CODE_W-1-:4];
          emit_bin.bypass_count = emit_count;
          code_bits_nxt = code_bits_r << 4;
          code_len_nxt = code_len_r - CODE_LEN_W'(emit_count);
          if (code_len_r <= CODE_LEN_W'(4)) begin
            if ({1'b0, coeff_r} + 5'd1 == sig_count_r) begin
              state_nxt = ST_IDLE;
              block_done_nxt = last_r;
            end else begin
              coeff_nxt = coeff_r + 4'd1;
              state_nxt = ST_REM_LOAD;
            end
          end
        end
      end

      default: state_nxt = ST_IDLE;
    endcase

    // Enter the level flags of a group, or finish a group with no level
    if (state_nxt == ST_GT1 && state_r != ST_GT1 && sig_count_r == 5'd0) begin
      state_nxt = ST_IDLE;
      block_done_nxt = last_r;
    end else if (state_nxt == ST_GT1 && state_r != ST_GT1) begin
      ctx_set_nxt = ((!chroma_r && group_r != 4'd0) ? 2'd2 : 2'd0) + ((c1_r == 2'd0) ? 2'd1 : 2'd0);
      c1_nxt = 2'd1;
      coeff_nxt = 4'd0;
      gt2_coeff_nxt = 5'd16;
    end
  end

  assign o_group_ready = (state_r == ST_IDLE);

  // Tag and empty flag are not needed here
  logic unused_group_fields;
  assign unused_group_fields = ^{i_group.tag, i_group.empty};

  // Group capture with coefficients packed in coding order
  logic [GROUP_SIZE-1:0][ABS_W-1:0] in_abs;
  logic [GROUP_SIZE-1:0] in_sig;
  logic [GROUP_SIZE-1:0] in_neg;
  logic [GROUP_SIZE-1:0][4:0] in_rank;
  logic [GROUP_SIZE-1:0][ABS_W-1:0] in_packed_abs;
  logic [GROUP_SIZE-1:0] in_packed_neg;

  always_comb begin
    for (int n = 0; n < GROUP_SIZE; n++) begin
      in_sig[n] = (i_group.levels[n] != '0);
      in_neg[n] = i_group.levels[n][LEVEL_W-1];
      in_abs[n] = in_neg[n] ? ABS_W'(-$signed(i_group.levels[n])) : i_group.levels[n][ABS_W-1:0];
    end
    for (int n = 0; n < GROUP_SIZE; n++) begin
      in_rank[n] = '0;
      for (int m = n + 1; m < GROUP_SIZE; m++) in_rank[n] = in_rank[n] + 5'(in_sig[m]);
    end
    in_packed_abs = '0;
    in_packed_neg = '0;
    for (int k = 0; k < GROUP_SIZE; k++) begin
      for (int n = 0; n < GROUP_SIZE; n++) begin
        if (in_sig[n] && in_rank[n] == 5'(k)) begin
          in_packed_abs[k] = in_abs[n];
          in_packed_neg[k] = in_neg[n];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_group_valid && o_group_ready) begin
      sig_r <= in_sig;
      packed_abs_r <= in_packed_abs;
      packed_neg_r <= in_packed_neg;
      sig_count_r <= 5'($countones(in_sig));
      chroma_r <= (i_group.comp != COMP_Y);
      coded_r <= i_group.coded_size;
      group_r <= i_group.group;
      first_r <= i_group.first;
      last_r <= i_group.last;
      if (i_group.first) begin
        last_x_r <= i_group.last_x;
        last_y_r <= i_group.last_y;
        last_group_r <= i_group.group;
        last_pos_r <= diag4_index('{x: i_group.last_x[1:0], y: i_group.last_y[1:0]});
      end
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
      out_valid_r <= 1'b0;
      out_bin_r <= '0;
      block_done_r <= 1'b0;
      position_r <= '0;
      coeff_r <= '0;
      bin_count_r <= '0;
      c1_r <= 2'd1;
      ctx_set_r <= '0;
      gt2_coeff_r <= 5'd16;
      rice_r <= '0;
      infer_dc_r <= 1'b0;
      csbf_map_r <= '0;
      code_bits_r <= '0;
      code_len_r <= '0;
    end else begin
      state_r <= (i_group_valid && o_group_ready) ? ST_PREP : state_nxt;
      position_r <= position_nxt;
      coeff_r <= coeff_nxt;
      bin_count_r <= bin_count_nxt;
      c1_r <= c1_nxt;
      ctx_set_r <= ctx_set_nxt;
      gt2_coeff_r <= gt2_coeff_nxt;
      rice_r <= rice_nxt;
      infer_dc_r <= infer_dc_nxt;
      csbf_map_r <= csbf_map_nxt;
      code_bits_r <= code_bits_nxt;
      code_len_r <= code_len_nxt;
      block_done_r <= block_done_nxt;
      if (emit) begin
        out_valid_r <= 1'b1;
        out_bin_r   <= emit_bin;
      end else if (i_bin_ready) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  assign o_bin_valid = out_valid_r;
  assign o_bin = out_bin_r;
  assign o_block_done = block_done_r;

  // Assertions
`ifndef SYNTHESIS
  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_bin_valid && !i_bin_ready |=> o_bin_valid && $stable(
        o_bin
    );
  endproperty
  a_out_stable :
  assert property (p_out_stable)
  else $error("bin output changed while stalled");

  a_emit_only_on_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) emit |-> advance)
  else $error("bin emitted without room");

  a_bypass_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_bin_valid && o_bin.kind == BIN_BYPASS |-> o_bin.bypass_count inside {[3'd1 : 3'd4]})
  else $error("bypass beat with bad count");

  a_rice_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rice_r <= 3'd4)
  else $error("rice parameter out of range");
`endif

endmodule
