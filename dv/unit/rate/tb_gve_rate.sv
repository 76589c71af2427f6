// Rate estimator testbench

module tb_gve_rate #(
    parameter int WATCHDOG = 20000
);

  import gve_pkg::*;
  import gve_rate_pkg::*;
  import gve_job_pkg::job_desc_t;

  import "DPI-C" function int tb_rate_build(
    input int seed,
    input int mode
  );
  import "DPI-C" function void tb_rate_event(
    input  int index,
    output int field[64]
  );
  import "DPI-C" function void tb_rate_group(
    input  int index,
    output int field[32]
  );
  import "DPI-C" function int tb_rate_coverage(input int mode);

  // Event kinds and fields of the stimulus generator
  localparam int EV_JOB = 0;
  localparam int EV_OP = 1;
  localparam int EV_RECORD = 2;
  localparam int EV_MVP = 3;
  localparam int EV_START = 4;

  localparam int E_KIND = 0;
  localparam int E_WAIT = 1;
  localparam int E_DELAY = 2;
  localparam int E_TAG = 3;
  localparam int E_SIZE = 4;
  localparam int E_ZIDX = 5;
  localparam int E_CHROMA = 6;
  localparam int E_INTRA = 7;
  localparam int E_MV_X = 8;
  localparam int E_MV_Y = 9;
  localparam int E_MVD_X = 10;
  localparam int E_MVD_Y = 11;
  localparam int E_MVP_LATE = 12;
  localparam int E_MPM_FLAG = 13;
  localparam int E_MPM_IDX = 14;
  localparam int E_REM_MODE = 15;
  localparam int E_RUN = 16;
  localparam int E_BANK = 17;
  localparam int E_INTER_SLICE = 18;
  localparam int E_CTU_JOB = 19;
  localparam int E_CTU_ADDR = 20;
  localparam int E_CTU_X = 21;
  localparam int E_CTU_Y = 22;
  localparam int E_CTU_FIRST = 23;
  localparam int E_CTU_LAST = 24;
  localparam int E_SEQ = 25;
  localparam int E_SPLIT_CODED = 26;
  localparam int E_SPLIT_INC = 27;
  localparam int E_GROUP_FIRST = 28;
  localparam int E_GROUP_COUNT = 29;
  localparam int E_RATE = 30;
  localparam int E_CBF = 31;
  localparam int E_CBF_CR = 32;
  localparam int E_SPLIT_RATE = 33;
  localparam int E_OP_KIND = 34;
  localparam int E_SPLIT0_CODED = 35;
  localparam int E_SPLIT0 = 36;
  localparam int E_SPLIT0_INC = 37;
  localparam int E_SPLIT1_CODED = 38;
  localparam int E_SPLIT1 = 39;
  localparam int E_SPLIT1_INC = 40;
  localparam int E_CBF_LUMA = 41;
  localparam int E_CBF_CB = 42;
  localparam int E_CBF_CR2 = 43;
  localparam int E_MVP_X = 44;
  localparam int E_MVP_Y = 45;
  localparam int E_RESET = 46;
  localparam int E_PART = 47;

  typedef struct {
    tag_t tag;
    int   rate;
    logic cbf;
    logic cbf_cr;
    int   split_rate;
    int   source;
  } expected_t;

  typedef struct {
    longint unsigned due;
    mvp_hand_t       hand;
  } scheduled_mvp_t;

  typedef struct {
    syntax_beat_t beat;
    record_part_e part;
  } replay_entry_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #5 clk = !clk;

  `include "tb_gve_rate_common.svh"

  // Design ports
  job_desc_t job_table[8];
  logic job_push;
  rdo_job_t job;
  logic job_ready;
  logic level_push;
  level_group_t level;
  logic level_ready;
  logic rate_valid;
  logic rate_ready;
  rate_result_t rate;
  logic replay_valid;
  syntax_beat_t replay;
  record_part_e replay_part;
  logic replay_ready;
  logic bank_valid;
  bank_op_t bank_op;
  logic bank_ready;
  logic mvp_valid;
  mvp_hand_t mvp;

  gve_rate u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_job_table   (job_table),
      .i_job_push    (job_push),
      .i_job         (job),
      .o_job_ready   (job_ready),
      .i_level_push  (level_push),
      .i_level       (level),
      .o_level_ready (level_ready),
      .o_rate_valid  (rate_valid),
      .i_rate_ready  (rate_ready),
      .o_rate        (rate),
      .i_replay_valid(replay_valid),
      .i_replay      (replay),
      .i_replay_part (replay_part),
      .o_replay_ready(replay_ready),
      .i_bank_valid  (bank_valid),
      .i_bank_op     (bank_op),
      .o_bank_ready  (bank_ready),
      .i_mvp_valid   (mvp_valid),
      .i_mvp         (mvp),
      .i_drop        (1'b0)
  );

  // Testbench state
  expected_t expect_queue[$];
  level_group_t level_queue[$];
  replay_entry_t replay_queue[$];
  scheduled_mvp_t mvp_queue[$];
  int errors = 0;
  int results = 0;
  int segment = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  logic quiet = 1'b1;

  // Totals
  int checked = 0;
  int checked_kind[6] = '{default: 0};
  int late_checked = 0;
  int late_waited = 0;
  int late_found = 0;
  int records_sent = 0;
  int ops_sent = 0;
  int hands_sent = 0;
  int seed = 1;
  int mode = 0;
  int rate_stall = 20;
  int level_stall = 20;
  int replay_stall = 20;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic void progress();
    last_progress = cycle;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Level source, as gve_xfm sends the groups of every pushed job in issue order
  initial begin : level_source
    level_push = 1'b0;
    level = '0;
    forever begin
      @(negedge clk);
      level_push = 1'b0;
      if (!flush && rst_n && !quiet && level_queue.size() > 0 && level_ready && $urandom_range(
              0, 99
          ) >= level_stall) begin
        level_push = 1'b1;
        level = level_queue.pop_front();
        progress();
      end
    end
  end

  // Replay source, with a beat held until it is taken
  initial begin : replay_source
    replay_entry_t entry;
    replay_valid = 1'b0;
    replay = '0;
    replay_part = PART_WHOLE;
    forever begin
      @(negedge clk);
      if (flush || !rst_n || quiet) begin
        replay_valid = 1'b0;
      end else if (replay_valid && !replay_ready) begin
        // Hold the beat
      end else begin
        replay_valid = 1'b0;
        if (replay_queue.size() > 0 && $urandom_range(0, 99) >= replay_stall) begin
          entry = replay_queue.pop_front();
          replay_valid = 1'b1;
          replay = entry.beat;
          replay_part = entry.part;
          records_sent += int'(!replay.is_group && replay_part != PART_CHROMA);
        end
      end
      #1;
      if (replay_valid && replay_ready) progress();
    end
  end

  // Hand-over pulses at their due cycles, one a cycle
  initial begin : mvp_source
    mvp_valid = 1'b0;
    mvp = '0;
    forever begin
      @(negedge clk);
      mvp_valid = 1'b0;
      if (!flush && rst_n && mvp_queue.size() > 0 && mvp_queue[0].due <= cycle) begin
        mvp_valid = 1'b1;
        mvp = mvp_queue.pop_front().hand;
        hands_sent++;
      end
    end
  end

  // Results in issue order, against the model's rates
  initial begin : result_sink
    logic holding;
    rate_result_t held;
    holding = 1'b0;
    held = '0;
    rate_ready = 1'b0;
    forever begin
      @(negedge clk);
      rate_ready = $urandom_range(0, 99) >= rate_stall;
      #1;
      if (!rst_n || flush) begin
        if (!rst_n && rate_valid) fail("o_rate_valid high in a reset cycle");
        holding = 1'b0;
      end else begin
        if (holding && !rate_valid) fail("o_rate_valid dropped before the result was taken");
        else if (holding && rate != held) fail("o_rate changed before the result was taken");
        holding = rate_valid && !rate_ready;
        held = rate;
        if (rate_valid && rate_ready) check_result(rate);
      end
    end
  end

  task automatic check_result(input rate_result_t actual);
    expected_t expected;
    int field[64];
    string label;
    string kind;

    progress();
    if (expect_queue.size() == 0) begin
      fail($sformatf("result of tag %0d with none expected", actual.tag));
      return;
    end
    expected = expect_queue.pop_front();
    results++;
    checked++;
    tb_rate_event(expected.source, field);
    checked_kind[field[E_CHROMA]*3+field[E_SIZE]]++;
    if (field[E_MVP_LATE] != 0 && field[E_CHROMA] == 0 && field[E_INTRA] == 0) late_checked++;
    kind = field[E_CHROMA] != 0 ? "chroma" : field[E_INTRA] != 0 ? "intra" : "inter";
    label = $sformatf(
        "segment %0d job %0d (event %0d, tag %0d, %s %0dx%0d, bank %0d, seq %0d)",
        segment,
        results - 1,
        expected.source,
        expected.tag,
        kind,
        8 << field[E_SIZE],
        8 << field[E_SIZE],
        field[E_BANK],
        field[E_SEQ]
    );
    if (expected.rate < 0) begin
      fail($sformatf("%s: costed before the model reached its gate", label));
      return;
    end
    if (actual.tag != expected.tag) fail($sformatf("%s: tag %0d", label, actual.tag));
    if (int'(actual.rate) != expected.rate) begin
      fail($sformatf("%s: rate %0d, model %0d", label, actual.rate, expected.rate));
    end
    if (actual.cbf != expected.cbf || actual.cbf_cr != expected.cbf_cr) begin
      fail($sformatf(
           "%s: cbf %0d %0d, model %0d %0d",
           label,
           actual.cbf,
           actual.cbf_cr,
           expected.cbf,
           expected.cbf_cr
           ));
    end
    if (int'(actual.split_rate) != expected.split_rate) begin
      fail($sformatf("%s: split rate %0d, model %0d", label, actual.split_rate, expected.split_rate
           ));
    end
  endtask

  // Late jobs that reach the engine with or without their hand-over
  logic head_waited_r = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      head_waited_r <= 1'b0;
    end else begin
      if (u_dut.job_valid && u_dut.mvp_wait && !head_waited_r) begin
        late_waited   <= late_waited + 1;
        head_waited_r <= 1'b1;
      end
      if (u_dut.freeze && u_dut.mvp_late && !head_waited_r) late_found <= late_found + 1;
      if (u_dut.job_pop) head_waited_r <= 1'b0;
    end
  end

  // Stop a run that makes no progress
  initial begin : watchdog
    forever begin
      @(posedge clk);
      if (cycle - last_progress > longint'(WATCHDOG)) begin
        if (expect_queue.size() > 0) begin
          int field[64];
          tb_rate_event(expect_queue[0].source, field);
          $display(
              "tb_gve_rate: oldest job waiting is tag %0d, CU %0d of CTU %0d, chroma %0d, intra %0d, late %0d, gate %0d, records replayed %0d",
              expect_queue[0].tag, field[E_ZIDX], field[E_CTU_ADDR], field[E_CHROMA],
              field[E_INTRA], field[E_MVP_LATE], field[E_SEQ], u_dut.luma_count);
        end
        $display(
            "FAIL tb_gve_rate: watchdog, no handshake for %0d cycles (segment %0d, %0d results, %0d expected, %0d groups and %0d replay beats waiting)",
            WATCHDOG, segment, results, expect_queue.size(), level_queue.size(),
            replay_queue.size());
        $finish;
      end
    end
  end

  function automatic level_group_t make_group(input int index);
    int field[32];
    tb_rate_group(index, field);
    return group_from_fields(field);
  endfunction

  function automatic ctu_tag_t make_ctu(input int field[64]);
    ctu_tag_t ctu;
    ctu.job = job_idx_t'(field[E_CTU_JOB]);
    ctu.addr = CTU_ADDR_W'(field[E_CTU_ADDR]);
    ctu.x = CTU_COORD_W'(field[E_CTU_X]);
    ctu.y = CTU_COORD_W'(field[E_CTU_Y]);
    ctu.first = field[E_CTU_FIRST][0];
    ctu.last = field[E_CTU_LAST][0];
    return ctu;
  endfunction

  // Drive one job with its gate, and queue its levels and its expected result
  task automatic push_job(input int index, input int field[64]);
    rdo_job_t  descriptor;
    bank_op_t  gate;
    expected_t expected;

    descriptor = '0;
    descriptor.tag = tag_t'(field[E_TAG]);
    descriptor.ctu = make_ctu(field);
    descriptor.size = cu_size_e'(field[E_SIZE]);
    descriptor.zidx = ZIDX_W'(field[E_ZIDX]);
    descriptor.chroma = field[E_CHROMA][0];
    descriptor.intra = field[E_INTRA][0];
    descriptor.mode = intra_mode_t'($urandom_range(0, 34));
    descriptor.cand = 1'($urandom);
    descriptor.mv.x = MV_W'(field[E_MV_X]);
    descriptor.mv.y = MV_W'(field[E_MV_Y]);
    descriptor.mvd.x = MVD_W'(field[E_MVD_X]);
    descriptor.mvd.y = MVD_W'(field[E_MVD_Y]);
    descriptor.mvp_late = field[E_MVP_LATE][0];
    descriptor.mpm_flag = field[E_MPM_FLAG][0];
    descriptor.mpm_idx = 2'(field[E_MPM_IDX]);
    descriptor.rem_mode = 5'(field[E_REM_MODE]);
    descriptor.run = run_mode_e'(field[E_RUN]);
    descriptor.slot = SLOT_W'($urandom);
    descriptor.bank = bank_e'(field[E_BANK]);
    descriptor.qp = qp_t'($urandom_range(0, QP_MAX));
    descriptor.inter_slice = field[E_INTER_SLICE][0];

    gate = '0;
    gate.kind = BANK_GATE;
    gate.luma = !descriptor.chroma;
    gate.chroma = descriptor.chroma;
    gate.seq = seq_t'(field[E_SEQ]);
    gate.split_coded = descriptor.chroma ? 1'($urandom) : field[E_SPLIT_CODED][0];
    gate.split_inc = 2'(field[E_SPLIT_INC]);

    while (!(job_ready && bank_ready)) @(negedge clk);
    job_push = 1'b1;
    job = descriptor;
    bank_valid = 1'b1;
    bank_op = gate;

    expected.tag = descriptor.tag;
    expected.rate = field[E_RATE];
    expected.cbf = field[E_CBF][0];
    expected.cbf_cr = field[E_CBF_CR][0];
    expected.split_rate = field[E_SPLIT_RATE];
    expected.source = index;
    expect_queue.push_back(expected);
    for (int g = 0; g < field[E_GROUP_COUNT]; g++) begin
      level_queue.push_back(make_group(field[E_GROUP_FIRST] + g));
    end

    @(negedge clk);
    job_push   = 1'b0;
    bank_valid = 1'b0;
  endtask

  task automatic push_op(input int field[64]);
    bank_op_t op;
    op = '0;
    op.kind = bank_kind_e'(field[E_OP_KIND]);
    op.luma = 1'b1;
    op.chroma = 1'b1;
    op.seq = seq_t'(field[E_SEQ]);
    op.split_coded = 1'($urandom);
    op.split_inc = 2'($urandom);
    while (!bank_ready) @(negedge clk);
    bank_valid = 1'b1;
    bank_op = op;
    ops_sent++;
    @(negedge clk);
    bank_valid = 1'b0;
  endtask

  // Queue the header and level groups of one CU record, or of its luma or
  // chroma part, for the replay
  task automatic queue_record(input int field[64]);
    syntax_beat_t beat;
    record_part_e part;
    part = record_part_e'(field[E_PART]);
    beat = noise_beat();
    beat.is_group = 1'b0;
    beat.header.ctu = make_ctu(field);
    beat.header.size = cu_size_e'(field[E_SIZE]);
    beat.header.zidx = ZIDX_W'(field[E_ZIDX]);
    beat.header.split0_coded = field[E_SPLIT0_CODED][0];
    beat.header.split0 = field[E_SPLIT0][0];
    beat.header.split0_inc = 2'(field[E_SPLIT0_INC]);
    beat.header.split1_coded = field[E_SPLIT1_CODED][0];
    beat.header.split1 = field[E_SPLIT1][0];
    beat.header.split1_inc = 2'(field[E_SPLIT1_INC]);
    beat.header.inter_slice = field[E_INTER_SLICE][0];
    beat.header.intra = field[E_INTRA][0];
    beat.header.mpm_flag = field[E_MPM_FLAG][0];
    beat.header.mpm_idx = 2'(field[E_MPM_IDX]);
    beat.header.rem_mode = 5'(field[E_REM_MODE]);
    beat.header.mvd.x = MVD_W'(field[E_MVD_X]);
    beat.header.mvd.y = MVD_W'(field[E_MVD_Y]);
    beat.header.cbf_luma = field[E_CBF_LUMA][0];
    beat.header.cbf_cb = field[E_CBF_CB][0];
    beat.header.cbf_cr = field[E_CBF_CR2][0];
    beat.header.ctu_end = 1'($urandom);
    replay_queue.push_back('{beat: beat, part: part});
    for (int g = 0; g < field[E_GROUP_COUNT]; g++) begin
      beat = noise_beat();
      beat.is_group = 1'b1;
      beat.group = syntax_group(make_group(field[E_GROUP_FIRST] + g));
      replay_queue.push_back('{beat: beat, part: part});
    end
  endtask

  task automatic queue_mvp(input int field[64]);
    scheduled_mvp_t entry;
    int at;
    entry.due = cycle + longint'(field[E_DELAY]);
    entry.hand.ctu = make_ctu(field);
    entry.hand.zidx = ZIDX_W'(field[E_ZIDX]);
    entry.hand.mvp.x = MV_W'(field[E_MVP_X]);
    entry.hand.mvp.y = MV_W'(field[E_MVP_Y]);
    at = mvp_queue.size();
    while (at > 0 && mvp_queue[at-1].due > entry.due) at--;
    mvp_queue.insert(at, entry);
  endtask

  // Drop everything in flight, then reset or flush the design
  task automatic restart(input logic reset);
    segment++;
    quiet = 1'b1;
    expect_queue.delete();
    level_queue.delete();
    replay_queue.delete();
    mvp_queue.delete();
    results = 0;
    reset_or_flush(reset);
    quiet = 1'b0;
    progress();
  endtask

  // Stimulus in the order of the generator, each event once its results are back
  initial begin : sequencer
    int count;
    int field[64];
    int missing;

    job_push = 1'b0;
    job = '0;
    bank_valid = 1'b0;
    bank_op = '0;
    for (int i = 0; i < 8; i++) job_table[i] = '0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("rate_stall=%d", rate_stall));

    count = tb_rate_build(seed, mode);
    if (count <= 0) begin
      $display("FAIL tb_gve_rate: stimulus generator failed");
      $finish;
    end
    $display("tb_gve_rate: seed %0d, mode %0d, %0d events", seed, mode, count);

    @(negedge clk);
    for (int e = 0; e < count; e++) begin
      tb_rate_event(e, field);
      while (results < field[E_WAIT]) @(negedge clk);
      case (field[E_KIND])
        EV_START: begin
          if (e > 0) begin
            $display("tb_gve_rate: segment %0d done, %0d results checked, %0d errors", segment,
                     results, errors);
          end
          repeat (field[E_DELAY]) @(negedge clk);
          restart(field[E_RESET][0]);
        end
        EV_JOB: push_job(e, field);
        EV_OP: push_op(field);
        EV_RECORD: queue_record(field);
        EV_MVP: queue_mvp(field);
        default: fail($sformatf("event %0d of unknown kind %0d", e, field[E_KIND]));
      endcase
    end

    // Drain the last segment
    while (expect_queue.size() > 0 || replay_queue.size() > 0 || replay_valid) @(negedge clk);
    repeat (20) @(negedge clk);
    if (rate_valid) fail("result with no job left");

    $display(
        "tb_gve_rate: %0d results checked (luma 8x8 %0d, 16x16 %0d, 32x32 %0d; chroma %0d %0d %0d)",
        checked, checked_kind[0], checked_kind[1], checked_kind[2], checked_kind[3],
        checked_kind[4], checked_kind[5]);
    $display("tb_gve_rate: %0d late jobs checked, %0d waited for their hand-over, %0d found it",
             late_checked, late_waited, late_found);
    $display("tb_gve_rate: %0d records, %0d bank operations, %0d hand-overs sent", records_sent,
             ops_sent, hands_sent);
    missing = tb_rate_coverage(mode);
    if (mode == 0 && (late_waited == 0 || late_found == 0)) begin
      fail("late jobs did not both wait and find their hand-over");
    end
    if (missing != 0) fail($sformatf("%0d coverage items never hit", missing));
    if (errors == 0) $display("PASS tb_gve_rate (seed %0d, %0d cycles)", seed, cycle);
    else $display("FAIL tb_gve_rate: %0d errors", errors);
    $finish;
  end

endmodule
