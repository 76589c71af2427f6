// Level scan column release testbench

module tb_gve_xfm_scan;

  import gve_pkg::*;
  import gve_xfm_pkg::*;

  parameter int SEED = 1;

  localparam int SIZE = 16;
  localparam int REGIONS = 8;
  localparam int HOLD_CYCLES = 24;
  localparam longint WATCHDOG_CYCLES = 200_000;

  typedef level_t block_t[SIZE][SIZE];

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Device under test
  logic alloc;
  logic [SLOT_INDEX_W-1:0] alloc_id;
  block_meta_t alloc_meta;
  logic [LEVEL_BUFFERS-1:0] free;
  logic large_ok;
  logic [2*LARGE_QUARTERS-1:0] column_free;
  logic level_valid;
  level_beat_t levels;
  result_meta_t level_meta;
  logic group_valid;
  logic group_ready;
  level_group_t group;
  logic store_valid;
  logic store_empty;
  tag_t store_tag;
  comp_e store_comp;
  logic store_release;
  level_column_t store_levels;

  gve_xfm_scan u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (1'b0),
      .i_alloc        (alloc),
      .i_alloc_id     (alloc_id),
      .i_alloc_meta   (alloc_meta),
      .o_free         (free),
      .o_large_ok     (large_ok),
      .o_column_free  (column_free),
      .i_level_valid  (level_valid),
      .i_levels       (levels),
      .i_level_meta   (level_meta),
      .o_group_valid  (group_valid),
      .i_group_ready  (group_ready),
      .o_group        (group),
      .o_store_valid  (store_valid),
      .o_store_empty  (store_empty),
      .o_store_tag    (store_tag),
      .o_store_comp   (store_comp),
      .i_store_column ('0),
      .i_store_pair   (1'b0),
      .i_store_final  (1'b0),
      .i_store_release(store_release),
      .o_store_levels (store_levels)
  );

  // Let the inverse path go of each block at once, so that only the sender
  // holds the columns of the block being sent
  always @(posedge clk) begin
    if (!rst_n) begin
      store_release <= 1'b0;
    end else begin
      store_release <= store_valid && !store_release;
    end
  end

  logic unused_store;
  assign unused_store = ^{store_empty, store_tag, store_comp, store_levels};

  // Diagonal scan of a 4x4 square, written out here from its definition
  int diag_x[16];
  int diag_y[16];

  function automatic void make_diagonal();
    int index = 0;
    for (int sum = 0; sum < 7; sum++) begin
      for (int y = 3; y >= 0; y--) begin
        if (sum - y >= 0 && sum - y < 4) begin
          diag_x[index] = sum - y;
          diag_y[index] = y;
          index++;
        end
      end
    end
  endfunction

  // Lowest group of a region (four columns by eight rows), in scan order
  function automatic int lowest_group(int region);
    int lowest = 16;
    for (int g = 0; g < 16; g++) begin
      if (diag_x[g] == region / 2 && diag_y[g] / 2 == region % 2 && g < lowest) begin
        lowest = g;
      end
    end
    return lowest;
  endfunction

  // Levels of magnitude 2 or more, so that no level is trimmed and every group is coded
  function automatic block_t random_block();
    block_t block;
    for (int y = 0; y < SIZE; y++) begin
      for (int x = 0; x < SIZE; x++) begin
        level_t magnitude = level_t'(2 + $urandom_range(0, 1000));
        block[y][x] = ($urandom_range(0, 1) == 1) ? -magnitude : magnitude;
      end
    end
    return block;
  endfunction

  int errors;
  int groups_checked;
  tag_t hold_tag;
  int hold_group;
  bit holding;

  block_t expected_block[$];
  tag_t expected_tag[$];
  int expected_group;

  // Compare each level group with the scan of the block it comes from
  always @(posedge clk) begin
    if (rst_n && group_valid && group_ready) begin
      if (expected_block.size() == 0) begin
        $display("ERROR xfm_scan: level group of tag %0d with no block outstanding", group.tag);
        errors++;
      end else begin
        check_group(expected_block[0], expected_tag[0], expected_group);
        groups_checked++;
        if (expected_group == 0) begin
          void'(expected_block.pop_front());
          void'(expected_tag.pop_front());
          expected_group = 15;
        end else begin
          expected_group--;
        end
      end
    end
  end

  task automatic check_group(block_t block, tag_t tag, int index);
    bit bad = (group.tag != tag) || (group.coded_size != TB_16) || group.empty
        || (group.first != (index == 15)) || (group.last != (index == 0))
        || (int'(group.group) != index) || (group.last_x != 4'd15) || (group.last_y != 4'd15);
    for (int position = 0; position < 16; position++) begin
      int x = 4 * diag_x[index] + diag_x[position];
      int y = 4 * diag_y[index] + diag_y[position];
      int actual = int'(level_t'(group.levels[position]));
      int expected = int'(block[y][x]);
      if (actual != expected) begin
        $display("ERROR xfm_scan: tag %0d group %0d position %0d (%0d,%0d) expected %0d got %0d",
                 tag, index, position, x, y, expected, actual);
        bad = 1'b1;
      end
    end
    if (bad) begin
      $display(
          "ERROR xfm_scan: cycle %0d tag %0d group %0d: got tag %0d group %0d first %0d last %0d",
          cycle, tag, index, group.tag, group.group, group.first, group.last);
      errors++;
    end
  endtask

  // Hold the output while one group of the first block is presented, so that
  // the scan sits on the next lower group for HOLD_CYCLES cycles
  int hold_count;

  always_comb begin
    group_ready = 1'b1;
    if (holding && group_valid && group.tag == hold_tag && int'(group.group) == hold_group
        && hold_count < HOLD_CYCLES) begin
      group_ready = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !holding) begin
      hold_count <= 0;
    end else if (!group_ready) begin
      hold_count <= hold_count + 1;
    end
  end

  // While held, groups 0 to hold_group - 1 are unsent, and no region holding
  // one of them may be open for writing
  int held_cycles;

  always @(posedge clk) begin
    if (rst_n && holding && !group_ready) begin
      held_cycles++;
      for (int region = 0; region < REGIONS; region++) begin
        if (column_free[region] && lowest_group(region) < hold_group) begin
          $display("ERROR xfm_scan: cycle %0d region %0d open while group %0d is unsent", cycle,
                   region, lowest_group(region));
          errors++;
        end
      end
    end
  end

  // Write one column half of a 16x16 block; inputs change on the falling edge
  int overlap_writes;

  task automatic write_column(block_t block, tag_t tag, int x, int half, bit last);
    level_valid = 1'b1;
    level_meta = '0;
    level_meta.line.block.tag = tag;
    level_meta.line.block.size = TB_16;
    level_meta.line.line = LINE_W'(x);
    level_meta.line.first_line = (x == 0 && half == 1);
    level_meta.line.last_line = last;
    level_meta.pass = 1'b1;
    level_meta.group = half[0];
    for (int lane = 0; lane < LANES; lane++) begin
      levels[lane] = block[8*half+lane][x];
    end
    if (expected_block.size() > 1) overlap_writes++;
    @(negedge clk);
    level_valid = 1'b0;
  endtask

  task automatic allocate(tag_t tag);
    while (!large_ok) @(negedge clk);
    alloc = 1'b1;
    alloc_id = '0;
    alloc_meta = '0;
    alloc_meta.tag = tag;
    alloc_meta.size = TB_16;
    @(negedge clk);
    alloc = 1'b0;
  endtask

  // Fill a block in column order, each column's rows 8 to 15 first
  task automatic fill_in_order(block_t block, tag_t tag);
    for (int x = 0; x < SIZE; x++) begin
      write_column(block, tag, x, 1, 1'b0);
      write_column(block, tag, x, 0, x == SIZE - 1);
    end
  endtask

  // Fill a block while the previous one is sent: every cycle write the next
  // column half of the first region that the scan reports free. Region 0 goes
  // last because its final column half closes the block.
  task automatic fill_greedy(block_t block, tag_t tag);
    int written[REGIONS];
    int total = 0;
    for (int region = 0; region < REGIONS; region++) written[region] = 0;
    while (total < 2 * SIZE) begin
      int pick = -1;
      for (int region = 1; region < REGIONS; region++) begin
        if (pick < 0 && written[region] < 4 && column_free[region]) pick = region;
      end
      if (pick < 0 && total >= 2 * SIZE - 4 && column_free[0]) pick = 0;
      if (pick < 0) begin
        @(negedge clk);
      end else begin
        write_column(block, tag, 4 * (pick / 2) + written[pick], pick % 2, total == 2 * SIZE - 1);
        written[pick]++;
        total++;
      end
    end
  endtask

  task automatic wait_idle();
    while (expected_block.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL xfm_scan: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  initial begin
    int   seed;
    tag_t tag;

    seed = SEED;
    tag  = '0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    make_diagonal();

    rst_n = 1'b0;
    alloc = 1'b0;
    alloc_id = '0;
    alloc_meta = '0;
    level_valid = 1'b0;
    levels = '0;
    level_meta = '0;
    holding = 1'b0;
    hold_group = 0;
    hold_tag = '0;
    errors = 0;
    groups_checked = 0;
    held_cycles = 0;
    overlap_writes = 0;
    expected_group = 15;
    cycle = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    $display("xfm_scan: seed %0d, reset released", seed);

    // Hold the sender on every group from 14 down to 1 in turn, with the next
    // block writing each region as soon as the scan opens it
    for (int held = 14; held >= 1; held--) begin
      block_t first;
      block_t second;
      tag_t   first_tag;
      tag_t   second_tag;

      first = random_block();
      second = random_block();
      first_tag = tag;
      second_tag = tag + 1'b1;
      tag = tag + TAG_W'(2);

      allocate(first_tag);
      expected_block.push_back(first);
      expected_tag.push_back(first_tag);
      hold_tag = first_tag;
      hold_group = held + 1;
      holding = 1'b1;
      fill_in_order(first, first_tag);

      allocate(second_tag);
      expected_block.push_back(second);
      expected_tag.push_back(second_tag);
      fill_greedy(second, second_tag);
      wait_idle();
      holding = 1'b0;

      $display("xfm_scan: held on group %0d, both blocks sent", held);
    end

    // Report
    for (int region = 0; region < REGIONS; region++) begin
      $display("xfm_scan: region %0d opens below group %0d", region, lowest_group(region));
    end
    if (held_cycles == 0 || overlap_writes == 0) begin
      $display("ERROR xfm_scan: no hold (%0d cycles) or no early write (%0d)", held_cycles,
               overlap_writes);
      errors++;
    end
    if (errors == 0 && groups_checked == 14 * 2 * 16) begin
      $display("PASS xfm_scan: %0d level groups, %0d early writes, %0d cycles", groups_checked,
               overlap_writes, cycle);
    end else begin
      $display("FAIL xfm_scan: %0d errors, %0d of %0d level groups checked", errors,
               groups_checked, 14 * 2 * 16);
    end
    $finish;
  end

endmodule
