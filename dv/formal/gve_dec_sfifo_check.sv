// Commit and rollback checker of the syntax FIFO

module gve_dec_sfifo_check
  import gve_pkg::*;
  import gve_dec_pkg::*;
  import gve_rate_pkg::record_part_e;
  import gve_rate_pkg::PART_LUMA;
  import gve_rate_pkg::PART_CHROMA;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_flush,
    input logic         i_write_valid,
    input logic         i_write_ready,
    input syntax_beat_t i_write,
    input record_part_e i_write_part,
    input logic         i_region_valid,
    input region_op_e   i_region_op,
    input logic         i_uncommitted,
    input logic         i_syntax_valid,
    input logic         i_syntax_ready,
    input syntax_beat_t i_syntax
);

  sfifo_ptr_t   write_r;
  sfifo_ptr_t   commit_r;
  sfifo_ptr_t   mark_ctu_r;
  sfifo_ptr_t   mark_quad_r;
  sfifo_ptr_t   read_r;
  sfifo_ptr_t   rollback_target;
  logic         write_fire;
  logic         patch;
  logic         patch_fire;
  logic         append_fire;
  sfifo_ptr_t   header_r;
  logic         header_open_r;
  logic         patch_allowed;
  logic         read_fire;
  logic         rollback;
  logic         arm;
  logic         tracking_r;
  sfifo_ptr_t   track_r;
  syntax_beat_t track_beat_r;
  logic         track_read;
  logic         track_rolled_back;
  logic         beat_matches;

  assign write_fire = i_write_valid && i_write_ready;

  // Split the writes into appended beats and chroma header rewrites
  assign patch = !i_write.is_group && (i_write_part == PART_CHROMA);
  assign patch_fire = write_fire && patch;
  assign append_fire = write_fire && !patch;
  assign patch_allowed = header_open_r && (header_r - commit_r < write_r - commit_r);
  assign read_fire = i_syntax_valid && i_syntax_ready;
  assign rollback = i_region_valid
      && (i_region_op == REGION_ROLLBACK_QUAD || i_region_op == REGION_ROLLBACK_CTU);
  assign rollback_target = (i_region_op == REGION_ROLLBACK_CTU) ? mark_ctu_r : mark_quad_r;

  // Follow the write, commit, mark and read positions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_r <= '0;
      commit_r <= '0;
      mark_ctu_r <= '0;
      mark_quad_r <= '0;
      read_r <= '0;
      header_r <= '0;
      header_open_r <= 1'b0;
    end else begin
      if (append_fire) begin
        write_r <= write_r + 1'b1;
      end
      if (write_fire && !i_write.is_group) begin
        header_open_r <= (i_write_part == PART_LUMA);
        if (i_write_part == PART_LUMA) header_r <= write_r;
      end
      if (read_fire) begin
        read_r <= read_r + 1'b1;
      end
      // A CTU rollback takes the quadrant mark back, and a commit takes both
      // marks along, so a rollback without a new mark never returns old beats
      if (i_region_valid) begin
        case (i_region_op)
          REGION_MARK_CTU: begin
            mark_ctu_r  <= write_r;
            mark_quad_r <= write_r;
          end
          REGION_MARK_QUAD: mark_quad_r <= write_r;
          REGION_ROLLBACK_QUAD: write_r <= mark_quad_r;
          REGION_ROLLBACK_CTU: begin
            write_r <= mark_ctu_r;
            mark_quad_r <= mark_ctu_r;
          end
          REGION_COMMIT: begin
            commit_r <= write_r;
            mark_ctu_r <= write_r;
            mark_quad_r <= write_r;
          end
          default: ;
        endcase
      end
    end
  end

  // Follow the record order of the writes
  // The FIFO keeps the fields that a block's groups share once per block and
  // rebuilds the others from this order, so the order is an input rule.
  logic                       record_open_r;
  logic                       block_open_r;
  comp_e                      block_comp_r;
  logic     [GROUP_IDX_W-1:0] block_group_r;
  tb_size_e                   block_size_r;
  logic     [            3:0] block_last_x_r;
  logic     [            3:0] block_last_y_r;
  logic     [            2:0] comps_r;
  logic                       group_fields_ok;
  logic                       write_in_order;
  logic                       region_in_order;

  always_comb begin
    group_fields_ok = (i_write.group.last == (i_write.group.group == '0));
    if (!i_write.is_group) begin
      write_in_order = !block_open_r;
    end else if (block_open_r) begin
      write_in_order = group_fields_ok && !i_write.group.first
          && i_write.group.comp == block_comp_r && i_write.group.group == block_group_r - 1'b1
          && i_write.group.coded_size == block_size_r && i_write.group.last_x == block_last_x_r
          && i_write.group.last_y == block_last_y_r;
    end else begin
      write_in_order = group_fields_ok && record_open_r && i_write.group.first
          && i_write.group.comp != 2'd3 && (comps_r >> i_write.group.comp) == '0;
    end
  end

  // A region operation falls between records, never between the two parts of an 8x8 record
  assign region_in_order = !block_open_r && !header_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_region_valid) begin
      record_open_r <= 1'b0;
      block_open_r  <= 1'b0;
    end else if (write_fire && !i_write.is_group && !patch) begin
      record_open_r <= 1'b1;
      comps_r <= '0;
    end else if (write_fire && i_write.is_group) begin
      block_open_r <= !i_write.group.last;
      comps_r[i_write.group.comp] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_fire && i_write.is_group) begin
      block_comp_r   <= i_write.group.comp;
      block_group_r  <= i_write.group.group;
      block_size_r   <= i_write.group.coded_size;
      block_last_x_r <= i_write.group.last_x;
      block_last_y_r <= i_write.group.last_y;
    end
  end

  // Choose the tracked beat, and follow a rewrite of its header
  // The tracked beat is dropped when it is read or rolled back.
  gve_check_pick #(
      .WIDTH($bits(syntax_beat_t)),
      .SEED (16'h5a3c)
  ) u_pick (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_offer   (append_fire),
      .i_data    (i_write),
      .i_update  (patch_fire && track_r == header_r),
      .i_drop    (track_read || track_rolled_back),
      .o_arm     (arm),
      .o_tracking(tracking_r),
      .o_data    (track_beat_r)
  );

  assign track_read = tracking_r && read_fire && (read_r == track_r);
  assign track_rolled_back = tracking_r && rollback && (track_r - commit_r < write_r - commit_r)
      && (rollback_target - commit_r <= track_r - commit_r);

  always_ff @(posedge i_clk) begin
    if (arm) track_r <= write_r;
  end

  // Compare the fields that the beat's kind carries
  assign beat_matches = (i_syntax.is_group == track_beat_r.is_group)
      && (track_beat_r.is_group ? i_syntax.group == track_beat_r.group
      : i_syntax.header == track_beat_r.header);

  // Proof form: the input rules and one-expression checks
