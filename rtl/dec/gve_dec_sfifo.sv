// Syntax FIFO

module gve_dec_sfifo
  import gve_pkg::*;
  import gve_rate_pkg::record_part_e;
  import gve_rate_pkg::PART_LUMA;
  import gve_rate_pkg::PART_CHROMA;
  import gve_dec_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    // Tentative writes
    input  logic         i_write_valid,
    output logic         o_write_ready,
    input  syntax_beat_t i_write,
    input  record_part_e i_write_part,
    // Marks, rollback and commit
    input  logic         i_region_valid,
    input  region_op_e   i_region_op,
    output logic         o_uncommitted,
    // Committed records to the binarizer
    output logic         o_syntax_valid,
    input  logic         i_syntax_ready,
    output syntax_beat_t o_syntax,
    // Copy of every write for the replay lanes
    output logic         o_replay_valid,
    input  logic         i_replay_ready,
    output syntax_beat_t o_replay,
    output record_part_e o_replay_part
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned HEADER_W = $bits(cu_record_t);
  localparam int unsigned BLOCKS_W = $bits(sfifo_blocks_t);
  localparam int unsigned PAYLOAD_W = $bits(syntax_group_t);
  localparam int unsigned REPLAY_W = $bits(record_part_e) + 1 + PAYLOAD_W;

  sfifo_ptr_t write_ptr_r;
  sfifo_ptr_t commit_ptr_r;
  sfifo_ptr_t read_ptr_r;
  sfifo_ptr_t mark_ctu_r;
  sfifo_ptr_t mark_quad_r;
  sfifo_ptr_t used;

  logic replay_ready;
  logic write_fire;
  logic read_fire;
  logic read_pending_r;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;

  // Header of a chroma part
  // The chroma part of an 8x8 CU rewrites the header of its luma part with the
  // chroma coded-block flags, so the binarizer reads one record in coding
  // order. The header does not move the write pointer.
  logic patch;
  logic opening;
  logic group_write;

  assign patch = !i_write.is_group && (i_write_part == PART_CHROMA);

  // Space check
  assign used = write_ptr_r - read_ptr_r;
  assign o_write_ready = (patch || used < sfifo_ptr_t'(SFIFO_DEPTH)) && replay_ready &&
      !i_region_valid;
  assign write_fire = i_write_valid && o_write_ready;
  assign o_uncommitted = (write_ptr_r != commit_ptr_r);
  assign opening = write_fire && !i_write.is_group && !patch;
  assign group_write = write_fire && i_write.is_group;

  // Open record
  // The header of the record being written stays in flip-flops, because the
  // first group of each block adds that block's fields to it. The header goes
  // to its word when the next record opens or at the next region operation.
  // Both cycles leave the RAM's write port free, since a header beat writes
  // nothing else and a region operation holds the writes back.
  logic open_r;
  logic luma_open_r;
  sfifo_ptr_t header_ptr_r;
  cu_record_t open_header_r;
  sfifo_blocks_t open_blocks_r;
  logic header_store;

  assign header_store = open_r && (opening || i_region_valid);

  always_ff @(posedge i_clk) begin
    if (write_fire && !i_write.is_group) begin
      open_header_r <= i_write.header;
    end
    if (opening) begin
      open_blocks_r <= '0;
    end
    for (int comp = 0; comp < SFIFO_BLOCKS; comp++) begin
      if (group_write && i_write.group.first && i_write.group.comp == comp_e'(comp)) begin
        open_blocks_r[comp] <= '{
            coded: 1'b1,
            coded_size: i_write.group.coded_size,
            top: i_write.group.group,
            last_x: i_write.group.last_x,
            last_y: i_write.group.last_y
        };
      end
    end
  end

  // Storage
  logic ram_write;
  logic [SFIFO_PTR_W-1:0] ram_write_addr;
  logic [SFIFO_DATA_W-1:0] ram_write_data;
  logic [SFIFO_DATA_W-1:0] read_data;

  assign ram_write = group_write || header_store;
  assign ram_write_addr = header_store ? header_ptr_r[SFIFO_PTR_W-1:0] :
      write_ptr_r[SFIFO_PTR_W-1:0];
  assign ram_write_data = header_store ? SFIFO_DATA_W'({open_blocks_r, open_header_r}) :
      i_write.group.levels;

  gve_ram_1r1w #(
      .WIDTH(SFIFO_DATA_W),
      .DEPTH(SFIFO_DEPTH),
      .MACRO("fakeregfile_128x64")
  ) u_data_ram (
      .i_clk    (i_clk),
      .i_rd_en  (read_fire),
      .i_rd_addr(read_ptr_r[SFIFO_PTR_W-1:0]),
      .o_rd_data(read_data),
      .i_wr_en  (ram_write),
      .i_wr_addr(ram_write_addr),
      .i_wr_data(ram_write_data)
  );

  // Read committed beats ahead into the output buffer
  assign read_fire = (read_ptr_r != commit_ptr_r) &&
      (32'(out_count) + 32'(read_pending_r) < OUT_DEPTH);

  // Pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_ptr_r <= '0;
      commit_ptr_r <= '0;
      read_ptr_r <= '0;
      mark_ctu_r <= '0;
      mark_quad_r <= '0;
      header_ptr_r <= '0;
      open_r <= 1'b0;
      luma_open_r <= 1'b0;
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= read_fire;
      if (read_fire) read_ptr_r <= read_ptr_r + 1'b1;
      if (write_fire && !patch) write_ptr_r <= write_ptr_r + 1'b1;
      if (write_fire && !i_write.is_group) begin
        luma_open_r <= (i_write_part == PART_LUMA);
      end
      if (opening) begin
        open_r <= 1'b1;
        header_ptr_r <= write_ptr_r;
      end
      // Keep both marks between the commit and write positions
      // A CTU rollback takes the quadrant mark back with it, and a commit takes
      // both marks along, so that a rollback without a new mark removes only
      // the beats written since and never returns rolled-back or committed ones.
      if (i_region_valid) begin
        open_r <= 1'b0;
        case (i_region_op)
          REGION_MARK_CTU: begin
            mark_ctu_r  <= write_ptr_r;
            mark_quad_r <= write_ptr_r;
          end
          REGION_MARK_QUAD: mark_quad_r <= write_ptr_r;
          REGION_ROLLBACK_QUAD: write_ptr_r <= mark_quad_r;
          REGION_ROLLBACK_CTU: begin
            write_ptr_r <= mark_ctu_r;
            mark_quad_r <= mark_ctu_r;
          end
          REGION_COMMIT: begin
            commit_ptr_r <= write_ptr_r;
            mark_ctu_r   <= write_ptr_r;
            mark_quad_r  <= write_ptr_r;
          end
          default: ;
        endcase
      end
    end
  end

  // Walk the records in read order
  // A header word is followed by the groups of its coded blocks in component
  // order, each block from its top group down to group 0.
  logic in_record_r;
  sfifo_blocks_t blocks_r;
  logic [1:0] comp_r;
  logic [GROUP_IDX_W-1:0] group_r;
  logic first_r;
  sfifo_blocks_t read_blocks;
  logic block_end;
  logic next_found;
  logic [1:0] next_comp;

  assign read_blocks = in_record_r ? blocks_r : sfifo_blocks_t'(read_data[HEADER_W+:BLOCKS_W]);
  assign block_end   = !in_record_r || (group_r == '0);

  // Find the next coded block of the record
  always_comb begin
    logic [2:0] start;

    start = in_record_r ? {1'b0, comp_r} + 3'd1 : 3'd0;
    next_found = 1'b0;
    next_comp = '0;
    for (int comp = SFIFO_BLOCKS - 1; comp >= 0; comp--) begin
      if (read_blocks[comp].coded && 3'(comp) >= start) begin
        next_found = 1'b1;
        next_comp  = 2'(comp);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_record_r <= 1'b0;
    end else if (read_pending_r && block_end) begin
      in_record_r <= next_found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      if (!in_record_r) blocks_r <= read_blocks;
      if (block_end) begin
        comp_r  <= next_comp;
        group_r <= read_blocks[next_comp].top;
        first_r <= 1'b1;
      end else begin
        group_r <= group_r - 1'b1;
        first_r <= 1'b0;
      end
    end
  end

  // Rebuild the beat
  syntax_beat_t read_beat;

  always_comb begin
    read_beat = '0;
    read_beat.is_group = in_record_r;
    read_beat.header = cu_record_t'(read_data[HEADER_W-1:0]);
    read_beat.group.levels = read_data;
    if (in_record_r) begin
      read_beat.group.comp = comp_e'(comp_r);
      read_beat.group.coded_size = blocks_r[comp_r].coded_size;
      read_beat.group.first = first_r;
      read_beat.group.last = (group_r == '0);
      read_beat.group.group = group_r;
      read_beat.group.last_x = blocks_r[comp_r].last_x;
      read_beat.group.last_y = blocks_r[comp_r].last_y;
    end
  end

  logic out_push_ready;

  gve_fifo #(
      .WIDTH($bits(syntax_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(read_pending_r),
      .o_push_ready(out_push_ready),
      .i_push_data (read_beat),
      .o_pop_valid (o_syntax_valid),
      .i_pop_ready (i_syntax_ready),
      .o_pop_data  (o_syntax),
      .o_count     (out_count)
  );

  // Replay copy
  // A header travels in the low bits of the group fields.
  logic [PAYLOAD_W-1:0] replay_payload;
  logic [PAYLOAD_W-1:0] replay_out_payload;
  logic replay_out_is_group;
  logic [1:0] replay_count;

  assign replay_payload = i_write.is_group ? i_write.group[PAYLOAD_W-1:0] :
      PAYLOAD_W'(i_write.header);

  gve_fifo #(
      .WIDTH(REPLAY_W),
      .DEPTH(2)
  ) u_replay_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(write_fire),
      .o_push_ready(replay_ready),
      .i_push_data ({i_write_part, i_write.is_group, replay_payload}),
      .o_pop_valid (o_replay_valid),
      .i_pop_ready (i_replay_ready),
      .o_pop_data  ({o_replay_part, replay_out_is_group, replay_out_payload}),
      .o_count     (replay_count)
  );

  always_comb begin
    o_replay = '0;
    o_replay.is_group = replay_out_is_group;
    o_replay.header = cu_record_t'(replay_out_payload[HEADER_W-1:0]);
    o_replay.group = syntax_group_t'(replay_out_payload);
  end

  logic unused_count;
  assign unused_count = ^replay_count;

  // Assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      used <= sfifo_ptr_t'(SFIFO_DEPTH))
  else $error("syntax FIFO overflow");

  a_read_committed_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      read_fire |-> (commit_ptr_r - read_ptr_r) != '0 && (commit_ptr_r - read_ptr_r) <= used)
  else $error("syntax FIFO read beyond the committed region");

  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      read_pending_r |-> out_push_ready)
  else $error("syntax FIFO output buffer overflow");

  a_marks_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (mark_ctu_r - commit_ptr_r) <= (mark_quad_r - commit_ptr_r) &&
      (mark_quad_r - commit_ptr_r) <= (write_ptr_r - commit_ptr_r))
  else $error("region marks out of order with the commit and write positions");

  a_patch_after_luma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      write_fire && patch |-> open_r && luma_open_r && header_ptr_r != write_ptr_r &&
      (header_ptr_r - commit_ptr_r) < (write_ptr_r - commit_ptr_r))
  else $error("chroma part without the uncommitted luma part of its CU");

  a_region_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_region_valid |-> !luma_open_r)
  else $error("mark, rollback or commit between the two parts of a record");

  a_syntax_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_syntax_valid && !i_syntax_ready |=> o_syntax_valid && $stable(
      o_syntax
  ))
  else $error("syntax output changed while stalled");

  // Record order that the read side rebuilds the group fields from
  logic block_open_r;
  logic [1:0] block_comp_r;
  logic [GROUP_IDX_W-1:0] block_group_r;

  logic coded_from;

  always_comb begin
    coded_from = 1'b0;
    for (int comp = 0; comp < SFIFO_BLOCKS; comp++) begin
      if (open_blocks_r[comp].coded && 2'(comp) >= i_write.group.comp) coded_from = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_region_valid) begin
      block_open_r <= 1'b0;
    end else if (group_write) begin
      block_open_r  <= !i_write.group.last;
      block_comp_r  <= i_write.group.comp;
      block_group_r <= i_write.group.group;
    end
  end

  a_group_in_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      group_write |-> open_r && i_write.group.comp != 2'd3 &&
      i_write.group.last == (i_write.group.group == '0))
  else $error("level group outside a record or with its last flag off group 0");

  a_block_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      group_write && !block_open_r |-> i_write.group.first && !coded_from)
  else $error("block starts without its first flag, twice, or out of component order");

  a_block_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      group_write && block_open_r |-> !i_write.group.first &&
      i_write.group.comp == block_comp_r && i_write.group.group == block_group_r - 1'b1 &&
      i_write.group.coded_size == open_blocks_r[block_comp_r].coded_size &&
      i_write.group.last_x == open_blocks_r[block_comp_r].last_x &&
      i_write.group.last_y == open_blocks_r[block_comp_r].last_y)
  else $error("group of an open block out of order or with other block fields");

  a_block_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (write_fire && !i_write.is_group) || i_region_valid |-> !block_open_r)
  else $error("header or region operation inside a block");
`endif

endmodule
