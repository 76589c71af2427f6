// Level buffers, trim and group emission

module gve_xfm_scan
  import gve_pkg::*;
  import gve_xfm_pkg::*;
  import gve_xfm_coef_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    input  logic                                 i_alloc,
    input  logic          [    SLOT_INDEX_W-1:0] i_alloc_id,
    input  block_meta_t                          i_alloc_meta,
    output logic          [   LEVEL_BUFFERS-1:0] o_free,
    output logic                                 o_large_ok,
    output logic          [2*LARGE_QUARTERS-1:0] o_column_free,
    input  logic                                 i_level_valid,
    input  level_beat_t                          i_levels,
    input  result_meta_t                         i_level_meta,
    output logic                                 o_group_valid,
    input  logic                                 i_group_ready,
    output level_group_t                         o_group,
    output logic                                 o_store_valid,
    output logic                                 o_store_empty,
    output tag_t                                 o_store_tag,
    output comp_e                                o_store_comp,
    input  store_column_t                        i_store_column,
    input  logic                                 i_store_pair,
    input  logic                                 i_store_final,
    input  logic                                 i_store_release,
    output level_column_t                        o_store_levels
);

  localparam int QUARTER_SIZE = 8;
  localparam int GROUPS = SCAN_SIZE / GROUP_SIZE;
  localparam int ORDER_COUNT_W = $clog2(LEVEL_BUFFERS + 1);
  localparam int STORE_PROGRESS_W = STORE_COLUMN_W + 1;
  localparam int BUFFER_W = $clog2(LEVEL_BUFFERS);
  localparam logic [LEVEL_BUFFERS-1:0] LARGE_MASK = LEVEL_BUFFERS'((1 << LARGE_QUARTERS) - 1);

  typedef enum logic [1:0] {
    EMIT_IDLE   = 2'd0,
    EMIT_ENCODE = 2'd1,
    EMIT_SEND   = 2'd2
  } emit_state_e;

  // Scan index of a position in a 4x4 and in a 2x2 diagonal
  function automatic logic [3:0] diag4_index(logic [1:0] x, logic [1:0] y);
    diag4_index = '0;
    for (int p = 0; p < 16; p++) begin
      if ((DIAG4_X[p] == x) && (DIAG4_Y[p] == y)) begin
        diag4_index = 4'(p);
      end
    end
  endfunction

  function automatic logic [1:0] diag2_index(logic x, logic y);
    diag2_index = '0;
    for (int p = 0; p < 4; p++) begin
      if ((DIAG2_X[p][0] == x) && (DIAG2_Y[p][0] == y)) begin
        diag2_index = 2'(p);
      end
    end
  endfunction

  // Buffers
  // Pack the level store so that synthesis keeps it in flip-flops. As an
  // unpacked array it becomes an eight-row memory above the flow's macro limit.
  level_t [LEVEL_BUFFERS-1:0][QUARTER_SIZE-1:0][QUARTER_SIZE-1:0] quarter_r;
  slot_state_e [LEVEL_BUFFERS-1:0] buffer_state_r;
  slot_state_e [LEVEL_BUFFERS-1:0] buffer_state_nxt;
  block_meta_t [LEVEL_BUFFERS-1:0] buffer_meta_r;
  block_meta_t refill_meta_r;
  logic [LEVEL_BUFFERS-1:0][SCAN_W-1:0] buffer_last_r;
  logic [LEVEL_BUFFERS-1:0] buffer_coded_r;
  logic [LEVEL_BUFFERS-1:0] encoded_r;
  logic [LEVEL_BUFFERS-1:0] encoded_nxt;
  logic [LEVEL_BUFFERS-1:0] sent_r;
  logic [LEVEL_BUFFERS-1:0] sent_nxt;
  logic [LEVEL_BUFFERS-1:0] sent_now;
  logic [LEVEL_BUFFERS-1:0] read_r;
  logic [LEVEL_BUFFERS-1:0] read_nxt;
  logic [LEVEL_BUFFERS-1:0] read_now;
  logic [LEVEL_BUFFERS-1:0] freeing;
  logic [BUFFER_W-1:0] head_buffer;
  logic [BUFFER_W-1:0] store_buffer;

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

  // Inverse path reads
  logic store_push_ready;
  logic store_order_valid;
  logic [SLOT_INDEX_W-1:0] store_head;
  logic [ORDER_COUNT_W-1:0] store_count;
  block_meta_t store_meta;
  tb_size_e store_coded_size;
  logic [LEVEL_BUFFERS-1:0] store_mask;
  logic [STORE_PROGRESS_W-1:0] store_progress_r;
  logic [STORE_PROGRESS_W-1:0] store_progress_nxt;

  // Emission
  emit_state_e emit_state_r;
  emit_state_e emit_state_nxt;
  logic [GROUPS-1:0] group_any_r;
  logic [GROUPS-1:0][3:0] group_top_r;
  logic [SCAN_W-1:0] last_r;
  logic coded_r;
  logic first_r;
  logic [GROUP_IDX_W-1:0] group_r;
  logic [GROUP_IDX_W-1:0] group_nxt;

  block_meta_t emit_meta;
  logic refill_r;
  logic refill_nxt;
  logic old_large;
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
  assign head_buffer = order_head[BUFFER_W-1:0];
  assign store_buffer = store_head[BUFFER_W-1:0];
  assign store_mask = is_large(store_meta.size) ? LARGE_MASK : LEVEL_BUFFERS'(1) << store_head;

  always_comb begin
    for (int quarter = 0; quarter < LEVEL_BUFFERS; quarter++) begin
      o_free[quarter] = (buffer_state_r[quarter] == SLOT_FREE) && order_push_ready
          && store_push_ready;
    end
  end

  // Let the next 16x16 block in while the held one is being sent or read. The
  // new block refills the buffer behind both readers.
  assign old_large = (buffer_state_r[0] == SLOT_FULL) && is_large(buffer_meta_r[0].size);
  assign overlap_ok = old_large && (sent_r[0] || (emit_state_r == EMIT_SEND)) && !refill_r
      && order_push_ready && store_push_ready;
  assign o_large_ok = (&o_free[LARGE_QUARTERS-1:0]) || overlap_ok;
  assign alloc_over = i_alloc && is_large(i_alloc_meta.size) && (buffer_state_r[0] != SLOT_FREE);

  // Open eight rows of four columns (index 2 * column / 4 + row / 8) once the
  // scan has sent every group in them and the inverse path has read their
  // columns for the last time. The lowest of these groups in the diagonal
  // scan are 0, 3, 2, 7, 5, 11, 9 and 14.
  always_comb begin
    o_column_free = '1;
    if (old_large && !sent_r[0]) begin
      o_column_free = '0;
      if (emit_state_r == EMIT_SEND) begin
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
    if (old_large && !read_r[0]) begin
      for (int region = 0; region < 2 * LARGE_QUARTERS; region++) begin
        if (store_progress_r < STORE_PROGRESS_W'(4 * (region / 2 + 1))) begin
          o_column_free[region] = 1'b0;
        end
      end
    end
  end

  // Free a buffer once the scan has sent it and the inverse path has read it
  always_comb begin
    sent_now = sent_r;
    read_now = read_r;
    if (order_pop) begin
      sent_now = sent_now | pop_mask;
    end
    if (i_store_release) begin
      read_now = read_now | store_mask;
    end
    for (int quarter = 0; quarter < LEVEL_BUFFERS; quarter++) begin
      freeing[quarter] = (buffer_state_r[quarter] == SLOT_FULL) && sent_now[quarter]
          && read_now[quarter];
    end
  end

  always_comb begin
    refill_nxt = refill_r;
    if (alloc_over && !freeing[0]) begin
      refill_nxt = 1'b1;
    end
    if (freeing[0]) begin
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
    sent_nxt         = sent_now;
    read_nxt         = read_now;
    encoded_nxt      = encoded_r;

    if (emit_state_r == EMIT_ENCODE) begin
      encoded_nxt[head_buffer] = 1'b1;
    end

    for (int quarter = 0; quarter < LEVEL_BUFFERS; quarter++) begin
      if (i_alloc && alloc_mask[quarter] && !alloc_over) begin
        buffer_state_nxt[quarter] = SLOT_FILL;
      end
      if (freeing[quarter]) begin
        buffer_state_nxt[quarter] = ((refill_r || alloc_over) && LARGE_MASK[quarter]) ?
            SLOT_FILL : SLOT_FREE;
        sent_nxt[quarter] = 1'b0;
        read_nxt[quarter] = 1'b0;
        encoded_nxt[quarter] = 1'b0;
      end
      if (level_last && full_mask[quarter]) begin
        buffer_state_nxt[quarter] = SLOT_FULL;
      end
    end

    if (i_flush) begin
      buffer_state_nxt = {LEVEL_BUFFERS{SLOT_FREE}};
      sent_nxt         = '0;
      read_nxt         = '0;
      encoded_nxt      = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_state_r <= {LEVEL_BUFFERS{SLOT_FREE}};
      sent_r         <= '0;
      read_r         <= '0;
      encoded_r      <= '0;
    end else begin
      buffer_state_r <= buffer_state_nxt;
      sent_r         <= sent_nxt;
      read_r         <= read_nxt;
      encoded_r      <= encoded_nxt;
    end
  end

  // Keep a refilling block's parameters aside until the held block leaves,
  // because both readers still look the held block up by its buffer
  always_ff @(posedge i_clk) begin
    if (i_alloc && !alloc_over) begin
      buffer_meta_r[i_alloc_id] <= i_alloc_meta;
    end
    if (alloc_over) begin
      refill_meta_r <= i_alloc_meta;
    end
    if (freeing[0] && (refill_r || alloc_over)) begin
      buffer_meta_r[0] <= refill_r ? refill_meta_r : i_alloc_meta;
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

  // Keep the block order a second time for the inverse path
  gve_fifo #(
      .WIDTH(SLOT_INDEX_W),
      .DEPTH(LEVEL_BUFFERS)
  ) u_store_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_alloc),
      .o_push_ready(store_push_ready),
      .i_push_data (i_alloc_id),
      .o_pop_valid (store_order_valid),
      .i_pop_ready (i_store_release),
      .o_pop_data  (store_head),
      .o_count     (store_count)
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

  // Select the head block
  assign emit_meta = buffer_meta_r[order_head];
  assign coded_size = coded_size_of(emit_meta.size);
  assign head_large = is_large(emit_meta.size);
  assign head_full  = order_valid && (buffer_state_r[order_head] == SLOT_FULL) && !sent_r[head_buffer];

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

  // Find the last kept position of each group, then the trimmed last position
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |candidate[16*group+:16];
      group_top[group] = '0;
      for (int position = 0; position < GROUP_SIZE; position++) begin
        if (candidate[16*group+position]) begin
          group_top[group] = 4'(position);
        end
      end
    end
  end

  always_comb begin
    any  = |group_any_r;
    last = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_any_r[group]) begin
        last = {4'(group), group_top_r[group]};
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
      group_any_r <= group_any;
      group_top_r <= group_top;
    end
    if (emit_state_r == EMIT_ENCODE) begin
      last_r                      <= last;
      coded_r                     <= any;
      first_r                     <= 1'b1;
      buffer_last_r[order_head]   <= last;
      buffer_coded_r[head_buffer] <= any;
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

  // Offer the oldest block whose last position is known to the inverse path
  assign store_meta = buffer_meta_r[store_head];
  assign store_coded_size = coded_size_of(store_meta.size);
  assign o_store_valid = store_order_valid && (buffer_state_r[store_head] == SLOT_FULL)
      && encoded_r[store_buffer] && !read_r[store_buffer];
  assign o_store_empty = !buffer_coded_r[store_buffer];
  assign o_store_tag = store_meta.tag;
  assign o_store_comp = store_meta.comp;

  // Count the columns that the inverse path has read for the last time
  always_comb begin
    store_progress_nxt = store_progress_r;
    if (i_store_final) begin
      store_progress_nxt = STORE_PROGRESS_W'(i_store_column) + 1'b1;
    end
    if (i_store_release || i_flush) begin
      store_progress_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_progress_r <= '0;
    end else begin
      store_progress_r <= store_progress_nxt;
    end
  end

  // Read a column in raster order, with the levels past the last position
  // cleared. A 4x4 pair puts its second column at rows 8 to 15.
  always_comb begin
    for (int k = 0; k < 2 * LANES; k++) begin
      logic [3:0] x;
      logic [3:0] y;
      logic [SCAN_W-1:0] position;
      logic coded_area;
      level_t level;

      x = i_store_column;
      y = 4'(k);
      if (i_store_pair && (k >= LANES)) begin
        x = x + 1'b1;
        y = 4'(k - LANES);
      end

      level = quarter_r[store_head][y[2:0]][x[2:0]];
      case (store_coded_size)
        TB_16: begin
          level = quarter_r[{1'b0, y[3], x[3]}][y[2:0]][x[2:0]];
          position = {diag4_index(x[3:2], y[3:2]), diag4_index(x[1:0], y[1:0])};
          coded_area = 1'b1;
        end
        TB_8: begin
          position   = {2'b00, diag2_index(x[2], y[2]), diag4_index(x[1:0], y[1:0])};
          coded_area = !x[3] && !y[3];
        end
        default: begin
          position   = {4'b0000, diag4_index(x[1:0], y[1:0])};
          coded_area = (x[3:2] == 2'b00) && (y[3:2] == 2'b00);
        end
      endcase

      o_store_levels[k] = (coded_area && buffer_coded_r[store_buffer]
          && (position <= buffer_last_r[store_head])) ? level : '0;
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
      emit_meta.job_last, store_meta.qp_div, store_meta.qp_mod, store_meta.intra, store_meta.job_last};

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

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store_count <= ORDER_COUNT_W'(LEVEL_BUFFERS))
  else $error("gve_xfm_scan: store order FIFO overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_store_release |-> o_store_valid)
  else $error("gve_xfm_scan: release of a block the inverse path was not offered");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_store_final |-> o_store_valid && !o_store_empty)
  else $error("gve_xfm_scan: column read without a block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_level_valid && is_large(
      i_level_meta.line.block.size
  ) && refill_r |-> o_column_free[{
    i_level_meta.line.line[3:2], i_level_meta.group
  }])
  else $error("gve_xfm_scan: levels written over a held block before both readers left");
`endif

endmodule