`ifdef FORMAL
  always_comb begin
    if (i_rst_n && !i_flush) begin
      // A chroma header follows the uncommitted luma header of its CU
      assume (!(i_write_valid && patch) || patch_allowed);
      // Records keep their order
      assume (!i_write_valid || write_in_order);
      assume (!i_region_valid || region_in_order);
      assert (!read_fire || read_r != commit_r);
      assert (!track_read || beat_matches);
      assert (i_uncommitted == (write_r != commit_r));
    end
  end
`elsif SYNTHESIS
`else
  // Input rule, which the proof assumes
  a_patch_after_luma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) patch_fire |-> patch_allowed)
  else $error("gve_dec_sfifo_check: chroma header without an uncommitted luma header");

  a_record_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (write_fire |-> write_in_order) and (i_region_valid |-> region_in_order))
  else $error("gve_dec_sfifo_check: write out of record order");

  a_committed_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) read_fire |-> read_r != commit_r)
  else $error("gve_dec_sfifo_check: beat read before its commit");

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) track_read |-> beat_matches)
  else $error("gve_dec_sfifo_check: committed beat read out of order or changed");

  a_uncommitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_uncommitted == (write_r != commit_r))
  else $error("gve_dec_sfifo_check: uncommitted flag disagrees with the writes");
`endif

endmodule
