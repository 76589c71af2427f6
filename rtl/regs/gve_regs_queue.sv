// Job queue, completion FIFO and abort sequence

module gve_regs_queue
  import gve_job_pkg::*;
  import gve_regs_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_enable,
    input  logic                                 i_push,
    input  job_desc_t                            i_push_desc,
    input  logic                                 i_abort_start,
    input  abort_error_t                         i_abort_error,
    input  logic                                 i_cpl_pop,
    output job_desc_t                            o_job_table     [QUEUE_DEPTH],
    output logic              [ QUEUE_DEPTH-1:0] o_job_valid,
    output logic                                 o_start_valid,
    output gve_pkg::job_idx_t                    o_start_job,
    input  logic                                 i_start_ready,
    input  logic                                 i_done_valid,
    input  gve_pkg::job_idx_t                    i_done_job,
    input  job_status_e                          i_done_status,
    input  logic              [LENGTH_WIDTH-1:0] i_done_length,
    input  logic              [OFFSET_WIDTH-1:0] i_done_offset,
    input  logic                                 i_fetch_idle,
    input  logic                                 i_pack_idle,
    output logic                                 o_stop,
    output logic                                 o_flush,
    output logic                                 o_aborting,
    output level_t                               o_queue_level,
    output level_t                               o_in_flight,
    output level_t                               o_cpl_level,
    output cpl_record_t                          o_cpl_head,
    output logic                                 o_record_written
);

  localparam queue_ptr_t FULL_LEVEL = queue_ptr_t'(QUEUE_DEPTH);
  localparam logic [CPL_COUNT_WIDTH-1:0] CPL_FULL = CPL_COUNT_WIDTH'(CPL_DEPTH);

  job_desc_t entry_r[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] allocated_r;
  logic [QUEUE_DEPTH-1:0] allocated_nxt;
  logic [QUEUE_DEPTH-1:0] done_r;
  logic [QUEUE_DEPTH-1:0] done_nxt;
  done_entry_t done_entry_r[QUEUE_DEPTH];

  queue_ptr_t head_r;
  queue_ptr_t head_nxt;
  queue_ptr_t start_r;
  queue_ptr_t start_nxt;
  queue_ptr_t tail_r;
  queue_ptr_t tail_nxt;

  abort_state_e abort_state_r;
  abort_state_e abort_state_nxt;
  abort_error_t abort_error_r;
  abort_error_t abort_error_nxt;

  gve_pkg::job_idx_t head_index;
  gve_pkg::job_idx_t tail_index;
  queue_ptr_t level;
  queue_ptr_t in_flight;
  logic head_allocated;
  logic head_started;
  logic start_fire;
  logic done_accept;
  logic write_record;
  logic last_record;
  cpl_record_t record;
  job_status_e record_status;
  logic [CPL_COUNT_WIDTH-1:0] cpl_count;
  logic cpl_push_ready;
  logic cpl_pop_valid;

  // Occupancy
  assign head_index = head_r[JOB_INDEX_WIDTH-1:0];
  assign tail_index = tail_r[JOB_INDEX_WIDTH-1:0];
  assign level = tail_r - head_r;
  assign in_flight = start_r - head_r;
  assign head_allocated = (level != '0);
  assign head_started = (in_flight != '0);

  // Start the oldest queued job
  assign o_start_valid = i_enable && (abort_state_r == ABORT_IDLE) && (start_r != tail_r);
  assign o_start_job = start_r[JOB_INDEX_WIDTH-1:0];
  assign start_fire = o_start_valid && i_start_ready;

  // Take done reports until an abort starts
  // A report at the edge that starts an abort is dropped, so the job counts as in flight and is
  // reported by the abort.
  assign done_accept = i_done_valid && (abort_state_r == ABORT_IDLE) && !i_abort_start;

  // Choose the status of the head record
  always_comb begin
    if (abort_error_r.valid && (abort_error_r.job == head_index)) begin
      record_status = abort_error_r.code;
    end else if (done_r[head_index]) begin
      record_status = done_entry_r[head_index].status;
    end else if (head_started) begin
      record_status = JOB_ABORTED;
    end else begin
      record_status = JOB_DISCARDED;
    end
  end

  always_comb begin
    record = '0;
    record.tag = entry_r[head_index].tag;
    record.status = record_status;
    if (record_status == JOB_OK) begin
      record.length = done_entry_r[head_index].length;
      record.offset = done_entry_r[head_index].offset;
    end
  end

  // Write records in push order
  // During an abort every record waits for the flush, including those of jobs that had completed.
  assign write_record = head_allocated && cpl_push_ready && (cpl_count != CPL_FULL)
      && ((done_r[head_index] && (abort_state_r == ABORT_IDLE)) || (abort_state_r == ABORT_WRITE));
  assign last_record = write_record && (level == queue_ptr_t'(1));

  // Queue pointers and entry flags
  always_comb begin
    head_nxt = head_r;
    start_nxt = start_r;
    tail_nxt = tail_r;
    allocated_nxt = allocated_r;
    done_nxt = done_r;

    if (done_accept) begin
      done_nxt[i_done_job] = 1'b1;
    end

    if (start_fire) begin
      start_nxt = start_r + 1'b1;
    end

    if (write_record) begin
      head_nxt = head_r + 1'b1;
      allocated_nxt[head_index] = 1'b0;
      done_nxt[head_index] = 1'b0;
      if (!head_started && !start_fire) begin
        start_nxt = head_r + 1'b1;
      end
    end

    if (i_push) begin
      tail_nxt = tail_r + 1'b1;
      allocated_nxt[tail_index] = 1'b1;
      done_nxt[tail_index] = 1'b0;
    end
  end


  // Abort sequence
  always_comb begin
    abort_state_nxt = abort_state_r;
    abort_error_nxt = abort_error_r;

    case (abort_state_r)
      ABORT_IDLE: begin
        if (i_abort_start) begin
          abort_state_nxt = ABORT_DRAIN;
          abort_error_nxt = i_abort_error;
        end
      end
      ABORT_DRAIN: begin
        if (i_fetch_idle && i_pack_idle) begin
          abort_state_nxt = ABORT_FLUSH;
        end
      end
      ABORT_FLUSH: begin
        abort_state_nxt = (level == '0) ? ABORT_IDLE : ABORT_WRITE;
      end
      ABORT_WRITE: begin
        if (last_record) begin
          abort_state_nxt = ABORT_IDLE;
        end
      end
      default: abort_state_nxt = ABORT_IDLE;
    endcase

    if (abort_state_nxt == ABORT_IDLE) begin
      abort_error_nxt = '0;
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      start_r <= '0;
      tail_r <= '0;
      allocated_r <= '0;
      done_r <= '0;
      abort_state_r <= ABORT_IDLE;
      abort_error_r <= '0;
    end else begin
      head_r <= head_nxt;
      start_r <= start_nxt;
      tail_r <= tail_nxt;
      allocated_r <= allocated_nxt;
      done_r <= done_nxt;
      abort_state_r <= abort_state_nxt;
      abort_error_r <= abort_error_nxt;
    end
  end

  // Entry contents
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[tail_index] <= i_push_desc;
    end
    if (done_accept) begin
      done_entry_r[i_done_job].status <= i_done_status;
      done_entry_r[i_done_job].length <= i_done_length;
      done_entry_r[i_done_job].offset <= i_done_offset;
    end
  end

  // Completion FIFO
  gve_fifo #(
      .WIDTH($bits(cpl_record_t)),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(write_record),
      .o_push_ready(cpl_push_ready),
      .i_push_data (record),
      .o_pop_valid (cpl_pop_valid),
      .i_pop_ready (i_cpl_pop),
      .o_pop_data  (o_cpl_head),
      .o_count     (cpl_count)
  );

  // Outputs
  assign o_job_table = entry_r;
  assign o_job_valid = allocated_r;
  assign o_stop = (abort_state_r != ABORT_IDLE);
  assign o_flush = (abort_state_r == ABORT_FLUSH);
  assign o_aborting = (abort_state_r != ABORT_IDLE);
  assign o_queue_level = level_t'(level);
  assign o_in_flight = level_t'(in_flight);
  assign o_cpl_level = level_t'(cpl_count);
  assign o_record_written = write_record;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level <= FULL_LEVEL)
  else $error("gve_regs_queue: queue level above depth");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight <= level)
  else $error("gve_regs_queue: more jobs in flight than allocated");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> level < FULL_LEVEL)
  else $error("gve_regs_queue: push into a full queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !allocated_r[tail_index])
  else $error("gve_regs_queue: push onto an allocated entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_aborting)
  else $error("gve_regs_queue: push during an abort");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_record |-> allocated_r[head_index])
  else $error("gve_regs_queue: record for a free entry");

  logic [QUEUE_DEPTH-1:0] expected_allocated;
  gve_pkg::job_idx_t entry_position;
  gve_pkg::job_idx_t done_position;

  always_comb begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      entry_position = JOB_INDEX_WIDTH'(entry) - head_index;
      expected_allocated[entry] = {1'b0, entry_position} < level;
    end
    done_position = i_done_job - head_index;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) allocated_r == expected_allocated)
  else $error("gve_regs_queue: allocation flags disagree with the pointers");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_accept |-> allocated_r[i_done_job] && !done_r[i_done_job])
  else $error("gve_regs_queue: done report for a job that is not running");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_accept |-> {1'b0, done_position} < in_flight)
  else $error("gve_regs_queue: done report for a job that has not started");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_accept && (i_done_job != head_index) |-> done_r[i_done_job-1'b1])
  else $error("gve_regs_queue: done reports out of push order");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_start_valid && !i_start_ready |=> o_start_valid && $stable(
      o_start_job
  ) || !i_enable || o_aborting)
  else $error("gve_regs_queue: start request withdrawn");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |=> !o_flush)
  else $error("gve_regs_queue: flush longer than one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> $past(
      i_fetch_idle && i_pack_idle
  ))
  else $error("gve_regs_queue: flush while a unit is busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_pop |-> cpl_pop_valid)
  else $error("gve_regs_queue: completion pop while empty");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_record |-> cpl_count < CPL_FULL)
  else $error("gve_regs_queue: completion FIFO overflow");
`endif

endmodule
