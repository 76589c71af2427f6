// Register unit

module gve_regs
  import gve_job_pkg::*;
  import gve_regs_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_apb_psel,
    input  logic                                   i_apb_penable,
    input  logic                                   i_apb_pwrite,
    input  logic              [APB_ADDR_WIDTH-1:0] i_apb_paddr,
    input  logic              [     REG_WIDTH-1:0] i_apb_pwdata,
    input  logic              [               3:0] i_apb_pstrb,
    input  logic              [               2:0] i_apb_pprot,
    output logic              [     REG_WIDTH-1:0] o_apb_prdata,
    output logic                                   o_apb_pready,
    output logic                                   o_apb_pslverr,
    output logic                                   o_irq_done,
    output logic                                   o_irq_error,
    output job_desc_t                              o_job_table       [QUEUE_DEPTH],
    output logic              [   QUEUE_DEPTH-1:0] o_job_valid,
    output logic                                   o_start_valid,
    output gve_pkg::job_idx_t                      o_start_job,
    input  logic                                   i_start_ready,
    input  logic                                   i_done_valid,
    input  gve_pkg::job_idx_t                      i_done_job,
    input  job_status_e                            i_done_status,
    input  logic              [  LENGTH_WIDTH-1:0] i_done_length,
    input  logic              [  OFFSET_WIDTH-1:0] i_done_offset,
    output logic              [    ADDR_WIDTH-1:0] o_ring_base,
    output logic              [    ADDR_WIDTH-1:0] o_ring_size,
    output logic              [    ADDR_WIDTH-1:0] o_ring_rdptr,
    output logic                                   o_ring_restart,
    input  logic              [    ADDR_WIDTH-1:0] i_ring_wrptr,
    input  logic                                   i_err_read_valid,
    input  gve_pkg::job_idx_t                      i_err_read_job,
    input  logic              [AXI_RESP_WIDTH-1:0] i_err_read_resp,
    input  logic              [    ADDR_WIDTH-1:0] i_err_read_addr,
    input  logic                                   i_err_write_valid,
    input  gve_pkg::job_idx_t                      i_err_write_job,
    input  logic              [AXI_RESP_WIDTH-1:0] i_err_write_resp,
    input  logic              [    ADDR_WIDTH-1:0] i_err_write_addr,
    input  logic                                   i_err_stream_valid,
    input  gve_pkg::job_idx_t                      i_err_stream_job,
    input  cand_cause_e                            i_err_stream_cause,
    output logic                                   o_stop,
    input  logic                                   i_fetch_idle,
    input  logic                                   i_pack_idle,
    output logic                                   o_flush
);

  localparam int RING_FIELD_LSB = 12;
  localparam int POINTER_LSB = 3;
  localparam int ALIGN_BITS = 3;
  localparam int CTU_COLUMNS_WIDTH = PICTURE_FIELD_WIDTH - gve_pkg::CTU_LOG2 + 1;
  localparam int CTU_TOTAL_WIDTH = 2 * CTU_COLUMNS_WIDTH;
  localparam int SLICE_END_WIDTH = CTU_FIELD_WIDTH + 1;
  localparam logic [PICTURE_FIELD_WIDTH-1:0] CTU_ROUND =
      PICTURE_FIELD_WIDTH'(gve_pkg::CTU_SIZE - 1);

  // Static checks that the reset values of the staging registers fail
  localparam push_check_t RESET_CHECK = push_check_t'((1 << CHECK_WIDTH_BIT)
      | (1 << CHECK_HEIGHT_BIT) | (1 << CHECK_COUNT_BIT));

  // APB access
  logic access;
  logic write_access;
  logic read_access;
  logic full_strobe;
  logic mapped;
  reg_offset_t offset;
  logic pready_r;
  logic pslverr_r;
  logic pslverr_nxt;
  logic [REG_WIDTH-1:0] prdata_r;
  logic [REG_WIDTH-1:0] read_data;

  // Control and status
  logic enable_r;
  logic enable_nxt;
  logic [1:0] int_status_r;
  logic [1:0] int_status_nxt;
  logic [1:0] int_enable_r;
  logic [1:0] int_enable_nxt;
  logic [ERR_STATUS_WIDTH-1:0] err_status_r;
  logic [ERR_STATUS_WIDTH-1:0] err_status_nxt;
  logic [ERR_STATUS_WIDTH-1:0] err_events;
  push_check_t err_push_r;
  push_check_t err_push_nxt;
  logic [REG_WIDTH-1:0] err_job_r;
  logic [REG_WIDTH-1:0] err_job_nxt;
  logic [ADDR_WIDTH-1:0] err_addr_r;
  logic [ADDR_WIDTH-1:0] err_addr_nxt;

  // Ring
  logic [ADDR_WIDTH-1:RING_FIELD_LSB] ring_base_r;
  logic [ADDR_WIDTH-1:RING_FIELD_LSB] ring_base_nxt;
  logic [ADDR_WIDTH-1:RING_FIELD_LSB] ring_size_r;
  logic [ADDR_WIDTH-1:RING_FIELD_LSB] ring_size_nxt;
  logic [ADDR_WIDTH-1:POINTER_LSB] ring_rdptr_r;
  logic [ADDR_WIDTH-1:POINTER_LSB] ring_rdptr_nxt;
  logic ring_restart_r;
  logic ring_restart_nxt;
  logic ring_write;
  logic ring_refused;

  // Staging registers
  logic [ADDR_WIDTH-1:0] src_y_base_r;
  logic [STRIDE_WIDTH-1:0] src_y_stride_r;
  logic [ADDR_WIDTH-1:0] src_cb_base_r;
  logic [STRIDE_WIDTH-1:0] src_cb_stride_r;
  logic [ADDR_WIDTH-1:0] src_cr_base_r;
  logic [STRIDE_WIDTH-1:0] src_cr_stride_r;
  logic [ADDR_WIDTH-1:0] rec_y_base_r;
  logic [STRIDE_WIDTH-1:0] rec_y_stride_r;
  logic [ADDR_WIDTH-1:0] rec_cb_base_r;
  logic [STRIDE_WIDTH-1:0] rec_cb_stride_r;
  logic [ADDR_WIDTH-1:0] rec_cr_base_r;
  logic [STRIDE_WIDTH-1:0] rec_cr_stride_r;
  logic [PICTURE_FIELD_WIDTH-1:0] width_r;
  logic [PICTURE_FIELD_WIDTH-1:0] height_r;
  logic [CTU_FIELD_WIDTH-1:0] first_r;
  logic [CTU_FIELD_WIDTH-1:0] count_r;
  logic [FRAME_TYPE_WIDTH-1:0] frame_type_r;
  logic [QP_WIDTH-1:0] qp_r;
  job_tag_t tag_r;
  logic [FRAME_NUMBER_WIDTH-1:0] frame_number_r;

  // Push checks
  push_check_t static_check_r;
  push_check_t static_check;
  push_check_t push_check;
  logic [CTU_COLUMNS_WIDTH-1:0] ctu_columns;
  logic [CTU_COLUMNS_WIDTH-1:0] ctu_rows;
  logic [CTU_TOTAL_WIDTH-1:0] ctu_total;
  logic [SLICE_END_WIDTH-1:0] slice_end;
  logic [PICTURE_FIELD_WIDTH-1:0] chroma_width;
  logic tag_in_use;
  logic push_request;
  logic push_full;
  logic push_aborting;
  logic push_invalid;
  logic push_accept;
  job_desc_t push_desc;

  // Abort requests and errors
  logic host_abort;
  logic error_abort;
  logic abort_start;
  abort_error_t abort_error;
  logic [AXI_RESP_WIDTH-1:0] error_resp;
  logic [ADDR_WIDTH-1:0] error_addr;
  cand_cause_e error_cause;

  // Queue side
  logic aborting;
  logic busy;
  level_t queue_level;
  level_t in_flight;
  level_t cpl_level;
  cpl_record_t cpl_head;
  logic cpl_valid;
  logic cpl_pop;
  logic record_written;

  // The protection type carries nothing this block uses
  logic unused_pprot;
  assign unused_pprot = ^i_apb_pprot;

  // Decode the access
  assign access = i_apb_psel && i_apb_penable && !pready_r;
  assign write_access = access && i_apb_pwrite;
  assign read_access = access && !i_apb_pwrite;
  assign full_strobe = (i_apb_pstrb == 4'hF);
  assign offset = {i_apb_paddr[APB_ADDR_WIDTH-1:2], 2'b00};

  always_comb begin
    case (offset)
      REG_ID, REG_VERSION, REG_CTRL, REG_STATUS, REG_INT_STATUS, REG_INT_ENABLE,
      REG_ERR_STATUS, REG_ERR_PUSH, REG_ERR_JOB, REG_ERR_ADDR, REG_RING_BASE, REG_RING_SIZE,
      REG_RING_WPTR, REG_RING_RPTR, REG_CPL_INFO, REG_CPL_LENGTH, REG_CPL_OFFSET,
      REG_JOB_SRC_Y_BASE, REG_JOB_SRC_Y_STRIDE, REG_JOB_SRC_CB_BASE, REG_JOB_SRC_CB_STRIDE,
      REG_JOB_SRC_CR_BASE, REG_JOB_SRC_CR_STRIDE, REG_JOB_REC_Y_BASE, REG_JOB_REC_Y_STRIDE,
      REG_JOB_REC_CB_BASE, REG_JOB_REC_CB_STRIDE, REG_JOB_REC_CR_BASE, REG_JOB_REC_CR_STRIDE,
      REG_JOB_PICTURE, REG_JOB_SLICE, REG_JOB_CODING, REG_JOB_FRAME, REG_JOB_PUSH:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // Collect the static push checks
  // The staging registers settle at least two cycles before the next access edge, because APB
  // access edges are three cycles apart, so the checks are registered once to keep the multiply
  // and the compares out of the push path.
  always_comb begin
    // Widen before rounding up, so a field near its maximum does not wrap
    ctu_columns = CTU_COLUMNS_WIDTH'(({1'b0, width_r} + {1'b0, CTU_ROUND}) >> gve_pkg::CTU_LOG2);
    ctu_rows = CTU_COLUMNS_WIDTH'(({1'b0, height_r} + {1'b0, CTU_ROUND}) >> gve_pkg::CTU_LOG2);
    ctu_total = ctu_columns * ctu_rows;
    slice_end = SLICE_END_WIDTH'(first_r) + SLICE_END_WIDTH'(count_r);
    chroma_width = width_r >> 1;

    static_check = '0;
    static_check[CHECK_WIDTH_BIT] = (width_r[ALIGN_BITS-1:0] != '0)
        || (width_r < PICTURE_FIELD_WIDTH'(CHECK_MIN_SIZE))
        || (width_r > PICTURE_FIELD_WIDTH'(CHECK_MAX_WIDTH));
    static_check[CHECK_HEIGHT_BIT] = (height_r[ALIGN_BITS-1:0] != '0)
        || (height_r < PICTURE_FIELD_WIDTH'(CHECK_MIN_SIZE))
        || (height_r > PICTURE_FIELD_WIDTH'(CHECK_MAX_HEIGHT));
    static_check[CHECK_COUNT_BIT] = (count_r == '0);
    static_check[CHECK_RANGE_BIT] = (slice_end > SLICE_END_WIDTH'(ctu_total));
    static_check[CHECK_QP_BIT] = (qp_r > QP_WIDTH'(CHECK_MAX_QP));
    static_check[CHECK_FRAME_TYPE_BIT] = (frame_type_r > FRAME_TYPE_WIDTH'(FRAME_P));
    static_check[CHECK_SRC_ALIGN_BIT] = (src_y_base_r[ALIGN_BITS-1:0] != '0)
        || (src_y_stride_r[ALIGN_BITS-1:0] != '0) || (src_cb_base_r[ALIGN_BITS-1:0] != '0)
        || (src_cb_stride_r[ALIGN_BITS-1:0] != '0) || (src_cr_base_r[ALIGN_BITS-1:0] != '0)
        || (src_cr_stride_r[ALIGN_BITS-1:0] != '0);
    static_check[CHECK_REC_ALIGN_BIT] = (rec_y_base_r[ALIGN_BITS-1:0] != '0)
        || (rec_y_stride_r[ALIGN_BITS-1:0] != '0) || (rec_cb_base_r[ALIGN_BITS-1:0] != '0)
        || (rec_cb_stride_r[ALIGN_BITS-1:0] != '0) || (rec_cr_base_r[ALIGN_BITS-1:0] != '0)
        || (rec_cr_stride_r[ALIGN_BITS-1:0] != '0);
    static_check[CHECK_STRIDE_BIT] = (src_y_stride_r < STRIDE_WIDTH'(width_r))
        || (rec_y_stride_r < STRIDE_WIDTH'(width_r))
        || (src_cb_stride_r < STRIDE_WIDTH'(chroma_width))
        || (src_cr_stride_r < STRIDE_WIDTH'(chroma_width))
        || (rec_cb_stride_r < STRIDE_WIDTH'(chroma_width))
        || (rec_cr_stride_r < STRIDE_WIDTH'(chroma_width));
  end

  // Add the checks that depend on the queue and the ring
  always_comb begin
    tag_in_use = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (o_job_valid[entry] && (o_job_table[entry].tag == tag_r)) begin
        tag_in_use = 1'b1;
      end
    end
    push_check = static_check_r;
    push_check[CHECK_TAG_BIT] = tag_in_use;
    push_check[CHECK_RING_BIT] = (ring_size_r == '0);
  end

  // Decide the push
  assign push_request = write_access && full_strobe && (offset == REG_JOB_PUSH);
  assign push_full = (queue_level == level_t'(QUEUE_DEPTH));
  assign push_aborting = aborting;
  assign push_invalid = (push_check != '0);
  assign push_accept = push_request && !push_full && !push_aborting && !push_invalid;

  // Form the job descriptor
  always_comb begin
    push_desc = '0;
    push_desc.src_y_base = src_y_base_r[ADDR_WIDTH-1:ALIGN_BITS];
    push_desc.src_y_stride = src_y_stride_r[STRIDE_WIDTH-1:ALIGN_BITS];
    push_desc.src_cb_base = src_cb_base_r[ADDR_WIDTH-1:ALIGN_BITS];
    push_desc.src_cb_stride = src_cb_stride_r[STRIDE_WIDTH-1:ALIGN_BITS];
    push_desc.src_cr_base = src_cr_base_r[ADDR_WIDTH-1:ALIGN_BITS];
    push_desc.src_cr_stride = src_cr_stride_r[STRIDE_WIDTH-1:ALIGN_BITS];
    push_desc.rec_y_base = rec_y_base_r[ADDR_WIDTH-1:ALIGN_BITS];
    push_desc.rec_y_stride = rec_y_stride_r[STRIDE_WIDTH-1:ALIGN_BITS];
    push_desc.rec_cb_base = rec_cb_base_r[ADDR_WIDTH-1:ALIGN_BITS];
    push_desc.rec_cb_stride = rec_cb_stride_r[STRIDE_WIDTH-1:ALIGN_BITS];
    push_desc.rec_cr_base = rec_cr_base_r[ADDR_WIDTH-1:ALIGN_BITS];
    push_desc.rec_cr_stride = rec_cr_stride_r[STRIDE_WIDTH-1:ALIGN_BITS];
    push_desc.width = width_r[PICTURE_WIDTH-1:0];
    push_desc.height = height_r[PICTURE_WIDTH-1:0];
    push_desc.first_ctu = first_r[CTU_ADDR_WIDTH-1:0];
    push_desc.ctu_count = count_r[CTU_COUNT_WIDTH-1:0];
    push_desc.frame_type = frame_type_e'(frame_type_r);
    push_desc.qp = qp_r;
    push_desc.tag = tag_r;
    push_desc.frame_number = frame_number_r;
  end

  // Start an abort on a host request or on the first error
  // A write error wins over a read error, and a read error over a malformed packet.
  assign host_abort = write_access && full_strobe && (offset == REG_CTRL)
      && i_apb_pwdata[CTRL_ABORT_BIT] && !aborting;
  assign error_abort = (i_err_write_valid || i_err_read_valid || i_err_stream_valid) && !aborting;
  assign abort_start = host_abort || error_abort;

  always_comb begin
    abort_error = '0;
    error_resp  = '0;
    error_addr  = '0;
    error_cause = CAUSE_NONE;
    if (i_err_write_valid) begin
      abort_error.job = i_err_write_job;
      abort_error.code = JOB_WRITE_ERROR;
      error_resp = i_err_write_resp;
      error_addr = i_err_write_addr;
    end else if (i_err_read_valid) begin
      abort_error.job = i_err_read_job;
      abort_error.code = JOB_READ_ERROR;
      error_resp = i_err_read_resp;
      error_addr = i_err_read_addr;
    end else begin
      abort_error.job = i_err_stream_job;
      abort_error.code = JOB_MALFORMED;
      error_cause = i_err_stream_cause;
    end
    abort_error.valid = error_abort;
  end

  // Sticky errors
  always_comb begin
    err_events = '0;
    err_events[ERR_PUSH_FULL_BIT] = push_request && push_full;
    err_events[ERR_PUSH_INVALID_BIT] = push_request && push_invalid;
    err_events[ERR_PUSH_ABORT_BIT] = push_request && push_aborting;
    err_events[ERR_AXI_READ_BIT] = i_err_read_valid;
    err_events[ERR_AXI_WRITE_BIT] = i_err_write_valid;
    err_events[ERR_CAND_MALFORMED_BIT] = i_err_stream_valid;
  end

  // Completion FIFO pop
  assign cpl_valid = (cpl_level != '0);
  assign cpl_pop = read_access && (offset == REG_CPL_OFFSET) && cpl_valid;

  // Ring register writes
  assign busy = (queue_level != '0) || aborting;
  assign ring_write = write_access && full_strobe
      && ((offset == REG_RING_BASE) || (offset == REG_RING_SIZE));
  assign ring_refused = ring_write && busy;

  // Register writes and side effects
  always_comb begin
    enable_nxt = enable_r;
    int_status_nxt = int_status_r;
    int_enable_nxt = int_enable_r;
    err_status_nxt = err_status_r;
    err_push_nxt = err_push_r;
    err_job_nxt = err_job_r;
    err_addr_nxt = err_addr_r;
    ring_base_nxt = ring_base_r;
    ring_size_nxt = ring_size_r;
    ring_rdptr_nxt = ring_rdptr_r;
    ring_restart_nxt = 1'b0;

    if (write_access && full_strobe) begin
      case (offset)
        REG_CTRL: enable_nxt = i_apb_pwdata[CTRL_ENABLE_BIT];
        REG_INT_STATUS: int_status_nxt = int_status_r & ~i_apb_pwdata[1:0];
        REG_INT_ENABLE: int_enable_nxt = i_apb_pwdata[1:0];
        REG_ERR_STATUS: err_status_nxt = err_status_r & ~i_apb_pwdata[ERR_STATUS_WIDTH-1:0];
        REG_RING_RPTR: begin
          if ({i_apb_pwdata[ADDR_WIDTH-1:POINTER_LSB], 3'd0} < {ring_size_r, 12'd0}) begin
            ring_rdptr_nxt = i_apb_pwdata[ADDR_WIDTH-1:POINTER_LSB];
          end
        end
        default: ;
      endcase
    end

    if (ring_write && !busy) begin
      if (offset == REG_RING_BASE) begin
        ring_base_nxt = i_apb_pwdata[ADDR_WIDTH-1:RING_FIELD_LSB];
      end else begin
        ring_size_nxt = i_apb_pwdata[ADDR_WIDTH-1:RING_FIELD_LSB];
      end
      ring_rdptr_nxt   = '0;
      ring_restart_nxt = 1'b1;
    end

    // Set status bits after the clears so that a set wins
    if (err_events != '0) begin
      err_status_nxt = err_status_nxt | err_events;
      int_status_nxt[INT_ERROR_BIT] = 1'b1;
    end
    if (record_written) begin
      int_status_nxt[INT_DONE_BIT] = 1'b1;
    end
    if (push_request && push_invalid) begin
      err_push_nxt = push_check;
    end
    if (error_abort) begin
      err_job_nxt = '0;
      err_job_nxt[ERR_JOB_TAG_LSB+:TAG_WIDTH] = o_job_table[abort_error.job].tag;
      err_job_nxt[ERR_JOB_CODE_LSB+:STATUS_WIDTH] = abort_error.code;
      err_job_nxt[ERR_JOB_RESP_LSB+:AXI_RESP_WIDTH] = error_resp;
      err_job_nxt[ERR_JOB_CAUSE_LSB+:CAND_CAUSE_WIDTH] = error_cause;
      err_addr_nxt = error_addr;
    end
  end

  // Staging register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_y_base_r <= '0;
      src_y_stride_r <= '0;
      src_cb_base_r <= '0;
      src_cb_stride_r <= '0;
      src_cr_base_r <= '0;
      src_cr_stride_r <= '0;
      rec_y_base_r <= '0;
      rec_y_stride_r <= '0;
      rec_cb_base_r <= '0;
      rec_cb_stride_r <= '0;
      rec_cr_base_r <= '0;
      rec_cr_stride_r <= '0;
      width_r <= '0;
      height_r <= '0;
      first_r <= '0;
      count_r <= '0;
      frame_type_r <= '0;
      qp_r <= '0;
      tag_r <= '0;
      frame_number_r <= '0;
    end else if (write_access && full_strobe) begin
      case (offset)
        REG_JOB_SRC_Y_BASE: src_y_base_r <= i_apb_pwdata;
        REG_JOB_SRC_Y_STRIDE: src_y_stride_r <= i_apb_pwdata[STRIDE_WIDTH-1:0];
        REG_JOB_SRC_CB_BASE: src_cb_base_r <= i_apb_pwdata;
        REG_JOB_SRC_CB_STRIDE: src_cb_stride_r <= i_apb_pwdata[STRIDE_WIDTH-1:0];
        REG_JOB_SRC_CR_BASE: src_cr_base_r <= i_apb_pwdata;
        REG_JOB_SRC_CR_STRIDE: src_cr_stride_r <= i_apb_pwdata[STRIDE_WIDTH-1:0];
        REG_JOB_REC_Y_BASE: rec_y_base_r <= i_apb_pwdata;
        REG_JOB_REC_Y_STRIDE: rec_y_stride_r <= i_apb_pwdata[STRIDE_WIDTH-1:0];
        REG_JOB_REC_CB_BASE: rec_cb_base_r <= i_apb_pwdata;
        REG_JOB_REC_CB_STRIDE: rec_cb_stride_r <= i_apb_pwdata[STRIDE_WIDTH-1:0];
        REG_JOB_REC_CR_BASE: rec_cr_base_r <= i_apb_pwdata;
        REG_JOB_REC_CR_STRIDE: rec_cr_stride_r <= i_apb_pwdata[STRIDE_WIDTH-1:0];
        REG_JOB_PICTURE: begin
          width_r  <= i_apb_pwdata[JOB_PICTURE_WIDTH_LSB+:PICTURE_FIELD_WIDTH];
          height_r <= i_apb_pwdata[JOB_PICTURE_HEIGHT_LSB+:PICTURE_FIELD_WIDTH];
        end
        REG_JOB_SLICE: begin
          first_r <= i_apb_pwdata[JOB_SLICE_FIRST_LSB+:CTU_FIELD_WIDTH];
          count_r <= i_apb_pwdata[JOB_SLICE_COUNT_LSB+:CTU_FIELD_WIDTH];
        end
        REG_JOB_CODING: begin
          frame_type_r <= i_apb_pwdata[JOB_CODING_FRAME_TYPE_LSB+:FRAME_TYPE_WIDTH];
          qp_r <= i_apb_pwdata[JOB_CODING_QP_LSB+:QP_WIDTH];
          tag_r <= i_apb_pwdata[JOB_CODING_TAG_LSB+:TAG_WIDTH];
        end
        REG_JOB_FRAME: frame_number_r <= i_apb_pwdata[JOB_FRAME_NUMBER_LSB+:FRAME_NUMBER_WIDTH];
        default: ;
      endcase
    end
  end

  // Select the read data
  always_comb begin
    read_data = '0;
    case (offset)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_CTRL: read_data[CTRL_ENABLE_BIT] = enable_r;
      REG_STATUS: begin
        read_data[STATUS_BUSY_BIT] = busy;
        read_data[STATUS_ABORTING_BIT] = aborting;
        read_data[STATUS_QUEUE_FULL_BIT] = push_full;
        read_data[STATUS_CPL_VALID_BIT] = cpl_valid;
        read_data[STATUS_QUEUE_LEVEL_LSB+:LEVEL_WIDTH] = queue_level;
        read_data[STATUS_IN_FLIGHT_LSB+:LEVEL_WIDTH] = in_flight;
        read_data[STATUS_CPL_LEVEL_LSB+:LEVEL_WIDTH] = cpl_level;
      end
      REG_INT_STATUS: read_data[1:0] = int_status_r;
      REG_INT_ENABLE: read_data[1:0] = int_enable_r;
      REG_ERR_STATUS: read_data[ERR_STATUS_WIDTH-1:0] = err_status_r;
      REG_ERR_PUSH: read_data[PUSH_CHECK_WIDTH-1:0] = err_push_r;
      REG_ERR_JOB: read_data = err_job_r;
      REG_ERR_ADDR: read_data = err_addr_r;
      REG_RING_BASE: read_data[ADDR_WIDTH-1:RING_FIELD_LSB] = ring_base_r;
      REG_RING_SIZE: read_data[ADDR_WIDTH-1:RING_FIELD_LSB] = ring_size_r;
      REG_RING_WPTR: read_data = i_ring_wrptr;
      REG_RING_RPTR: read_data[ADDR_WIDTH-1:POINTER_LSB] = ring_rdptr_r;
      REG_CPL_INFO: begin
        if (cpl_valid) begin
          read_data[CPL_INFO_TAG_LSB+:TAG_WIDTH] = cpl_head.tag;
          read_data[CPL_INFO_STATUS_LSB+:STATUS_WIDTH] = cpl_head.status;
          read_data[CPL_INFO_VALID_BIT] = 1'b1;
        end
      end
      REG_CPL_LENGTH: read_data = cpl_valid ? cpl_head.length : '0;
      REG_CPL_OFFSET: read_data = cpl_valid ? cpl_head.offset : '0;
      REG_JOB_SRC_Y_BASE: read_data = src_y_base_r;
      REG_JOB_SRC_Y_STRIDE: read_data[STRIDE_WIDTH-1:0] = src_y_stride_r;
      REG_JOB_SRC_CB_BASE: read_data = src_cb_base_r;
      REG_JOB_SRC_CB_STRIDE: read_data[STRIDE_WIDTH-1:0] = src_cb_stride_r;
      REG_JOB_SRC_CR_BASE: read_data = src_cr_base_r;
      REG_JOB_SRC_CR_STRIDE: read_data[STRIDE_WIDTH-1:0] = src_cr_stride_r;
      REG_JOB_REC_Y_BASE: read_data = rec_y_base_r;
      REG_JOB_REC_Y_STRIDE: read_data[STRIDE_WIDTH-1:0] = rec_y_stride_r;
      REG_JOB_REC_CB_BASE: read_data = rec_cb_base_r;
      REG_JOB_REC_CB_STRIDE: read_data[STRIDE_WIDTH-1:0] = rec_cb_stride_r;
      REG_JOB_REC_CR_BASE: read_data = rec_cr_base_r;
      REG_JOB_REC_CR_STRIDE: read_data[STRIDE_WIDTH-1:0] = rec_cr_stride_r;
      REG_JOB_PICTURE: begin
        read_data[JOB_PICTURE_WIDTH_LSB+:PICTURE_FIELD_WIDTH]  = width_r;
        read_data[JOB_PICTURE_HEIGHT_LSB+:PICTURE_FIELD_WIDTH] = height_r;
      end
      REG_JOB_SLICE: begin
        read_data[JOB_SLICE_FIRST_LSB+:CTU_FIELD_WIDTH] = first_r;
        read_data[JOB_SLICE_COUNT_LSB+:CTU_FIELD_WIDTH] = count_r;
      end
      REG_JOB_CODING: begin
        read_data[JOB_CODING_FRAME_TYPE_LSB+:FRAME_TYPE_WIDTH] = frame_type_r;
        read_data[JOB_CODING_QP_LSB+:QP_WIDTH] = qp_r;
        read_data[JOB_CODING_TAG_LSB+:TAG_WIDTH] = tag_r;
      end
      REG_JOB_FRAME: read_data[JOB_FRAME_NUMBER_LSB+:FRAME_NUMBER_WIDTH] = frame_number_r;
      default: ;
    endcase
  end

  // Report the end of the access
  assign pslverr_nxt = !mapped || (write_access && !full_strobe) || ring_refused
      || (push_request && !push_accept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
    end else begin
      pready_r  <= access;
      pslverr_r <= access && pslverr_nxt;
      prdata_r  <= read_access ? read_data : '0;
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      int_status_r <= '0;
      int_enable_r <= '0;
      err_status_r <= '0;
      err_push_r <= '0;
      err_job_r <= '0;
      err_addr_r <= '0;
      ring_base_r <= '0;
      ring_size_r <= '0;
      ring_rdptr_r <= '0;
      ring_restart_r <= 1'b0;
      // A push whose access edge ends the reset reads this register before its first load, so it
      // resets to the checks of the reset values.
      static_check_r <= RESET_CHECK;
    end else begin
      enable_r <= enable_nxt;
      int_status_r <= int_status_nxt;
      int_enable_r <= int_enable_nxt;
      err_status_r <= err_status_nxt;
      err_push_r <= err_push_nxt;
      err_job_r <= err_job_nxt;
      err_addr_r <= err_addr_nxt;
      ring_base_r <= ring_base_nxt;
      ring_size_r <= ring_size_nxt;
      ring_rdptr_r <= ring_rdptr_nxt;
      ring_restart_r <= ring_restart_nxt;
      static_check_r <= static_check;
    end
  end

  // Job queue and completion FIFO
  gve_regs_queue u_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (enable_r),
      .i_push          (push_accept),
      .i_push_desc     (push_desc),
      .i_abort_start   (abort_start),
      .i_abort_error   (abort_error),
      .i_cpl_pop       (cpl_pop),
      .o_job_table     (o_job_table),
      .o_job_valid     (o_job_valid),
      .o_start_valid   (o_start_valid),
      .o_start_job     (o_start_job),
      .i_start_ready   (i_start_ready),
      .i_done_valid    (i_done_valid),
      .i_done_job      (i_done_job),
      .i_done_status   (i_done_status),
      .i_done_length   (i_done_length),
      .i_done_offset   (i_done_offset),
      .i_fetch_idle    (i_fetch_idle),
      .i_pack_idle     (i_pack_idle),
      .o_stop          (o_stop),
      .o_flush         (o_flush),
      .o_aborting      (aborting),
      .o_queue_level   (queue_level),
      .o_in_flight     (in_flight),
      .o_cpl_level     (cpl_level),
      .o_cpl_head      (cpl_head),
      .o_record_written(record_written)
  );

  // Outputs
  assign o_apb_prdata = prdata_r;
  assign o_apb_pready = pready_r;
  assign o_apb_pslverr = pslverr_r;
  assign o_irq_done = int_status_r[INT_DONE_BIT] && int_enable_r[INT_DONE_BIT];
  assign o_irq_error = int_status_r[INT_ERROR_BIT] && int_enable_r[INT_ERROR_BIT];
  assign o_ring_base = {ring_base_r, 12'd0};
  assign o_ring_size = {ring_size_r, 12'd0};
  assign o_ring_rdptr = {ring_rdptr_r, 3'd0};
  assign o_ring_restart = ring_restart_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pready |-> $past(access))
  else $error("gve_regs: ready without an access edge");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |=> o_apb_pready)
  else $error("gve_regs: access edge without ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apb_pready |-> i_apb_psel && i_apb_penable)
  else $error("gve_regs: APB transfer ended before its ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && i_apb_penable && !o_apb_pready |=> $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && $stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  ))
  else $error("gve_regs: APB request changed during its access phase");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_accept |-> !aborting)
  else $error("gve_regs: push accepted during an abort");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_start |=> aborting)
  else $error("gve_regs: abort did not start");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_write && !busy |=> o_ring_restart)
  else $error("gve_regs: ring restart not signalled");

  // Reset cycles are not disabled here, because they are what this checks
  assert property (@(posedge i_clk) !i_rst_n |=> !o_apb_pready && !o_start_valid && !o_stop
      && !o_flush && !o_ring_restart && !o_irq_done && !o_irq_error)
  else $error("gve_regs: an output offers or accepts a transfer in a reset cycle");

  // Reset cycles are not disabled here either, because the reset value is what this checks
  assert property (@(posedge i_clk) !i_rst_n |=> static_check_r == static_check)
  else $error("gve_regs: registered push checks disagree with the staging registers after reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {ring_rdptr_r, 3'd0} < {ring_size_r, 12'd0} || ring_rdptr_r == '0)
  else $error("gve_regs: read pointer outside the ring");
`endif

endmodule
