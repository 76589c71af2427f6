// Replay lane testbench

module tb_gve_rate_lane #(
    parameter int WATCHDOG = 5000
);

  import gve_pkg::*;
  import gve_rate_pkg::*;

  import "DPI-C" function int tb_lane_build(input int seed);
  import "DPI-C" function void tb_lane_record(
    input  int index,
    output int field[32]
  );
  import "DPI-C" function void tb_lane_group(
    input  int index,
    output int field[32]
  );
  import "DPI-C" function int tb_lane_prob(
    input int index,
    input int ctx
  );
  import "DPI-C" function int tb_lane_count(
    input int index,
    input int ctx
  );

  localparam int LUMA_BINS = 2;
  localparam int CHROMA_BINS = 1;

  // Record and group fields of the generator
  localparam int R_SEGMENT = 0;
  localparam int R_STYLE = 1;
  localparam int R_SIZE = 2;
  localparam int R_INTER_SLICE = 3;
  localparam int R_INTRA = 4;
  localparam int R_MPM_FLAG = 5;
  localparam int R_MVD_X = 6;
  localparam int R_MVD_Y = 7;
  localparam int R_SPLIT0_CODED = 8;
  localparam int R_SPLIT0 = 9;
  localparam int R_SPLIT0_INC = 10;
  localparam int R_SPLIT1_CODED = 11;
  localparam int R_SPLIT1 = 12;
  localparam int R_SPLIT1_INC = 13;
  localparam int R_CBF_LUMA = 14;
  localparam int R_CBF_CB = 15;
  localparam int R_CBF_CR = 16;
  localparam int R_GROUP_FIRST = 17;
  localparam int R_GROUP_COUNT = 18;
  localparam int R_OP_KIND = 19;
  localparam int R_STALL = 20;

  localparam int STYLES = 5;
  localparam string STYLE_NAME[STYLES] = '{"dense", "sparse", "large", "runs", "mixed"};

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #5 clk = !clk;

  `include "tb_gve_rate_common.svh"

  // Lanes and banks
  logic luma_beat_valid;
  logic luma_beat_ready;
  syntax_beat_t luma_beat;
  logic luma_op_valid;
  logic luma_op_ready;
  bank_op_t luma_op;
  logic luma_op_apply;
  bank_kind_e luma_op_kind;
  logic [LUMA_BINS-1:0] luma_update_valid;
  ctx_bin_t [LUMA_BINS-1:0] luma_update;
  seq_t luma_count;

  logic chroma_beat_valid;
  logic chroma_beat_ready;
  syntax_beat_t chroma_beat;
  logic chroma_op_valid;
  logic chroma_op_ready;
  bank_op_t chroma_op;
  logic chroma_op_apply;
  bank_kind_e chroma_op_kind;
  logic [CHROMA_BINS-1:0] chroma_update_valid;
  ctx_bin_t [CHROMA_BINS-1:0] chroma_update;
  seq_t chroma_count;

  logic [NUM_CTX_LUMA-1:0][PROB_W-1:0] frozen;

  // No cost engine here, so a regenerated record never waits for its job
  logic luma_whole_take;
  logic chroma_whole_take;

  gve_rate_lane #(
      .CHROMA(1'b0),
      .BINS  (LUMA_BINS)
  ) u_luma_lane (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_beat_valid  (luma_beat_valid),
      .o_beat_ready  (luma_beat_ready),
      .i_beat        (luma_beat),
      .i_op_valid    (luma_op_valid),
      .o_op_ready    (luma_op_ready),
      .i_op          (luma_op),
      .o_op_apply    (luma_op_apply),
      .o_op_kind     (luma_op_kind),
      .o_update_valid(luma_update_valid),
      .o_update      (luma_update),
      .i_whole_ready (1'b1),
      .o_whole_take  (luma_whole_take),
      .o_count       (luma_count)
  );

  gve_rate_lane #(
      .CHROMA(1'b1),
      .BINS  (CHROMA_BINS)
  ) u_chroma_lane (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_beat_valid  (chroma_beat_valid),
      .o_beat_ready  (chroma_beat_ready),
      .i_beat        (chroma_beat),
      .i_op_valid    (chroma_op_valid),
      .o_op_ready    (chroma_op_ready),
      .i_op          (chroma_op),
      .o_op_apply    (chroma_op_apply),
      .o_op_kind     (chroma_op_kind),
      .o_update_valid(chroma_update_valid),
      .o_update      (chroma_update),
      .i_whole_ready (1'b1),
      .o_whole_take  (chroma_whole_take),
      .o_count       (chroma_count)
  );

  gve_rate_banks #(
      .LUMA_BINS  (LUMA_BINS),
      .CHROMA_BINS(CHROMA_BINS)
  ) u_banks (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_flush              (flush),
      .i_luma_update_valid  (luma_update_valid),
      .i_luma_update        (luma_update),
      .i_chroma_update_valid(chroma_update_valid),
      .i_chroma_update      (chroma_update),
      .i_luma_op_valid      (luma_op_apply),
      .i_luma_op            (luma_op_kind),
      .i_chroma_op_valid    (chroma_op_apply),
      .i_chroma_op          (chroma_op_kind),
      .i_freeze             (1'b0),
      .i_freeze_bank        (BANK_WORK),
      .i_freeze_chroma      (1'b0),
      .o_frozen             (frozen)
  );

  // Testbench state
  syntax_beat_t luma_queue[$];
  syntax_beat_t chroma_queue[$];
  bank_op_t luma_op_queue[$];
  bank_op_t chroma_op_queue[$];
  int errors = 0;
  int seed = 1;
  int record_total = 0;
  int segment_base = 0;
  int segment_style = 0;
  logic stall = 1'b0;
  logic quiet = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;

  // Figures
  int luma_checked = 0;
  int chroma_checked = 0;
  longint unsigned luma_busy[STYLES] = '{default: 0};
  longint unsigned luma_bins[STYLES] = '{default: 0};
  longint unsigned luma_pairs[STYLES] = '{default: 0};
  longint unsigned chroma_busy[STYLES] = '{default: 0};
  longint unsigned chroma_bins[STYLES] = '{default: 0};
  int same_head = 0;
  int same_resid = 0;
  int ops_applied = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  function automatic syntax_group_t make_group(input int index);
    int field[32];
    tb_lane_group(index, field);
    return syntax_group(group_from_fields(field));
  endfunction

  // Queue one record: its operation, its header to both lanes, its groups to the lane of their component
  task automatic queue_record(input int index, input int field[32]);
    syntax_beat_t beat;
    bank_op_t op;
    if (field[R_OP_KIND] != 0) begin
      op = '0;
      op.kind = bank_kind_e'(field[R_OP_KIND]);
      op.luma = 1'b1;
      op.chroma = 1'b1;
      op.seq = seq_t'(index - segment_base);
      luma_op_queue.push_back(op);
      chroma_op_queue.push_back(op);
    end
    beat = noise_beat();
    beat.is_group = 1'b0;
    beat.header.size = cu_size_e'(field[R_SIZE]);
    beat.header.split0_coded = field[R_SPLIT0_CODED][0];
    beat.header.split0 = field[R_SPLIT0][0];
    beat.header.split0_inc = 2'(field[R_SPLIT0_INC]);
    beat.header.split1_coded = field[R_SPLIT1_CODED][0];
    beat.header.split1 = field[R_SPLIT1][0];
    beat.header.split1_inc = 2'(field[R_SPLIT1_INC]);
    beat.header.inter_slice = field[R_INTER_SLICE][0];
    beat.header.intra = field[R_INTRA][0];
    beat.header.mpm_flag = field[R_MPM_FLAG][0];
    beat.header.mvd.x = MVD_W'(field[R_MVD_X]);
    beat.header.mvd.y = MVD_W'(field[R_MVD_Y]);
    beat.header.cbf_luma = field[R_CBF_LUMA][0];
    beat.header.cbf_cb = field[R_CBF_CB][0];
    beat.header.cbf_cr = field[R_CBF_CR][0];
    luma_queue.push_back(beat);
    chroma_queue.push_back(beat);
    for (int g = 0; g < field[R_GROUP_COUNT]; g++) begin
      beat = noise_beat();
      beat.is_group = 1'b1;
      beat.group = make_group(field[R_GROUP_FIRST] + g);
      if (beat.group.comp == COMP_Y) luma_queue.push_back(beat);
      else chroma_queue.push_back(beat);
    end
  endtask

  // Beat and operation sources, each item held until it is taken
  logic luma_taken;
  logic chroma_taken;
  logic luma_op_taken;
  logic chroma_op_taken;

  always @(posedge clk) begin
    luma_taken <= luma_beat_valid && luma_beat_ready;
    chroma_taken <= chroma_beat_valid && chroma_beat_ready;
    luma_op_taken <= luma_op_valid && luma_op_ready;
    chroma_op_taken <= chroma_op_valid && chroma_op_ready;
  end

  initial begin : sources
    luma_beat_valid = 1'b0;
    chroma_beat_valid = 1'b0;
    luma_op_valid = 1'b0;
    chroma_op_valid = 1'b0;
    luma_beat = '0;
    chroma_beat = '0;
    luma_op = '0;
    chroma_op = '0;
    forever begin
      @(negedge clk);
      if (luma_taken) void'(luma_queue.pop_front());
      if (chroma_taken) void'(chroma_queue.pop_front());
      if (luma_op_taken) begin
        void'(luma_op_queue.pop_front());
        ops_applied++;
      end
      if (chroma_op_taken) void'(chroma_op_queue.pop_front());
      if (flush || !rst_n || quiet) begin
        luma_beat_valid = 1'b0;
        chroma_beat_valid = 1'b0;
        luma_op_valid = 1'b0;
        chroma_op_valid = 1'b0;
      end else begin
        if (!luma_beat_valid || luma_taken) begin
          luma_beat_valid = luma_queue.size() > 0 && (!stall || $urandom_range(0, 99) >= 30);
        end
        if (!chroma_beat_valid || chroma_taken) begin
          chroma_beat_valid = chroma_queue.size() > 0 && (!stall || $urandom_range(0, 99) >= 30);
        end
        if (luma_beat_valid) luma_beat = luma_queue[0];
        if (chroma_beat_valid) chroma_beat = chroma_queue[0];
        luma_op_valid   = luma_op_queue.size() > 0;
        chroma_op_valid = chroma_op_queue.size() > 0;
        if (luma_op_valid) luma_op = luma_op_queue[0];
        if (chroma_op_valid) chroma_op = chroma_op_queue[0];
      end
    end
  end

  // Compare a lane's half of the working bank with the model after each record
  seq_t luma_seen;
  seq_t chroma_seen;
  int   luma_done = 0;
  int   chroma_done = 0;

  task automatic check_half(input logic chroma, input int index);
    int low;
    int high;
    string lane;
    lane = chroma ? "chroma" : "luma";
    low  = chroma ? NUM_CTX_LUMA : 0;
    high = chroma ? NUM_CTX : NUM_CTX_LUMA;
    for (int c = low; c < high; c++) begin
      if (int'(u_banks.work_r[c].prob) != tb_lane_prob(
              index, c
          ) || int'(u_banks.work_r[c].count) != tb_lane_count(
              index, c
          )) begin
        fail($sformatf(
             "record %0d (%s lane): context %0d is %0d/%0d, model %0d/%0d",
             index,
             lane,
             c,
             u_banks.work_r[c].prob,
             u_banks.work_r[c].count,
             tb_lane_prob(
                 index, c
             ),
             tb_lane_count(
                 index, c
             )
             ));
        break;
      end
    end
  endtask

  initial begin : bank_check
    luma_seen   = '0;
    chroma_seen = '0;
    forever begin
      @(negedge clk);
      if (!rst_n || flush) begin
        luma_seen   = '0;
        chroma_seen = '0;
      end else begin
        if (luma_count != luma_seen) begin
          check_half(1'b0, segment_base + luma_done);
          luma_done++;
          luma_checked++;
          luma_seen = luma_seen + 1'b1;
          last_progress = cycle;
        end
        if (chroma_count != chroma_seen) begin
          check_half(1'b1, segment_base + chroma_done);
          chroma_done++;
          chroma_checked++;
          chroma_seen   = chroma_seen + 1'b1;
          last_progress = cycle;
        end
      end
    end
  end

  // Lane activity by content style
  always @(posedge clk) begin
    if (rst_n && !flush && !quiet) begin
      if (u_luma_lane.state_r != 0) begin
        luma_busy[segment_style]++;
        luma_bins[segment_style] += longint'($countones(luma_update_valid));
        if (&luma_update_valid) begin
          luma_pairs[segment_style]++;
          if (luma_update[0].ctx == luma_update[1].ctx) begin
            if (u_luma_lane.in_resid) same_resid++;
            else same_head++;
          end
        end
      end
      if (u_chroma_lane.state_r != 0) begin
        chroma_busy[segment_style]++;
        chroma_bins[segment_style] += longint'($countones(chroma_update_valid));
      end
    end
  end

  // Stop a run that makes no progress
  initial begin : watchdog
    forever begin
      @(posedge clk);
      if (!quiet && cycle - last_progress > longint'(WATCHDOG)) begin
        $display(
            "FAIL tb_gve_rate_lane: watchdog, no record done for %0d cycles (%0d luma and %0d chroma beats waiting)",
            WATCHDOG, luma_queue.size(), chroma_queue.size());
        $finish;
      end
    end
  end

  // Start a segment after a reset or a flush, with the model's banks at their initial values
  task automatic restart(input logic reset);
    quiet = 1'b1;
    reset_or_flush(reset);
    luma_done = 0;
    chroma_done = 0;
    quiet = 1'b0;
    last_progress = cycle;
  endtask

  task automatic drain();
    while (luma_queue.size() > 0 || chroma_queue.size() > 0 || luma_op_queue.size() > 0 ||
           chroma_op_queue.size() > 0 || u_luma_lane.state_r != 0 || u_chroma_lane.state_r != 0) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  initial begin : sequencer
    int field[32];
    int segment;
    int segment_records;

    void'($value$plusargs("seed=%d", seed));
    record_total = tb_lane_build(seed);
    if (record_total <= 0) begin
      $display("FAIL tb_gve_rate_lane: record generator failed");
      $finish;
    end
    $display("tb_gve_rate_lane: seed %0d, %0d records", seed, record_total);

    segment = -1;
    segment_records = 0;
    for (int r = 0; r < record_total; r++) begin
      tb_lane_record(r, field);
      if (field[R_SEGMENT] != segment) begin
        if (segment >= 0) begin
          drain();
          $display("tb_gve_rate_lane: segment %0d (%s) done, %0d records, %0d errors", segment,
                   STYLE_NAME[segment_style], segment_records, errors);
        end
        segment = field[R_SEGMENT];
        segment_base = r;
        segment_style = field[R_STYLE];
        stall = field[R_STALL][0];
        segment_records = 0;
        restart(segment == 0 || segment == 4);
      end
      queue_record(r, field);
      segment_records++;

      // Keep operations within reach of the record counts
      while (r - segment_base - (luma_done < chroma_done ? luma_done : chroma_done) > 60) begin
        @(negedge clk);
      end
    end
    drain();
    $display("tb_gve_rate_lane: segment %0d (%s) done, %0d records, %0d errors", segment,
             STYLE_NAME[segment_style], segment_records, errors);

    // Figures
    for (int s = 0; s < STYLES; s++) begin
      string note;
      if (luma_busy[s] == 0) continue;
      note = (s == 4) ? " (beats stalled at random)" : "";
      $display(
          "tb_gve_rate_lane: %-6s luma lane %0d context bins in %0d busy cycles, %0.3f bins per cycle, %0d cycles with two bins; chroma lane %0.3f bins per cycle%s",
          STYLE_NAME[s], luma_bins[s], luma_busy[s], real'(luma_bins[s]) / real'(luma_busy[s]),
          luma_pairs[s], chroma_busy[s] == 0 ? 0.0 : real'(chroma_bins[s]) / real'(chroma_busy[s]),
          note);
    end
    $display(
        "tb_gve_rate_lane: %0d luma and %0d chroma records checked, %0d bank operations, same-context pairs %0d in headers and %0d in residuals",
        luma_checked, chroma_checked, ops_applied, same_head, same_resid);

    if (luma_checked != record_total || chroma_checked != record_total) begin
      fail($sformatf(
           "%0d records sent, %0d luma and %0d chroma checked",
           record_total,
           luma_checked,
           chroma_checked
           ));
    end
    if (same_head == 0 || same_resid == 0) fail("no same-context pair in a header or a residual");
    if (ops_applied == 0) fail("no bank operation applied");
    if (errors == 0) $display("PASS tb_gve_rate_lane (seed %0d, %0d cycles)", seed, cycle);
    else $display("FAIL tb_gve_rate_lane: %0d errors", errors);
    $finish;
  end

  logic unused_frozen;
  assign unused_frozen = ^{frozen, luma_whole_take, chroma_whole_take};

endmodule
