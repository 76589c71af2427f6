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
  // order. The header word does not move the write pointer.
  sfifo_ptr_t header_ptr_r;
  logic luma_open_r;
  logic patch;
  logic [SFIFO_PTR_W-1:0] write_addr;

  assign patch = !i_write.is_group && (i_write_part == PART_CHROMA);
  assign write_addr = patch ? header_ptr_r[SFIFO_PTR_W-1:0] : write_ptr_r[SFIFO_PTR_W-1:0];

  // Space check
  assign used = write_ptr_r - read_ptr_r;
  assign o_write_ready = (patch || used < sfifo_ptr_t'(SFIFO_DEPTH)) && replay_ready &&
      !i_region_valid;
  assign write_fire = i_write_valid && o_write_ready;
  assign o_uncommitted = (write_ptr_r != commit_ptr_r);

  // Split a beat into its data and side words
  logic [SFIFO_DATA_W-1:0] write_data;
  sfifo_side_t write_side;

  always_comb begin
    write_side = '0;
    write_side.is_group = i_write.is_group;
    if (i_write.is_group) begin
      write_data = i_write.group.levels;
      write_side.comp = i_write.group.comp;
      write_side.coded_size = i_write.group.coded_size;
      write_side.empty = i_write.group.empty;
      write_side.first = i_write.group.first;
      write_side.last = i_write.group.last;
      write_side.group = i_write.group.group;
      write_side.last_x = i_write.group.last_x;
      write_side.last_y = i_write.group.last_y;
    end else begin
      write_data = SFIFO_DATA_W'(i_write.header);
    end
  end

  // Storage
  logic [SFIFO_DATA_W-1:0] read_data;
  logic [SFIFO_SIDE_W-1:0] read_side_bits;
  sfifo_side_t read_side;

  gve_ram_1r1w #(
      .WIDTH(SFIFO_DATA_W),
      .DEPTH(SFIFO_DEPTH),
      .MACRO("fakeregfile_128x64")
  ) u_data_ram (
      .i_clk    (i_clk),
      .i_rd_en  (read_fire),
      .i_rd_addr(read_ptr_r[SFIFO_PTR_W-1:0]),
      .o_rd_data(read_data),
      .i_wr_en  (write_fire),
      .i_wr_addr(write_addr),
      .i_wr_data(write_data)
  );

  gve_ram_1r1w #(
      .WIDTH(SFIFO_SIDE_W),
      .DEPTH(SFIFO_DEPTH)
  ) u_side_ram (
      .i_clk    (i_clk),
      .i_rd_en  (read_fire),
      .i_rd_addr(read_ptr_r[SFIFO_PTR_W-1:0]),
      .o_rd_data(read_side_bits),
      .i_wr_en  (write_fire),
      .i_wr_addr(write_addr),
      .i_wr_data(write_side)
  );

  assign read_side = sfifo_side_t'(read_side_bits);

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
      luma_open_r <= 1'b0;
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= read_fire;
      if (read_fire) read_ptr_r <= read_ptr_r + 1'b1;
      if (write_fire && !patch) write_ptr_r <= write_ptr_r + 1'b1;
      if (write_fire && !i_write.is_group) begin
        luma_open_r <= (i_write_part == PART_LUMA);
        if (i_write_part == PART_LUMA) header_ptr_r <= write_ptr_r;
      end
      if (i_region_valid) begin
        case (i_region_op)
          REGION_MARK_CTU: begin
            mark_ctu_r  <= write_ptr_r;
            mark_quad_r <= write_ptr_r;
          end
          REGION_MARK_QUAD: mark_quad_r <= write_ptr_r;
          REGION_ROLLBACK_QUAD: write_ptr_r <= mark_quad_r;
          REGION_ROLLBACK_CTU: write_ptr_r <= mark_ctu_r;
          REGION_COMMIT: commit_ptr_r <= write_ptr_r;
          default: ;
        endcase
      end
    end
  end

  // Rebuild the beat
  syntax_beat_t read_beat;

  always_comb begin
    read_beat = '0;
    read_beat.is_group = read_side.is_group;
    read_beat.header = cu_record_t'(read_data[HEADER_W-1:0]);
    read_beat.group.comp = read_side.comp;
    read_beat.group.coded_size = read_side.coded_size;
    read_beat.group.empty = read_side.empty;
    read_beat.group.first = read_side.first;
    read_beat.group.last = read_side.last;
    read_beat.group.group = read_side.group;
    read_beat.group.last_x = read_side.last_x;
    read_beat.group.last_y = read_side.last_y;
    read_beat.group.levels = read_data;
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
  logic [1:0] replay_count;

  gve_fifo #(
      .WIDTH($bits(syntax_beat_t) + $bits(record_part_e)),
      .DEPTH(2)
  ) u_replay_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(write_fire),
      .o_push_ready(replay_ready),
      .i_push_data ({i_write_part, i_write}),
      .o_pop_valid (o_replay_valid),
      .i_pop_ready (i_replay_ready),
      .o_pop_data  ({o_replay_part, o_replay}),
      .o_count     (replay_count)
  );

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

  a_rollback_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_region_valid && i_region_op == REGION_ROLLBACK_CTU |->
      (mark_ctu_r - commit_ptr_r) <= (write_ptr_r - commit_ptr_r))
  else $error("rollback behind the committed region");

  a_patch_after_luma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      write_fire && patch |-> luma_open_r && header_ptr_r != write_ptr_r &&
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
`endif

endmodule
