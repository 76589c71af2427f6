// Inverse path level intake

module gve_inv_fill
  import gve_pkg::*;
  import gve_inv_pkg::*;
  import gve_xfm_coef_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_job_valid,
    output logic                         o_job_ready,
    input  rdo_job_t                     i_job,
    input  logic                         i_level_valid,
    output logic                         o_level_ready,
    input  level_group_t                 i_level,
    output logic                         o_blk_valid,
    input  logic                         i_blk_ready,
    output blk_t                         o_blk,
    output logic                         o_store_full,
    output blk_t                         o_store_blk,
    input  logic                         i_store_release,
    input  logic         [VEC_IDX_W-1:0] i_col_index,
    input  logic                         i_col_pair,
    output level_vec_t                   o_col
);

  localparam int unsigned GRID = 4;
  localparam int unsigned STORE = GRID * 4;

  logic in_block_r;
  logic in_block_nxt;
  logic second_block_r;
  logic second_block_nxt;
  logic store_full_r;
  logic store_full_nxt;
  blk_t store_blk_r;
  blk_t store_blk_nxt;
  logic [GRID-1:0][GRID-1:0] group_valid_r;
  logic [GRID-1:0][GRID-1:0] group_valid_nxt;
  logic [STORE-1:0][STORE-1:0][LEVEL_W-1:0] store_r;

  logic level_fire;
  logic block_first;
  logic job_last;
  blk_t beat_blk;
  logic [1:0] group_x;
  logic [1:0] group_y;
  logic store_write;
  comp_e expected_comp;

  // Block of this beat
  assign job_last = !i_job.chroma || second_block_r;
  assign expected_comp = !i_job.chroma ? COMP_Y : (second_block_r ? COMP_CR : COMP_CB);
  assign block_first = !in_block_r;

  always_comb begin
    beat_blk          = '0;
    beat_blk.tag      = i_job.tag;
    beat_blk.empty    = i_level.empty;
    beat_blk.job_last = job_last;
    beat_blk.intra    = i_job.intra;
    beat_blk.keep     = (i_job.run != RUN_COST);
    beat_blk.qp_div   = QP_DIV[i_job.qp];
    beat_blk.qp_mod   = QP_MOD[i_job.qp];
    case (i_job.size)
      CU_32:   beat_blk.size = i_job.chroma ? TB_16 : TB_32;
      CU_16:   beat_blk.size = i_job.chroma ? TB_8 : TB_16;
      default: beat_blk.size = i_job.chroma ? TB_4 : TB_8;
    endcase
  end

  // Handshakes. The block record is pushed with the first beat of a block.
  assign o_level_ready = i_job_valid && !store_full_r && (!block_first || i_blk_ready);
  assign level_fire = i_level_valid && o_level_ready;
  assign o_blk_valid = i_level_valid && i_job_valid && !store_full_r && block_first;
  assign o_blk = beat_blk;
  assign o_job_ready = level_fire && i_level.last && job_last;
  assign store_write = level_fire && !i_level.empty;

  // Group position in the coded square
  always_comb begin
    group_x = '0;
    group_y = '0;
    case (beat_blk.size)
      TB_16, TB_32: begin
        group_x = DIAG4_X[i_level.group];
        group_y = DIAG4_Y[i_level.group];
      end
      TB_8: begin
        group_x = DIAG2_X[i_level.group[1:0]];
        group_y = DIAG2_Y[i_level.group[1:0]];
      end
      default: begin
        group_x = '0;
        group_y = '0;
      end
    endcase
  end

  // Block state
  always_comb begin
    in_block_nxt     = in_block_r;
    second_block_nxt = second_block_r;
    store_full_nxt   = store_full_r;
    store_blk_nxt    = store_blk_r;
    group_valid_nxt  = group_valid_r;

    if (i_store_release) begin
      store_full_nxt = 1'b0;
    end

    if (level_fire) begin
      in_block_nxt = !i_level.last;
      if (i_level.last) begin
        second_block_nxt = i_job.chroma && !second_block_r;
      end
    end

    if (store_write) begin
      if (block_first) begin
        group_valid_nxt = '0;
        store_blk_nxt   = beat_blk;
      end
      group_valid_nxt[group_y][group_x] = 1'b1;
      if (i_level.last) begin
        store_full_nxt = 1'b1;
      end
    end

    if (i_flush) begin
      in_block_nxt     = 1'b0;
      second_block_nxt = 1'b0;
      store_full_nxt   = 1'b0;
      group_valid_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_block_r     <= 1'b0;
      second_block_r <= 1'b0;
      store_full_r   <= 1'b0;
      group_valid_r  <= '0;
    end else begin
      in_block_r     <= in_block_nxt;
      second_block_r <= second_block_nxt;
      store_full_r   <= store_full_nxt;
      group_valid_r  <= group_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    store_blk_r <= store_blk_nxt;
  end

  // Level store in raster order
  for (genvar y = 0; y < STORE; y++) begin : g_store_row
    for (genvar x = 0; x < STORE; x++) begin : g_store_col
      localparam int unsigned POS = 4 * (y % 4) + (x % 4);
      logic [3:0] scan_pos;

      always_comb begin
        scan_pos = '0;
        for (int p = 0; p < 16; p++) begin
          if (int'(DIAG4_Y[p]) * 4 + int'(DIAG4_X[p]) == POS) scan_pos = 4'(p);
        end
      end

      always_ff @(posedge i_clk) begin
        if (store_write && group_x == 2'(x / 4) && group_y == 2'(y / 4)) begin
          store_r[y][x] <= i_level.levels[scan_pos];
        end
      end
    end
  end

  // Column read. A 4x4 pair puts its second column at inputs 8 to 11.
  always_comb begin
    for (int k = 0; k < VEC; k++) begin
      int row;
      int col;
      row = k;
      col = int'(i_col_index[3:0]);
      if (i_col_pair && k >= 8) begin
        row = k - 8;
        col = col + 1;
      end
      o_col[k] = group_valid_r[row>>2][col>>2] ? store_r[row][col] : '0;
    end
  end

  assign o_store_full = store_full_r;
  assign o_store_blk  = store_blk_r;

  logic unused_fields;
  assign unused_fields = ^{i_job, i_level.tag, i_level.comp, i_level.coded_size, i_level.first,
                           i_level.last_x, i_level.last_y, i_col_index[4]};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_fire |-> i_level.tag == i_job.tag)
  else $error("gve_inv_fill: level group tag differs from the job at the head");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level_fire |-> i_level.first == block_first)
  else $error("gve_inv_fill: first flag out of place");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level_fire && i_level.empty |-> i_level.first && i_level.last)
  else $error("gve_inv_fill: empty block with more than one beat");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level_fire |-> i_level.comp == expected_comp)
  else $error("gve_inv_fill: component out of order");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level_fire && i_level.last && !i_level.empty |-> i_level.group == '0)
  else $error("gve_inv_fill: block does not end with group 0");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_store_release |-> store_full_r)
  else $error("gve_inv_fill: release of an empty level store");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_level_valid && !o_level_ready && !i_flush |=> i_flush || (i_level_valid && $stable(
      i_level
  )))
  else $error("gve_inv_fill: level group withdrawn or changed while stalled");
`endif

endmodule
