// Syntax FIFO testbench

module tb_gve_dec_sfifo #(
    parameter int CYCLES = 40000,
    parameter int SEED   = 1
);

  import gve_pkg::*;
  import gve_dec_pkg::*;
  import gve_rate_pkg::record_part_e;
  import gve_rate_pkg::PART_WHOLE;
  import gve_rate_pkg::PART_LUMA;
  import gve_rate_pkg::PART_CHROMA;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         flush = 1'b0;
  logic         write_valid = 1'b0;
  logic         write_ready;
  syntax_beat_t write_beat = '0;
  record_part_e write_part = PART_LUMA;
  logic         region_valid = 1'b0;
  region_op_e   region_op = REGION_NONE;
  logic         uncommitted;
  logic         syntax_valid;
  logic         syntax_ready = 1'b0;
  syntax_beat_t syntax;
  logic         replay_valid;
  logic         replay_ready = 1'b0;
  syntax_beat_t replay;
  record_part_e replay_part;

  gve_dec_sfifo u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_write_valid (write_valid),
      .o_write_ready (write_ready),
      .i_write       (write_beat),
      .i_write_part  (write_part),
      .i_region_valid(region_valid),
      .i_region_op   (region_op),
      .o_uncommitted (uncommitted),
      .o_syntax_valid(syntax_valid),
      .i_syntax_ready(syntax_ready),
      .o_syntax      (syntax),
      .o_replay_valid(replay_valid),
      .i_replay_ready(replay_ready),
      .o_replay      (replay),
      .o_replay_part (replay_part)
  );

  always #5 clk = ~clk;

  syntax_beat_t pending[$];
  syntax_beat_t expected[$];
  syntax_beat_t replays[$];
  record_part_e replay_parts[$];
  int header_index = -1;
  int patches = 0;
  int quad_mark = 0;
  int ctu_mark = 0;
  logic quad_moved = 1'b0;
  int moved_rollbacks = 0;
  int errors = 0;
  int writes = 0;
  int reads = 0;
  int commits = 0;
  int rollbacks = 0;
  int flushes = 0;
  int resets = 0;
  logic write_taken;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0t: %s", $time, message);
  endtask

  function automatic syntax_beat_t random_beat();
    logic [$bits(syntax_beat_t)-1:0] bits = '0;
    for (int i = 0; i < $bits(syntax_beat_t); i += 32) begin
      bits = (bits << 32) | $bits(bits)'($urandom);
    end
    return syntax_beat_t'(bits);
  endfunction

  // Beats of the next record or record part, in write order
  syntax_beat_t plan_beats[$];
  record_part_e plan_parts[$];

  // Queue the groups of one coded block, from a random top group down to group 0
  task automatic plan_block(input comp_e comp, input record_part_e part);
    syntax_beat_t beat;
    logic [GROUP_IDX_W-1:0] top = GROUP_IDX_W'($urandom_range(15));
    tb_size_e coded_size = tb_size_e'($urandom_range(3));
    logic [3:0] last_x = 4'($urandom_range(15));
    logic [3:0] last_y = 4'($urandom_range(15));
    for (int group = int'(top); group >= 0; group--) begin
      beat = random_beat();
      beat.is_group = 1'b1;
      beat.group.comp = comp;
      beat.group.coded_size = coded_size;
      beat.group.first = (group == int'(top));
      beat.group.last = (group == 0);
      beat.group.group = GROUP_IDX_W'(group);
      beat.group.last_x = last_x;
      beat.group.last_y = last_y;
      plan_beats.push_back(beat);
      plan_parts.push_back(part);
    end
  endtask

  // Queue a header and the blocks of the given components that are coded
  task automatic plan_record(input record_part_e part, input logic [2:0] comps);
    syntax_beat_t beat = random_beat();
    beat.is_group = 1'b0;
    plan_beats.push_back(beat);
    plan_parts.push_back(part);
    for (int comp = 0; comp < 3; comp++) begin
      if (comps[comp] && $urandom_range(1) == 1) plan_block(comp_e'(comp), part);
    end
  endtask

  // Compare the fields that a beat's kind carries
  function automatic logic same_beat(input syntax_beat_t actual, input syntax_beat_t wanted);
    if (actual.is_group != wanted.is_group) return 1'b0;
    return wanted.is_group ? actual.group == wanted.group : actual.header == wanted.header;
  endfunction

  // Choose the next region operation
  // Any operation may come at any time, so quadrant rollbacks also follow a CTU rollback or a commit
  // without a new quadrant mark, where the FIFO must have moved the mark.
  function automatic region_op_e choose_op();
    int draw = $urandom_range(99);
    if (draw < 15) return REGION_MARK_CTU;
    if (draw < 35) return REGION_MARK_QUAD;
    if (draw < 55) return REGION_ROLLBACK_QUAD;
    if (draw < 65) return REGION_ROLLBACK_CTU;
    return REGION_COMMIT;
  endfunction

  // Apply a region operation to the model
  task automatic apply_op(input region_op_e op);
    case (op)
      REGION_MARK_CTU: begin
        ctu_mark   = pending.size();
        quad_mark  = pending.size();
        quad_moved = 1'b0;
      end
      REGION_MARK_QUAD: begin
        quad_mark  = pending.size();
        quad_moved = 1'b0;
      end
      REGION_ROLLBACK_QUAD: begin
        if (quad_moved) moved_rollbacks++;
        while (pending.size() > quad_mark) void'(pending.pop_back());
        if (header_index >= pending.size()) header_index = -1;
        rollbacks++;
      end
      REGION_ROLLBACK_CTU: begin
        while (pending.size() > ctu_mark) void'(pending.pop_back());
        if (header_index >= pending.size()) header_index = -1;
        quad_mark  = ctu_mark;
        quad_moved = 1'b1;
        rollbacks++;
      end
      REGION_COMMIT: begin
        foreach (pending[i]) expected.push_back(pending[i]);
        pending.delete();
        header_index = -1;
        ctu_mark = 0;
        quad_mark = 0;
        quad_moved = 1'b1;
        commits++;
      end
      default: ;
    endcase
  endtask

  initial begin
    void'($urandom(SEED));
    $display("tb_gve_dec_sfifo: %0d cycles, seed %0d", CYCLES, SEED);
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Release a reset, or start one in mid-traffic now and then
      if (!rst_n) begin
        rst_n = 1'b1;
      end else if (cycle % 9973 == 9972) begin
        rst_n = 1'b0;
        resets++;
      end

      // Drive the next beat or region operation, and the stalls
      flush = rst_n && (cycle % 7919 == 7918);
      if (!write_valid) begin
        if (plan_beats.size() == 0 && header_index >= 0) begin
          plan_record(PART_CHROMA, 3'b110);
        end else if (plan_beats.size() == 0 && pending.size() > 72) begin
          region_valid = 1'b1;
          region_op = REGION_COMMIT;
        end else if (plan_beats.size() == 0 && $urandom_range(99) < 40) begin
          region_valid = 1'b1;
          region_op = choose_op();
        end else if (plan_beats.size() == 0) begin
          // Split some records into a luma part and a chroma header rewrite, as an 8x8 CU is written
          if ($urandom_range(1) == 0) plan_record(PART_WHOLE, 3'b111);
          else plan_record(PART_LUMA, 3'b001);
        end
        if (!region_valid && plan_beats.size() != 0 && $urandom_range(99) < 60) begin
          write_valid = 1'b1;
          write_beat  = plan_beats.pop_front();
          write_part  = plan_parts.pop_front();
        end
      end

      syntax_ready = ($urandom_range(99) < 70);
      replay_ready = ($urandom_range(99) < 80);

      // Take the transfers of this cycle just before the edge
      #4;
      write_taken = write_valid && write_ready;
      if (rst_n && !flush && syntax_valid && syntax_ready) begin
        reads++;
        if (expected.size() == 0) begin
          fail("beat read while no committed beat is held");
        end else if (!same_beat(syntax, expected.pop_front())) begin
          fail("committed beat read out of order or changed");
        end
      end
      if (rst_n && !flush && replay_valid && replay_ready) begin
        if (replays.size() == 0) begin
          fail("replay beat without a write");
        end else if (!same_beat(
                replay, replays.pop_front()
            ) || replay_part != replay_parts.pop_front()) begin
          fail("replay beat out of order or changed");
        end
      end
      if (rst_n && uncommitted != (pending.size() != 0)) begin
        fail("uncommitted flag disagrees with the writes");
      end

      // Update the model after the edge
      @(posedge clk);
      #1;
      if (!rst_n || flush) begin
        if (flush) flushes++;
        pending.delete();
        expected.delete();
        replays.delete();
        replay_parts.delete();
        header_index = -1;
        ctu_mark = 0;
        quad_mark = 0;
        quad_moved = 1'b0;
        write_valid = 1'b0;
        plan_beats.delete();
        plan_parts.delete();
      end else begin
        if (write_taken) begin
          if (!write_beat.is_group && write_part == PART_CHROMA) begin
            pending[header_index] = write_beat;
            header_index = -1;
            patches++;
          end else begin
            if (!write_beat.is_group && write_part == PART_LUMA) header_index = pending.size();
            pending.push_back(write_beat);
          end
          replays.push_back(write_beat);
          replay_parts.push_back(write_part);
          writes++;
          write_valid = 1'b0;
        end
        if (region_valid) begin
          apply_op(region_op);
        end
      end
      region_valid = 1'b0;
      region_op = REGION_NONE;
      if (cycle % 10000 == 0) begin
        $display("tb_gve_dec_sfifo: cycle %0d, %0d writes, %0d reads, %0d commits, %0d rollbacks",
                 cycle, writes, reads, commits, rollbacks);
      end
    end

    $display(
        "tb_gve_dec_sfifo: %0d writes, %0d header rewrites, %0d reads, %0d commits, %0d rollbacks, %0d flushes, %0d resets",
        writes, patches, reads, commits, rollbacks, flushes, resets);
    $display(
        "tb_gve_dec_sfifo: %0d quadrant rollbacks to a mark moved by a CTU rollback or a commit",
        moved_rollbacks);
    if (errors == 0 && reads > 1000 && rollbacks > 100 && moved_rollbacks > 100 && patches > 100 &&
        flushes > 0 && resets > 0) begin
      $display("PASS tb_gve_dec_sfifo");
    end else begin
      $display("FAIL tb_gve_dec_sfifo: %0d errors", errors);
    end
    $finish;
  end

endmodule
