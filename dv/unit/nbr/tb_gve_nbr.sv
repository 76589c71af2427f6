// Neighbor store testbench

module tb_gve_nbr #(
    parameter int SEED  = 1,
    parameter int STALL = 20000
);

  import gve_pkg::*;
  import gve_nbr_pkg::ref_req_t;
  import gve_nbr_pkg::ref_beat_t;

  // Picture of three by two CTUs, partial at the right and bottom, in two slices
  localparam int WIDTH = 88;
  localparam int HEIGHT = 56;
  localparam int WIDTH_CTUS = 3;
  localparam int HEIGHT_CTUS = 2;
  localparam int SECOND_SLICE = 5;
  localparam int BLOCKS_X = WIDTH / 8;
  localparam int BLOCKS_Y = HEIGHT / 8;
  localparam int SLOTS = 4;
  localparam int PORT_FWD = 0;
  localparam int PORT_REC = 1;
  localparam int TAGS = 1 << TAG_W;

  typedef struct packed {
    logic        intra;
    logic [1:0]  depth;
    intra_mode_t mode;
    mv_t         mv;
  } block_info_t;

  typedef struct packed {
    ref_beat_t beat;
    tag_t      tag;
    logic      tracked;
    logic      request_end;
  } ref_expect_t;

  typedef struct packed {
    logic      first;
    row_beat_t beat;
  } recon_item_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // Design ports
  gve_job_pkg::job_desc_t job_table[gve_job_pkg::QUEUE_DEPTH];
  logic job_push;
  rdo_job_t job;
  logic job_ready;
  logic recon_valid;
  row_beat_t recon;
  logic recon_ready;
  logic commit_valid;
  commit_t commit;
  logic commit_ready;
  logic query_valid;
  nbr_query_t query;
  logic query_ready;
  logic info_valid;
  nbr_info_t info;
  logic info_ready;
  logic [1:0] req_valid;
  ref_req_t req[2];
  logic [1:0] req_ready;
  logic [1:0] beat_valid;
  ref_beat_t beat[2];
  logic [1:0] beat_ready;
  logic pre_req_ready;
  logic pre_valid;
  ref_beat_t pre_beat;
  logic wout_valid;
  writeout_beat_t wout;
  logic wout_ready;

  gve_nbr u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_flush            (1'b0),
      .i_job_table        (job_table),
      .i_job_valid        ('1),
      .i_job_push         (job_push),
      .i_job              (job),
      .o_job_ready        (job_ready),
      .i_recon_valid      (recon_valid),
      .i_recon            (recon),
      .o_recon_ready      (recon_ready),
      .i_commit_valid     (commit_valid),
      .i_commit           (commit),
      .o_commit_ready     (commit_ready),
      .i_query_valid      (query_valid),
      .i_query            (query),
      .o_query_ready      (query_ready),
      .o_info_valid       (info_valid),
      .o_info             (info),
      .i_info_ready       (info_ready),
      .i_ref_fwd_req_valid(req_valid[PORT_FWD]),
      .i_ref_fwd_req      (req[PORT_FWD]),
      .o_ref_fwd_req_ready(req_ready[PORT_FWD]),
      .o_ref_fwd_valid    (beat_valid[PORT_FWD]),
      .o_ref_fwd          (beat[PORT_FWD]),
      .i_ref_fwd_ready    (beat_ready[PORT_FWD]),
      .i_ref_rec_req_valid(req_valid[PORT_REC]),
      .i_ref_rec_req      (req[PORT_REC]),
      .o_ref_rec_req_ready(req_ready[PORT_REC]),
      .o_ref_rec_valid    (beat_valid[PORT_REC]),
      .o_ref_rec          (beat[PORT_REC]),
      .i_ref_rec_ready    (beat_ready[PORT_REC]),
      .i_ref_pre_req_valid(1'b0),
      .i_ref_pre_req      ('0),
      .o_ref_pre_req_ready(pre_req_ready),
      .o_ref_pre_valid    (pre_valid),
      .o_ref_pre          (pre_beat),
      .i_ref_pre_ready    (1'b1),
      .o_wout_valid       (wout_valid),
      .o_wout             (wout),
      .i_wout_ready       (wout_ready)
  );

  // Reference model of the decided picture
  pix_t picture[3][HEIGHT][WIDTH];
  block_info_t blocks[BLOCKS_Y][BLOCKS_X];
  pix_t slot_luma[SLOTS][8][8];
  pix_t slot_chroma[SLOTS][2][4][4];
  pix_t regen_luma[32][32];
  pix_t regen_chroma[2][16][16];
  int first_ctu[gve_job_pkg::QUEUE_DEPTH];
  bit written[3][HEIGHT][WIDTH];

  // Traffic state
  recon_item_t recon_queue[$];
  ref_expect_t ref_queue[2][$];
  nbr_info_t info_queue[$];
  bit [1:0] edge_queue[$];
  int edge_inter[2];
  int rec_outstanding[TAGS];
  bit rec_issued[TAGS];
  int free_slots[$];
  tag_t next_tag;
  int errors;
  int checked_beats;
  int checked_infos;
  int wout_samples;
  int waits_for_results;
  int jobs_issued;
  int inter_candidates;
  int regenerations;
  int races;
  int race_waits;
  int edge_checks[2][3];
  int job_seq[TAGS];
  bit recon_steady;
  longint last_progress;
  bit script_done;
  int top_edge_inter;

  // Report a mismatch
  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, message);
  endfunction

  function automatic void progress();
    last_progress = $time;
  endfunction

  // Z-order helpers
  function automatic int zorder(input int bx, input int by);
    return ((by >> 1) & 1) * 8 + ((bx >> 1) & 1) * 4 + (by & 1) * 2 + (bx & 1);
  endfunction

  function automatic int zorder_x(input int z);
    return ((z >> 2) & 1) * 2 + (z & 1);
  endfunction

  function automatic int zorder_y(input int z);
    return ((z >> 3) & 1) * 2 + ((z >> 1) & 1);
  endfunction

  function automatic int blocks_of(input cu_size_e size);
    return 1 << (2 * int'(size));
  endfunction

  // Availability of a luma sample to the CU whose first block is z
  function automatic bit luma_available(input ctu_tag_t ctu, input int z, input int x, input int y);
    int addr;
    if (x < 0 || y < 0 || x >= WIDTH || y >= HEIGHT) return 1'b0;
    addr = (y / 32) * WIDTH_CTUS + x / 32;
    if (addr < first_ctu[ctu.job]) return 1'b0;
    if (addr < int'(ctu.addr)) return 1'b1;
    if (addr > int'(ctu.addr)) return 1'b0;
    return zorder((x % 32) / 8, (y % 32) / 8) < z;
  endfunction

  // Expected reference beats of one request
  task automatic expect_ref(input int port, input ctu_tag_t ctu, input comp_e comp,
                            input cu_size_e size, input int z, input tag_t tag, input bit tracked);
    int x0;
    int y0;
    int side;
    int scale;
    int beats;
    ref_expect_t item;

    scale = (comp == COMP_Y) ? 1 : 2;
    x0 = (int'(ctu.x) * 32 + zorder_x(z) * 8) / scale;
    y0 = (int'(ctu.y) * 32 + zorder_y(z) * 8) / scale;
    side = (8 << int'(size)) / scale;
    beats = 2 * side / 8;

    // Corner
    item = '0;
    item.tag = tag;
    item.tracked = tracked;
    if (luma_available(ctu, z, (x0 - 1) * scale, (y0 - 1) * scale)) begin
      item.beat.avail[0]   = 1'b1;
      item.beat.samples[0] = picture[comp][y0-1][x0-1];
    end
    ref_queue[port].push_back(item);

    // Left column from the top down
    for (int b = 0; b < beats; b++) begin
      item = '0;
      item.tag = tag;
      item.tracked = tracked;
      for (int lane = 0; lane < LANES; lane++) begin
        int y;
        y = y0 + b * 8 + lane;
        if (luma_available(ctu, z, (x0 - 1) * scale, y * scale)) begin
          item.beat.avail[lane]   = 1'b1;
          item.beat.samples[lane] = picture[comp][y][x0-1];
        end
      end
      ref_queue[port].push_back(item);
    end

    // Above row from the left
    for (int b = 0; b < beats; b++) begin
      item = '0;
      item.tag = tag;
      item.tracked = tracked;
      item.beat.last = (b == beats - 1);
      item.request_end = item.beat.last;
      for (int lane = 0; lane < LANES; lane++) begin
        int x;
        x = x0 + b * 8 + lane;
        if (luma_available(ctu, z, x * scale, (y0 - 1) * scale)) begin
          item.beat.avail[lane]   = 1'b1;
          item.beat.samples[lane] = picture[comp][y0-1][x];
        end
      end
      ref_queue[port].push_back(item);
    end
  endtask

  // Expected neighbour information of a CU
  function automatic nbr_cu_t neighbour(input ctu_tag_t ctu, input int z, input int x, input int y);
    nbr_cu_t cu;
    block_info_t block;
    cu = '0;
    if (luma_available(ctu, z, x, y)) begin
      block = blocks[y/8][x/8];
      cu.available = 1'b1;
      cu.intra = block.intra;
      cu.depth = block.depth;
      cu.mode = block.mode;
      cu.mv = block.mv;
    end
    return cu;
  endfunction

  // Drive one request of the script on each interface
  task automatic push_job(input rdo_job_t item);
    @(negedge clk);
    forever begin
      #1;
      if (job_ready) break;
      @(negedge clk);
    end
    job_push = 1'b1;
    job = item;
    job_seq[item.tag] = jobs_issued;
    jobs_issued++;
    rec_issued[item.tag] = 1'b0;
    rec_outstanding[item.tag] = 0;
    @(posedge clk);
    #1;
    job_push = 1'b0;
    progress();
  endtask

  task automatic send_commit(input commit_t item);
    @(negedge clk);
    commit_valid = 1'b1;
    commit = item;
    forever begin
      #1;
      if (commit_ready) break;
      @(negedge clk);
    end
    @(posedge clk);
    #1;
    commit_valid = 1'b0;
    progress();
  endtask

  task automatic send_query(input ctu_tag_t ctu, input cu_size_e size, input int z);
    nbr_info_t expected;
    int x0;
    int y0;
    x0 = int'(ctu.x) * 32 + zorder_x(z) * 8;
    y0 = int'(ctu.y) * 32 + zorder_y(z) * 8;
    expected.left = neighbour(ctu, z, x0 - 1, y0);
    expected.above = neighbour(ctu, z, x0, y0 - 1);
    info_queue.push_back(expected);
    edge_queue.push_back({y0 % 32 == 0, x0 % 32 == 0});
    @(negedge clk);
    query_valid = 1'b1;
    query.ctu   = ctu;
    query.size  = size;
    query.zidx  = ZIDX_W'(z);
    forever begin
      #1;
      if (query_ready) break;
      @(negedge clk);
    end
    @(posedge clk);
    #1;
    query_valid = 1'b0;
    progress();
  endtask

  task automatic request_ref(input int port, input ctu_tag_t ctu, input comp_e comp,
                             input cu_size_e size, input int z, input tag_t tag, input bit tracked);
    expect_ref(port, ctu, comp, size, z, tag, tracked);
    if (tracked) rec_outstanding[tag]++;
    @(negedge clk);
    req_valid[port] = 1'b1;
    req[port].ctu   = ctu;
    req[port].comp  = comp;
    req[port].size  = size;
    req[port].zidx  = ZIDX_W'(z);
    forever begin
      #1;
      if (req_ready[port]) break;
      @(negedge clk);
    end
    @(posedge clk);
    #1;
    req_valid[port] = 1'b0;
    progress();
  endtask

  // Build jobs
  function automatic rdo_job_t make_job(input ctu_tag_t ctu, input cu_size_e size, input int z,
                                        input bit chroma, input run_mode_e run, input int slot);
    rdo_job_t item;
    item = '0;
    item.tag = next_tag;
    item.ctu = ctu;
    item.size = size;
    item.zidx = ZIDX_W'(z);
    item.chroma = chroma;
    item.intra = 1'b1;
    item.run = run;
    item.slot = SLOT_W'(slot);
    next_tag = next_tag + 1'b1;
    return item;
  endfunction

  // Queue recon rows of a luma block, 8 samples a beat in raster order
  task automatic queue_luma(input tag_t tag, input int side, input bit to_slot, input int slot);
    recon_item_t item;
    for (int row = 0; row < side; row++) begin
      for (int segment = 0; segment < side / 8; segment++) begin
        item = '0;
        item.first = (row == 0) && (segment == 0);
        item.beat.tag = tag;
        item.beat.last = (row == side - 1) && (segment == side / 8 - 1);
        for (int lane = 0; lane < LANES; lane++) begin
          pix_t value;
          value = pix_t'($urandom);
          item.beat.samples[lane] = value;
          if (to_slot) slot_luma[slot][row][segment*8+lane] = value;
          else regen_luma[row][segment*8+lane] = value;
        end
        recon_queue.push_back(item);
      end
    end
  endtask

  // Queue Cb then Cr rows; a 4x4 block sends two rows per beat
  task automatic queue_chroma(input tag_t tag, input int side, input bit to_slot, input int slot);
    recon_item_t item;
    for (int component = 0; component < 2; component++) begin
      if (side == 4) begin
        for (int pair = 0; pair < 2; pair++) begin
          item = '0;
          item.first = (component == 0) && (pair == 0);
          item.beat.tag = tag;
          item.beat.last = (pair == 1);
          for (int lane = 0; lane < LANES; lane++) begin
            pix_t value;
            value = pix_t'($urandom);
            item.beat.samples[lane] = value;
            slot_chroma[slot][component][2*pair+lane/4][lane%4] = value;
          end
          recon_queue.push_back(item);
        end
      end else begin
        for (int row = 0; row < side; row++) begin
          for (int segment = 0; segment < side / 8; segment++) begin
            item = '0;
            item.first = (component == 0) && (row == 0) && (segment == 0);
            item.beat.tag = tag;
            item.beat.last = (row == side - 1) && (segment == side / 8 - 1);
            for (int lane = 0; lane < LANES; lane++) begin
              pix_t value;
              value = pix_t'($urandom);
              item.beat.samples[lane] = value;
              regen_chroma[component][row][segment*8+lane] = value;
            end
            recon_queue.push_back(item);
          end
        end
      end
    end
    if (!to_slot && side == 4) fail("chroma regeneration of an 8x8 CU");
  endtask

  // Record a decided CU in the model
  task automatic apply_cu(input ctu_tag_t ctu, input cu_size_e size, input int z,
                          input bit from_slot, input int slot, input block_info_t decided);
    int x0;
    int y0;
    int side;
    x0   = int'(ctu.x) * 32 + zorder_x(z) * 8;
    y0   = int'(ctu.y) * 32 + zorder_y(z) * 8;
    side = 8 << int'(size);
    for (int y = 0; y < side; y++) begin
      for (int x = 0; x < side; x++) begin
        picture[COMP_Y][y0+y][x0+x] = from_slot ? slot_luma[slot][y][x] : regen_luma[y][x];
      end
    end
    for (int component = 0; component < 2; component++) begin
      for (int y = 0; y < side / 2; y++) begin
        for (int x = 0; x < side / 2; x++) begin
          picture[1+component][y0/2+y][x0/2+x] = from_slot ? slot_chroma[slot][component][y][x]
              : regen_chroma[component][y][x];
        end
      end
    end
    for (int y = 0; y < side / 8; y++) begin
      for (int x = 0; x < side / 8; x++) begin
        blocks[y0/8+y][x0/8+x] = decided;
      end
    end
  endtask

  function automatic block_info_t random_info(input cu_size_e size);
    block_info_t decided;
    decided.intra = ($urandom_range(0, 3) != 0);
    decided.depth = 2'd2 - 2'(size);
    decided.mode = intra_mode_t'($urandom_range(0, 34));
    decided.mv = mv_t'($urandom);
    return decided;
  endfunction

  function automatic commit_t make_commit(
      input ctu_tag_t ctu, input tag_t tag, input cu_size_e size, input int z, input bit from_slot,
      input int slot, input block_info_t decided, input commit_part_e part);
    commit_t item;
    item = '0;
    item.kind = COMMIT_CU;
    item.ctu = ctu;
    item.tag = tag;
    item.size = size;
    item.zidx = ZIDX_W'(z);
    item.from_slot = from_slot;
    item.slot = SLOT_W'(slot);
    item.intra = decided.intra;
    item.mode = decided.mode;
    item.mv = decided.mv;
    item.part = part;
    return item;
  endfunction

  // A cost-only candidate and its chroma: references and query, no recon
  task automatic cost_candidate(input ctu_tag_t ctu, input cu_size_e size, input int z);
    rdo_job_t luma;
    rdo_job_t chroma;
    send_query(ctu, size, z);
    luma = make_job(ctu, size, z, 1'b0, RUN_COST, 0);
    push_job(luma);
    request_ref(PORT_FWD, ctu, COMP_Y, size, z, luma.tag, 1'b0);
    request_ref(PORT_REC, ctu, COMP_Y, size, z, luma.tag, 1'b0);
    chroma = make_job(ctu, size, z, 1'b1, RUN_COST, 0);
    push_job(chroma);
    request_ref(PORT_FWD, ctu, COMP_CB, size, z, chroma.tag, 1'b0);
    request_ref(PORT_FWD, ctu, COMP_CR, size, z, chroma.tag, 1'b0);
    request_ref(PORT_REC, ctu, COMP_CB, size, z, chroma.tag, 1'b0);
    request_ref(PORT_REC, ctu, COMP_CR, size, z, chroma.tag, 1'b0);
  endtask

  // An 8x8 CU: store candidates, the luma commit of the winner at its
  // decision, its chroma job and then the chroma commit. The slot is reused
  // first by the next candidate to force the race between its recon and the
  // copy. With race set, the CU's first candidate is an inter candidate that
  // wins, so its chroma needs no references either, and the recon source runs
  // without gaps until the next CU's inter candidate has been pushed.
  task automatic code_cu8(input ctu_tag_t ctu, input int z, input bit race);
    int count;
    int slots[3];
    tag_t tags[3];
    bit inter[3];
    int winner;
    rdo_job_t luma;
    rdo_job_t chroma;
    block_info_t decided;

    send_query(ctu, CU_8, z);
    count = $urandom_range(1, 3);
    for (int candidate = 0; candidate < count; candidate++) begin
      slots[candidate] = free_slots.pop_back();
      luma = make_job(ctu, CU_8, z, 1'b0, RUN_STORE, slots[candidate]);
      tags[candidate] = luma.tag;

      // An inter candidate fetches no references, so its recon can follow
      // the previous CU's chroma recon at once
      inter[candidate] = (candidate == 0) && (race || recon_steady || $urandom_range(0, 1) == 0);
      if (inter[candidate]) begin
        luma.intra = 1'b0;
        luma.cand  = 1'b1;
        inter_candidates++;
        push_job(luma);
        queue_luma(luma.tag, 8, 1'b1, slots[candidate]);
        rec_issued[luma.tag] = 1'b1;
        recon_steady = 1'b0;
        continue;
      end

      push_job(luma);
      queue_luma(luma.tag, 8, 1'b1, slots[candidate]);
      request_ref(PORT_FWD, ctu, COMP_Y, CU_8, z, luma.tag, 1'b0);
      request_ref(PORT_REC, ctu, COMP_Y, CU_8, z, luma.tag, 1'b1);
      rec_issued[luma.tag] = 1'b1;
    end

    // Wait for the results now and then, as the decision does, and always
    // before a race so that the luma copy starts at once
    if (race || $urandom_range(0, 1) == 0) begin
      waits_for_results++;
      wait (recon_queue.size() == 0);
    end

    // Keep the winner and return the losers' slots
    winner = race ? 0 : $urandom_range(0, count - 1);
    for (int candidate = 0; candidate < count; candidate++) begin
      if (candidate != winner) free_slots.push_back(slots[candidate]);
    end

    // Commit the winner's luma at the decision
    decided = random_info(CU_8);
    decided.intra = !inter[winner];
    if (race) begin
      races++;
      recon_steady = 1'b1;
    end
    send_commit(make_commit(
                ctu, tags[winner], CU_8, z, 1'b1, slots[winner], decided, COMMIT_PART_LUMA));

    chroma = make_job(ctu, CU_8, z, 1'b1, RUN_STORE, slots[winner]);
    chroma.intra = !inter[winner];
    chroma.cand = inter[winner];
    push_job(chroma);
    queue_chroma(chroma.tag, 4, 1'b1, slots[winner]);
    if (!inter[winner]) begin
      request_ref(PORT_FWD, ctu, COMP_CB, CU_8, z, chroma.tag, 1'b0);
      request_ref(PORT_FWD, ctu, COMP_CR, CU_8, z, chroma.tag, 1'b0);
      request_ref(PORT_REC, ctu, COMP_CB, CU_8, z, chroma.tag, 1'b1);
      request_ref(PORT_REC, ctu, COMP_CR, CU_8, z, chroma.tag, 1'b1);
    end
    rec_issued[chroma.tag] = 1'b1;

    // Commit the chroma before its recon is written, and free the slot at once
    send_commit(make_commit(
                ctu, chroma.tag, CU_8, z, 1'b1, slots[winner], decided, COMMIT_PART_CHROMA));
    apply_cu(ctu, CU_8, z, 1'b1, slots[winner], decided);
    free_slots.push_back(slots[winner]);
  endtask

  // Regenerate a 16x16 or 32x32 winner; its commit goes out right after the
  // forward requests, before the reconstruction core asks for its references.
  // With inter set the winner is an inter CU with a motion vector.
  task automatic regenerate(input ctu_tag_t ctu, input cu_size_e size, input int z,
                            input bit inter);
    rdo_job_t luma;
    rdo_job_t chroma;
    block_info_t decided;
    int side;

    side = 8 << int'(size);
    regenerations++;
    luma = make_job(ctu, size, z, 1'b0, RUN_REGEN, 0);
    push_job(luma);
    queue_luma(luma.tag, side, 1'b0, 0);
    request_ref(PORT_FWD, ctu, COMP_Y, size, z, luma.tag, 1'b0);
    chroma = make_job(ctu, size, z, 1'b1, RUN_REGEN, 0);
    push_job(chroma);
    queue_chroma(chroma.tag, side / 2, 1'b0, 0);
    request_ref(PORT_FWD, ctu, COMP_CB, size, z, chroma.tag, 1'b0);
    request_ref(PORT_FWD, ctu, COMP_CR, size, z, chroma.tag, 1'b0);

    decided = random_info(size);
    if (inter) begin
      decided.intra = 1'b0;
      if (decided.mv == '0) decided.mv.x = 1;
    end
    send_commit(make_commit(ctu, chroma.tag, size, z, 1'b0, 0, decided, COMMIT_PART_BOTH));

    request_ref(PORT_REC, ctu, COMP_Y, size, z, luma.tag, 1'b1);
    rec_issued[luma.tag] = 1'b1;
    request_ref(PORT_REC, ctu, COMP_CB, size, z, chroma.tag, 1'b1);
    request_ref(PORT_REC, ctu, COMP_CR, size, z, chroma.tag, 1'b1);
    rec_issued[chroma.tag] = 1'b1;
    apply_cu(ctu, size, z, 1'b0, 0, decided);
  endtask

  // One CTU of the decided tree. With bottom_inter set, its regenerations
  // that reach the bottom CTU edge decide inter CUs.
  task automatic code_ctu(input int job_index, input int addr, input bit first, input bit last,
                          input bit [3:0] regen_16, input bit regen_32,
                          input bit bottom_inter = 1'b0);
    ctu_tag_t ctu;
    commit_t final_commit;
    int x0;
    int y0;
    bit whole;

    ctu = '0;
    ctu.job = job_idx_t'(job_index);
    ctu.addr = CTU_ADDR_W'(addr);
    ctu.x = CTU_COORD_W'(addr % WIDTH_CTUS);
    ctu.y = CTU_COORD_W'(addr / WIDTH_CTUS);
    ctu.first = first;
    ctu.last = last;
    x0 = int'(ctu.x) * 32;
    y0 = int'(ctu.y) * 32;
    whole = (x0 + 32 <= WIDTH) && (y0 + 32 <= HEIGHT);
    $display("tb_gve_nbr: CTU %0d of slice %0d, regenerations 16x16 %b, 32x32 %0d", addr,
             job_index, regen_16, regen_32 && whole);

    if (whole) cost_candidate(ctu, CU_32, 0);
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      int qx;
      int qy;
      bit quadrant_whole;
      qx = x0 + (quadrant % 2) * 16;
      qy = y0 + (quadrant / 2) * 16;
      if (qx >= WIDTH || qy >= HEIGHT) continue;
      quadrant_whole = (qx + 16 <= WIDTH) && (qy + 16 <= HEIGHT);
      if (quadrant_whole) cost_candidate(ctu, CU_16, 4 * quadrant);
      for (int k = 0; k < 4; k++) begin
        int z;
        z = 4 * quadrant + k;
        if (x0 + zorder_x(z) * 8 < WIDTH && y0 + zorder_y(z) * 8 < HEIGHT)
          code_cu8(ctu, z, (k == 1) && (quadrant % 2 == 1));
      end
      if (quadrant_whole && regen_16[quadrant])
        regenerate(ctu, CU_16, 4 * quadrant, bottom_inter && quadrant >= 2);
    end
    if (whole && regen_32) regenerate(ctu, CU_32, 0, bottom_inter);

    final_commit = '0;
    final_commit.kind = COMMIT_CTU_FINAL;
    final_commit.ctu = ctu;
    final_commit.size = CU_32;
    send_commit(final_commit);
  endtask

  // Recon source: a job's rows start once its reconstruction references are in
  initial begin : recon_source
    bit taken;
    recon_valid = 1'b0;
    recon = '0;
    taken = 1'b0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      if (taken) recon_valid = 1'b0;
      taken = 1'b0;
      if (!recon_valid && recon_queue.size() > 0 && (recon_steady || $urandom_range(
              0, 9
          ) != 0)) begin
        tag_t tag;
        tag = recon_queue[0].beat.tag;
        if (!recon_queue[0].first || (rec_issued[tag] && rec_outstanding[tag] == 0)) begin
          recon_valid = 1'b1;
          recon = recon_queue[0].beat;
        end
      end
      #1;
      if (recon_valid && recon_ready) begin
        taken = 1'b1;
        void'(recon_queue.pop_front());
        progress();
      end
    end
  end

  // Reference sinks, checked against the model
  for (genvar port = 0; port < 2; port++) begin : g_ref_sink
    initial begin
      ref_expect_t expected;
      beat_ready[port] = 1'b0;
      wait (rst_n);
      forever begin
        @(negedge clk);
        beat_ready[port] = ($urandom_range(0, 3) != 0);
        #1;
        if (beat_valid[port] && beat_ready[port]) begin
          progress();
          checked_beats++;
          if (ref_queue[port].size() == 0) begin
            fail($sformatf("port %0d: reference beat without a request", port));
          end else begin
            expected = ref_queue[port].pop_front();
            if (beat[port].avail != expected.beat.avail || beat[port].last != expected.beat.last)
            begin
              fail($sformatf(
                   "port %0d tag %0d: avail %b last %0d, expected %b %0d",
                   port,
                   expected.tag,
                   beat[port].avail,
                   beat[port].last,
                   expected.beat.avail,
                   expected.beat.last
                   ));
            end
            for (int lane = 0; lane < LANES; lane++) begin
              if (expected.beat.avail[lane] && beat[port].samples[lane] != expected.beat.samples[lane])
              begin
                fail($sformatf(
                     "port %0d tag %0d lane %0d: sample %0d, expected %0d",
                     port,
                     expected.tag,
                     lane,
                     beat[port].samples[lane],
                     expected.beat.samples[lane]
                     ));
              end
            end
            if (expected.request_end && expected.tracked) rec_outstanding[expected.tag]--;
          end
        end
      end
    end
  end

  // Neighbour information sink
  initial begin : info_sink
    nbr_info_t expected;
    bit [1:0] ctu_edge;
    info_ready = 1'b0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      info_ready = ($urandom_range(0, 3) != 0);
      #1;
      if (info_valid && info_ready) begin
        progress();
        checked_infos++;
        if (info_queue.size() == 0) begin
          fail("neighbour information without a query");
        end else begin
          expected = info_queue.pop_front();
          ctu_edge = edge_queue.pop_front();
          if (ctu_edge[0] && expected.left.available) begin
            edge_checks[0][expected.left.depth]++;
            if (!expected.left.intra && expected.left.mv != '0) edge_inter[0]++;
          end
          if (ctu_edge[1] && expected.above.available) begin
            edge_checks[1][expected.above.depth]++;
            if (!expected.above.intra && expected.above.mv != '0) edge_inter[1]++;
          end
          if (info.left.available != expected.left.available
              || (expected.left.available && info.left != expected.left)) begin
            fail($sformatf("left neighbour %p, expected %p", info.left, expected.left));
          end
          if (info.above.available != expected.above.available
              || (expected.above.available && info.above != expected.above)) begin
            fail($sformatf("above neighbour %p, expected %p", info.above, expected.above));
          end
        end
      end
    end
  end

  // Slot copies: no job pushed after a slot commit may write the words that
  // the commit copies before the copy has ended
  typedef struct {
    int slot;
    commit_part_e part;
    int jobs_before;
  } copy_t;

  copy_t copies[$];

  function automatic bit copy_covers(input copy_t copy, input int word);
    if (word < 8) return copy.part != COMMIT_PART_CHROMA;
    return copy.part != COMMIT_PART_LUMA;
  endfunction

  initial begin : copy_monitor
    wait (rst_n);
    forever begin
      @(negedge clk);
      #2;
      if (u_dut.job_valid && u_dut.job_head.run == RUN_STORE) begin
        int seq;
        int slot;
        seq  = job_seq[u_dut.job_head.tag];
        slot = int'(u_dut.job_head.slot);
        foreach (copies[c]) begin
          if (copies[c].slot == slot && seq >= copies[c].jobs_before) begin
            if (u_dut.recon_valid && !u_dut.recon_plane_req) race_waits++;
            if (u_dut.recon_plane_req && u_dut.recon_plane_gnt) begin
              int word;
              word = int'(u_dut.recon_plane_addr) - 192 - 12 * slot;
              if (copy_covers(copies[c], word))
                fail($sformatf(
                     "job %0d wrote word %0d of slot %0d before its copy ended",
                     u_dut.job_head.tag,
                     word,
                     slot
                     ));
            end
          end
        end
      end
      if (u_dut.u_commit.finish && u_dut.u_commit.commit_r.kind == COMMIT_CU
          && u_dut.u_commit.commit_r.from_slot) begin
        void'(copies.pop_front());
      end
      if (commit_valid && commit_ready && commit.kind == COMMIT_CU && commit.from_slot) begin
        copy_t copy;
        copy.slot = int'(commit.slot);
        copy.part = commit.part;
        copy.jobs_before = jobs_issued;
        copies.push_back(copy);
      end
    end
  end

  // Write-out sink: every picture sample once, equal to the decided recon
  initial begin : wout_sink
    int hold;
    wout_ready = 1'b0;
    hold = 0;
    wait (rst_n);
    forever begin
      @(negedge clk);

      // Stall now and then for long enough that the next CTU waits for its quadrants
      if (hold > 0) hold--;
      else if ($urandom_range(0, 299) == 0) hold = $urandom_range(100, 400);
      wout_ready = (hold == 0) && ($urandom_range(0, 4) != 0);
      #1;
      if (wout_valid && wout_ready) begin
        int plane_width;
        plane_width = (wout.comp == COMP_Y) ? WIDTH : WIDTH / 2;
        progress();
        for (int lane = 0; lane < LANES; lane++) begin
          if (wout.strobe[lane]) begin
            int x;
            int y;
            x = int'(wout.x) + lane;
            y = int'(wout.y);
            if (x >= plane_width || y >= ((wout.comp == COMP_Y) ? HEIGHT : HEIGHT / 2)) begin
              fail($sformatf("write-out outside the picture at %0d,%0d", x, y));
            end else begin
              if (written[wout.comp][y][x]) begin
                fail($sformatf("component %0d sample %0d,%0d written twice", wout.comp, x, y));
              end
              written[wout.comp][y][x] = 1'b1;
              wout_samples++;
              if (wout.samples[lane] != picture[wout.comp][y][x]) begin
                fail($sformatf(
                     "component %0d sample %0d,%0d written as %0d, expected %0d",
                     wout.comp,
                     x,
                     y,
                     wout.samples[lane],
                     picture[wout.comp][y][x]
                     ));
              end
            end
          end
        end
      end
    end
  end

  // Stop a run that makes no progress
  initial begin : watchdog
    wait (rst_n);
    forever begin
      @(posedge clk);
      if ($time - last_progress > longint'(STALL) * 10) begin
        $display("FAIL tb_gve_nbr: no progress for %0d cycles (recon queue %0d, fwd %0d, rec %0d)",
                 STALL, recon_queue.size(), ref_queue[PORT_FWD].size(), ref_queue[PORT_REC].size());
        $finish;
      end
    end
  end

  // Script of two slices
  initial begin : script
    int total_samples;
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors = 0;
    checked_beats = 0;
    checked_infos = 0;
    wout_samples = 0;
    waits_for_results = 0;
    jobs_issued = 0;
    inter_candidates = 0;
    regenerations = 0;
    races = 0;
    race_waits = 0;
    recon_steady = 1'b0;
    edge_inter = '{0, 0};
    for (int side = 0; side < 2; side++)
    for (int depth = 0; depth < 3; depth++) edge_checks[side][depth] = 0;
    next_tag = '0;
    script_done = 1'b0;
    last_progress = 0;
    rst_n = 1'b0;
    job_push = 1'b0;
    job = '0;
    commit_valid = 1'b0;
    commit = '0;
    query_valid = 1'b0;
    query = '0;
    req_valid = '0;
    req[0] = '0;
    req[1] = '0;
    for (int s = 0; s < SLOTS; s++) free_slots.push_back(s);
    for (int t = 0; t < TAGS; t++) begin
      rec_outstanding[t] = 0;
      rec_issued[t] = 1'b0;
    end
    for (int entry = 0; entry < gve_job_pkg::QUEUE_DEPTH; entry++) first_ctu[entry] = 0;
    first_ctu[1] = SECOND_SLICE;
    for (int entry = 0; entry < gve_job_pkg::QUEUE_DEPTH; entry++) begin
      job_table[entry] = '0;
      job_table[entry].width = gve_job_pkg::PICTURE_WIDTH'(WIDTH);
      job_table[entry].height = gve_job_pkg::PICTURE_WIDTH'(HEIGHT);
    end
    job_table[1].first_ctu = gve_job_pkg::CTU_ADDR_WIDTH'(SECOND_SLICE);
    job_table[1].ctu_count = gve_job_pkg::CTU_COUNT_WIDTH'(WIDTH_CTUS * HEIGHT_CTUS - SECOND_SLICE);
    job_table[0].ctu_count = gve_job_pkg::CTU_COUNT_WIDTH'(SECOND_SLICE);
    $display("tb_gve_nbr: %0dx%0d picture, slices at CTU 0 and %0d, seed %0d", WIDTH, HEIGHT,
             SECOND_SLICE, seed);

    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    progress();

    // CTUs 3 and 4 see the bottom edges of CTUs 0 and 1 across their top
    // edge. Pick one of the two regenerations there to decide inter, so that
    // every seed checks an inter neighbour with a motion vector across that
    // edge and either one can still be intra.
    top_edge_inter = $urandom_range(0, 1);
    $display("tb_gve_nbr: the bottom regeneration of CTU %0d decides inter", top_edge_inter);
    code_ctu(0, 0, 1'b1, 1'b0, 4'b0100, 1'b0, top_edge_inter == 0);
    code_ctu(0, 1, 1'b0, 1'b0, 4'b1001, 1'b1, top_edge_inter == 1);
    code_ctu(0, 2, 1'b0, 1'b0, 4'b0001, 1'b0);
    code_ctu(0, 3, 1'b0, 1'b0, 4'b0011, 1'b0);
    code_ctu(0, 4, 1'b0, 1'b1, 4'b0010, 1'b0);
    code_ctu(1, 5, 1'b1, 1'b1, 4'b0000, 1'b0);
    script_done   = 1'b1;

    // Wait for every response and the last write-out
    total_samples = WIDTH * HEIGHT * 3 / 2;
    wait (recon_queue.size() == 0 && ref_queue[PORT_FWD].size() == 0
          && ref_queue[PORT_REC].size() == 0 && info_queue.size() == 0
          && wout_samples == total_samples);
    repeat (20) @(posedge clk);

    $display(
        "tb_gve_nbr: %0d reference beats and %0d neighbour answers checked, %0d samples written out",
        checked_beats, checked_infos, wout_samples);
    $display(
        "tb_gve_nbr: %0d jobs, %0d inter candidates, %0d regenerations, %0d CUs waited for results",
        jobs_issued, inter_candidates, regenerations, waits_for_results);
    $display("tb_gve_nbr: %0d slot races, recon held %0d cycles behind a copy of its slot", races,
             race_waits);
    $display(
        "tb_gve_nbr: neighbours across the left edge by depth %0d %0d %0d, %0d inter; across the top edge %0d %0d %0d, %0d inter",
        edge_checks[0][0], edge_checks[0][1], edge_checks[0][2], edge_inter[0], edge_checks[1][0],
        edge_checks[1][1], edge_checks[1][2], edge_inter[1]);
    if (race_waits == 0)
      fail("no recon waited for the copy out of its slot, so the race was not reached");
    for (int side = 0; side < 2; side++) begin
      for (int depth = 0; depth < 3; depth++)
      if (edge_checks[side][depth] == 0)
        fail($sformatf(
             "no neighbour of depth %0d checked across the %s CTU edge",
             depth,
             (side == 1) ? "top" : "left"
             ));
      if (edge_inter[side] == 0)
        fail($sformatf(
             "no inter neighbour with a motion vector checked across the %s CTU edge",
             (side == 1) ? "top" : "left"
             ));
    end
    if (errors == 0) $display("PASS tb_gve_nbr");
    else $display("FAIL tb_gve_nbr: %0d errors", errors);
    $finish;
  end

endmodule
