// Candidate path testbench

module tb_gve_fetch_cand #(
    parameter int SEED  = 1,
    parameter int STALL = 40000
);

  import gve_pkg::*;
  import gve_job_pkg::job_desc_t;
  import gve_job_pkg::cand_cause_e;
  import gve_job_pkg::FRAME_I;
  import gve_job_pkg::FRAME_P;
  import gve_fetch_pkg::ctu_key_t;

  localparam int ENTRIES = 8;
  localparam int BLOCKS = 48;
  localparam int BLOCK_START_ROUNDS = 12;

  // Beat kinds of the packet layout
  localparam int KIND_FIRST = 0;
  localparam int KIND_HEADER = 1;
  localparam int KIND_LUMA = 2;
  localparam int KIND_CHROMA = 3;

  typedef struct {
    logic [63:0] data;
    bit          user;
    bit          last;
    int          packet;
    int          kind;
    int          record;
    bit          hold_point;
  } stream_beat_t;

  // One CU record of a packet, built from the interface specification
  class cand_record;
    int x;
    int y;
    int size_code;
    int count;
    int mvx[CAND_MAX];
    int mvy[CAND_MAX];
    byte unsigned luma[CAND_MAX][$];
    byte unsigned cb[CAND_MAX][$];
    byte unsigned cr[CAND_MAX][$];

    function int size();
      return 8 << size_code;
    endfunction

    function int quadrant();
      return (y / 2) * 2 + (x / 2);
    endfunction

    function logic [ZIDX_W-1:0] zidx();
      return {1'(y >> 1), 1'(x >> 1), 1'(y), 1'(x)};
    endfunction
  endclass

  class cand_packet;
    int id;
    int entry;
    int tag;
    int ctu_addr;
    cand_record records[$];
    stream_beat_t beats[$];
  endclass

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // Design ports
  logic flush;
  logic stop;
  logic tvalid;
  logic tready;
  logic [63:0] tdata;
  logic tuser;
  logic tlast;
  job_desc_t job_table[ENTRIES];
  logic [ENTRIES-1:0] job_valid;
  logic start_fire;
  job_idx_t start_job;
  logic release_valid;
  ctu_key_t release_key;
  logic job_push;
  rdo_job_t job;
  logic job_ready;
  logic [1:0] port_valid;
  row_beat_t port_beat[2];
  logic [1:0] port_ready;
  logic cu_valid;
  cu_cand_t cu;
  logic cu_ready;
  logic free_valid;
  cand_free_t free_request;
  logic free_ready;
  logic winner_valid;
  cand_winner_t winner;
  logic err_valid;
  job_idx_t err_job;
  cand_cause_e err_cause;

  gve_fetch_cand u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_flush            (flush),
      .i_stop             (stop),
      .i_cand_tvalid      (tvalid),
      .o_cand_tready      (tready),
      .i_cand_tdata       (tdata),
      .i_cand_tuser       (tuser),
      .i_cand_tlast       (tlast),
      .i_job_table        (job_table),
      .i_job_valid        (job_valid),
      .i_start_fire       (start_fire),
      .i_start_job        (start_job),
      .i_src_release      (release_valid),
      .i_release_key      (release_key),
      .i_job_push         (job_push),
      .i_job              (job),
      .o_job_ready        (job_ready),
      .o_cand_xfm_valid   (port_valid[0]),
      .o_cand_xfm         (port_beat[0]),
      .i_cand_xfm_ready   (port_ready[0]),
      .o_cand_inv_valid   (port_valid[1]),
      .o_cand_inv         (port_beat[1]),
      .i_cand_inv_ready   (port_ready[1]),
      .o_cu_cand_valid    (cu_valid),
      .o_cu_cand          (cu),
      .i_cu_cand_ready    (cu_ready),
      .i_cand_free_valid  (free_valid),
      .i_cand_free        (free_request),
      .o_cand_free_ready  (free_ready),
      .i_cand_winner_valid(winner_valid),
      .i_cand_winner      (winner),
      .o_err_stream_valid (err_valid),
      .o_err_stream_job   (err_job),
      .o_err_stream_cause (err_cause)
  );

  // Testbench state
  stream_beat_t stream_queue[$];
  cu_cand_t cu_expect[$];
  cu_cand_t cu_got[$];
  row_beat_t port_expect[2][$];
  int errors;
  int case_errors;
  tag_t next_tag;
  int next_packet;
  bit winner_named[int];
  int beats_accepted;
  int beats_checked;
  int cus_checked;
  int frees_sent;
  int jobs_sent;
  int hold_cycles;
  int stall_run;
  int stall_longest;
  int free_blocks_min;
  int sections_dropped;
  int sections_cut;
  int release_meets_write;
  int err_seen;
  job_idx_t err_seen_job;
  cand_cause_e err_seen_cause;
  int gap_percent;
  int port_ready_percent;
  int cu_ready_percent;
  bit stream_paused;
  bit cancel_enabled;
  bit lazy_frees;
  bit check_prefix;
  longint last_progress;

  function automatic void fail(string message);
    $display("ERROR tb_gve_fetch_cand at %0t: %s", $time, message);
    errors++;
    case_errors++;
  endfunction

  function automatic void progress();
    last_progress = $time;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Packet model
  function automatic int ctus_wide(int width);
    return (width + 31) / 32;
  endfunction

  function automatic bit inside_picture(int width, int height, int ctu_addr, int x, int y,
                                        int size_code);
    int x0;
    int y0;
    x0 = (ctu_addr % ctus_wide(width)) * 32 + x * 8;
    y0 = (ctu_addr / ctus_wide(width)) * 32 + y * 8;
    return (x0 + (8 << size_code) <= width) && (y0 + (8 << size_code) <= height);
  endfunction

  function automatic cand_record make_record(int x, int y, int size_code, int count);
    cand_record record;
    int n;
    record = new();
    record.x = x;
    record.y = y;
    record.size_code = size_code;
    record.count = count;
    n = record.size();
    for (int c = 0; c < CAND_MAX; c++) begin
      if (c < count) begin
        record.mvx[c] = chance(20) ? (chance(50) ? -128 : 127) : int'($urandom_range(255)) - 128;
        record.mvy[c] = chance(20) ? (chance(50) ? -128 : 127) : int'($urandom_range(255)) - 128;
        for (int i = 0; i < n * n; i++) record.luma[c].push_back(8'($urandom()));
        for (int i = 0; i < n * n / 4; i++) record.cb[c].push_back(8'($urandom()));
        for (int i = 0; i < n * n / 4; i++) record.cr[c].push_back(8'($urandom()));
      end else begin
        // Fields of candidates at or above COUNT are ignored, whatever they hold
        record.mvx[c] = int'($urandom_range(4095)) - 2048;
        record.mvy[c] = int'($urandom_range(4095)) - 2048;
      end
    end
    return record;
  endfunction

  function automatic void add_beat(cand_packet packet, logic [63:0] data, bit user, int kind,
                                   int record, bit hold_point);
    stream_beat_t beat;
    beat.data = data;
    beat.user = user;
    beat.last = 1'b0;
    beat.packet = packet.id;
    beat.kind = kind;
    beat.record = record;
    beat.hold_point = hold_point;
    packet.beats.push_back(beat);
  endfunction

  function automatic void add_samples(cand_packet packet, byte unsigned samples[$], int kind,
                                      int record, bit hold_point);
    logic [63:0] word;
    for (int i = 0; i < samples.size(); i += 8) begin
      word = '0;
      for (int lane = 0; lane < 8; lane++) word[lane*8+:8] = samples[i+lane];
      add_beat(packet, word, 1'b0, kind, record, hold_point && i == 0);
    end
  endfunction

  // Build the first beat, then each record's header, luma and chroma
  function automatic void build_beats(cand_packet packet);
    logic [63:0] word;
    packet.beats.delete();
    word = '0;
    word[7:0] = 8'(packet.tag);
    word[15:8] = 8'($urandom());
    word[31:16] = 16'(packet.ctu_addr);
    word[63:32] = $urandom();
    add_beat(packet, word, 1'b1, KIND_FIRST, -1, 1'b0);
    foreach (packet.records[r]) begin
      cand_record record = packet.records[r];
      word = '0;
      word[1:0] = 2'(record.x);
      word[3:2] = 2'(record.y);
      word[5:4] = 2'(record.size_code);
      word[7:6] = 2'(record.count);
      word[15:8] = 8'($urandom());
      word[27:16] = 12'(record.mvx[0]);
      word[39:28] = 12'(record.mvy[0]);
      word[51:40] = 12'(record.mvx[1]);
      word[63:52] = 12'(record.mvy[1]);
      add_beat(packet, word, 1'b0, KIND_HEADER, r, 1'b0);
      for (int c = 0; c < record.count; c++)
      add_samples(packet, record.luma[c], KIND_LUMA, r, 1'b0);
      for (int c = 0; c < record.count; c++) begin
        add_samples(packet, record.cb[c], KIND_CHROMA, r, record.size_code == 2 && c == 0);
        add_samples(packet, record.cr[c], KIND_CHROMA, r, 1'b0);
      end
    end
    packet.beats[packet.beats.size()-1].last = 1'b1;
  endfunction

  // Records follow quadrant by quadrant, the 16x16 record first, and the 32x32 record ends the packet
  function automatic cand_packet make_packet(int entry, int tag, int width, int height,
                                             int ctu_addr, int count_mode);
    cand_packet packet;
    packet = new();
    packet.id = next_packet++;
    packet.entry = entry;
    packet.tag = tag;
    packet.ctu_addr = ctu_addr;
    for (int q = 0; q < 4; q++) begin
      int qx;
      int qy;
      qx = (q % 2) * 2;
      qy = (q / 2) * 2;
      if (inside_picture(width, height, ctu_addr, qx, qy, 1))
        packet.records.push_back(make_record(qx, qy, 1, count_of(count_mode)));
      for (int k = 0; k < 4; k++) begin
        if (inside_picture(width, height, ctu_addr, qx + k % 2, qy + k / 2, 0))
          packet.records.push_back(make_record(qx + k % 2, qy + k / 2, 0, count_of(count_mode)));
      end
    end
    if (inside_picture(width, height, ctu_addr, 0, 0, 2))
      packet.records.push_back(make_record(0, 0, 2, count_of(count_mode)));
    build_beats(packet);
    return packet;
  endfunction

  function automatic int count_of(int count_mode);
    return (count_mode < 0) ? int'($urandom_range(2)) : count_mode;
  endfunction

  // Expected candidate entry of each record
  function automatic cu_cand_t expected_cu(cand_packet packet, int r);
    cu_cand_t   value;
    cand_record record;
    record = packet.records[r];
    value = '0;
    value.job = job_idx_t'(packet.entry);
    value.addr = CTU_ADDR_W'(packet.ctu_addr);
    value.size = cu_size_e'(record.size_code);
    value.zidx = record.zidx();
    value.count = 2'(record.count);
    for (int c = 0; c < record.count; c++) begin
      value.mv[c].x = MV_W'(record.mvx[c]);
      value.mv[c].y = MV_W'(record.mvy[c]);
    end
    value.ctu_last = (r == packet.records.size() - 1);
    return value;
  endfunction

  function automatic void expect_cus(cand_packet packet);
    foreach (packet.records[r]) cu_expect.push_back(expected_cu(packet, r));
  endfunction

  function automatic void send_packet(cand_packet packet);
    foreach (packet.beats[b]) stream_queue.push_back(packet.beats[b]);
  endfunction

  // Send a packet that the design drops, so it has no chroma hold
  function automatic void send_dropped(cand_packet packet);
    foreach (packet.beats[b]) packet.beats[b].hold_point = 1'b0;
    send_packet(packet);
  endfunction

  // Expected read port beats of one job
  function automatic void expect_samples(tag_t tag, byte unsigned samples[$]);
    row_beat_t beat;
    for (int i = 0; i < samples.size(); i += 8) begin
      beat.tag = tag;
      for (int lane = 0; lane < 8; lane++) beat.samples[lane] = samples[i+lane];
      beat.last = (i + 8 == samples.size());
      port_expect[0].push_back(beat);
      port_expect[1].push_back(beat);
    end
  endfunction

  // Stream source
  // A beat is presented at a falling edge and transfers at the next rising edge
  // when TREADY is high. A presented beat is held until it transfers.
  initial begin : stream_source
    bit fired;
    tvalid = 1'b0;
    tdata  = '0;
    tuser  = 1'b0;
    tlast  = 1'b0;
    fired  = 1'b0;
    forever begin
      @(negedge clk);
      if (fired) begin
        void'(stream_queue.pop_front());
        tvalid = 1'b0;
      end
      if (!tvalid && stream_queue.size() != 0 && !stream_paused && !chance(gap_percent)) begin
        tvalid = 1'b1;
        tdata  = stream_queue[0].data;
        tuser  = stream_queue[0].user;
        tlast  = stream_queue[0].last;
      end
      #1;
      fired = tvalid && tready;
      if (fired) begin
        beats_accepted++;
        progress();
      end
    end
  end

  // A reset cycle follows an edge that samples the reset low
  logic reset_cycle = 1'b0;

  always @(posedge clk) reset_cycle <= !rst_n;

  // Watch the 32x32 chroma hold, stalls, reset and stop
  initial begin : monitor
    bit accepted_before;
    int met_block;
    accepted_before = 0;
    met_block = -1;
    forever begin
      @(negedge clk);
      #2;
      if (rst_n && met_block >= 0 && !u_dut.u_buf.free_map_r[met_block])
        fail($sformatf("block %0d taken in the cycle of its table's release was kept", met_block));
      met_block = -1;
      if (reset_cycle && tready) fail("TREADY high in a reset cycle");
      if (stop && tready) fail("TREADY high during an abort");
      if (tvalid && stream_queue.size() != 0 && stream_queue[0].hold_point) begin
        if (!winner_named.exists(stream_queue[0].packet)) begin
          hold_cycles++;
          if (tready) fail("first 32x32 chroma beat taken before the winner was named");
        end
      end
      if (tvalid && !tready && rst_n && !stop) begin
        stall_run++;
        if (stall_run > stall_longest) stall_longest = stall_run;
      end else begin
        stall_run = 0;
      end
      if (rst_n && $countones(u_dut.u_buf.free_map_r) < free_blocks_min)
        free_blocks_min = $countones(u_dut.u_buf.free_map_r);
      if (rst_n && u_dut.u_buf.drop_fire && u_dut.u_buf.i_beat.index == '0) sections_dropped++;
      if (rst_n && u_dut.u_buf.walk_cut) sections_cut++;
      if (rst_n && u_dut.u_buf.write_fire && u_dut.u_buf.block_start
          && u_dut.u_buf.release_hit[u_dut.u_buf.i_beat.table_idx]) begin
        release_meets_write++;
        met_block = int'(u_dut.u_buf.write_block);
      end
      // The report must come in the cycle after the failing beat, and no beat
      // may be accepted with it
      if (err_valid && !accepted_before)
        fail("malformed-packet report not in the cycle after an accepted beat");
      if (err_valid && tvalid && tready) fail("beat accepted with a malformed-packet report");
      accepted_before = tvalid && tready && rst_n;
      if (err_valid) begin
        err_seen++;
        err_seen_job   = err_job;
        err_seen_cause = err_cause;
        if (err_seen > 1) fail("more than one malformed-packet report");
      end
    end
  end

  // Candidate entries to decision
  initial begin : cu_sink
    cu_ready = 1'b0;
    forever begin
      @(negedge clk);
      cu_ready = chance(cu_ready_percent);
      #1;
      if (cu_valid && cu_ready && rst_n) begin
        progress();
        if (cu_expect.size() == 0) begin
          fail($sformatf("unexpected candidate entry %p", cu));
        end else begin
          if (cu !== cu_expect[0]) fail($sformatf("entry %p, expected %p", cu, cu_expect[0]));
          void'(cu_expect.pop_front());
          cus_checked++;
        end
        cu_got.push_back(cu);
      end
    end
  end

  // Candidate read ports
  for (genvar port = 0; port < 2; port++) begin : g_sink
    initial begin
      port_ready[port] = 1'b0;
      forever begin
        @(negedge clk);
        port_ready[port] = chance(port_ready_percent);
        #1;
        if (port_valid[port] && port_ready[port] && rst_n) begin
          progress();
          if (port_expect[port].size() == 0) begin
            fail($sformatf("port %0d: unexpected beat %p", port, port_beat[port]));
          end else begin
            if (port_beat[port] !== port_expect[port][0])
              fail($sformatf(
                   "port %0d: beat %p, expected %p", port, port_beat[port], port_expect[port][0]));
            void'(port_expect[port].pop_front());
            beats_checked++;
          end
        end
      end
    end
  end

  // Stop on a hang
  initial begin : watchdog
    forever begin
      @(posedge clk);
      if ($time - last_progress > longint'(STALL) * 10) begin
        $display(
            "FAIL tb_gve_fetch_cand: no progress for %0d cycles (stream %0d, entries %0d, ports %0d %0d)",
            STALL, stream_queue.size(), cu_expect.size(), port_expect[0].size(),
            port_expect[1].size());
        $finish;
      end
    end
  end

  // Decision side requests
  task automatic push_job(input rdo_job_t item);
    @(negedge clk);
    forever begin
      #1;
      if (job_ready) break;
      @(negedge clk);
    end
    job_push = 1'b1;
    job = item;
    jobs_sent++;
    @(posedge clk);
    #1;
    job_push = 1'b0;
    progress();
  endtask

  function automatic rdo_job_t make_job(cand_packet packet, cand_record record, int cand,
                                        bit chroma, bit intra);
    rdo_job_t item;
    item = '0;
    item.tag = next_tag;
    next_tag = next_tag + 1'b1;
    item.ctu.job = job_idx_t'(packet.entry);
    item.ctu.addr = CTU_ADDR_W'(packet.ctu_addr);
    item.size = cu_size_e'(record.size_code);
    item.zidx = record.zidx();
    item.chroma = chroma;
    item.intra = intra;
    item.cand = cand[0];
    return item;
  endfunction

  task automatic luma_job(cand_packet packet, cand_record record, int cand);
    rdo_job_t item;
    item = make_job(packet, record, cand, 1'b0, 1'b0);
    expect_samples(item.tag, record.luma[cand]);
    push_job(item);
  endtask

  task automatic chroma_job(cand_packet packet, cand_record record, int cand);
    rdo_job_t item;
    item = make_job(packet, record, cand, 1'b1, 1'b0);
    expect_samples(item.tag, record.cb[cand]);
    expect_samples(item.tag, record.cr[cand]);
    push_job(item);
  endtask

  task automatic intra_job(cand_packet packet, cand_record record, bit chroma);
    push_job(make_job(packet, record, 0, chroma, 1'b1));
  endtask

  task automatic send_free(cand_packet packet, cand_record record, logic [1:0] cands);
    if (cands == '0) return;
    @(negedge clk);
    free_valid = 1'b1;
    free_request.job = job_idx_t'(packet.entry);
    free_request.addr = CTU_ADDR_W'(packet.ctu_addr);
    free_request.size = cu_size_e'(record.size_code);
    free_request.zidx = record.zidx();
    free_request.cands = cands;
    forever begin
      #1;
      if (free_ready) break;
      @(negedge clk);
    end
    @(posedge clk);
    #1;
    free_valid = 1'b0;
    frees_sent++;
    progress();
  endtask

  task automatic name_winner(cand_packet packet, int cand);
    @(negedge clk);
    winner_valid = 1'b1;
    winner.job = job_idx_t'(packet.entry);
    winner.addr = CTU_ADDR_W'(packet.ctu_addr);
    winner.inter = (cand >= 0);
    winner.cand = (cand > 0);
    winner_named[packet.id] = 1'b1;
    @(posedge clk);
    #1;
    winner_valid = 1'b0;
  endtask

  task automatic wait_ports_drained();
    while (port_expect[0].size() != 0 || port_expect[1].size() != 0) @(negedge clk);
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // In lazy mode, frees wait until the stream has been held for a while
  task automatic maybe_lazy();
    if (!lazy_frees) return;
    while (stall_run < 200 && stream_queue.size() != 0) @(negedge clk);
  endtask

  function automatic logic [1:0] cand_mask(int count, int except);
    logic [1:0] mask;
    mask = '0;
    for (int c = 0; c < count; c++) if (c != except) mask[c] = 1'b1;
    return mask;
  endfunction

  // Cost a CU's candidates, then free them in one of three orders
  task automatic decide_cu(cand_packet packet, cand_record record, bit regenerate);
    int winner_cand;
    logic [1:0] losers;
    int order;
    winner_cand = int'($urandom_range(record.count)) - 1;
    losers = cand_mask(record.count, winner_cand);
    order = $urandom_range(2);
    maybe_lazy();
    if (winner_cand < 0) begin
      intra_job(packet, record, 1'b1);
      if (chance(50)) begin
        send_free(packet, record, losers);
      end else begin
        send_free(packet, record, losers & 2'b01);
        send_free(packet, record, losers & 2'b10);
      end
    end else if (!regenerate) begin
      send_free(packet, record, losers | (2'b01 << winner_cand));
    end else begin
      if (record.size_code != 0) luma_job(packet, record, winner_cand);
      case (order)
        0: begin
          send_free(packet, record, losers);
          chroma_job(packet, record, winner_cand);
          send_free(packet, record, 2'b01 << winner_cand);
        end
        1: begin
          chroma_job(packet, record, winner_cand);
          send_free(packet, record, 2'b01 << winner_cand);
          send_free(packet, record, losers);
        end
        default: begin
          chroma_job(packet, record, winner_cand);
          wait_ports_drained();
          send_free(packet, record, losers | (2'b01 << winner_cand));
        end
      endcase
    end
  endtask

  task automatic cost_luma(cand_packet packet, cand_record record);
    if (chance(30)) intra_job(packet, record, 1'b0);
    for (int c = 0; c < record.count; c++) luma_job(packet, record, c);
  endtask

  task automatic wait_entry();
    while (cu_got.size() == 0) @(negedge clk);
    void'(cu_got.pop_front());
  endtask

  // Free every block of the table of a CTU, then check that none is left
  task automatic release_ctu(cand_packet packet);
    int table_idx;
    ctu_key_t key;
    wait_ports_drained();
    repeat (2) begin
      while (u_dut.free_entry_valid || u_dut.u_buf.walking_r) @(negedge clk);
      @(negedge clk);
    end
    key.job   = job_idx_t'(packet.entry);
    key.addr  = CTU_ADDR_W'(packet.ctu_addr);
    table_idx = -1;
    for (int t = 0; t < 2; t++)
      if (u_dut.u_buf.table_valid_r[t] && u_dut.u_buf.table_key_r[t] == key) table_idx = t;
    if (table_idx < 0)
      fail($sformatf("no table for CTU %0d of entry %0d", packet.ctu_addr, packet.entry));
    else if (u_dut.u_buf.owner_r[table_idx] != '0)
      fail($sformatf(
           "CTU %0d keeps %0d blocks after every free",
           packet.ctu_addr,
           $countones(
               u_dut.u_buf.owner_r[table_idx]
           )
           ));
    @(negedge clk);
    release_valid = 1'b1;
    release_key   = key;
    @(posedge clk);
    #1;
    release_valid = 1'b0;
  endtask

  // Decide one CTU in record order: each 8x8 CU after its luma costs, each
  // 16x16 node after its fourth 8x8 CU, the 32x32 node after naming its winner
  task automatic decide_ctu(cand_packet packet);
    int node_16  [4];
    bit cancelled[4];
    for (int q = 0; q < 4; q++) begin
      node_16[q]   = -1;
      cancelled[q] = 1'b0;
    end
    foreach (packet.records[r]) begin
      cand_record record;
      int q;
      record = packet.records[r];
      q = record.quadrant();
      wait_entry();
      case (record.size_code)
        1: begin
          cost_luma(packet, record);
          node_16[q] = r;
          if (cancel_enabled && chance(40)) begin
            // Skip the quadrant's 8x8 CUs before their records are in
            cancelled[q] = 1'b1;
            for (int k = 0; k < 4; k++) send_free(packet, packet.records[r+1+k], 2'b11);
          end
        end
        0: begin
          if (!cancelled[q]) begin
            cost_luma(packet, record);
            decide_cu(packet, record, 1'b1);
          end
          if (record.x % 2 == 1 && record.y % 2 == 1 && node_16[q] >= 0)
            decide_cu(packet, packet.records[node_16[q]], chance(50));
        end
        default: begin
          int winner_cand;
          cost_luma(packet, record);
          wait_ports_drained();
          wait_cycles(chance(30) ? $urandom_range(400, 100) : $urandom_range(20));
          winner_cand = int'($urandom_range(record.count)) - 1;
          name_winner(packet, winner_cand);
          maybe_lazy();
          send_free(packet, record, cand_mask(record.count, winner_cand));
          if (winner_cand >= 0) begin
            chroma_job(packet, record, winner_cand);
            if (chance(50)) wait_ports_drained();
            send_free(packet, record, 2'b01 << winner_cand);
          end else begin
            intra_job(packet, record, 1'b1);
          end
        end
      endcase
    end
    release_ctu(packet);
  endtask

  // Job table
  task automatic set_job(int entry, int tag, bit inter, int width, int height, int first,
                         int count);
    job_table[entry] = '0;
    job_table[entry].width = gve_job_pkg::PICTURE_WIDTH'(width);
    job_table[entry].height = gve_job_pkg::PICTURE_WIDTH'(height);
    job_table[entry].first_ctu = gve_job_pkg::CTU_ADDR_WIDTH'(first);
    job_table[entry].ctu_count = gve_job_pkg::CTU_COUNT_WIDTH'(count);
    job_table[entry].frame_type = inter ? FRAME_P : FRAME_I;
    job_table[entry].tag = 8'(tag);
    @(negedge clk);
    job_valid[entry] = 1'b1;
  endtask

  task automatic start(int entry);
    @(negedge clk);
    start_fire = 1'b1;
    start_job  = job_idx_t'(entry);
    @(posedge clk);
    #1;
    start_fire = 1'b0;
  endtask

  task automatic end_job(int entry);
    @(negedge clk);
    job_valid[entry] = 1'b0;
  endtask

  // Release a CTU's source slot as a decision that takes no entries does
  task automatic release_key_now(int entry, int ctu_addr);
    @(negedge clk);
    release_valid = 1'b1;
    release_key.job = job_idx_t'(entry);
    release_key.addr = CTU_ADDR_W'(ctu_addr);
    @(posedge clk);
    #1;
    release_valid = 1'b0;
  endtask

  function automatic bit writer_starts_block(ctu_key_t key);
    return u_dut.u_buf.write_fire && u_dut.u_buf.block_start
        && u_dut.u_buf.table_key_r[u_dut.u_buf.i_beat.table_idx] == key;
  endfunction

  // Release a CTU in the first cycle from the next falling edge in which the
  // writer takes the first beat of a block of its table
  task automatic release_at_block_start(int entry, int ctu_addr, int stop_beats);
    ctu_key_t key;
    key.job  = job_idx_t'(entry);
    key.addr = CTU_ADDR_W'(ctu_addr);
    forever begin
      @(negedge clk);
      #1;
      if (writer_starts_block(key) || beats_accepted >= stop_beats) break;
    end
    release_valid = 1'b1;
    release_key   = key;
    @(posedge clk);
    #1;
    release_valid = 1'b0;
  endtask

  // Send a packet and release its CTU after a random number of its beats,
  // never past its first 32x32 chroma beat, which the release frees, nor
  // past the 384 beats that the buffer holds without a free. With
  // at_block_start set, the release then waits for the writer to take the
  // first beat of a block, which a release at a random beat meets only about
  // once in eight.
  task automatic release_during(cand_packet packet, bit at_block_start = 1'b0);
    int start;
    int point;
    int hold;
    hold = packet.beats.size() - 1;
    foreach (packet.beats[b]) if (packet.beats[b].hold_point && b < hold) hold = b;
    point = $urandom_range((hold < 300) ? hold : 300, 1);
    while (stream_queue.size() != 0) @(negedge clk);
    start = beats_accepted;
    expect_cus(packet);
    send_packet(packet);
    while (beats_accepted < start + point) @(negedge clk);
    if (at_block_start) release_at_block_start(packet.entry, packet.ctu_addr, start + hold);
    else release_key_now(packet.entry, packet.ctu_addr);
    winner_named[packet.id] = 1'b1;
    while (stream_queue.size() != 0) @(negedge clk);
    while (cu_expect.size() != 0) @(negedge clk);
    cu_got.delete();
  endtask

  // A decision that takes no entries releases CTUs before, during and after
  // their packets, and its job ends before its last packet has arrived
  task automatic release_ahead_case();
    cand_packet packets[$];
    set_job(2, 80, 1'b1, 96, 64, 0, 6);
    start(2);
    for (int c = 0; c < 6; c++) packets.push_back(make_packet(2, 80, 96, 64, c, -1));

    // Released before the packet: checked, but no table, block or entry
    release_key_now(2, 0);
    send_dropped(packets[0]);
    while (stream_queue.size() != 0) @(negedge clk);
    repeat (5) @(negedge clk);
    if (u_dut.u_buf.table_valid_r != '0 || u_dut.u_buf.free_map_r != '1)
      fail("a packet of a released CTU took a table or a block");

    // Released while its beats arrive
    release_during(packets[1]);

    // Two released ahead, then one released during
    release_key_now(2, 2);
    release_key_now(2, 3);
    send_dropped(packets[2]);
    send_dropped(packets[3]);
    release_during(packets[4]);

    // The job ends with its last CTU released and its packet still to come
    release_key_now(2, 5);
    end_job(2);
    repeat (5) @(negedge clk);
    if (u_dut.u_parse.late_count_r != '0)
      fail($sformatf(
           "%0d released CTUs still counted after the job ended", u_dut.u_parse.late_count_r));
    send_dropped(packets[5]);

    // The next job runs as usual
    set_job(3, 81, 1'b1, 64, 32, 0, 2);
    start(3);
    run_p_job(3, 81, 64, 32, 0, 2, -1, 1'b0);
    end_job(3);

    // Releases that meet the start of a block of the same table
    for (int round = 0; round < BLOCK_START_ROUNDS; round++) begin
      cand_packet packet;
      set_job(4, 90 + round, 1'b1, 32, 32, 0, 1);
      start(4);
      packet = make_packet(4, 90 + round, 32, 32, 0, 2);
      release_during(packet, 1'b1);
      end_job(4);
    end
  endtask

  // Run a P job end to end
  task automatic run_p_job(int entry, int tag, int width, int height, int first, int count,
                           int count_mode, bit late);
    cand_packet packets[$];
    for (int c = 0; c < count; c++)
      packets.push_back(make_packet(entry, tag, width, height, first + c, count_mode));
    foreach (packets[p]) expect_cus(packets[p]);
    if (!late) foreach (packets[p]) send_packet(packets[p]);
    foreach (packets[p]) begin
      if (late) begin
        wait_cycles($urandom_range(300, 50));
        send_packet(packets[p]);
      end
      decide_ctu(packets[p]);
    end
  endtask

  task automatic settle();
    wait_ports_drained();
    while (stream_queue.size() != 0) @(negedge clk);
    while (cu_expect.size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
  endtask

  // Reset the design and the testbench state
  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    job_valid = '0;
    repeat (4) @(negedge clk);
    stream_queue.delete();
    cu_expect.delete();
    cu_got.delete();
    port_expect[0].delete();
    port_expect[1].delete();
    winner_named.delete();
    rst_n = 1'b1;
    err_seen = 0;
    @(negedge clk);
  endtask

  // Abort as the register unit does: stop, flush, write the records
  task automatic abort_sequence();
    @(negedge clk);
    stop = 1'b1;
    repeat (5) @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    job_valid = '0;
    cu_expect.delete();
    cu_got.delete();
    port_expect[0].delete();
    port_expect[1].delete();
    @(negedge clk);
    stop = 1'b0;
  endtask

  task automatic begin_case(string name);
    case_errors = 0;
    release_meets_write = 0;
    hold_cycles = 0;
    stall_longest = 0;
    free_blocks_min = BLOCKS;
    sections_dropped = 0;
    sections_cut = 0;
    beats_accepted = 0;
    gap_percent = 0;
    port_ready_percent = 90;
    cu_ready_percent = 90;
    cancel_enabled = 1'b0;
    lazy_frees = 1'b0;
    stream_paused = 1'b0;
    $display("tb_gve_fetch_cand: case %s", name);
  endtask

  task automatic end_case(string name);
    settle();
    if (u_dut.u_buf.free_map_r != '1)
      fail($sformatf(
           "%0d blocks still allocated at the end", BLOCKS - $countones(u_dut.u_buf.free_map_r)));
    if (err_seen != 0 && name != "malformed") fail("unexpected malformed-packet report");
    if (name == "frees_cancel" && sections_dropped == 0)
      fail("no section of a freed candidate was dropped");
    if (name == "release_ahead" && release_meets_write < BLOCK_START_ROUNDS)
      fail($sformatf(
           "%0d releases met the start of a block of their table, fewer than the %0d rounds",
           release_meets_write,
           BLOCK_START_ROUNDS
           ));
    if (name == "release_ahead")
      $display(
          "tb_gve_fetch_cand: %0d releases met the start of a block of their table",
          release_meets_write
      );
    $display(
        "tb_gve_fetch_cand: case %s %s: %0d beats in, hold %0d cycles, longest stall %0d, fewest free blocks %0d, %0d sections dropped, %0d cut",
        name, (case_errors == 0) ? "passed" : "failed", beats_accepted, hold_cycles, stall_longest,
        free_blocks_min, sections_dropped, sections_cut);
  endtask

  // One malformed packet, the abort, and a good packet of a new job after it
  task automatic malformed_case(int variant, cand_cause_e cause, int entry, int tag);
    cand_packet packet;
    int target;
    set_job(entry, tag, 1'b1, 64, 64, 0, (variant == 8) ? 1 : 4);
    start(entry);
    packet = make_packet(entry, tag, 64, 64, 0, (variant == 7 || variant == 8) ? 0 : 2);
    target = 0;
    foreach (packet.beats[b])
      if (packet.beats[b].kind == KIND_HEADER && packet.beats[b].record == 1) target = b;
    case (variant)
      1: packet.beats[target+3].user = 1'b1;
      2: packet.beats[0].data[31:16] = 16'd1;
      3: packet.beats[target].data[1:0] = packet.beats[target].data[1:0] ^ 2'd1;
      4: packet.beats[target].data[7:6] = 2'd3;
      5: packet.beats[target].data[39:28] = 12'd128;
      6: packet.beats[target+5].last = 1'b1;
      7: packet.beats[packet.beats.size()-1].last = 1'b0;
      9: begin
        // Several causes on one beat: ORDER wins over COUNT and TLAST_EARLY
        packet.beats[target].data[5:4] = 2'd2;
        packet.beats[target].data[7:6] = 2'd3;
        packet.beats[target].last = 1'b1;
      end
      10: packet.beats[target].data[63:52] = 12'hF7F;
      default: ;
    endcase
    if (variant == 7 || variant == 8) expect_cus(packet);
    else cu_expect.push_back(expected_cu(packet, 0));
    send_dropped(packet);
    if (variant == 8) begin
      // The job expects one packet only
      cand_packet extra;
      while (stream_queue.size() != 0) @(negedge clk);
      while (cu_expect.size() != 0) @(negedge clk);
      extra = make_packet(entry, tag, 64, 64, 1, 0);
      send_packet(extra);
    end
    while (err_seen == 0) begin
      @(negedge clk);
      if (variant == 8) begin
        // Take the entries of the good first packet
        cu_got.delete();
      end
    end
    if (err_seen_job != job_idx_t'(entry) || err_seen_cause != cause)
      fail($sformatf(
           "variant %0d: report for entry %0d cause %0d, expected entry %0d cause %0d",
           variant,
           err_seen_job,
           err_seen_cause,
           entry,
           cause
           ));
    abort_sequence();
    err_seen = 0;

    // The rest of the bad packet is dropped, and a new job's packet is taken
    set_job((entry + 1) % ENTRIES, tag + 1, 1'b1, 40, 40, 0, 1);
    start((entry + 1) % ENTRIES);
    run_p_job((entry + 1) % ENTRIES, tag + 1, 40, 40, 0, 1, -1, 1'b0);
    end_job((entry + 1) % ENTRIES);
    settle();
  endtask

  // Cut a packet by a reset or a host abort, then resynchronize on TUSER
  task automatic cut_case(bit by_reset);
    cand_packet packet;
    set_job(2, 50, 1'b1, 64, 32, 0, 2);
    start(2);
    packet = make_packet(2, 50, 64, 32, 0, 2);
    expect_cus(packet);
    send_dropped(packet);
    while (beats_accepted < 150) @(negedge clk);
    if (by_reset) begin
      @(negedge clk);
      rst_n = 1'b0;
      job_valid = '0;
      repeat (4) @(negedge clk);
      cu_expect.delete();
      cu_got.delete();
      port_expect[0].delete();
      port_expect[1].delete();
      rst_n = 1'b1;
    end else begin
      abort_sequence();
    end
    // A new job with the same entry and tag; the old beats must not reach it
    set_job(2, 50, 1'b1, 64, 32, 0, 2);
    start(2);
    run_p_job(2, 50, 64, 32, 0, 2, -1, 1'b1);
    end_job(2);
  endtask

  initial begin : script
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors = 0;
    next_tag = '0;
    next_packet = 0;
    beats_checked = 0;
    cus_checked = 0;
    frees_sent = 0;
    jobs_sent = 0;
    stall_run = 0;
    err_seen = 0;
    last_progress = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    stop = 1'b0;
    job_valid = '0;
    for (int e = 0; e < ENTRIES; e++) job_table[e] = '0;
    start_fire = 1'b0;
    start_job = '0;
    release_valid = 1'b0;
    release_key = '0;
    job_push = 1'b0;
    job = '0;
    free_valid = 1'b0;
    free_request = '0;
    winner_valid = 1'b0;
    winner = '0;
    gap_percent = 0;
    port_ready_percent = 90;
    cu_ready_percent = 90;
    stream_paused = 1'b0;
    $display("tb_gve_fetch_cand: seed %0d", seed);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Packets queued ahead of decision, sent back to back
    begin_case("early_burst");
    set_job(0, 11, 1'b1, 80, 48, 0, 6);
    start(0);
    run_p_job(0, 11, 80, 48, 0, 6, -1, 1'b0);
    end_job(0);
    end_case("early_burst");

    // Packets sent late, with gaps and backpressure on every output
    begin_case("late_backpressure");
    gap_percent = 30;
    port_ready_percent = 40;
    cu_ready_percent = 30;
    set_job(1, 12, 1'b1, 64, 64, 1, 3);
    start(1);
    run_p_job(1, 12, 64, 64, 1, 3, -1, 1'b1);
    end_job(1);
    end_case("late_backpressure");

    // Stray tags, an I job's tag and a finished job's tag are dropped
    begin_case("stray_intra");
    gap_percent = 10;
    set_job(3, 21, 1'b0, 64, 64, 0, 4);
    start(3);
    set_job(4, 22, 1'b1, 40, 24, 0, 2);
    start(4);
    send_dropped(make_packet(5, 99, 64, 64, 0, -1));
    send_dropped(make_packet(3, 21, 64, 64, 0, -1));
    run_p_job(4, 22, 40, 24, 0, 2, -1, 1'b0);
    send_dropped(make_packet(3, 21, 64, 64, 1, 2));
    set_job(5, 23, 1'b1, 96, 32, 1, 2);
    start(5);
    run_p_job(5, 23, 96, 32, 1, 2, 2, 1'b1);
    end_job(4);
    send_dropped(make_packet(4, 22, 40, 24, 0, -1));
    end_job(3);
    end_job(5);
    end_case("stray_intra");

    // A queued job's first beat is held until the job starts
    begin_case("queued_hold");
    begin
      cand_packet packet;
      int beats_before;
      set_job(6, 30, 1'b1, 32, 32, 0, 1);
      packet = make_packet(6, 30, 32, 32, 0, 2);
      expect_cus(packet);
      beats_before = beats_accepted;
      send_packet(packet);
      wait_cycles(300);
      if (beats_accepted != beats_before) fail("a queued job's first beat was taken");
      if (stall_longest < 250) fail("the stream was not held for the queued job");
      start(6);
      decide_ctu(packet);
      end_job(6);
    end
    end_case("queued_hold");

    // The 32x32 chroma waits for the luma winner
    begin_case("chroma_hold");
    set_job(7, 31, 1'b1, 64, 32, 0, 2);
    start(7);
    run_p_job(7, 31, 64, 32, 0, 2, 2, 1'b0);
    end_job(7);
    if (hold_cycles == 0) fail("the 32x32 chroma was never held");
    end_case("chroma_hold");

    // Frees in every rule's order, with skipped quadrants
    begin_case("frees_cancel");
    cancel_enabled = 1'b1;
    gap_percent = 20;
    set_job(0, 40, 1'b1, 96, 64, 0, 6);
    start(0);
    run_p_job(0, 40, 96, 64, 0, 6, -1, 1'b0);
    end_job(0);
    end_case("frees_cancel");

    // Frees held back until the full buffer has stopped the stream
    begin_case("buffer_full");
    lazy_frees = 1'b1;
    set_job(1, 41, 1'b1, 64, 64, 0, 4);
    start(1);
    run_p_job(1, 41, 64, 64, 0, 4, 2, 1'b0);
    end_job(1);
    if (stall_longest < 200) fail("the full buffer never stopped the stream");
    if (free_blocks_min > 2)
      fail($sformatf("the buffer never filled (%0d blocks free)", free_blocks_min));
    end_case("buffer_full");

    // Malformed packets: every cause, several causes on one beat, a packet
    // after the job's last one, and an ignored field of an absent candidate
    begin_case("malformed");
    malformed_case(1, gve_job_pkg::CAUSE_TUSER, 2, 60);
    malformed_case(2, gve_job_pkg::CAUSE_CTU_ADDR, 3, 62);
    malformed_case(3, gve_job_pkg::CAUSE_ORDER, 4, 64);
    malformed_case(4, gve_job_pkg::CAUSE_COUNT, 5, 66);
    malformed_case(5, gve_job_pkg::CAUSE_MV, 6, 68);
    malformed_case(6, gve_job_pkg::CAUSE_TLAST_EARLY, 7, 70);
    malformed_case(7, gve_job_pkg::CAUSE_TLAST_LATE, 0, 72);
    malformed_case(8, gve_job_pkg::CAUSE_CTU_ADDR, 1, 74);
    malformed_case(9, gve_job_pkg::CAUSE_ORDER, 2, 76);
    malformed_case(10, gve_job_pkg::CAUSE_MV, 3, 78);
    end_case("malformed");

    // Releases ahead of, during and after packets
    begin_case("release_ahead");
    gap_percent = 20;
    release_ahead_case();
    end_case("release_ahead");

    // Resynchronization after a reset and after a host abort
    begin_case("resync_reset");
    cut_case(1'b1);
    end_case("resync_reset");
    begin_case("resync_flush");
    cut_case(1'b0);
    end_case("resync_flush");

    $display("tb_gve_fetch_cand: %0d entries and %0d read beats checked, %0d jobs, %0d frees",
             cus_checked, beats_checked, jobs_sent, frees_sent);
    if (errors == 0) $display("PASS tb_gve_fetch_cand");
    else $display("FAIL tb_gve_fetch_cand: %0d errors", errors);
    $finish;
  end

endmodule
