// Register unit testbench

module tb_gve_regs #(
    parameter int SEED = 1,
    parameter int WATCHDOG = 400000
);

  import gve_job_pkg::*;

  localparam int STAGING_REGS = 16;
  localparam logic [3:0] ALL_STROBES = 4'hF;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  typedef enum int {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS,
    PHASE_READY
  } apb_phase_e;

  // Abort sequence of the microarchitecture specification
  typedef enum int {
    MODEL_IDLE,
    MODEL_DRAIN,
    MODEL_FLUSH,
    MODEL_WRITE
  } model_abort_e;

  typedef struct {
    job_desc_t   desc;
    int          serial;
    int          entry;
    logic        started;
    logic        reported;
    job_status_e status;
    int unsigned length;
    int unsigned offset;
  } model_job_t;

  typedef struct {
    job_tag_t    tag;
    job_status_e status;
    int unsigned length;
    int unsigned offset;
  } record_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Design ports
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_WIDTH-1:0] paddr;
  logic [REG_WIDTH-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [REG_WIDTH-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq_done;
  logic irq_error;
  job_desc_t job_table[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] job_valid;
  logic start_valid;
  gve_pkg::job_idx_t start_job;
  logic start_ready;
  logic done_valid;
  gve_pkg::job_idx_t done_job;
  job_status_e done_status;
  logic [LENGTH_WIDTH-1:0] done_length;
  logic [OFFSET_WIDTH-1:0] done_offset;
  logic [ADDR_WIDTH-1:0] ring_base;
  logic [ADDR_WIDTH-1:0] ring_size;
  logic [ADDR_WIDTH-1:0] ring_rdptr;
  logic ring_restart;
  logic [ADDR_WIDTH-1:0] ring_wrptr;
  logic err_read_valid;
  gve_pkg::job_idx_t err_read_job;
  logic [AXI_RESP_WIDTH-1:0] err_read_resp;
  logic [ADDR_WIDTH-1:0] err_read_addr;
  logic err_write_valid;
  gve_pkg::job_idx_t err_write_job;
  logic [AXI_RESP_WIDTH-1:0] err_write_resp;
  logic [ADDR_WIDTH-1:0] err_write_addr;
  logic err_stream_valid;
  gve_pkg::job_idx_t err_stream_job;
  cand_cause_e err_stream_cause;
  logic stop;
  logic fetch_idle;
  logic pack_idle;
  logic flush;

  gve_regs u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_apb_psel        (psel),
      .i_apb_penable     (penable),
      .i_apb_pwrite      (pwrite),
      .i_apb_paddr       (paddr),
      .i_apb_pwdata      (pwdata),
      .i_apb_pstrb       (pstrb),
      .i_apb_pprot       (pprot),
      .o_apb_prdata      (prdata),
      .o_apb_pready      (pready),
      .o_apb_pslverr     (pslverr),
      .o_irq_done        (irq_done),
      .o_irq_error       (irq_error),
      .o_job_table       (job_table),
      .o_job_valid       (job_valid),
      .o_start_valid     (start_valid),
      .o_start_job       (start_job),
      .i_start_ready     (start_ready),
      .i_done_valid      (done_valid),
      .i_done_job        (done_job),
      .i_done_status     (done_status),
      .i_done_length     (done_length),
      .i_done_offset     (done_offset),
      .o_ring_base       (ring_base),
      .o_ring_size       (ring_size),
      .o_ring_rdptr      (ring_rdptr),
      .o_ring_restart    (ring_restart),
      .i_ring_wrptr      (ring_wrptr),
      .i_err_read_valid  (err_read_valid),
      .i_err_read_job    (err_read_job),
      .i_err_read_resp   (err_read_resp),
      .i_err_read_addr   (err_read_addr),
      .i_err_write_valid (err_write_valid),
      .i_err_write_job   (err_write_job),
      .i_err_write_resp  (err_write_resp),
      .i_err_write_addr  (err_write_addr),
      .i_err_stream_valid(err_stream_valid),
      .i_err_stream_job  (err_stream_job),
      .i_err_stream_cause(err_stream_cause),
      .o_stop            (stop),
      .i_fetch_idle      (fetch_idle),
      .i_pack_idle       (pack_idle),
      .o_flush           (flush)
  );

  // Register map model
  logic model_enable;
  logic [1:0] model_int_status;
  logic [1:0] model_int_enable;
  logic [ERR_STATUS_WIDTH-1:0] model_err_status;
  push_check_t model_err_push;
  logic [REG_WIDTH-1:0] model_err_job;
  logic [REG_WIDTH-1:0] model_err_addr;
  logic [REG_WIDTH-1:0] model_ring_base;
  logic [REG_WIDTH-1:0] model_ring_size;
  logic [REG_WIDTH-1:0] model_ring_rptr;
  logic [REG_WIDTH-1:0] model_staging[STAGING_REGS];
  model_abort_e model_abort;
  logic model_ring_restart;
  logic ring_written;
  logic host_abort;
  int model_error_serial;
  job_status_e model_error_code;
  int next_serial = 0;
  model_job_t jobs[$];
  record_t cpl[$];

  // Testbench state
  logic trace = 1'b0;
  int errors = 0;
  longint unsigned cycle = 0;
  logic in_reset = 1'b1;
  logic entry_pending = 1'b0;
  int start_ready_percent = 0;
  int fetch_idle_delay = 0;
  int pack_idle_delay = 0;
  logic stop_seen = 1'b0;

  // APB driver state
  apb_phase_e phase = PHASE_IDLE;
  logic [REG_WIDTH-1:0] expect_rdata;
  logic expect_err;
  logic [REG_WIDTH-1:0] last_rdata;
  logic last_err;
  int accesses = 0;
  int error_responses = 0;

  // Inputs for the next cycle, set by the script
  logic next_done_valid = 1'b0;
  logic done_at_access = 1'b0;
  int next_done_entry = 0;
  job_status_e next_done_status = JOB_OK;
  int unsigned next_done_length = 0;
  int unsigned next_done_offset = 0;
  logic next_err_read = 1'b0;
  logic next_err_write = 1'b0;
  logic next_err_stream = 1'b0;
  int next_err_entry[3];
  logic [1:0] next_err_resp[2];
  logic [REG_WIDTH-1:0] next_err_addr[2];
  cand_cause_e next_err_cause = CAUSE_NONE;

  localparam reg_offset_t UNMAPPED_OFFSETS[9] = '{
      12'h028,
      12'h03C,
      12'h050,
      12'h05C,
      12'h06C,
      12'h07C,
      12'h0C4,
      12'h100,
      12'hFFC
  };

  // Coverage of the cases exercised
  int pushes_accepted = 0;
  int pushes_refused = 0;
  int push_check_hits[PUSH_CHECK_WIDTH];
  int records_checked = 0;
  int starts = 0;
  int aborts = 0;
  int reports_taken = 0;
  int reports_dropped = 0;
  int records_not_ok = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    in_reset <= !rst_n;
  end

  initial begin : watchdog
    wait (cycle > longint'(WATCHDOG));
    $display("FAIL tb_gve_regs: watchdog, still running after %0d cycles", WATCHDOG);
    $finish;
  end

  // Model: reads and writes

  function automatic int staging_index(input reg_offset_t offset);
    return (int'(offset) - int'(REG_JOB_SRC_Y_BASE)) / 4;
  endfunction

  function automatic logic [REG_WIDTH-1:0] staging_mask(input reg_offset_t offset);
    case (offset)
      REG_JOB_SRC_Y_STRIDE, REG_JOB_SRC_CB_STRIDE, REG_JOB_SRC_CR_STRIDE, REG_JOB_REC_Y_STRIDE,
          REG_JOB_REC_CB_STRIDE, REG_JOB_REC_CR_STRIDE, REG_JOB_FRAME:
      return 32'h0000_FFFF;
      REG_JOB_PICTURE: return 32'h0FFF_0FFF;
      REG_JOB_CODING: return 32'h00FF_3F03;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic int in_flight();
    int count;
    count = 0;
    foreach (jobs[i]) if (jobs[i].started) count++;
    return count;
  endfunction

  function automatic logic aborting();
    return model_abort != MODEL_IDLE;
  endfunction

  function automatic logic busy();
    return jobs.size() != 0 || aborting();
  endfunction

  // Index of the oldest job that has not started, or -1
  function automatic int oldest_queued();
    foreach (jobs[i]) if (!jobs[i].started) return i;
    return -1;
  endfunction

  function automatic logic expected_start_valid();
    return model_enable && !aborting() && oldest_queued() >= 0;
  endfunction

  function automatic logic [REG_WIDTH-1:0] model_status();
    logic [REG_WIDTH-1:0] value;
    value = '0;
    value[STATUS_BUSY_BIT] = busy();
    value[STATUS_ABORTING_BIT] = aborting();
    value[STATUS_QUEUE_FULL_BIT] = jobs.size() == QUEUE_DEPTH;
    value[STATUS_CPL_VALID_BIT] = cpl.size() != 0;
    value[STATUS_QUEUE_LEVEL_LSB+:4] = 4'(jobs.size());
    value[STATUS_IN_FLIGHT_LSB+:4] = 4'(in_flight());
    value[STATUS_CPL_LEVEL_LSB+:4] = 4'(cpl.size());
    return value;
  endfunction

  function automatic logic mapped(input reg_offset_t offset);
    case (offset)
      REG_ID, REG_VERSION, REG_CTRL, REG_STATUS, REG_INT_STATUS, REG_INT_ENABLE, REG_ERR_STATUS,
          REG_ERR_PUSH, REG_ERR_JOB, REG_ERR_ADDR, REG_RING_BASE, REG_RING_SIZE, REG_RING_WPTR,
          REG_RING_RPTR, REG_CPL_INFO, REG_CPL_LENGTH, REG_CPL_OFFSET, REG_JOB_PUSH:
      return 1'b1;
      default: return offset >= REG_JOB_SRC_Y_BASE && offset <= REG_JOB_FRAME;
    endcase
  endfunction

  // Read data as held in the cycle before the access edge
  function automatic logic [REG_WIDTH-1:0] model_read(input reg_offset_t offset);
    case (offset)
      REG_ID: return ID_VALUE;
      REG_VERSION: return VERSION_VALUE;
      REG_CTRL: return {31'd0, model_enable};
      REG_STATUS: return model_status();
      REG_INT_STATUS: return {30'd0, model_int_status};
      REG_INT_ENABLE: return {30'd0, model_int_enable};
      REG_ERR_STATUS: return 32'(model_err_status);
      REG_ERR_PUSH: return 32'(model_err_push);
      REG_ERR_JOB: return model_err_job;
      REG_ERR_ADDR: return model_err_addr;
      REG_RING_BASE: return model_ring_base;
      REG_RING_SIZE: return model_ring_size;
      REG_RING_WPTR: return ring_wrptr & ~32'h7;
      REG_RING_RPTR: return model_ring_rptr;
      REG_CPL_INFO: begin
        if (cpl.size() == 0) return '0;
        return {1'b1, 20'd0, 3'(cpl[0].status), cpl[0].tag};
      end
      REG_CPL_LENGTH: return (cpl.size() == 0) ? '0 : cpl[0].length;
      REG_CPL_OFFSET: return (cpl.size() == 0) ? '0 : cpl[0].offset;
      REG_JOB_PUSH: return '0;
      default: begin
        if (offset >= REG_JOB_SRC_Y_BASE && offset <= REG_JOB_FRAME) begin
          return model_staging[staging_index(offset)];
        end
        return '0;
      end
    endcase
  endfunction

  function automatic logic [REG_WIDTH-1:0] staged(input reg_offset_t offset);
    return model_staging[staging_index(offset)];
  endfunction

  // Failed push checks of the staged job, from the interface specification
  function automatic push_check_t push_checks();
    push_check_t checks;
    int width;
    int height;
    int first;
    int count;
    int qp;
    int frame_type;
    int tag;
    checks = '0;
    width = int'(staged(REG_JOB_PICTURE) & 32'hFFF);
    height = int'((staged(REG_JOB_PICTURE) >> 16) & 32'hFFF);
    first = int'(staged(REG_JOB_SLICE) & 32'hFFFF);
    count = int'(staged(REG_JOB_SLICE) >> 16);
    frame_type = int'(staged(REG_JOB_CODING) & 32'h3);
    qp = int'((staged(REG_JOB_CODING) >> 8) & 32'h3F);
    tag = int'((staged(REG_JOB_CODING) >> 16) & 32'hFF);
    checks[CHECK_WIDTH_BIT] = width % 8 != 0 || width < 8 || width > 1920;
    checks[CHECK_HEIGHT_BIT] = height % 8 != 0 || height < 8 || height > 1080;
    checks[CHECK_COUNT_BIT] = count == 0;
    checks[CHECK_RANGE_BIT] = first + count > ((width + 31) / 32) * ((height + 31) / 32);
    checks[CHECK_QP_BIT] = qp > 51;
    checks[CHECK_FRAME_TYPE_BIT] = frame_type >= 2;
    for (int i = 0; i < 6; i++) begin
      logic [REG_WIDTH-1:0] value;
      value = model_staging[i];
      if (value[2:0] != 3'd0) checks[CHECK_SRC_ALIGN_BIT] = 1'b1;
      value = model_staging[6+i];
      if (value[2:0] != 3'd0) checks[CHECK_REC_ALIGN_BIT] = 1'b1;
    end
    for (int plane = 0; plane < 3; plane++) begin
      int need;
      need = (plane == 0) ? width : width / 2;
      if (int'(model_staging[2*plane+1]) < need || int'(model_staging[6+2*plane+1]) < need) begin
        checks[CHECK_STRIDE_BIT] = 1'b1;
      end
    end
    foreach (jobs[i]) if (int'(jobs[i].desc.tag) == tag) checks[CHECK_TAG_BIT] = 1'b1;
    checks[CHECK_RING_BIT] = model_ring_size == '0;
    return checks;
  endfunction

  function automatic job_desc_t staged_desc();
    job_desc_t desc;
    desc.src_y_base = word_addr_t'(staged(REG_JOB_SRC_Y_BASE) >> 3);
    desc.src_y_stride = word_stride_t'(staged(REG_JOB_SRC_Y_STRIDE) >> 3);
    desc.src_cb_base = word_addr_t'(staged(REG_JOB_SRC_CB_BASE) >> 3);
    desc.src_cb_stride = word_stride_t'(staged(REG_JOB_SRC_CB_STRIDE) >> 3);
    desc.src_cr_base = word_addr_t'(staged(REG_JOB_SRC_CR_BASE) >> 3);
    desc.src_cr_stride = word_stride_t'(staged(REG_JOB_SRC_CR_STRIDE) >> 3);
    desc.rec_y_base = word_addr_t'(staged(REG_JOB_REC_Y_BASE) >> 3);
    desc.rec_y_stride = word_stride_t'(staged(REG_JOB_REC_Y_STRIDE) >> 3);
    desc.rec_cb_base = word_addr_t'(staged(REG_JOB_REC_CB_BASE) >> 3);
    desc.rec_cb_stride = word_stride_t'(staged(REG_JOB_REC_CB_STRIDE) >> 3);
    desc.rec_cr_base = word_addr_t'(staged(REG_JOB_REC_CR_BASE) >> 3);
    desc.rec_cr_stride = word_stride_t'(staged(REG_JOB_REC_CR_STRIDE) >> 3);
    desc.width = PICTURE_WIDTH'(staged(REG_JOB_PICTURE));
    desc.height = PICTURE_WIDTH'(staged(REG_JOB_PICTURE) >> 16);
    desc.first_ctu = ctu_addr_t'(staged(REG_JOB_SLICE));
    desc.ctu_count = CTU_COUNT_WIDTH'(staged(REG_JOB_SLICE) >> 16);
    desc.frame_type = frame_type_e'(staged(REG_JOB_CODING));
    desc.qp = QP_WIDTH'(staged(REG_JOB_CODING) >> 8);
    desc.tag = job_tag_t'(staged(REG_JOB_CODING) >> 16);
    desc.frame_number = FRAME_NUMBER_WIDTH'(staged(REG_JOB_FRAME));
    return desc;
  endfunction

  // A push at its access edge; returns 1 when refused
  function automatic logic model_push();
    push_check_t checks;
    logic full;
    model_job_t job;
    checks = push_checks();
    full   = jobs.size() == QUEUE_DEPTH;
    if (full || aborting() || checks != '0) begin
      if (full) model_err_status[ERR_PUSH_FULL_BIT] = 1'b1;
      if (aborting()) model_err_status[ERR_PUSH_ABORT_BIT] = 1'b1;
      if (checks != '0) begin
        model_err_status[ERR_PUSH_INVALID_BIT] = 1'b1;
        model_err_push = checks;
        for (int i = 0; i < PUSH_CHECK_WIDTH; i++) if (checks[i]) push_check_hits[i]++;
      end
      model_int_status[INT_ERROR_BIT] = 1'b1;
      pushes_refused++;
      return 1'b1;
    end
    job.desc = staged_desc();
    job.serial = next_serial++;
    job.entry = -1;
    job.started = 1'b0;
    job.reported = 1'b0;
    job.status = JOB_OK;
    job.length = 0;
    job.offset = 0;
    jobs.push_back(job);
    entry_pending = 1'b1;
    if (trace) $display("trace cycle %0d: push of tag %0d", cycle, job.desc.tag);
    pushes_accepted++;
    return 1'b0;
  endfunction

  // Status of the oldest job's record, written at this edge
  function automatic job_status_e record_status();
    if (model_abort == MODEL_WRITE) begin
      if (jobs[0].serial == model_error_serial) return model_error_code;
      if (jobs[0].reported) return jobs[0].status;
      return jobs[0].started ? JOB_ABORTED : JOB_DISCARDED;
    end
    return jobs[0].status;
  endfunction

  // Whether this edge writes the oldest job's record, from the state held in the cycle
  function automatic logic record_due();
    if (jobs.size() == 0 || cpl.size() >= CPL_DEPTH) return 1'b0;
    return (model_abort == MODEL_IDLE && jobs[0].reported) || model_abort == MODEL_WRITE;
  endfunction

  function automatic void write_record();
    record_t record;
    record.tag = jobs[0].desc.tag;
    record.status = record_status();
    record.length = (record.status == JOB_OK) ? jobs[0].length : 0;
    record.offset = (record.status == JOB_OK) ? jobs[0].offset : 0;
    if (record.status != JOB_OK) records_not_ok++;
    cpl.push_back(record);
    if (trace)
      $display("trace cycle %0d: record of tag %0d, %s", cycle, record.tag, record.status.name());
    void'(jobs.pop_front());
    model_int_status[INT_DONE_BIT] = 1'b1;
  endfunction

  // A write at its access edge; returns 1 when PSLVERR is expected
  function automatic logic model_write(input reg_offset_t offset, input logic [REG_WIDTH-1:0] data,
                                       input logic [3:0] strobes);
    if (!mapped(offset)) return 1'b1;
    if (strobes != ALL_STROBES) return 1'b1;
    case (offset)
      REG_CTRL: begin
        model_enable = data[CTRL_ENABLE_BIT];
        if (data[CTRL_ABORT_BIT]) host_abort = 1'b1;
      end
      REG_INT_STATUS: model_int_status = model_int_status & ~data[1:0];
      REG_INT_ENABLE: model_int_enable = data[1:0];
      REG_ERR_STATUS: model_err_status = model_err_status & ~data[ERR_STATUS_WIDTH-1:0];
      REG_RING_BASE, REG_RING_SIZE: begin
        if (busy()) return 1'b1;
        ring_written = 1'b1;
        if (offset == REG_RING_BASE) model_ring_base = data & 32'hFFFF_F000;
        else model_ring_size = data & 32'hFFFF_F000;
        model_ring_rptr = '0;
      end
      REG_RING_RPTR: begin
        if ((data & ~32'h7) < model_ring_size) model_ring_rptr = data & ~32'h7;
      end
      REG_JOB_PUSH:   return model_push();
      default: begin
        if (offset >= REG_JOB_SRC_Y_BASE && offset <= REG_JOB_FRAME) begin
          model_staging[staging_index(offset)] = data & staging_mask(offset);
        end
      end
    endcase
    return 1'b0;
  endfunction

  function automatic void model_reset();
    model_enable = 1'b0;
    model_int_status = '0;
    model_int_enable = '0;
    model_err_status = '0;
    model_err_push = '0;
    model_err_job = '0;
    model_err_addr = '0;
    model_ring_base = '0;
    model_ring_size = '0;
    model_ring_rptr = '0;
    for (int i = 0; i < STAGING_REGS; i++) model_staging[i] = '0;
    model_abort = MODEL_IDLE;
    model_ring_restart = 1'b0;
    model_error_serial = -1;
    model_error_code = JOB_OK;
    jobs.delete();
    cpl.delete();
    entry_pending = 1'b0;
    stop_seen = 1'b0;
  endfunction

  function automatic int job_of_entry(input int entry);
    foreach (jobs[i]) if (jobs[i].entry == entry) return i;
    return -1;
  endfunction

  // Errors sampled at one edge, chosen in the order write, read, stream; returns 1 when they
  // start an abort
  function automatic logic model_errors(input logic read, input logic write, input logic stream);
    int entry;
    job_status_e code;
    logic [1:0] resp;
    logic [REG_WIDTH-1:0] address;
    cand_cause_e cause;
    if (read) model_err_status[ERR_AXI_READ_BIT] = 1'b1;
    if (write) model_err_status[ERR_AXI_WRITE_BIT] = 1'b1;
    if (stream) model_err_status[ERR_CAND_MALFORMED_BIT] = 1'b1;
    if (!(read || write || stream)) return 1'b0;
    model_int_status[INT_ERROR_BIT] = 1'b1;
    if (aborting()) return 1'b0;
    if (write) begin
      entry = next_err_entry[1];
      code = JOB_WRITE_ERROR;
      resp = next_err_resp[1];
      address = next_err_addr[1];
      cause = CAUSE_NONE;
    end else if (read) begin
      entry = next_err_entry[0];
      code = JOB_READ_ERROR;
      resp = next_err_resp[0];
      address = next_err_addr[0];
      cause = CAUSE_NONE;
    end else begin
      entry = next_err_entry[2];
      code = JOB_MALFORMED;
      resp = 2'd0;
      address = '0;
      cause = next_err_cause;
    end
    model_err_job = '0;
    if (job_of_entry(entry) >= 0)
      model_err_job[ERR_JOB_TAG_LSB+:8] = jobs[job_of_entry(entry)].desc.tag;
    model_err_job[ERR_JOB_CODE_LSB+:3] = 3'(code);
    model_err_job[ERR_JOB_RESP_LSB+:2] = resp;
    model_err_job[ERR_JOB_CAUSE_LSB+:3] = 3'(cause);
    model_err_addr = address;
    model_error_serial = (job_of_entry(entry) >= 0) ? jobs[job_of_entry(entry)].serial : -1;
    model_error_code = code;
    return 1'b1;
  endfunction

  // One clock cycle: drive at the falling edge, check the cycle, then apply
  // the events of the next rising edge to the model
  logic next_rst_n = 1'b0;
  int release_countdown = 0;
  logic apb_pending = 1'b0;
  logic apb_done = 1'b0;
  logic req_write;
  reg_offset_t req_offset;
  logic [REG_WIDTH-1:0] req_data;
  logic [3:0] req_strobes;
  logic err_at_access = 1'b0;
  logic [REG_WIDTH-1:0] drive_addr;
  logic drive_write;
  logic [REG_WIDTH-1:0] drive_data;
  logic [3:0] drive_strobes;

  event cycle_done;

  initial begin : engine
    logic start_now;
    logic drive_errors;
    logic drive_done;
    logic error_abort;
    logic abort_start;
    logic record_now;
    logic last_record;
    logic both_idle;
    int start_index;
    int done_index;
    reg_offset_t offset;
    forever begin
      @(negedge clk);
      if (release_countdown > 0) begin
        release_countdown--;
        if (release_countdown == 0) next_rst_n = 1'b1;
      end
      rst_n = next_rst_n;

      // APB phase of this cycle
      if (phase == PHASE_IDLE && apb_pending) phase = PHASE_SETUP;
      case (phase)
        PHASE_SETUP: begin
          apb_pending = 1'b0;
          drive_write = req_write;
          drive_addr = REG_WIDTH'(req_offset) | REG_WIDTH'($urandom_range(0, 3));
          drive_data = req_data;
          drive_strobes = req_write ? req_strobes : 4'h0;
          psel = 1'b1;
          penable = 1'b0;
          pwrite = drive_write;
          paddr = APB_ADDR_WIDTH'(drive_addr);
          pwdata = drive_data;
          pstrb = drive_strobes;
          pprot = 3'($urandom);
        end
        PHASE_ACCESS: penable = 1'b1;
        PHASE_READY:  ;
        default: begin
          psel = 1'b0;
          penable = 1'b0;
          pwrite = 1'($urandom);
          paddr = APB_ADDR_WIDTH'($urandom);
          pwdata = $urandom;
          pstrb = 4'($urandom);
          pprot = 3'($urandom);
        end
      endcase

      // Other inputs; errors and reports meant for an access edge wait for its cycle
      drive_errors = !err_at_access || phase == PHASE_ACCESS;
      drive_done = !done_at_access || phase == PHASE_ACCESS;
      start_ready = ($urandom_range(0, 99) < start_ready_percent);
      done_valid = drive_done && next_done_valid;
      done_job = gve_pkg::job_idx_t'(next_done_entry);
      done_status = next_done_status;
      done_length = next_done_length;
      done_offset = next_done_offset;
      err_read_valid = drive_errors && next_err_read;
      err_write_valid = drive_errors && next_err_write;
      err_stream_valid = drive_errors && next_err_stream;
      err_read_job = gve_pkg::job_idx_t'(next_err_entry[0]);
      err_write_job = gve_pkg::job_idx_t'(next_err_entry[1]);
      err_stream_job = gve_pkg::job_idx_t'(next_err_entry[2]);
      err_read_resp = next_err_resp[0];
      err_write_resp = next_err_resp[1];
      err_read_addr = next_err_addr[0];
      err_write_addr = next_err_addr[1];
      err_stream_cause = next_err_cause;
      if (drive_done) begin
        next_done_valid = 1'b0;
        done_at_access  = 1'b0;
      end
      if (drive_errors) begin
        next_err_read   = 1'b0;
        next_err_write  = 1'b0;
        next_err_stream = 1'b0;
        err_at_access   = 1'b0;
      end

      // Units report idle after the stop, each after its own delay
      if (stop_seen && fetch_idle_delay > 0) fetch_idle_delay--;
      if (stop_seen && pack_idle_delay > 0) pack_idle_delay--;
      fetch_idle = stop_seen ? (fetch_idle_delay == 0) : (in_flight() == 0);
      pack_idle  = stop_seen ? (pack_idle_delay == 0) : (in_flight() == 0);
      #1;

      // Check the outputs of this cycle against the model
      if (in_reset) begin
        if (pready) fail("o_apb_pready high in a reset cycle");
        if (irq_done || irq_error) fail("an interrupt output high in a reset cycle");
        if (start_valid) fail("o_start_valid high in a reset cycle");
        if (stop || flush) fail("o_stop or o_flush high in a reset cycle");
        if (ring_restart) fail("o_ring_restart high in a reset cycle");
        if (job_valid != '0) fail("o_job_valid not zero in a reset cycle");
      end else begin
        if (phase != PHASE_READY && pready) begin
          fail($sformatf(
               "o_apb_pready high outside the cycle after an access edge (%s)", phase.name()));
        end
        if (!pready && pslverr) fail("o_apb_pslverr high without o_apb_pready");
        check_outputs();
      end
      if (stop) stop_seen = 1'b1;

      // Start handshake, checked against the state of this cycle
      start_now   = rst_n && !in_reset && start_valid && start_ready;
      start_index = oldest_queued();
      if (start_now) begin
        if (!model_enable) fail("a job started while CTRL.ENABLE is 0");
        if (start_index < 0) fail($sformatf("start of entry %0d with no queued job", start_job));
      end

      // Events of the next rising edge, all decided from the state held in this cycle
      ring_written = 1'b0;
      host_abort   = 1'b0;
      if (!rst_n) begin
        model_reset();
      end else begin
        record_now = record_due();
        both_idle = fetch_idle && pack_idle;
        offset = reg_offset_t'(drive_addr) & ~reg_offset_t'(3);
        case (phase)
          PHASE_ACCESS: begin
            accesses++;
            if (drive_write) begin
              expect_rdata = '0;
              expect_err   = model_write(offset, drive_data, drive_strobes);
            end else begin
              expect_rdata = model_read(offset);
              expect_err   = !mapped(offset);
              if (offset == REG_CPL_OFFSET && cpl.size() != 0) begin
                void'(cpl.pop_front());
                records_checked++;
              end
            end
          end
          PHASE_READY: begin
            if (!pready) fail("o_apb_pready low in the cycle after the access edge");
            last_rdata = prdata;
            last_err   = pslverr;
            if (pslverr) error_responses++;
            if (pslverr !== expect_err) begin
              fail($sformatf(
                   "%s of 0x%03h: PSLVERR %0d, expected %0d",
                   drive_write ? "write" : "read",
                   drive_addr,
                   pslverr,
                   expect_err
                   ));
            end
            if (!drive_write && prdata !== expect_rdata) begin
              fail($sformatf(
                   "read of 0x%03h: 0x%08h, expected 0x%08h", drive_addr, prdata, expect_rdata));
            end
            apb_done = 1'b1;
          end
          default: ;
        endcase

        // Errors and the abort request
        error_abort = model_errors(err_read_valid, err_write_valid, err_stream_valid);
        abort_start = !aborting() && (host_abort || error_abort);

        // A start, then a completion report unless the abort starts at this edge
        if (start_now && start_index >= 0) begin
          jobs[start_index].started = 1'b1;
          if (trace) $display("trace cycle %0d: start of entry %0d", cycle, start_job);
          starts++;
        end
        if (done_valid) begin
          done_index = job_of_entry(int'(done_job));
          if (done_index < 0 || !jobs[done_index].started || jobs[done_index].reported) begin
            fail($sformatf("testbench reported entry %0d, which is not a running job", done_job));
          end else if (aborting() || abort_start) begin
            reports_dropped++;
          end else begin
            jobs[done_index].reported = 1'b1;
            jobs[done_index].status   = done_status;
            jobs[done_index].length   = done_length;
            jobs[done_index].offset   = done_offset;
            reports_taken++;
          end
        end

        // The record decided above, then the abort sequence
        last_record = 1'b0;
        if (record_now) begin
          write_record();
          last_record = jobs.size() == 0;
        end
        case (model_abort)
          MODEL_IDLE: begin
            if (abort_start) begin
              model_abort = MODEL_DRAIN;
              if (!error_abort) model_error_serial = -1;
              aborts++;
            end
          end
          MODEL_DRAIN: if (both_idle) model_abort = MODEL_FLUSH;
          MODEL_FLUSH: model_abort = (jobs.size() == 0) ? MODEL_IDLE : MODEL_WRITE;
          default: if (last_record) model_abort = MODEL_IDLE;
        endcase
        if (!aborting()) begin
          model_error_serial = -1;
          stop_seen = 1'b0;
        end
      end
      model_ring_restart = ring_written;

      // Phase of the next cycle
      case (phase)
        PHASE_SETUP: phase = PHASE_ACCESS;
        PHASE_ACCESS: if (rst_n) phase = PHASE_READY;
        PHASE_READY: phase = PHASE_IDLE;
        default: ;
      endcase
      ->cycle_done;
    end
  end

  // Every output that the register and job unit drives to the other units and to the host
  function automatic void check_outputs();
    int queued;
    if (irq_done !== (model_int_status[INT_DONE_BIT] && model_int_enable[INT_DONE_BIT])) begin
      fail($sformatf(
           "o_irq_done %0d, INT_STATUS %b, INT_ENABLE %b",
           irq_done,
           model_int_status,
           model_int_enable
           ));
    end
    if (irq_error !== (model_int_status[INT_ERROR_BIT] && model_int_enable[INT_ERROR_BIT])) begin
      fail($sformatf(
           "o_irq_error %0d, INT_STATUS %b, INT_ENABLE %b",
           irq_error,
           model_int_status,
           model_int_enable
           ));
    end
    if (ring_base !== model_ring_base || ring_size !== model_ring_size
        || ring_rdptr !== model_ring_rptr || ring_restart !== model_ring_restart) begin
      fail($sformatf(
           "ring outputs %h %h %h restart %0d, expected %h %h %h restart %0d",
           ring_base,
           ring_size,
           ring_rdptr,
           ring_restart,
           model_ring_base,
           model_ring_size,
           model_ring_rptr,
           model_ring_restart
           ));
    end
    check_entries();
    if (stop !== aborting())
      fail($sformatf("o_stop %0d in abort state %s", stop, model_abort.name()));
    if (flush !== (model_abort == MODEL_FLUSH)) begin
      fail($sformatf("o_flush %0d in abort state %s", flush, model_abort.name()));
    end
    if (start_valid !== expected_start_valid()) begin
      fail($sformatf(
           "o_start_valid %0d, expected %0d (ENABLE %0d, %s, %0d queued)",
           start_valid,
           expected_start_valid(),
           model_enable,
           model_abort.name(),
           jobs.size() - in_flight()
           ));
    end
    queued = oldest_queued();
    if (start_valid && queued >= 0 && jobs[queued].entry >= 0 && int'(start_job) != jobs[queued].entry)
    begin
      fail($sformatf(
           "o_start_job %0d, expected entry %0d (oldest queued job, tag %0d)",
           start_job,
           jobs[queued].entry,
           jobs[queued].desc.tag
           ));
    end
  endfunction

  // Let one cycle pass
  task automatic tick();
    @(cycle_done);
  endtask

  // Entries and job table against the model
  function automatic void check_entries();
    logic [QUEUE_DEPTH-1:0] known;
    logic [QUEUE_DEPTH-1:0] fresh;
    known = '0;
    foreach (jobs[i]) if (jobs[i].entry >= 0) known[jobs[i].entry] = 1'b1;
    fresh = job_valid & ~known;
    if (entry_pending) begin
      int found;
      found = -1;
      for (int e = 0; e < QUEUE_DEPTH; e++) if (fresh[e]) found = e;
      if ($countones(fresh) != 1 || (job_valid & known) != known) begin
        fail($sformatf("after a push, o_job_valid %b against allocated entries %b", job_valid, known
             ));
      end else begin
        foreach (jobs[i]) begin
          if (jobs[i].entry < 0) begin
            jobs[i].entry = found;
            if (trace)
              $display("trace cycle %0d: tag %0d in entry %0d", cycle, jobs[i].desc.tag, found);
            if (job_table[found] != jobs[i].desc) begin
              fail($sformatf(
                   "entry %0d holds %p, expected %p", found, job_table[found], jobs[i].desc));
            end
          end
        end
      end
      entry_pending = 1'b0;
    end else if (job_valid != known) begin
      fail($sformatf("o_job_valid %b, expected %b", job_valid, known));
    end
  endfunction

  // Script helpers

  task automatic apb(input logic write, input reg_offset_t offset, input logic [REG_WIDTH-1:0] data,
                     input logic [3:0] strobes);
    int guard;
    req_write = write;
    req_offset = offset;
    req_data = data;
    req_strobes = strobes;
    apb_pending = 1'b1;
    apb_done = 1'b0;
    guard = 0;
    while (!apb_done) begin
      tick();
      guard++;
      if (guard == 1000) begin
        fail($sformatf("APB access to 0x%03h never completed", offset));
        apb_done = 1'b1;
      end
    end
  endtask

  task automatic write_reg(input reg_offset_t offset, input logic [REG_WIDTH-1:0] data);
    apb(1'b1, offset, data, ALL_STROBES);
  endtask

  task automatic read_reg(input reg_offset_t offset);
    apb(1'b0, offset, '0, 4'h0);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick();
  endtask

  // Random idle gap between transfers, often none
  task automatic gap();
    if ($urandom_range(0, 1) == 0) idle($urandom_range(1, 3));
  endtask

  task automatic read_all();
    reg_offset_t offset;
    for (int a = 0; a <= int'(REG_JOB_PUSH); a += 4) begin
      offset = reg_offset_t'(a);
      if (mapped(offset) && offset != REG_CPL_OFFSET) begin
        read_reg(offset);
        gap();
      end
    end
  endtask

  // Wait for a condition that the design must reach within a bound
  task automatic wait_stop(input int limit);
    int count;
    count = 0;
    while (!stop_seen && count < limit) begin
      tick();
      count++;
    end
    if (!stop_seen) fail($sformatf("o_stop not seen within %0d cycles of the abort", limit));
  endtask

  // Let the units go idle and the abort write its records, or stop when the records wait for
  // room in a full completion FIFO
  task automatic finish_abort(input int limit);
    int count;
    count = 0;
    while (aborting() && !(model_abort == MODEL_WRITE && cpl.size() == CPL_DEPTH) && count < limit)
    begin
      tick();
      count++;
    end
    if (aborting() && model_abort != MODEL_WRITE) begin
      fail($sformatf("abort still in %s after %0d cycles", model_abort.name(), limit));
    end
  endtask

  // After the records of a held abort have been popped
  task automatic abort_cleanup();
    int count;
    count = 0;
    while (aborting() && count < 100) begin
      tick();
      count++;
    end
    if (aborting()) fail("abort still running after its records were popped");
  endtask

  // Stage a job that passes every push check
  task automatic stage_valid_job(input int tag, input int frame_type = 0);
    int width;
    int height;
    int ctus;
    int first;
    int stride;
    int chroma_stride;
    width = 8 * $urandom_range(1, 240);
    height = 8 * $urandom_range(1, 135);
    ctus = ((width + 31) / 32) * ((height + 31) / 32);
    first = $urandom_range(0, ctus - 1);
    stride = 8 * $urandom_range((width + 7) / 8, 8191);
    chroma_stride = 8 * $urandom_range((width / 2 + 7) / 8, 8191);
    write_reg(REG_JOB_SRC_Y_BASE, {29'($urandom), 3'd0});
    write_reg(REG_JOB_SRC_Y_STRIDE, 32'(stride));
    write_reg(REG_JOB_SRC_CB_BASE, {29'($urandom), 3'd0});
    write_reg(REG_JOB_SRC_CB_STRIDE, 32'(chroma_stride));
    write_reg(REG_JOB_SRC_CR_BASE, {29'($urandom), 3'd0});
    write_reg(REG_JOB_SRC_CR_STRIDE, 32'(chroma_stride));
    write_reg(REG_JOB_REC_Y_BASE, {29'($urandom), 3'd0});
    write_reg(REG_JOB_REC_Y_STRIDE, 32'(stride));
    write_reg(REG_JOB_REC_CB_BASE, {29'($urandom), 3'd0});
    write_reg(REG_JOB_REC_CB_STRIDE, 32'(chroma_stride));
    write_reg(REG_JOB_REC_CR_BASE, {29'($urandom), 3'd0});
    write_reg(REG_JOB_REC_CR_STRIDE, 32'(chroma_stride));
    write_reg(REG_JOB_PICTURE, {4'd0, 12'(height), 4'd0, 12'(width)});
    write_reg(REG_JOB_SLICE, {16'($urandom_range(1, ctus - first)), 16'(first)});
    write_reg(REG_JOB_CODING, {8'd0, 8'(tag), 2'd0, 6'($urandom_range(0, 51)), 6'd0, 2'(frame_type)
              });
    write_reg(REG_JOB_FRAME, $urandom);
  endtask

  task automatic push_job();
    write_reg(REG_JOB_PUSH, $urandom);
  endtask

  function automatic int unused_tag();
    int   tag;
    logic taken;
    do begin
      tag   = $urandom_range(0, 255);
      taken = 1'b0;
      foreach (jobs[i]) if (int'(jobs[i].desc.tag) == tag) taken = 1'b1;
    end while (taken);
    return tag;
  endfunction

  task automatic push_valid(input int frame_type = 0);
    stage_valid_job(unused_tag(), frame_type);
    push_job();
  endtask

  // Oldest job without a completion report, or -1
  function automatic int oldest_unreported();
    foreach (jobs[i]) if (!jobs[i].reported) return i;
    return -1;
  endfunction

  // Drive a completion report for the next cycle, mostly with status OK
  function automatic void set_report(input int index);
    next_done_valid  = 1'b1;
    next_done_entry  = jobs[index].entry;
    next_done_status = ($urandom_range(0, 3) == 0) ? job_status_e'($urandom_range(1, 5)) : JOB_OK;
    next_done_length = $urandom;
    next_done_offset = $urandom;
  endfunction

  // Report the oldest unreported job in the next cycle, if it has started
  task automatic complete_oldest();
    int index;
    index = oldest_unreported();
    if (index < 0 || !jobs[index].started || jobs[index].entry < 0) return;
    set_report(index);
    tick();
  endtask

  task automatic pop_record();
    read_reg(REG_CPL_INFO);
    read_reg(REG_CPL_LENGTH);
    read_reg(REG_CPL_OFFSET);
  endtask

  task automatic wait_started(input int count, input int limit);
    int cycles;
    cycles = 0;
    while (in_flight() < count && cycles < limit) begin
      tick();
      cycles++;
    end
    if (in_flight() < count) begin
      fail($sformatf("%0d jobs in flight after %0d cycles, expected %0d", in_flight(), limit, count
           ));
    end
  endtask

  // Set the error inputs of one cycle
  task automatic error_inputs(input logic read, input logic write, input logic stream,
                              input int read_entry, input int write_entry, input int stream_entry);
    next_err_read = read;
    next_err_write = write;
    next_err_stream = stream;
    next_err_entry[0] = read_entry;
    next_err_entry[1] = write_entry;
    next_err_entry[2] = stream_entry;
    next_err_resp[0] = ($urandom_range(0, 1) == 1) ? RESP_SLVERR : RESP_DECERR;
    next_err_resp[1] = ($urandom_range(0, 1) == 1) ? RESP_SLVERR : RESP_DECERR;
    next_err_addr[0] = {29'($urandom), 3'd0};
    next_err_addr[1] = {29'($urandom), 3'd0};
    next_err_cause = cand_cause_e'($urandom_range(1, 7));
  endtask

  function automatic int entry_of(input int index);
    return (index < jobs.size()) ? jobs[index].entry : 0;
  endfunction

  // Clear the sticky and interrupt bits
  task automatic clear_status();
    write_reg(REG_ERR_STATUS, '1);
    write_reg(REG_INT_STATUS, '1);
  endtask

  task automatic drain_records();
    while (cpl.size() != 0) begin
      pop_record();
      gap();
    end
    read_reg(REG_CPL_INFO);
  endtask

  // Finish every allocated job and read all records
  task automatic drain_jobs();
    int guard;
    guard = 0;
    write_reg(REG_CTRL, 32'h1);
    start_ready_percent = 50;
    while ((jobs.size() != 0 || cpl.size() != 0) && guard < 200) begin
      guard++;
      tick();
      if (jobs.size() != 0 && in_flight() == 0) wait_started(1, 200);
      complete_oldest();
      if (cpl.size() != 0) pop_record();
    end
    if (jobs.size() != 0) fail("jobs left after draining the queue");
    start_ready_percent = 0;
  endtask

  // Stage a job that fails one or more checks
  task automatic stage_broken_job(input int check);
    int width;
    case (check)
      CHECK_WIDTH_BIT: begin
        width = ($urandom_range(0, 1) == 0) ? 8 * $urandom_range(1, 200) + $urandom_range(1, 7) :
            8 * $urandom_range(241, 255);
        write_reg(REG_JOB_PICTURE, (staged(REG_JOB_PICTURE) & 32'h0FFF_0000) | 32'(width));
      end
      CHECK_HEIGHT_BIT: begin
        write_reg(REG_JOB_PICTURE, (staged(REG_JOB_PICTURE
                  ) & 32'h0000_0FFF) | {4'd0, 12'(($urandom_range(0, 1) == 1) ? 8 * $urandom_range(
                  136, 255) : 4), 16'd0});
      end
      CHECK_COUNT_BIT: write_reg(REG_JOB_SLICE, staged(REG_JOB_SLICE) & 32'h0000_FFFF);
      CHECK_RANGE_BIT: begin
        write_reg(REG_JOB_SLICE, {16'($urandom_range(1, 100)), 16'($urandom_range(8200, 65535))});
      end
      CHECK_QP_BIT: begin
        write_reg(REG_JOB_CODING, (staged(REG_JOB_CODING) & ~32'h3F00) | {18'd0, 6'($urandom_range(
                  52, 63)), 8'd0});
      end
      CHECK_FRAME_TYPE_BIT: begin
        write_reg(REG_JOB_CODING, (staged(REG_JOB_CODING) & ~32'h3) | 32'($urandom_range(2, 3)));
      end
      CHECK_SRC_ALIGN_BIT, CHECK_REC_ALIGN_BIT: begin
        reg_offset_t offset;
        offset = reg_offset_t'(int'(REG_JOB_SRC_Y_BASE) + 4 * $urandom_range(0, 5) +
                               ((check == CHECK_REC_ALIGN_BIT) ? 24 : 0));
        write_reg(offset, staged(offset) | 32'($urandom_range(1, 7)));
      end
      CHECK_STRIDE_BIT: begin
        reg_offset_t offset;
        offset = reg_offset_t'(int'(REG_JOB_SRC_Y_STRIDE) + 8 * $urandom_range(0, 5));
        write_reg(offset, 32'h0);
      end
      CHECK_TAG_BIT: begin
        if (jobs.size() != 0) begin
          write_reg(REG_JOB_CODING, (staged(REG_JOB_CODING
                    ) & ~32'h00FF_0000) | {8'd0, jobs[$urandom_range(0, jobs.size()-1
                    )].desc.tag, 16'd0});
        end
      end
      default: ;
    endcase
  endtask

  task automatic show_push_state();
    read_reg(REG_ERR_STATUS);
    read_reg(REG_ERR_PUSH);
    read_reg(REG_INT_STATUS);
    read_reg(REG_STATUS);
  endtask

  typedef enum int {
    REPORT_NONE,
    REPORT_BEFORE,
    REPORT_AT_ABORT,
    REPORT_IN_DRAIN
  } report_e;

  task automatic abort_by_host(input logic enable);
    write_reg(REG_CTRL, {30'd0, 1'b1, enable});
  endtask

  // Abort with some jobs started and some queued, then check the records
  // Entry of a started job without a completion report, which an error may name; the oldest
  // job is left out when it is reported around the abort edge
  function automatic int error_target(input report_e report);
    int first;
    first = (report == REPORT_NONE || report == REPORT_IN_DRAIN) ? 0 : 1;
    return entry_of($urandom_range(first, in_flight() - 1));
  endfunction

  task automatic abort_round(input string name, input int started, input int queued, input int kind,
                             input report_e report = REPORT_NONE);
    start_ready_percent = 100;
    write_reg(REG_CTRL, 32'h1);
    repeat (started) push_valid($urandom_range(0, 1));
    wait_started(started, 200);
    start_ready_percent = 0;
    repeat (queued) push_valid($urandom_range(0, 1));
    // Hold the units busy for longer than the accesses made during the drain
    fetch_idle_delay = $urandom_range(150, 200);
    pack_idle_delay  = $urandom_range(150, 200);

    // Report the oldest job so that its record is due at the abort edge, or report it at that
    // edge, where the report is dropped
    if (report == REPORT_BEFORE) complete_oldest();
    if (report == REPORT_AT_ABORT) begin
      set_report(oldest_unreported());
      done_at_access = (kind == 0);
    end
    case (kind)
      0: abort_by_host(1'b1);
      1: begin
        error_inputs(1'b1, 1'b0, 1'b0, error_target(report), 0, 0);
        tick();
      end
      2: begin
        error_inputs(1'b0, 1'b1, 1'b0, 0, error_target(report), 0);
        tick();
      end
      3: begin
        error_inputs(1'b0, 1'b0, 1'b1, 0, 0, error_target(report));
        tick();
      end
      4: begin
        // A read error and a malformed packet in one cycle; the read error is chosen
        error_inputs(1'b1, 1'b0, 1'b1, error_target(report), 0, error_target(report));
        tick();
      end
      default: begin
        // Three errors in one cycle, maybe on different jobs; the write error is chosen
        error_inputs(1'b1, 1'b1, 1'b1, error_target(report), error_target(report), error_target(
                     report));
        tick();
      end
    endcase
    wait_stop(20);

    // A report while the units drain is dropped as well
    if (report == REPORT_IN_DRAIN) begin
      set_report(oldest_unreported());
      tick();
    end
    read_reg(REG_STATUS);
    read_reg(REG_ERR_JOB);
    read_reg(REG_ERR_ADDR);
    push_valid();
    read_reg(REG_ERR_STATUS);

    // A second error and a second abort request while the first runs
    error_inputs(1'($urandom_range(0, 1)), 1'b1, 1'($urandom_range(0, 1)), entry_of(0), entry_of(0),
                 entry_of(0));
    tick();
    write_reg(REG_CTRL, 32'h3);
    read_reg(REG_ERR_JOB);
    read_reg(REG_ERR_STATUS);
    finish_abort(200);
    read_reg(REG_STATUS);
    read_reg(REG_CTRL);
    read_reg(REG_JOB_CODING);
    drain_records();
    clear_status();
    read_reg(REG_INT_STATUS);
    $display("tb_gve_regs: %s: %0d started and %0d queued jobs, %0d records checked so far", name,
             started, queued, records_checked);
  endtask

  // Pushes whose WIDTH or HEIGHT is above 2047, which the RANGE check must take as written
  task automatic oversize_pushes();
    int cases[4][4] = '{
        '{2056, 64, 0, 10},
        '{64, 2056, 0, 10},
        '{4088, 1080, 0, 100},
        '{64, 4088, 0, 10}
    };
    write_reg(REG_RING_SIZE, 32'h0001_0000);
    foreach (cases[i]) begin
      stage_valid_job(unused_tag());
      for (int plane = 0; plane < 6; plane++) begin
        write_reg(reg_offset_t'(int'(REG_JOB_SRC_Y_STRIDE) + 8 * plane), 32'h0000_2000);
      end
      write_reg(REG_JOB_PICTURE, {4'd0, 12'(cases[i][1]), 4'd0, 12'(cases[i][0])});
      write_reg(REG_JOB_SLICE, {16'(cases[i][3]), 16'(cases[i][2])});
      push_job();
      read_reg(REG_ERR_PUSH);
      $display(
          "tb_gve_regs: WIDTH %0d, HEIGHT %0d, FIRST %0d, COUNT %0d: ERR_PUSH 0x%03h, expected 0x%03h",
          cases[i][0], cases[i][1], cases[i][2], cases[i][3], last_rdata, model_err_push);
      clear_status();
    end
  endtask

  // Random mix of register traffic, pushes, completions and pops
  task automatic random_traffic(input int operations);
    reg_offset_t offset;
    write_reg(REG_CTRL, 32'h1);
    start_ready_percent = 30;
    for (int op = 0; op < operations; op++) begin
      case ($urandom_range(
          0, 11
      ))
        0, 1: push_valid($urandom_range(0, 1));
        2: begin
          stage_valid_job(unused_tag());
          stage_broken_job($urandom_range(0, 9));
          if ($urandom_range(0, 1) == 1) stage_broken_job($urandom_range(0, 9));
          push_job();
        end
        3, 4: complete_oldest();
        5: if (cpl.size() != 0) pop_record();
        6: begin
          offset = reg_offset_t'(4 * $urandom_range(0, 63));
          read_reg(offset);
        end
        7: begin
          offset = reg_offset_t'(4 * $urandom_range(0, 63));
          if (offset == REG_CTRL || offset == REG_JOB_PUSH) offset = REG_INT_ENABLE;
          apb(1'b1, offset, $urandom, ($urandom_range(0, 3) == 0) ? 4'($urandom) : ALL_STROBES);
        end
        8: write_reg(REG_INT_STATUS, 32'($urandom_range(0, 3)));
        9: write_reg(REG_ERR_STATUS, $urandom);
        10: write_reg(REG_CTRL, 32'($urandom_range(0, 1)));
        default: read_reg(REG_STATUS);
      endcase
      gap();
    end
    drain_jobs();
    drain_records();
  endtask

  initial begin : script
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    $display("tb_gve_regs: seed %0d", seed);
    for (int i = 0; i < PUSH_CHECK_WIDTH; i++) push_check_hits[i] = 0;
    for (int i = 0; i < 3; i++) next_err_entry[i] = 0;
    next_err_resp[0] = '0;
    next_err_resp[1] = '0;
    next_err_addr[0] = '0;
    next_err_addr[1] = '0;
    ring_wrptr = '0;
    model_reset();

    // Reset values, with the first access set up in the first cycle after reset
    next_rst_n = 1'b0;
    idle(5);
    next_rst_n = 1'b1;
    tick();
    read_reg(REG_STATUS);
    read_all();
    foreach (UNMAPPED_OFFSETS[i]) begin
      read_reg(UNMAPPED_OFFSETS[i]);
      write_reg(UNMAPPED_OFFSETS[i], $urandom);
    end
    $display("tb_gve_regs: reset values and unmapped offsets, %0d accesses", accesses);

    // The oversize case runs alone, as its own test
    if ($test$plusargs("oversize")) begin
      oversize_pushes();
      if (errors == 0) $display("PASS tb_gve_regs oversize pushes");
      else $display("FAIL tb_gve_regs oversize pushes: %0d errors", errors);
      $finish;
    end

    // Read and write behavior of every register
    for (int round = 0; round < 3; round++) begin
      for (int a = 0; a <= int'(REG_JOB_PUSH); a += 4) begin
        reg_offset_t offset;
        offset = reg_offset_t'(a);
        if (!mapped(offset) || offset == REG_JOB_PUSH) continue;
        ring_wrptr = {29'($urandom), 3'd0};
        if (offset == REG_CTRL) write_reg(offset, $urandom & ~32'h2);
        else write_reg(offset, $urandom);
        gap();
        read_reg(offset);
        apb(1'b1, offset, $urandom, 4'($urandom_range(0, 14)));
        read_reg(offset);
        gap();
      end
    end
    write_reg(REG_RING_SIZE, 32'h0004_0000);
    for (int i = 0; i < 8; i++) begin
      write_reg(REG_RING_RPTR, 32'($urandom_range(0, 32'h0005_0000)));
      read_reg(REG_RING_RPTR);
    end
    write_reg(REG_RING_RPTR, 32'h0004_0000);
    read_reg(REG_RING_RPTR);
    read_reg(REG_JOB_PUSH);
    apb(1'b1, REG_JOB_PUSH, $urandom, 4'b0111);
    read_reg(REG_STATUS);
    $display("tb_gve_regs: read, write, read-only and partial writes, %0d accesses", accesses);

    // Push checks, one at a time and then mixed
    write_reg(REG_INT_ENABLE, 32'h3);
    write_reg(REG_RING_SIZE, 32'h0);
    stage_valid_job(unused_tag());
    push_job();
    show_push_state();
    clear_status();
    write_reg(REG_RING_BASE, $urandom);
    write_reg(REG_RING_SIZE, 32'h0010_0000);
    push_valid();
    for (int check = 0; check < PUSH_CHECK_WIDTH - 1; check++) begin
      stage_valid_job(unused_tag());
      stage_broken_job(check);
      push_job();
      show_push_state();
      clear_status();
    end
    for (int i = 0; i < 40; i++) begin
      stage_valid_job(unused_tag());
      repeat ($urandom_range(1, 3)) stage_broken_job($urandom_range(0, 9));
      push_job();
      if ($urandom_range(0, 3) == 0) show_push_state();
    end
    show_push_state();
    drain_jobs();
    clear_status();
    $display("tb_gve_regs: push checks, %0d pushes refused and %0d accepted", pushes_refused,
             pushes_accepted);

    // Eight queued jobs, a full queue, then completions in push order
    write_reg(REG_CTRL, 32'h0);
    start_ready_percent = 100;
    repeat (QUEUE_DEPTH) push_valid($urandom_range(0, 1));
    idle(10);
    read_reg(REG_STATUS);
    push_valid();
    stage_valid_job(unused_tag());
    stage_broken_job(CHECK_QP_BIT);
    push_job();
    show_push_state();
    write_reg(REG_RING_BASE, $urandom);
    write_reg(REG_RING_SIZE, $urandom);
    write_reg(REG_RING_RPTR, 32'h0000_1008);
    read_reg(REG_RING_BASE);
    read_reg(REG_RING_RPTR);
    clear_status();
    write_reg(REG_CTRL, 32'h1);
    wait_started(QUEUE_DEPTH, 200);
    read_reg(REG_STATUS);
    repeat (QUEUE_DEPTH) complete_oldest();
    read_reg(REG_STATUS);
    read_reg(REG_INT_STATUS);
    write_reg(REG_INT_STATUS, 32'h1);
    read_reg(REG_INT_STATUS);

    // A record waits for room in the full completion FIFO
    repeat (3) push_valid();
    wait_started(3, 200);
    complete_oldest();
    complete_oldest();
    read_reg(REG_STATUS);
    read_reg(REG_INT_STATUS);
    pop_record();
    read_reg(REG_STATUS);
    read_reg(REG_INT_STATUS);
    pop_record();
    idle(2);
    read_reg(REG_STATUS);
    drain_jobs();
    drain_records();
    clear_status();
    $display("tb_gve_regs: full queue and full completion FIFO, %0d records checked",
             records_checked);

    // Aborts
    abort_round("host abort", 2, 3, 0);
    abort_round("read error", 2, 1, 1);
    abort_round("write error", 3, 2, 2);
    abort_round("malformed packet", 1, 4, 3);
    abort_round("read error and malformed packet at once", 2, 1, 4);
    abort_round("three errors at once", 3, 0, 5);
    abort_round("host abort with a full queue", 4, 4, 0);
    abort_round("report before a host abort", 2, 2, 0, REPORT_BEFORE);
    abort_round("report at the edge of a host abort", 3, 1, 0, REPORT_AT_ABORT);
    abort_round("report before a write error", 3, 1, 2, REPORT_BEFORE);
    abort_round("report at the edge of a read error", 2, 2, 1, REPORT_AT_ABORT);
    abort_round("report while a malformed packet drains", 2, 1, 3, REPORT_IN_DRAIN);
    abort_round("report at the edge of three errors", 3, 2, 5, REPORT_AT_ABORT);

    // Abort with no job allocated
    fetch_idle_delay = $urandom_range(0, 24);
    pack_idle_delay  = $urandom_range(0, 24);
    abort_by_host(1'b1);
    wait_stop(20);
    finish_abort(200);
    read_reg(REG_STATUS);
    $display("tb_gve_regs: abort with an empty queue");

    // Abort whose records wait for a full completion FIFO
    start_ready_percent = 100;
    repeat (CPL_DEPTH) push_valid();
    wait_started(CPL_DEPTH, 200);
    repeat (CPL_DEPTH) complete_oldest();
    repeat (3) push_valid();
    wait_started(3, 200);
    start_ready_percent = 0;
    complete_oldest();
    push_valid();
    fetch_idle_delay = $urandom_range(40, 60);
    pack_idle_delay  = $urandom_range(40, 60);
    abort_by_host(1'b1);
    wait_stop(20);

    // A pop during the drain makes room that no record may take before the flush
    pop_record();
    finish_abort(200);
    read_reg(REG_STATUS);
    for (int i = 0; i < 4; i++) begin
      pop_record();
      read_reg(REG_STATUS);
    end
    idle(2);
    abort_cleanup();
    drain_records();
    clear_status();
    $display("tb_gve_regs: abort with a full completion FIFO");

    // An abort request and a read error at the same edge
    start_ready_percent = 100;
    repeat (2) push_valid();
    wait_started(2, 200);
    start_ready_percent = 0;
    error_inputs(1'b1, 1'b0, 1'b0, entry_of(1), 0, 0);
    err_at_access = 1'b1;
    fetch_idle_delay = 5;
    pack_idle_delay = 9;
    write_reg(REG_CTRL, 32'h3);
    wait_stop(20);
    read_reg(REG_ERR_JOB);
    finish_abort(200);
    drain_records();
    clear_status();

    // A push accepted at the edge where an error starts an abort
    start_ready_percent = 100;
    push_valid();
    wait_started(1, 200);
    start_ready_percent = 0;
    stage_valid_job(unused_tag());
    error_inputs(1'b0, 1'b1, 1'b0, 0, entry_of(0), 0);
    err_at_access = 1'b1;
    fetch_idle_delay = 3;
    pack_idle_delay = 3;
    push_job();
    wait_stop(20);
    read_reg(REG_STATUS);
    finish_abort(200);
    drain_records();
    clear_status();
    $display("tb_gve_regs: abort request, error and push at one edge, %0d aborts in all", aborts);

    // Random traffic
    random_traffic(300);
    $display("tb_gve_regs: random traffic, %0d pushes accepted, %0d starts, %0d records checked",
             pushes_accepted, starts, records_checked);

    // Reset in the middle of traffic, then an access in the first cycle after it
    write_reg(REG_INT_ENABLE, 32'h3);
    start_ready_percent = 100;
    repeat (5) push_valid();
    wait_started(3, 200);
    complete_oldest();
    stage_valid_job(unused_tag());
    stage_broken_job(CHECK_QP_BIT);
    push_job();

    // A completion report and every error in the first reset cycle change nothing
    next_rst_n = 1'b0;
    if (jobs.size() != 0 && jobs[0].started && !jobs[0].reported) set_report(0);
    error_inputs(1'b1, 1'b1, 1'b1, entry_of(0), entry_of(0), entry_of(0));
    idle(3);
    next_rst_n = 1'b1;
    tick();
    read_reg(REG_STATUS);
    read_all();
    $display("tb_gve_regs: reset with jobs, records and errors");

    // Resets in the middle of an abort: while the units drain, and while
    // records wait for room in the completion FIFO
    for (int round = 0; round < 2; round++) begin
      start_ready_percent = 100;
      write_reg(REG_RING_SIZE, 32'h0001_0000);
      write_reg(REG_INT_ENABLE, 32'h3);
      write_reg(REG_CTRL, 32'h1);
      if (round == 1) begin
        repeat (CPL_DEPTH) push_valid();
        wait_started(CPL_DEPTH, 200);
        repeat (CPL_DEPTH) complete_oldest();
      end
      repeat (2) push_valid();
      wait_started(2, 200);
      start_ready_percent = 0;
      push_valid();
      fetch_idle_delay = (round == 0) ? 100 : 2;
      pack_idle_delay  = (round == 0) ? 100 : 2;
      abort_by_host(1'b1);
      wait_stop(20);
      if (round == 1) begin
        finish_abort(200);
        read_reg(REG_STATUS);
      end else begin
        idle(10);
        read_reg(REG_STATUS);
      end
      next_rst_n = 1'b0;
      idle(2);
      fetch_idle_delay = 0;
      pack_idle_delay = 0;
      next_rst_n = 1'b1;
      tick();
      read_reg(REG_STATUS);
      if (stop) fail("o_stop high after a reset in the middle of an abort");
      read_all();
    end
    $display("tb_gve_regs: resets while the units drain and while abort records wait");

    // An access whose access phase is under way in the last reset cycle
    next_rst_n = 1'b0;
    idle(2);
    release_countdown = 3;
    write_reg(REG_INT_ENABLE, 32'h3);
    read_reg(REG_INT_ENABLE);
    next_rst_n = 1'b0;
    idle(2);
    release_countdown = 4;
    read_reg(REG_ID);
    read_reg(REG_STATUS);
    $display("tb_gve_regs: accesses across the end of reset");

    idle(5);
    $display("tb_gve_regs: %0d accesses, %0d error responses, %0d pushes accepted, %0d refused",
             accesses, error_responses, pushes_accepted, pushes_refused);
    $display("tb_gve_regs: %0d starts, %0d records checked, %0d aborts", starts, records_checked,
             aborts);
    $display("tb_gve_regs: %0d completion reports taken, %0d dropped, %0d records not OK",
             reports_taken, reports_dropped, records_not_ok);
    if (reports_dropped == 0) fail("no completion report was dropped");
    for (int i = 0; i < PUSH_CHECK_WIDTH; i++) begin
      $display("tb_gve_regs: push check bit %0d failed %0d times", i, push_check_hits[i]);
      if (push_check_hits[i] == 0) fail($sformatf("push check bit %0d never failed", i));
    end
    if (errors == 0) $display("PASS tb_gve_regs");
    else $display("FAIL tb_gve_regs: %0d errors", errors);
    $finish;
  end
endmodule
