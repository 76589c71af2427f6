// Residual context walker

module gve_rate_walk
  import gve_pkg::*;
  import gve_bin_pkg::*;
  import gve_rate_pkg::ctx_bin_t;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    input  logic         i_group_valid,
    output logic         o_group_ready,
    input  level_group_t i_group,
    output logic         o_bin_valid,
    output ctx_bin_t     o_bin,
    output logic         o_block_done
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LAST_X,
    ST_LAST_Y,
    ST_CSBF,
    ST_SIG,
    ST_GT1,
    ST_GT2
  } state_e;

  localparam int unsigned ABS_W = LEVEL_ABS_W;
  localparam int unsigned GT1_MAX = 8;

  state_e state_r;
  state_e state_nxt;

  // Group held while its context bins are walked
  logic [GROUP_SIZE-1:0] sig_r;
  logic [GT1_MAX-1:0] gt1_r;
  logic [GT1_MAX-1:0] gt2_r;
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
  logic [2:0] coeff_r;
  logic gt2_found_r;
  logic [2:0] gt2_coeff_r;
  logic [2:0] bin_count_r;

  logic [3:0] position_nxt;
  logic [2:0] coeff_nxt;
  logic [2:0] bin_count_nxt;
  logic [1:0] c1_nxt;
  logic [1:0] ctx_set_nxt;
  logic gt2_found_nxt;
  logic [2:0] gt2_coeff_nxt;
  logic infer_dc_nxt;
  logic [15:0] csbf_map_nxt;
  logic block_done_nxt;
  logic emit;
  ctx_bin_t emit_bin;

  // Derived values of the held group
  pos4_t group_xy;
  logic [3:0] group_raster;
  logic [1:0] prev_csbf;
  logic [2:0] x_prefix;
  logic [2:0] y_prefix;
  logic [2:0] cmax;
  logic [4:0] gt1_limit;
  logic [3:0] sig_start;

  assign group_xy = group_pos(group_r, coded_r);
  assign group_raster = {group_xy.y, group_xy.x};
  assign prev_csbf = csbf_neighbours(csbf_map_r, group_r, coded_r);
  assign x_prefix = last_prefix(last_x_r);
  assign y_prefix = last_prefix(last_y_r);
  assign cmax = last_cmax(coded_r);
  assign gt1_limit = (sig_count_r > 5'(GT1_MAX)) ? 5'(GT1_MAX) : sig_count_r;
  assign sig_start = (group_r == last_group_r && first_r) ? last_pos_r - 4'd1 : 4'd15;

  // Sequencer, one context bin per cycle; sign and remainder bins are bypass
  // coded and leave the contexts alone, so they are not walked at all
  always_comb begin
    state_nxt = state_r;
    emit = 1'b0;
    emit_bin = '0;
    position_nxt = position_r;
    coeff_nxt = coeff_r;
    bin_count_nxt = bin_count_r;
    c1_nxt = c1_r;
    ctx_set_nxt = ctx_set_r;
    gt2_found_nxt = gt2_found_r;
    gt2_coeff_nxt = gt2_coeff_r;
    infer_dc_nxt = infer_dc_r;
    csbf_map_nxt = csbf_map_r;
    block_done_nxt = 1'b0;

    case (state_r)
      ST_IDLE: ;

      ST_LAST_X: begin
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

      ST_LAST_Y: begin
        emit = 1'b1;
        emit_bin.ctx = last_ctx(chroma_r, 1'b1, coded_r, bin_count_r);
        emit_bin.value = (bin_count_r < y_prefix);
        if (bin_count_r == y_prefix || bin_count_r + 3'd1 == cmax) begin
          bin_count_nxt = 3'd0;
          state_nxt = ST_CSBF;
        end else begin
          bin_count_nxt = bin_count_r + 3'd1;
        end
      end

      // Coded group flag, coded only between the last group and group 0
      ST_CSBF: begin
        position_nxt = sig_start;
        coeff_nxt = 3'd0;
        if (group_r != 4'd0 && !(first_r && group_r == last_group_r)) begin
          emit = 1'b1;
          emit_bin.ctx = (chroma_r ? CTX_CSBF_CHROMA : CTX_CSBF_LUMA) + ctx_idx_t'(|prev_csbf);
          emit_bin.value = |sig_r;
          infer_dc_nxt = |sig_r;
          csbf_map_nxt[group_raster] = |sig_r;
          state_nxt = (|sig_r) ? ST_SIG : ST_IDLE;
          block_done_nxt = !(|sig_r) && last_r;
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
        end else begin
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
        emit = 1'b1;
        emit_bin.ctx = (chroma_r ? CTX_GT1_CHROMA : CTX_GT1_LUMA) + ctx_idx_t'({ctx_set_r, c1_r});
        emit_bin.value = gt1_r[coeff_r];
        if (gt1_r[coeff_r]) begin
          c1_nxt = 2'd0;
          if (!gt2_found_r) begin
            gt2_found_nxt = 1'b1;
            gt2_coeff_nxt = coeff_r;
          end
        end else if (c1_r == 2'd1 || c1_r == 2'd2) begin
          c1_nxt = c1_r + 2'd1;
        end
        if ({2'b00, coeff_r} + 5'd1 == gt1_limit) begin
          if (gt2_found_nxt) begin
            state_nxt = ST_GT2;
          end else begin
            state_nxt = ST_IDLE;
            block_done_nxt = last_r;
          end
        end else begin
          coeff_nxt = coeff_r + 3'd1;
        end
      end

      ST_GT2: begin
        emit = 1'b1;
        emit_bin.ctx = (chroma_r ? CTX_GT2_CHROMA : CTX_GT2_LUMA) + ctx_idx_t'(ctx_set_r);
        emit_bin.value = gt2_r[gt2_coeff_r];
        state_nxt = ST_IDLE;
        block_done_nxt = last_r;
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
      coeff_nxt = 3'd0;
      gt2_found_nxt = 1'b0;
    end
  end

  // The next group is taken in the cycle that ends the current one
  logic take;

  assign o_group_ready = (state_nxt == ST_IDLE);
  assign take = i_group_valid && o_group_ready;

  // Tag, empty flag and signs are not needed here
  logic unused_group_fields;
  assign unused_group_fields = ^{i_group.tag, i_group.empty};

  // Greater-than flags of the first eight coefficients in coding order
  coding_order_t in_order;
  logic [GT1_MAX-1:0] in_gt1;
  logic [GT1_MAX-1:0] in_gt2;
  logic unused_signs;

  assign in_order = coding_order(i_group.levels);
  assign unused_signs = ^in_order.neg;

  always_comb begin
    for (int k = 0; k < GT1_MAX; k++) begin
      in_gt1[k] = (in_order.abs[k] > ABS_W'(1));
      in_gt2[k] = (in_order.abs[k] > ABS_W'(2));
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      sig_r <= in_order.sig;
      gt1_r <= in_gt1;
      gt2_r <= in_gt2;
      sig_count_r <= in_order.count;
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
  logic out_valid_r;
  ctx_bin_t out_bin_r;
  logic block_done_r;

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
      gt2_found_r <= 1'b0;
      gt2_coeff_r <= '0;
      infer_dc_r <= 1'b0;
      csbf_map_r <= '0;
    end else begin
      state_r <= state_nxt;
      position_r <= position_nxt;
      coeff_r <= coeff_nxt;
      bin_count_r <= bin_count_nxt;
      c1_r <= c1_nxt;
      ctx_set_r <= ctx_set_nxt;
      gt2_found_r <= gt2_found_nxt;
      gt2_coeff_r <= gt2_coeff_nxt;
      infer_dc_r <= infer_dc_nxt;
      csbf_map_r <= csbf_map_nxt;
      block_done_r <= block_done_nxt;
      out_valid_r <= emit;
      if (emit) out_bin_r <= emit_bin;

      // A new block starts its own flags and coded group map
      if (take) begin
        state_r <= i_group.first ? ST_LAST_X : ST_CSBF;
        if (i_group.first) begin
          csbf_map_r <= '0;
          c1_r <= 2'd1;
          bin_count_r <= 3'd0;
        end
      end
    end
  end

  assign o_bin_valid = out_valid_r;
  assign o_bin = out_bin_r;
  assign o_block_done = block_done_r;

  // Assertions
`ifndef SYNTHESIS
  a_take_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      take |-> state_r == ST_IDLE || state_nxt == ST_IDLE)
  else $error("group taken while the walker is busy");

  a_gt2_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      state_r == ST_GT2 |-> gt2_found_r && gt1_r[gt2_coeff_r])
  else $error("greater-than-two flag without a greater-than-one coefficient");
`endif

endmodule
