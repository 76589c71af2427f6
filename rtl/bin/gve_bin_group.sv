// Residual group sequencer

module gve_bin_group
  import gve_pkg::*;
  import gve_bin_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_flush,
    input  logic          i_load,
    input  syntax_group_t i_group,
    output logic          o_active,
    output bin_t          o_bin,
    output logic          o_group_end,
    output logic          o_block_end,
    input  logic          i_take
);

  typedef enum logic [3:0] {
    PH_LAST_X,
    PH_LAST_Y,
    PH_LAST_SUFFIX,
    PH_CSBF,
    PH_SIG,
    PH_GT1,
    PH_GT2,
    PH_SIGN,
    PH_REM
  } phase_e;

  localparam int unsigned ABS_W = LEVEL_ABS_W;

  // Group held while its bins are offered
  logic active_r;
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
  logic [3:0] last_pos_r;
  logic [15:0] csbf_map_r;
  logic [15:0] csbf_map_nxt;
  logic [1:0] c1_r;
  logic [1:0] c1_nxt;

  // Sequencer state
  phase_e phase_r;
  phase_e phase_nxt;
  logic [3:0] position_r;
  logic [3:0] position_nxt;
  logic [3:0] coeff_r;
  logic [3:0] coeff_nxt;
  logic [2:0] bin_count_r;
  logic [2:0] bin_count_nxt;
  logic [1:0] ctx_set_r;
  logic [1:0] ctx_set_nxt;

  // Remainder selection, pending value and codeword in emission
  logic [GROUP_SIZE-1:0] rem_done_r;
  logic [2:0] select_rice_r;
  logic pend_valid_r;
  logic [ABS_W-1:0] pend_value_r;
  logic [2:0] pend_rice_r;
  logic [CODE_W-1:0] code_bits_r;
  logic [CODE_W-1:0] code_bits_nxt;
  logic [CODE_LEN_W-1:0] code_len_r;
  logic [CODE_LEN_W-1:0] code_len_nxt;

  // Position and last-position values of the held group
  pos4_t group_xy;
  logic [3:0] group_raster;
  logic [1:0] prev_csbf;
  logic csbf_coded;
  logic csbf_own;
  logic [2:0] x_prefix;
  logic [2:0] y_prefix;
  logic [1:0] x_suffix_len;
  logic [1:0] y_suffix_len;
  logic [3:0] x_suffix;
  logic [3:0] y_suffix;
  logic [3:0] suffix_bits;
  logic [2:0] suffix_count;
  phase_e after_last;

  assign group_xy = group_pos(group_r, coded_r);
  assign group_raster = {group_xy.y, group_xy.x};
  assign prev_csbf = csbf_neighbours(csbf_map_r, group_r, coded_r);
  assign csbf_coded = !first_r && (group_r != 4'd0);
  assign csbf_own = !csbf_coded || (|sig_r);
  assign x_prefix = last_prefix(last_x_r);
  assign y_prefix = last_prefix(last_y_r);
  assign x_suffix_len = (x_prefix > 3'd3) ? 2'((x_prefix >> 1) - 3'd1) : 2'd0;
  assign y_suffix_len = (y_prefix > 3'd3) ? 2'((y_prefix >> 1) - 3'd1) : 2'd0;
  assign x_suffix = last_x_r - last_min(x_prefix);
  assign y_suffix = last_y_r - last_min(y_prefix);
  assign suffix_bits = ((x_suffix & ((4'd1 << x_suffix_len) - 4'd1)) << y_suffix_len) |
      (y_suffix & ((4'd1 << y_suffix_len) - 4'd1));
  assign suffix_count = 3'(x_suffix_len) + 3'(y_suffix_len);
  assign after_last = (last_pos_r == 4'd0) ? PH_GT1 : PH_SIG;

  // Level flags of the held group, from prefix ORs rather than a search
  logic [RESID_GT1_MAX-1:0] gt1_flag;
  logic [RESID_GT1_MAX-1:0] gt1_before;
  logic [RESID_GT1_MAX-1:0] gt2_mark;
  logic [RESID_GT1_MAX-1:0] above_two;
  logic gt2_value;
  logic [GROUP_SIZE-1:0] rem_needed;
  logic [GROUP_SIZE-1:0][1:0] base_level;

  always_comb begin
    for (int k = 0; k < RESID_GT1_MAX; k++) begin
      gt1_flag[k]  = (packed_abs_r[k] > ABS_W'(1));
      above_two[k] = (packed_abs_r[k] > ABS_W'(2));
    end
    for (int k = 0; k < RESID_GT1_MAX; k++) begin
      gt1_before[k] = |(gt1_flag & ((RESID_GT1_MAX'(1) << k) - RESID_GT1_MAX'(1)));
    end
    gt2_mark = gt1_flag & ~gt1_before;
    for (int k = 0; k < RESID_GT1_MAX; k++) begin
      base_level[k] = gt2_mark[k] ? 2'd3 : 2'd2;
      rem_needed[k] = above_two[k] || (packed_abs_r[k] == ABS_W'(2) && gt1_before[k]);
    end
    for (int k = RESID_GT1_MAX; k < GROUP_SIZE; k++) begin
      base_level[k] = 2'd1;
      rem_needed[k] = (packed_abs_r[k] != '0);
    end
  end

  assign gt2_value = |(gt2_mark & above_two);

  // Take the context bins from the residual step shared with the replay lanes
  resid_group_t view;
  resid_walk_t  walk;
  resid_step_t  step;

  function automatic resid_phase_e resid_phase(input phase_e phase);
    case (phase)
      PH_LAST_X: resid_phase = RESID_LAST_X;
      PH_LAST_Y: resid_phase = RESID_LAST_Y;
      PH_CSBF: resid_phase = RESID_CSBF;
      PH_SIG: resid_phase = RESID_SIG;
      PH_GT1: resid_phase = RESID_GT1;
      PH_GT2: resid_phase = RESID_GT2;
      default: resid_phase = RESID_DONE;
    endcase
  endfunction

  function automatic phase_e bin_phase(input resid_phase_e phase);
    case (phase)
      RESID_LAST_X: bin_phase = PH_LAST_X;
      RESID_LAST_Y: bin_phase = PH_LAST_Y;
      RESID_CSBF: bin_phase = PH_CSBF;
      RESID_SIG: bin_phase = PH_SIG;
      RESID_GT1: bin_phase = PH_GT1;
      default: bin_phase = PH_GT2;
    endcase
  endfunction

  always_comb begin
    view = '{
        chroma: chroma_r,
        coded: coded_r,
        group: group_r,
        first: first_r,
        sig: sig_r,
        count: sig_count_r,
        gt1: gt1_flag,
        gt2: gt2_value,
        last_x: last_x_r,
        last_y: last_y_r,
        last_pos: last_pos_r,
        prev_csbf: prev_csbf
    };
    walk = '{
        phase: resid_phase(phase_r),
        position: position_r,
        coeff: coeff_r[2:0],
        bin_count: bin_count_r,
        c1: c1_r,
        ctx_set: ctx_set_r
    };
  end

  assign step = resid_step(view, walk);

  // Select the next remainder one codeword ahead of its emission
  logic [GROUP_SIZE-1:0] rem_left;
  logic [GROUP_SIZE-1:0] rem_lower;
  logic [GROUP_SIZE-1:0] rem_pick;
  logic [ABS_W-1:0] pick_abs;
  logic [1:0] pick_base;
  logic select_fire;
  logic code_load;
  logic pend_free;
  codeword_t pend_code;

  always_comb begin
    rem_left = rem_needed & ~rem_done_r;
    for (int k = 0; k < GROUP_SIZE; k++) begin
      rem_lower[k] = |(rem_left & ((GROUP_SIZE'(1) << k) - GROUP_SIZE'(1)));
    end
    rem_pick  = rem_left & ~rem_lower;
    pick_abs  = '0;
    pick_base = '0;
    for (int k = 0; k < GROUP_SIZE; k++) begin
      if (rem_pick[k]) begin
        pick_abs  = pick_abs | packed_abs_r[k];
        pick_base = pick_base | base_level[k];
      end
    end
  end

  assign pend_free   = !pend_valid_r || code_load;
  assign select_fire = active_r && (|rem_left) && pend_free;
  assign pend_code   = remainder_code(pend_value_r, pend_rice_r);

  // Offer the bin of the current phase and step to the next one
  bin_t offer;
  logic group_end;
  logic sign_end;
  logic code_end;
  logic [4:0] signs_left;
  logic [2:0] code_count;

  assign signs_left = sig_count_r - 5'(coeff_r);
  assign sign_end   = (signs_left <= 5'd4);
  assign code_end   = (code_len_r <= CODE_LEN_W'(4));
  assign code_count = code_end ? code_len_r[2:0] : 3'd4;

  always_comb begin
    offer = '0;
    offer.kind = BIN_CTX;
    group_end = 1'b0;
    code_load = 1'b0;
    phase_nxt = phase_r;
    position_nxt = position_r;
    coeff_nxt = coeff_r;
    bin_count_nxt = bin_count_r;
    ctx_set_nxt = ctx_set_r;
    c1_nxt = c1_r;
    code_bits_nxt = code_bits_r;
    code_len_nxt = code_len_r;

    case (phase_r)
      // Context bins, then a suffix beat after the last position or the signs after the level flags
      PH_LAST_X, PH_LAST_Y, PH_CSBF, PH_SIG, PH_GT1, PH_GT2: begin
        offer.ctx = step.ctx;
        offer.value = step.value;
        position_nxt = step.next.position;
        coeff_nxt = {1'b0, step.next.coeff};
        bin_count_nxt = step.next.bin_count;
        ctx_set_nxt = step.next.ctx_set;
        c1_nxt = step.next.c1;
        if (phase_r == PH_LAST_Y && step.next.phase != RESID_LAST_Y && suffix_count != 3'd0) begin
          phase_nxt = PH_LAST_SUFFIX;
        end else if (step.next.phase != RESID_DONE) begin
          phase_nxt = bin_phase(step.next.phase);
        end else if (sig_count_r == 5'd0) begin
          group_end = 1'b1;
        end else begin
          phase_nxt = PH_SIGN;
          coeff_nxt = 4'd0;
        end
      end

      // Both suffixes fit in one bypass beat of at most four bins
      PH_LAST_SUFFIX: begin
        offer.kind = BIN_BYPASS;
        offer.bypass_count = suffix_count;
        offer.bypass = suffix_bits << (3'd4 - suffix_count);
        phase_nxt = after_last;
      end

      // Signs, four per beat, then the first remainder codeword
      PH_SIGN: begin
        offer.kind = BIN_BYPASS;
        offer.bypass = {
          packed_neg_r[coeff_r],
          packed_neg_r[coeff_r+4'd1],
          packed_neg_r[coeff_r+4'd2],
          packed_neg_r[coeff_r+4'd3]
        };
        offer.bypass_count = sign_end ? 3'(signs_left) : 3'd4;
        coeff_nxt = coeff_r + 4'd4;
        if (sign_end) begin
          phase_nxt = PH_REM;
          code_load = pend_valid_r;
          group_end = !pend_valid_r;
        end
      end

      // Remainders, four bins per beat, with the next codeword loaded behind the last beat
      PH_REM: begin
        offer.kind = BIN_BYPASS;
        offer.bypass = code_bits_r[CODE_W-1-:4];
        offer.bypass_count = code_count;
        code_bits_nxt = code_bits_r << 4;
        code_len_nxt = code_len_r - CODE_LEN_W'(code_count);
        if (code_end) begin
          code_load = pend_valid_r;
          group_end = !pend_valid_r;
        end
      end

      default: ;
    endcase

    if (code_load) begin
      code_bits_nxt = pend_code.bits;
      code_len_nxt  = pend_code.length;
    end

    // Hold every step until the offer is taken
    if (!i_take) begin
      code_load = 1'b0;
      phase_nxt = phase_r;
      position_nxt = position_r;
      coeff_nxt = coeff_r;
      bin_count_nxt = bin_count_r;
      ctx_set_nxt = ctx_set_r;
      c1_nxt = c1_r;
      code_bits_nxt = code_bits_r;
      code_len_nxt = code_len_r;
    end
  end

  assign o_active = active_r;
  assign o_bin = offer;
  assign o_group_end = group_end;
  assign o_block_end = group_end && last_r;

  // Record the own group flag, and clear the map at a block start
  always_comb begin
    csbf_map_nxt = csbf_map_r;
    if (active_r) csbf_map_nxt[group_raster] = csbf_own;
    if (i_load && i_group.first) csbf_map_nxt = '0;
  end

  // Take the incoming coefficients in coding order
  coding_order_t in_order;

  assign in_order = coding_order(i_group.levels);

  // Capture a group
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      sig_r <= in_order.sig;
      packed_abs_r <= in_order.abs;
      packed_neg_r <= in_order.neg;
      sig_count_r <= in_order.count;
      chroma_r <= (i_group.comp != COMP_Y);
      coded_r <= i_group.coded_size;
      group_r <= i_group.group;
      first_r <= i_group.first;
      last_r <= i_group.last;
      if (i_group.first) begin
        last_x_r   <= i_group.last_x;
        last_y_r   <= i_group.last_y;
        last_pos_r <= diag4_index('{x: i_group.last_x[1:0], y: i_group.last_y[1:0]});
      end
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r <= 1'b0;
      phase_r <= PH_LAST_X;
      position_r <= '0;
      coeff_r <= '0;
      bin_count_r <= '0;
      ctx_set_r <= '0;
      c1_r <= 2'd1;
      csbf_map_r <= '0;
      rem_done_r <= '0;
      select_rice_r <= '0;
      pend_valid_r <= 1'b0;
      pend_value_r <= '0;
      pend_rice_r <= '0;
      code_bits_r <= '0;
      code_len_r <= '0;
    end else begin
      csbf_map_r  <= csbf_map_nxt;
      code_bits_r <= code_bits_nxt;
      code_len_r  <= code_len_nxt;
      ctx_set_r   <= ctx_set_nxt;
      if (i_load) begin
        active_r <= 1'b1;
        if (i_group.first) phase_r <= PH_LAST_X;
        else if (i_group.group != 4'd0) phase_r <= PH_CSBF;
        else phase_r <= PH_SIG;
        position_r <= 4'd15;
        coeff_r <= 4'd0;
        bin_count_r <= 3'd0;
        c1_r <= i_group.first ? 2'd1 : c1_nxt;
        rem_done_r <= '0;
        select_rice_r <= '0;
        pend_valid_r <= 1'b0;
      end else begin
        if (i_take && group_end) active_r <= 1'b0;
        phase_r <= phase_nxt;
        position_r <= position_nxt;
        coeff_r <= coeff_nxt;
        bin_count_r <= bin_count_nxt;
        c1_r <= c1_nxt;
        if (select_fire) begin
          rem_done_r   <= rem_done_r | rem_pick;
          pend_valid_r <= 1'b1;
          pend_value_r <= pick_abs - ABS_W'(pick_base);
          pend_rice_r  <= select_rice_r;
          if (pick_abs > (ABS_W'(3) << select_rice_r) && select_rice_r != 3'd4)
            select_rice_r <= select_rice_r + 3'd1;
        end else if (code_load) begin
          pend_valid_r <= 1'b0;
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_take_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_take |-> active_r)
  else $error("bin taken from an idle residual binarizer");

  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_load |-> !active_r || (i_take && group_end))
  else $error("group loaded over a group still in emission");

  a_remainder_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      active_r && phase_r == PH_SIGN && sign_end |-> pend_valid_r || rem_left == '0)
  else $error("remainder selection behind the signs");

  a_code_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      active_r && phase_r == PH_REM |-> code_len_r != '0)
  else $error("empty remainder codeword in emission");

  a_bypass_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      active_r && o_bin.kind == BIN_BYPASS |-> o_bin.bypass_count inside {[3'd1 : 3'd4]})
  else $error("bypass beat with bad count");

  a_rice_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_rice_r <= 3'd4)
  else $error("rice parameter out of range");
`endif

endmodule
