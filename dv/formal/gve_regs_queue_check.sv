// Completion record checker of the job queue

module gve_regs_queue_check
  import gve_job_pkg::*;
  import gve_regs_pkg::*;
#(
    parameter int ABORT_BOUND = 2 + gve_job_pkg::QUEUE_DEPTH
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_enable,
    input logic                                 i_push,
    input job_desc_t                            i_push_desc,
    input logic                                 i_abort_start,
    input abort_error_t                         i_abort_error,
    input logic                                 i_cpl_pop,
    input logic                                 i_start_valid,
    input gve_pkg::job_idx_t                    i_start_job,
    input logic                                 i_start_ready,
    input logic                                 i_done_valid,
    input gve_pkg::job_idx_t                    i_done_job,
    input job_status_e                          i_done_status,
    input logic              [LENGTH_WIDTH-1:0] i_done_length,
    input logic              [OFFSET_WIDTH-1:0] i_done_offset,
    input logic                                 i_fetch_idle,
    input logic                                 i_pack_idle,
    input logic                                 i_flush,
    input logic                                 i_aborting,
    input level_t                               i_queue_level,
    input level_t                               i_cpl_level,
    input cpl_record_t                          i_cpl_head,
    input logic                                 i_record_written,
    input cpl_record_t                          i_record,
    // Internal state for the induction
    input queue_ptr_t                           i_head,
    input queue_ptr_t                           i_start,
    input queue_ptr_t                           i_tail,
    input logic              [ QUEUE_DEPTH-1:0] i_job_valid,
    input logic              [ QUEUE_DEPTH-1:0] i_done,
    input done_entry_t                          i_done_entry    [QUEUE_DEPTH],
    input job_desc_t                            i_job_table     [QUEUE_DEPTH],
    input abort_state_e                         i_abort_state,
    input abort_error_t                         i_error
);

  typedef logic [JOB_INDEX_WIDTH:0] pointer_t;

  localparam pointer_t QUEUE_FULL = pointer_t'(QUEUE_DEPTH);
  localparam pointer_t CPL_FULL = pointer_t'(CPL_DEPTH);

  // Stages of the tracked job
  typedef enum logic [1:0] {
    TRACK_NONE  = 2'd0,
    TRACK_QUEUE = 2'd1,
    TRACK_FIFO  = 2'd2
  } track_e;

  pointer_t tail_r;
  pointer_t head_r;
  pointer_t start_r;
  pointer_t done_r;
  pointer_t cpl_r;
  pointer_t tail_nxt;
  pointer_t head_nxt;
  pointer_t start_nxt;
  pointer_t done_nxt;
  pointer_t cpl_nxt;
  pointer_t level;
  pointer_t error_position;

  logic start_fire;
  logic [4:0] abort_cycles_r;
  logic done_accept;
  logic abort_accept;
  logic pick;
  logic arm;

  track_e track_r;
  track_e track_nxt;
  pointer_t track_ptr_r;
  job_tag_t track_tag_r;
  logic track_started_r;
  logic track_done_r;
  logic track_aborted_r;
  job_status_e track_done_status_r;
  logic [LENGTH_WIDTH-1:0] track_length_r;
  logic [OFFSET_WIDTH-1:0] track_offset_r;
  job_status_e track_abort_status_r;
  pointer_t track_ahead_r;
  pointer_t track_ahead_nxt;
  gve_pkg::job_idx_t track_index;
  logic track_record;
  logic track_pop;
  job_status_e expected_status;

  // Position of an entry behind the head
  function automatic pointer_t entry_position(int entry);
    return {1'b0, JOB_INDEX_WIDTH'(entry) - head_r[JOB_INDEX_WIDTH-1:0]};
  endfunction

  // Status that an abort gives an entry
  function automatic job_status_e entry_status(gve_pkg::job_idx_t index);
    if (i_error.valid && i_error.job == index) begin
      return i_error.code;
    end else if (i_done[index]) begin
      return i_done_entry[index].status;
    end else if (entry_position(int'(index)) < start_r - head_r) begin
      return JOB_ABORTED;
    end
    return JOB_DISCARDED;
  endfunction

  assign start_fire = i_start_valid && i_start_ready;
  assign done_accept = i_done_valid && !i_aborting && !i_abort_start;
  assign abort_accept = i_abort_start && !i_aborting;
  assign level = tail_r - head_r;
  assign error_position = {1'b0, i_abort_error.job - head_r[JOB_INDEX_WIDTH-1:0]};

  // Follow the queue pointers in push order
  always_comb begin
    tail_nxt  = tail_r + pointer_t'(i_push);
    head_nxt  = head_r + pointer_t'(i_record_written);
    start_nxt = start_r + pointer_t'(start_fire);
    done_nxt  = done_r + pointer_t'(done_accept);
    cpl_nxt   = cpl_r + pointer_t'(i_record_written) - pointer_t'(i_cpl_pop);

    // A job whose record is written before it started or completed is skipped
    if (i_record_written && start_r == head_r && !start_fire) begin
      start_nxt = head_nxt;
    end
    if (i_record_written && done_r == head_r && !done_accept) begin
      done_nxt = head_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r  <= '0;
      head_r  <= '0;
      start_r <= '0;
      done_r  <= '0;
      cpl_r   <= '0;
    end else begin
      tail_r  <= tail_nxt;
      head_r  <= head_nxt;
      start_r <= start_nxt;
      done_r  <= done_nxt;
      cpl_r   <= cpl_nxt;
    end
  end

  // Count the cycles of an abort in which both units are idle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_aborting || !i_fetch_idle || !i_pack_idle) begin
      abort_cycles_r <= '0;
    end else if (abort_cycles_r != '1) begin
      abort_cycles_r <= abort_cycles_r + 1'b1;
    end
  end

  // Choose the tracked push
  // The solver picks any push. In simulation a local LFSR picks about one push in four.
`ifdef FORMAL
  (* anyseq *) logic pick_free;
  assign pick = pick_free;
`else
  logic [15:0] lfsr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= 16'h1d0b;
    end else begin
      lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
    end
  end

  assign pick = (lfsr_r[1:0] == 2'd0);
`endif

  assign arm = pick && i_push && (track_r == TRACK_NONE);
  assign track_index = track_ptr_r[JOB_INDEX_WIDTH-1:0];
  assign track_record = (track_r == TRACK_QUEUE) && i_record_written && (head_r == track_ptr_r);
  assign track_pop = (track_r == TRACK_FIFO) && i_cpl_pop && (track_ahead_r == '0);
  assign expected_status = track_aborted_r ? track_abort_status_r : track_done_status_r;

  // Follow the tracked job to its record
  always_comb begin
    track_nxt = track_r;
    track_ahead_nxt = track_ahead_r;
    if (track_record) begin
      track_nxt = TRACK_FIFO;
      track_ahead_nxt = cpl_r - pointer_t'(i_cpl_pop);
    end else if (track_pop) begin
      track_nxt = TRACK_NONE;
    end else if ((track_r == TRACK_FIFO) && i_cpl_pop) begin
      track_ahead_nxt = track_ahead_r - 1'b1;
    end
    if (arm) begin
      track_nxt = TRACK_QUEUE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= TRACK_NONE;
      track_ahead_r <= '0;
    end else begin
      track_r <= track_nxt;
      track_ahead_r <= track_ahead_nxt;
    end
  end

  // Note what the tracked job met before its record
  always_ff @(posedge i_clk) begin
    if (arm) begin
      track_ptr_r <= tail_r;
      track_tag_r <= i_push_desc.tag;
      track_started_r <= 1'b0;
      track_done_r <= 1'b0;
      track_aborted_r <= abort_accept;
      track_abort_status_r <= JOB_DISCARDED;
    end else if (track_r == TRACK_QUEUE && !track_aborted_r) begin
      if (start_fire && i_start_job == track_index) begin
        track_started_r <= 1'b1;
      end
      if (done_accept && i_done_job == track_index) begin
        track_done_r <= 1'b1;
        track_done_status_r <= i_done_status;
        track_length_r <= i_done_length;
        track_offset_r <= i_done_offset;
      end
      // An abort at the edge that writes the record comes too late to change it
      if (abort_accept && !track_record) begin
        track_aborted_r <= 1'b1;
        if (i_abort_error.valid && i_abort_error.job == track_index) begin
          track_abort_status_r <= i_abort_error.code;
        end else if (track_done_r) begin
          track_abort_status_r <= track_done_status_r;
        end else if (track_started_r || (start_fire && i_start_job == track_index)) begin
          track_abort_status_r <= JOB_ABORTED;
        end else begin
          track_abort_status_r <= JOB_DISCARDED;
        end
      end
    end
  end

  // Proof form: assumptions on the inputs and one-expression checks
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      // Push checks: no push to a full queue or during an abort
      assume (!i_push || (level < QUEUE_FULL && !i_aborting));
      // Abort: one abort at a time, and an error names an allocated job
      assume (!i_abort_start || !i_aborting);
      assume (!(i_abort_start && i_abort_error.valid) || error_position < level);
      assume (!i_abort_error.valid || i_abort_error.code inside {JOB_READ_ERROR, JOB_WRITE_ERROR,
                                                                 JOB_MALFORMED});
      // Queue and job states: jobs complete in push order after they start
      assume (!done_accept || (i_done_job == done_r[JOB_INDEX_WIDTH-1:0] && done_r != start_r));
      // Completion records: a pop only while the FIFO holds a record
      assume (!i_cpl_pop || cpl_r != '0);

`ifdef FORMAL_ANSWERING
      // A host that pops every record at once
      assume (cpl_r == '0 || i_cpl_pop);
      assert (cpl_r <= pointer_t'(1));
      assert (i_abort_state != ABORT_DRAIN || abort_cycles_r == '0);
      assert (i_abort_state != ABORT_FLUSH || abort_cycles_r <= 5'd1);
      assert (i_abort_state != ABORT_WRITE || 5'(level) + abort_cycles_r <= 5'(ABORT_BOUND));
      assert (abort_cycles_r < 5'(ABORT_BOUND) || !i_aborting);
`endif

      // Relate the RTL's queue state to the pointers
      assert (i_head == head_r && i_start == start_r && i_tail == tail_r);
      assert (level <= QUEUE_FULL);
      assert (start_r - head_r <= level);
      assert (done_r - head_r <= start_r - head_r);
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        assert (i_job_valid[entry] == (entry_position(entry) < level));
        assert (i_done[entry] == (entry_position(entry) < done_r - head_r));
      end
      assert (i_abort_state != ABORT_IDLE || !i_error.valid);
      assert (i_abort_state != ABORT_WRITE || level != '0);
      if (track_r == TRACK_QUEUE) begin
        assert (track_ptr_r - head_r < level);
        assert (i_job_table[track_index].tag == track_tag_r);
        assert (track_done_r == i_done[track_index]);
        assert (!track_done_r || i_done_entry[track_index].status == track_done_status_r);
        assert (track_started_r == (track_ptr_r - head_r < start_r - head_r));
        assert (track_aborted_r == (i_abort_state != ABORT_IDLE));
        assert (!track_aborted_r || track_abort_status_r == entry_status(track_index));
      end

      assert (i_queue_level == level_t'(level));
      assert (i_cpl_level == level_t'(cpl_r));
      assert (cpl_r <= CPL_FULL);
      assert (!i_record_written || level != '0);
      assert (!i_start_valid || (i_start_job == start_r[JOB_INDEX_WIDTH-1:0] && start_r != tail_r));
      assert (!track_record || track_aborted_r || track_done_r);
      assert (!track_record || i_record.tag == track_tag_r);
      assert (!track_record || i_record.status == expected_status);
    end
  end
`elsif SYNTHESIS
`else
  // Input rules, which the proof assumes
  a_push_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> level < QUEUE_FULL && !i_aborting)
  else $error("gve_regs_queue_check: push to a full queue or during an abort");

  a_error_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort_start && i_abort_error.valid |-> error_position < level)
  else $error("gve_regs_queue_check: error for a job that is not allocated");

  a_done_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_accept |-> i_done_job == done_r[JOB_INDEX_WIDTH-1:0] && done_r != start_r)
  else $error("gve_regs_queue_check: done report out of order or before the start");

  a_pop_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_pop |-> cpl_r != '0)
  else $error("gve_regs_queue_check: completion pop while empty");

  // Records and levels
  a_queue_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_level == level_t'(level))
  else
    $error(
        "gve_regs_queue_check: queue level %0d, %0d pushes without a record", i_queue_level, level
    );

  a_cpl_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cpl_level == level_t'(cpl_r) && cpl_r <= CPL_FULL)
  else $error("gve_regs_queue_check: completion level %0d, %0d records held", i_cpl_level, cpl_r);

  a_record_for_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_written |-> level != '0)
  else $error("gve_regs_queue_check: record without a push");

  a_start_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> i_start_job == start_r[JOB_INDEX_WIDTH-1:0] && start_r != tail_r)
  else $error("gve_regs_queue_check: job started out of push order");

  a_record_when_ended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_record |-> track_aborted_r || track_done_r)
  else $error("gve_regs_queue_check: record written before the job ended");

  a_record_entered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_record |-> i_record.tag == track_tag_r && i_record.status == expected_status)
  else
    $error(
        "gve_regs_queue_check: record written with tag %0d status %0d, expected tag %0d status %0d",
        i_record.tag,
        i_record.status,
        track_tag_r,
        expected_status
    );

  a_record_contents :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_pop |-> i_cpl_head.tag == track_tag_r && i_cpl_head.status == expected_status)
  else
    $error(
        "gve_regs_queue_check: record tag %0d status %0d, expected tag %0d status %0d",
        i_cpl_head.tag,
        i_cpl_head.status,
        track_tag_r,
        expected_status
    );

  a_record_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_pop && expected_status == JOB_OK |->
      i_cpl_head.length == track_length_r && i_cpl_head.offset == track_offset_r)
  else $error("gve_regs_queue_check: length or offset of a completed job changed");

  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_r == TRACK_FIFO |-> track_ahead_r < cpl_r)
  else $error("gve_regs_queue_check: tracked record lost from the completion FIFO");
`endif

endmodule
