// Shared partial-butterfly datapath

module gve_xfm_mac
  import gve_pkg::*;
  import gve_xfm_pkg::*;
  import gve_xfm_coef_pkg::*;
(
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_flush,
    input  logic                                                    i_row_valid,
    output logic                                                    o_row_ready,
    input  logic         [            HALF-1:0][EVEN_OPERAND_W-1:0] i_row_even,
    input  logic         [            HALF-1:0][     OPERAND_W-1:0] i_row_odd,
    input  line_meta_t                                              i_row_meta,
    input  logic                                                    i_slot_ok,
    input  logic         [    SLOT_INDEX_W-1:0]                     i_slot_id,
    output logic                                                    o_slot_alloc,
    input  logic                                                    i_bank_ok,
    output logic                                                    o_bank_alloc,
    input  logic         [   LEVEL_BUFFERS-1:0]                     i_level_free,
    input  logic                                                    i_large_ok,
    input  logic         [2*LARGE_QUARTERS-1:0]                     i_column_free,
    output logic                                                    o_level_alloc,
    output logic         [    SLOT_INDEX_W-1:0]                     o_level_id,
    output block_meta_t                                             o_level_meta,
    input  logic                                                    i_column_valid,
    output logic                                                    o_column_ready,
    input  logic         [            HALF-1:0][EVEN_OPERAND_W-1:0] i_column_even,
    input  logic         [            HALF-1:0][     OPERAND_W-1:0] i_column_odd,
    input  line_meta_t                                              i_column_meta,
    output logic                                                    o_result_valid,
    output coef_beat_t                                              o_result,
    output result_meta_t                                            o_result_meta
);

  localparam int SHIFT_W = 4;
  localparam int TERMS = 8;
  localparam int EVEN_TERMS = TERMS / 2;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Issue state
  logic                                                busy_r;
  logic                                                busy_nxt;
  logic                                                column_sel_r;
  logic                                                column_sel_nxt;
  logic         [             1:0]                     phase_r;
  logic         [             1:0]                     phase_nxt;
  logic         [SLOT_INDEX_W-1:0]                     slot_r;
  logic         [SLOT_INDEX_W-1:0]                     level_r;
  logic                                                level_ok;
  logic         [SLOT_INDEX_W-1:0]                     level_id;
  logic                                                column_go;
  logic                                                column_large;
  logic                                                column_group;
  logic                                                column_gate;
  logic                                                bank_point;
  logic                                                row_continue;

  logic                                                column_sel;
  logic                                                row_go;
  logic                                                issue;
  logic         [             1:0]                     phase;
  logic         [             1:0]                     last_phase;
  logic                                                phase_end;
  logic                                                half;
  logic                                                group;
  logic         [        HALF-1:0][EVEN_OPERAND_W-1:0] even;
  logic         [        HALF-1:0][     OPERAND_W-1:0] odd;
  line_meta_t                                          meta;
  tb_size_e                                            size;
  logic         [     SHIFT_W-1:0]                     shift;
  result_meta_t                                        issue_meta;

  // Multiply and sum stage
  logic                                                s1_valid_r;
  sum_t         [       LANES-1:0]                     sum_r;
  result_meta_t                                        s1_meta_r;
  logic         [     SHIFT_W-1:0]                     s1_shift_r;
  logic                                                s1_final_r;
  logic                                                s1_accumulate_r;
  sum_t         [       LANES-1:0]                     sum;
  logic                                                round;

  // Shift and clip stage
  logic                                                s2_valid_r;
  coef_beat_t                                          s2_result_r;
  result_meta_t                                        s2_meta_r;
  sum_t         [       LANES-1:0]                     partial_r;
  coef_beat_t                                          result;

  // Find a level buffer for the first column of a block: the 16x16 buffer
  // for 16x16 levels, any one quarter below
  always_comb begin
    level_id = '0;
    if (is_large(i_column_meta.block.size)) begin
      level_ok = i_large_ok;
    end else begin
      level_ok = |i_level_free;
      for (int quarter = 0; quarter < LEVEL_BUFFERS; quarter++) begin
        if (i_level_free[quarter]) begin
          level_id = SLOT_INDEX_W'(quarter);
        end
      end
    end
  end

  // A 32x32 block takes the banks at its first row past the flip-flop head. Until they are free
  // its rows give way to columns, which is what frees them.
  assign bank_point = (i_row_meta.block.size == TB_32) && (i_row_meta.line == LINE_W'(HEAD_ROWS));

  // Columns of a large block send outputs 8 to 15 first. The scan sends the previous block's
  // groups from the last one down, so rows 8 to 15 of a column are free before rows 0 to 7.
  assign column_large = is_large(i_column_meta.block.size);
  assign column_group = !((i_column_meta.block.size == TB_32) ? phase[1] : phase[0]);

  // A large block may take the level buffer while the previous one is still being sent. Each
  // eight rows of four columns then wait until the scan has sent them.
  assign column_gate = !column_large || i_column_free[{i_column_meta.line[3:2], column_group}];

  // Pick a line: the rest of a block in pass 2, the rest of a block in pass 1, then the first
  // column of a block once its levels have room, then the first row of a block once a transpose
  // slot is free. Finishing a started block early frees its slot and its levels sooner.
  assign column_go = i_column_valid && (!i_column_meta.first_line || level_ok) && column_gate;
  assign row_continue = i_row_valid && !i_row_meta.first_line && (!bank_point || i_bank_ok);
  assign column_sel = busy_r ? column_sel_r : column_go && (!row_continue || !i_column_meta.first_line);
  assign row_go = i_row_valid
      && (busy_r || ((!i_row_meta.first_line || i_slot_ok) && (!bank_point || i_bank_ok)));
  assign issue = column_sel ? i_column_valid && column_gate : row_go;
  assign phase = busy_r ? phase_r : 2'd0;
  assign meta = column_sel ? i_column_meta : i_row_meta;
  assign even = column_sel ? i_column_even : i_row_even;
  assign odd = column_sel ? i_column_odd : i_row_odd;
  assign size = meta.block.size;

  // Count phases: four at 32, two at 16, one below
  always_comb begin
    case (size)
      TB_32: begin
        last_phase = 2'd3;
        half       = phase[0];
        group      = phase[1];
      end
      TB_16: begin
        last_phase = 2'd1;
        half       = 1'b0;
        group      = phase[0];
      end
      default: begin
        last_phase = 2'd0;
        half       = 1'b0;
        group      = 1'b0;
      end
    endcase
    if (column_sel && is_large(size)) begin
      group = !group;
    end
  end

  assign phase_end      = (phase == last_phase);
  assign o_column_ready = issue && column_sel && phase_end;
  assign o_row_ready    = issue && !column_sel && phase_end;
  assign o_slot_alloc   = issue && !column_sel && !busy_r && i_row_meta.first_line;
  assign o_bank_alloc   = issue && !column_sel && !busy_r && bank_point;
  assign o_level_alloc  = issue && column_sel && !busy_r && i_column_meta.first_line;
  assign o_level_id     = level_id;
  assign o_level_meta   = i_column_meta.block;

  // Pick the right shift: log2(N) - 1 for rows, log2(N) + 6 for columns
  always_comb begin
    if (column_sel) begin
      shift = SHIFT_W'(size) + SHIFT_W'(8);
    end else begin
      shift = SHIFT_W'(size) + SHIFT_W'(1);
    end
  end

  always_comb begin
    issue_meta       = '0;
    issue_meta.line  = meta;
    issue_meta.pass  = column_sel;
    issue_meta.group = group;
    if (column_sel) begin
      issue_meta.line.slot = (!busy_r && i_column_meta.first_line) ? level_id : level_r;
    end else begin
      issue_meta.line.slot = (!busy_r && i_row_meta.first_line) ? i_slot_id : slot_r;
    end
  end

  // Advance the phase
  always_comb begin
    busy_nxt       = busy_r;
    column_sel_nxt = column_sel_r;
    phase_nxt      = phase_r;

    if (issue) begin
      busy_nxt       = !phase_end;
      column_sel_nxt = column_sel;
      phase_nxt      = phase + 2'd1;
    end

    if (i_flush) begin
      busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      column_sel_r <= 1'b0;
      phase_r      <= '0;
    end else begin
      busy_r       <= busy_nxt;
      column_sel_r <= column_sel_nxt;
      phase_r      <= phase_nxt;
    end
  end

  // Keep the slot of the block in pass 1 and the level buffer of the block in pass 2
  always_ff @(posedge i_clk) begin
    if (o_slot_alloc) begin
      slot_r <= i_slot_id;
    end
    if (o_level_alloc) begin
      level_r <= level_id;
    end
  end

  // Multiply each folded term by its matrix entry and sum the line with its rounding offset
  // The products and the offset form one sum, so synthesis reduces them in one carry-save tree
  // with a single carry-propagate adder per lane. An odd lane takes eight differences per
  // cycle. An even lane takes four terms of the second fold, the symmetric part for outputs
  // 4j and the antisymmetric part for outputs 4j + 2.
  assign round = (size != TB_32) || !half;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    if (lane % 2 == 1) begin : g_odd
      always_comb begin
        logic data_half;
        logic [3:0] k;

        data_half = (size == TB_4) ? (lane >= 4) : half;
        k = {group, 3'(lane)};
        sum[lane] = round ? (sum_t'(1) <<< (shift - 1'b1)) : '0;
        for (int term = 0; term < TERMS; term++) begin
          logic signed [OPERAND_W-1:0] operand;
          logic signed [ MATRIX_W-1:0] entry;

          operand = odd[8*data_half+term];
          case (size)
            TB_4:    entry = (term < 2) ? MATRIX4[lane%4][term%2] : '0;
            TB_8:    entry = (term < 4) ? MATRIX8[lane][term%4] : '0;
            TB_16:   entry = MATRIX16[k][term];
            default: entry = MATRIX32[k][8*int'(half)+term];
          endcase
          sum[lane] = sum[lane] + sum_t'(operand) * sum_t'(entry);
        end
      end
    end else begin : g_even
      always_comb begin
        logic data_half;
        logic [3:0] k;

        data_half = (size == TB_4) ? (lane >= 4) : half;
        k = {group, 3'(lane)};
        sum[lane] = round ? (sum_t'(1) <<< (shift - 1'b1)) : '0;
        for (int term = 0; term < EVEN_TERMS; term++) begin
          logic signed [EVEN_OPERAND_W-1:0] operand;
          logic signed [      MATRIX_W-1:0] entry;

          operand = even[8*(lane%4/2)+4*data_half+term];
          case (size)
            TB_4:    entry = (term < 1) ? MATRIX4[lane%4][0] : '0;
            TB_8:    entry = (term < 2) ? MATRIX8[lane][term%2] : '0;
            TB_16:   entry = MATRIX16[k][term];
            default: entry = MATRIX32[k][4*int'(half)+term];
          endcase
          sum[lane] = sum[lane] + sum_t'(operand) * sum_t'(entry);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      sum_r           <= sum;
      s1_meta_r       <= issue_meta;
      s1_shift_r      <= shift;
      s1_final_r      <= (size != TB_32) || half;
      s1_accumulate_r <= (size == TB_32) && half;
    end
  end

  // Add the first half of a 32-point line, shift and clip
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sum_t total;
      sum_t shifted;

      total   = s1_accumulate_r ? partial_r[lane] + sum_r[lane] : sum_r[lane];
      shifted = total >>> s1_shift_r;
      if (shifted > sum_t'(32767)) begin
        result[lane] = COEF_W'(32767);
      end else if (shifted < -sum_t'(32768)) begin
        result[lane] = COEF_W'(-32768);
      end else begin
        result[lane] = COEF_W'(shifted);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && !s1_final_r) begin
      partial_r <= sum_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && s1_final_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_final_r) begin
      s2_result_r <= result;
      s2_meta_r   <= s1_meta_r;
    end
  end

  assign o_result_valid = s2_valid_r;
  assign o_result       = s2_result_r;
  assign o_result_meta  = s2_meta_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && !i_flush |-> (column_sel_r ? i_column_valid : i_row_valid))
  else $error("gve_xfm_mac: line withdrawn between its phases");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid && !o_row_ready && !i_flush |=> i_row_valid && $stable(
      i_row_even
  ) && $stable(
      i_row_odd
  ) && $stable(
      i_row_meta
  ))
  else $error("gve_xfm_mac: row changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_column_valid && !o_column_ready && !i_flush |=> i_column_valid && $stable(
      i_column_even
  ) && $stable(
      i_column_odd
  ) && $stable(
      i_column_meta
  ))
  else $error("gve_xfm_mac: column changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_alloc |-> i_slot_ok)
  else $error("gve_xfm_mac: transpose slot taken while none is free");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_level_alloc |-> level_ok)
  else $error("gve_xfm_mac: level buffer taken while none is free");
`endif

endmodule
