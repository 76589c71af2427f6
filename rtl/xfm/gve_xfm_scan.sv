// Level buffers, trim and group emission

module gve_xfm_scan
  import gve_pkg::*;
  import gve_xfm_pkg::*;
  import gve_xfm_coef_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_flush,
    input  logic                                i_alloc,
    input  logic         [    SLOT_INDEX_W-1:0] i_alloc_id,
    input  block_meta_t                         i_alloc_meta,
    output logic         [   LEVEL_BUFFERS-1:0] o_free,
    output logic                                o_large_ok,
    output logic         [2*LARGE_QUARTERS-1:0] o_column_free,
    input  logic                                i_level_valid,
    input  level_beat_t                         i_levels,
    input  result_meta_t                        i_level_meta,
    output logic                                o_group_valid,
    input  logic                                i_group_ready,
    output level_group_t                        o_group
);

  localparam int QUARTER_SIZE = 8;
  localparam int GROUPS = SCAN_SIZE / GROUP_SIZE;
  localparam int ORDER_COUNT_W = $clog2(LEVEL_BUFFERS + 1);
  localparam logic [LEVEL_BUFFERS-1:0] LARGE_MASK = LEVEL_BUFFERS'((1 << LARGE_QUARTERS) - 1);

  typedef enum logic [1:0] {
    EMIT_IDLE   = 2'd0,
    EMIT_ENCODE = 2'd1,
    EMIT_SEND   = 2'd2
  } emit_state_e;

  // Buffers
  // Pack the level store so that synthesis keeps it in flip-flops. As an
  // unpacked array it becomes an eight-row memory above the flow's macro limit.
  level_t [LEVEL_BUFFERS-1:0][QUARTER_SIZE-1:0][QUARTER_SIZE-1:0] quarter_r;
  slot_state_e [LEVEL_BUFFERS-1:0] buffer_state_r;
  slot_state_e [LEVEL_BUFFERS-1:0] buffer_state_nxt;
  block_meta_t [LEVEL_BUFFERS-1:0] buffer_meta_r;

  // Block order
  logic order_push_ready;
  logic order_valid;
  logic order_pop;
  logic [SLOT_INDEX_W-1:0] order_head;
  logic [ORDER_COUNT_W-1:0] order_count;
  logic head_large;
  logic [LEVEL_BUFFERS-1:0] alloc_mask;
  logic [LEVEL_BUFFERS-1:0] full_mask;
  logic [LEVEL_BUFFERS-1:0] pop_mask;

  // Emission
  emit_state_e emit_state_r;
  emit_state_e emit_state_nxt;
  logic [SCAN_SIZE-1:0] candidate_r;
  logic [SCAN_W-1:0] last_r;
  logic coded_r;
  logic first_r;
  logic [GROUP_IDX_W-1:0] group_r;
  logic [GROUP_IDX_W-1:0] group_nxt;

  block_meta_t head_meta;
  block_meta_t emit_meta;
  block_meta_t emit_meta_r;
  logic refill_r;
  logic refill_nxt;
  logic overlap_ok;
  logic alloc_over;
  tb_size_e coded_size;
  logic head_full;
  logic [SCAN_SIZE-1:0] nonzero;
  logic [SCAN_SIZE-1:0] unit;
  logic [SCAN_SIZE-1:0] candidate;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0][3:0] group_top;
  logic [SCAN_W-1:0] last;
  logic any;
  logic [1:0] group_x;
  logic [1:0] group_y;
  logic [1:0] last_group_x;
  logic [1:0] last_group_y;
  level_group_t beat;
  logic send;
  logic level_last;

  // Output register
  logic out_valid_r;
  logic out_valid_nxt;
  level_group_t out_r;
  logic out_free;

  // Track buffer state. A 16x16 block holds quarters 0 to 3 together, and its
  // columns send rows 8 to 15 first, so every block ends with group 0.
  assign level_last = i_level_valid && i_level_meta.line.last_line && !i_level_meta.group;
  assign alloc_mask = is_large(i_alloc_meta.size) ? LARGE_MASK : LEVEL_BUFFERS'(1) << i_alloc_id;
  assign full_mask = is_large(
      i_level_meta.line.block.size
  ) ? LARGE_MASK : LEVEL_BUFFERS'(1) << i_level_meta.line.slot;
  assign pop_mask = head_large ? LARGE_MASK : LEVEL_BUFFERS'(1) << order_head;

  always_comb begin
    for (int quarter = 0; quarter < LEVEL_BUFFERS; quarter++) begin
      o_free[quarter] = (buffer_state_r[quarter] == SLOT_FREE) && order_push_ready;
    end
  end

  // Let the next 16x16 block in while the head one is being sent. The new
  // block refills the buffer as the head block leaves it.
  assign overlap_ok = head_large && (emit_state_r == EMIT_SEND) && !refill_r && order_push_ready;
  assign o_large_ok = (&o_free[LARGE_QUARTERS-1:0]) || overlap_ok;
  assign alloc_over = i_alloc && is_large(i_alloc_meta.size) && (buffer_state_r[0] != SLOT_FREE);

  // Open eight rows of four columns (index 2 * column / 4 + row / 8) once every
  // group in them has been sent. The lowest of these groups in the diagonal
  // scan are 0, 3, 2, 7, 5, 11, 9 and 14.
  always_comb begin
    o_column_free = '1;
    if (head_large && (emit_state_r == EMIT_SEND)) begin
      o_column_free[0] = 1'b0;
      o_column_free[1] = (group_r < GROUP_IDX_W'(3));
      o_column_free[2] = (group_r < GROUP_IDX_W'(2));
      o_column_free[3] = (group_r < GROUP_IDX_W'(7));
      o_column_free[4] = (group_r < GROUP_IDX_W'(5));
      o_column_free[5] = (group_r < GROUP_IDX_W'(11));
      o_column_free[6] = (group_r < GROUP_IDX_W'(9));
      o_column_free[7] = (group_r < GROUP_IDX_W'(14));
    end
  end

  always_comb begin
    refill_nxt = refill_r;
    if (alloc_over) begin
      refill_nxt = 1'b1;
    end
    if (order_pop && head_large) begin
      refill_nxt = 1'b0;
    end
    if (i_flush) begin
      refill_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_r <= 1'b0;
    end else begin
      refill_r <= refill_nxt;
    end
  end

  always_comb begin
    buffer_state_nxt = buffer_state_r;

    for (int quarter = 0; quarter < LEVEL_BUFFERS; quarter++) begin
      if (i_alloc && alloc_mask[quarter] && !alloc_over) begin
        buffer_state_nxt[quarter] = SLOT_FILL;
      end
      if (level_last && full_mask[quarter]) begin
        buffer_state_nxt[quarter] = SLOT_FULL;
      end
      if (order_pop && pop_mask[quarter]) begin
        buffer_state_nxt[quarter] = (refill_r || alloc_over) ? SLOT_FILL : SLOT_FREE;
      end
    end

    if (i_flush) begin
      buffer_state_nxt = {LEVEL_BUFFERS{SLOT_FREE}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_state_r <= {LEVEL_BUFFERS{SLOT_FREE}};
    end else begin
      buffer_state_r <= buffer_state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      buffer_meta_r[i_alloc_id] <= i_alloc_meta;
    end
  end

  gve_fifo #(
      .WIDTH(SLOT_INDEX_W),
      .DEPTH(LEVEL_BUFFERS)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_alloc),
      .o_push_ready(order_push_ready),
      .i_push_data (i_alloc_id),
      .o_pop_valid (order_valid),
      .i_pop_ready (order_pop),
      .o_pop_data  (order_head),
      .o_count     (order_count)
  );

  // Write a column of levels: column x, rows 8 * group + lane
  always_ff @(posedge i_clk) begin
    if (i_level_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [3:0] x;
        logic [3:0] y;

        if (i_level_meta.line.block.size == TB_4) begin
          x = {2'b00, i_level_meta.line.line[0], 1'(lane / 4)};
          y = 4'(lane % 4);
        end else begin
          x = i_level_meta.line.line[3:0];
          y = {i_level_meta.group, 3'(lane)};
        end

        if (is_large(i_level_meta.line.block.size)) begin
          quarter_r[{1'b0, y[3], x[3]}][y[2:0]][x[2:0]] <= i_levels[lane];
        end else begin
          quarter_r[i_level_meta.line.slot][y[2:0]][x[2:0]] <= i_levels[lane];
        end
      end
    end
  end

  // Select the head block. Its parameters are kept from the start of the
  // emission on, because an overlapping block replaces them in the buffer.
  assign head_meta  = buffer_meta_r[order_head];
  assign emit_meta  = (emit_state_r == EMIT_IDLE) ? head_meta : emit_meta_r;
  assign coded_size = coded_size_of(emit_meta.size);
  assign head_large = is_large(emit_meta.size);

  always_ff @(posedge i_clk) begin
    if (emit_state_r == EMIT_IDLE) begin
      emit_meta_r <= head_meta;
    end
  end
  assign head_full = order_valid && (buffer_state_r[order_head] == SLOT_FULL);

  // Flag nonzero and unit levels in scan order
  always_comb begin
    for (int s = 0; s < SCAN_SIZE; s++) begin
      level_t level;
      logic [3:0] position_x;
      logic [3:0] position_y;

      position_x = {DIAG4_X[s/16], DIAG4_X[s%16]};
      position_y = {DIAG4_Y[s/16], DIAG4_Y[s%16]};
      level = quarter_r[{1'b0, position_y[3], position_x[3]}][position_y[2:0]][position_x[2:0]];

      if (coded_size == TB_8) begin
        if (s < 64) begin
          position_x = {1'b0, DIAG2_X[(s/16)%4][0], DIAG4_X[s%16]};
          position_y = {1'b0, DIAG2_Y[(s/16)%4][0], DIAG4_Y[s%16]};
          level = quarter_r[order_head][position_y[2:0]][position_x[2:0]];
        end else begin
          level = '0;
        end
      end else if (coded_size == TB_4) begin
        if (s < 16) begin
          position_x = {2'b00, DIAG4_X[s%16]};
          position_y = {2'b00, DIAG4_Y[s%16]};
          level = quarter_r[order_head][position_y[2:0]][position_x[2:0]];
        end else begin
          level = '0;
        end
      end

      nonzero[s] = (level != '0);
      unit[s] = (level == LEVEL_W'(1)) || (level == {LEVEL_W{1'b1}});
    end
  end

  // Keep a level unless it is a one after two zeros
  always_comb begin
    for (int s = 0; s < SCAN_SIZE; s++) begin
      logic before1;
      logic before2;

      before1 = (s >= 1) ? nonzero[(s+SCAN_SIZE-1)%SCAN_SIZE] : 1'b0;
      before2 = (s >= 2) ? nonzero[(s+SCAN_SIZE-2)%SCAN_SIZE] : 1'b0;
      candidate[s] = nonzero[s] && !(unit[s] && !before1 && !before2);
    end
  end

  // Find the trimmed last position, sixteen positions at a time
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |candidate_r[16*group+:16];
      group_top[group] = '0;
      for (int position = 0; position < GROUP_SIZE; position++) begin
        if (candidate_r[16*group+position]) begin
          group_top[group] = 4'(position);
        end
      end
    end

    any  = |group_any;
    last = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_any[group]) begin
        last = {4'(group), group_top[group]};
      end
    end
  end

  // Sequence the head block: flags, last position, then groups downwards
  assign out_free = !out_valid_r || i_group_ready;
  assign send = (emit_state_r == EMIT_SEND) && out_free;
  assign order_pop = send && (group_r == '0);

  always_comb begin
    emit_state_nxt = emit_state_r;
    group_nxt      = group_r;

    case (emit_state_r)
      EMIT_IDLE: begin
        if (head_full) begin
          emit_state_nxt = EMIT_ENCODE;
        end
      end
      EMIT_ENCODE: begin
        emit_state_nxt = EMIT_SEND;
        group_nxt      = any ? last[SCAN_W-1:4] : '0;
      end
      default: begin
        if (send) begin
          if (group_r == '0) begin
            emit_state_nxt = EMIT_IDLE;
          end else begin
            group_nxt = group_r - 1'b1;
          end
        end
      end
    endcase

    if (i_flush) begin
      emit_state_nxt = EMIT_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_state_r <= EMIT_IDLE;
      group_r      <= '0;
    end else begin
      emit_state_r <= emit_state_nxt;
      group_r      <= group_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_state_r == EMIT_IDLE) begin
      candidate_r <= candidate;
    end
    if (emit_state_r == EMIT_ENCODE) begin
      last_r  <= last;
      coded_r <= any;
      first_r <= 1'b1;
    end else if (send) begin
      first_r <= 1'b0;
    end
  end

  // Locate the group in the grid
  always_comb begin
    case (coded_size)
      TB_16: begin
        group_x      = DIAG4_X[group_r];
        group_y      = DIAG4_Y[group_r];
        last_group_x = DIAG4_X[last_r[7:4]];
        last_group_y = DIAG4_Y[last_r[7:4]];
      end
      TB_8: begin
        group_x      = {1'b0, DIAG2_X[group_r[1:0]][0]};
        group_y      = {1'b0, DIAG2_Y[group_r[1:0]][0]};
        last_group_x = {1'b0, DIAG2_X[last_r[5:4]][0]};
        last_group_y = {1'b0, DIAG2_Y[last_r[5:4]][0]};
      end
      default: begin
        group_x      = '0;
        group_y      = '0;
        last_group_x = '0;
        last_group_y = '0;
      end
    endcase
  end

  // Gather one group in scan order and clear the levels past the last position
  always_comb begin
    beat            = '0;
    beat.tag        = emit_meta.tag;
    beat.comp       = emit_meta.comp;
    beat.coded_size = coded_size;
    beat.empty      = !coded_r;
    beat.first      = first_r;
    beat.last       = (group_r == '0);
    beat.group      = group_r;
    if (coded_r) begin
      beat.last_x = {last_group_x, DIAG4_X[last_r[3:0]]};
      beat.last_y = {last_group_y, DIAG4_Y[last_r[3:0]]};
    end

    for (int position = 0; position < GROUP_SIZE; position++) begin
      logic [3:0] x;
      logic [3:0] y;
      level_t level;

      x = {group_x, DIAG4_X[position]};
      y = {group_y, DIAG4_Y[position]};
      level = (coded_size == TB_16) ? quarter_r[{1'b0, y[3], x[3]}][y[2:0]][x[2:0]]
          : quarter_r[order_head][y[2:0]][x[2:0]];
      if (coded_r && ({group_r, 4'(position)} <= last_r)) begin
        beat.levels[position] = level;
      end
    end
  end

  // Register the output beat
  always_comb begin
    out_valid_nxt = out_valid_r && !i_group_ready;
    if (send) begin
      out_valid_nxt = 1'b1;
    end
    if (i_flush) begin
      out_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      out_r <= beat;
    end
  end

  assign o_group_valid = out_valid_r;
  assign o_group = out_r;

  // Fields the emission does not need
  logic unused_fields;
  assign unused_fields = ^{i_level_meta.pass, emit_meta.qp_div, emit_meta.qp_mod, emit_meta.intra,
      emit_meta.job_last};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_group_valid && !i_group_ready && !i_flush |=> o_group_valid && $stable(
      o_group
  ))
  else $error("gve_xfm_scan: level group changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_level_valid |-> buffer_state_r[i_level_meta.line.slot] == SLOT_FILL || refill_r)
  else $error("gve_xfm_scan: levels written to a buffer that is not filling");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc && !alloc_over |-> (alloc_mask & ~o_free) == '0)
  else $error("gve_xfm_scan: level buffer taken while busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_over |-> overlap_ok)
  else $error("gve_xfm_scan: 16x16 levels placed over a block not being sent");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc && is_large(
      i_alloc_meta.size
  ) |-> i_alloc_id == '0)
  else $error("gve_xfm_scan: 16x16 levels placed off the full buffer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> i_alloc_id < SLOT_INDEX_W'(LEVEL_BUFFERS))
  else $error("gve_xfm_scan: level buffer index out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_state_r != EMIT_IDLE |-> head_full)
  else $error("gve_xfm_scan: head block changed during emission");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_count <= ORDER_COUNT_W'(LEVEL_BUFFERS))
  else $error("gve_xfm_scan: order FIFO overflow");
`endif

endmodule
