// Job queue and register types

package gve_job_pkg;

  // Several units and the testbench share these constants, and no one build
  // reads all of them, so unused-parameter warnings are waived for the package.
  /* verilator lint_off UNUSEDPARAM */

  // Queue and FIFO sizes
  localparam int QUEUE_DEPTH = 8;
  localparam int JOB_INDEX_WIDTH = 3;
  localparam int CPL_DEPTH = 8;
  localparam int LEVEL_WIDTH = 4;

  // Field widths
  localparam int APB_ADDR_WIDTH = 12;
  localparam int REG_WIDTH = 32;
  localparam int ADDR_WIDTH = 32;
  localparam int WORD_ADDR_WIDTH = 29;
  localparam int STRIDE_WIDTH = 16;
  localparam int WORD_STRIDE_WIDTH = 13;
  localparam int PICTURE_FIELD_WIDTH = 12;
  localparam int PICTURE_WIDTH = 11;
  localparam int CTU_FIELD_WIDTH = 16;
  localparam int CTU_ADDR_WIDTH = 11;
  localparam int CTU_COUNT_WIDTH = 12;
  localparam int CTU_X_WIDTH = 6;
  localparam int CTU_Y_WIDTH = 6;
  localparam int QP_WIDTH = 6;
  localparam int TAG_WIDTH = 8;
  localparam int FRAME_NUMBER_WIDTH = 16;
  localparam int FRAME_TYPE_WIDTH = 2;
  localparam int STATUS_WIDTH = 3;
  localparam int LENGTH_WIDTH = 32;
  localparam int OFFSET_WIDTH = 32;
  localparam int PUSH_CHECK_WIDTH = 11;
  localparam int CAND_CAUSE_WIDTH = 3;
  localparam int AXI_RESP_WIDTH = 2;

  // Push check limits
  localparam int CHECK_MIN_SIZE = 8;
  localparam int CHECK_MAX_WIDTH = 1920;
  localparam int CHECK_MAX_HEIGHT = 1080;
  localparam int CHECK_MAX_QP = 51;
  localparam int CHECK_ALIGN = 8;
  localparam int RING_ALIGN = 4096;

  // Identification values
  localparam logic [REG_WIDTH-1:0] ID_VALUE = 32'h4756_4543;
  localparam logic [REG_WIDTH-1:0] VERSION_VALUE = 32'h0000_0101;

  // Register offsets
  typedef logic [APB_ADDR_WIDTH-1:0] reg_offset_t;

  localparam reg_offset_t REG_ID = 12'h000;
  localparam reg_offset_t REG_VERSION = 12'h004;
  localparam reg_offset_t REG_CTRL = 12'h008;
  localparam reg_offset_t REG_STATUS = 12'h00C;
  localparam reg_offset_t REG_INT_STATUS = 12'h010;
  localparam reg_offset_t REG_INT_ENABLE = 12'h014;
  localparam reg_offset_t REG_ERR_STATUS = 12'h018;
  localparam reg_offset_t REG_ERR_PUSH = 12'h01C;
  localparam reg_offset_t REG_ERR_JOB = 12'h020;
  localparam reg_offset_t REG_ERR_ADDR = 12'h024;
  localparam reg_offset_t REG_RING_BASE = 12'h040;
  localparam reg_offset_t REG_RING_SIZE = 12'h044;
  localparam reg_offset_t REG_RING_WPTR = 12'h048;
  localparam reg_offset_t REG_RING_RPTR = 12'h04C;
  localparam reg_offset_t REG_CPL_INFO = 12'h060;
  localparam reg_offset_t REG_CPL_LENGTH = 12'h064;
  localparam reg_offset_t REG_CPL_OFFSET = 12'h068;
  localparam reg_offset_t REG_JOB_SRC_Y_BASE = 12'h080;
  localparam reg_offset_t REG_JOB_SRC_Y_STRIDE = 12'h084;
  localparam reg_offset_t REG_JOB_SRC_CB_BASE = 12'h088;
  localparam reg_offset_t REG_JOB_SRC_CB_STRIDE = 12'h08C;
  localparam reg_offset_t REG_JOB_SRC_CR_BASE = 12'h090;
  localparam reg_offset_t REG_JOB_SRC_CR_STRIDE = 12'h094;
  localparam reg_offset_t REG_JOB_REC_Y_BASE = 12'h098;
  localparam reg_offset_t REG_JOB_REC_Y_STRIDE = 12'h09C;
  localparam reg_offset_t REG_JOB_REC_CB_BASE = 12'h0A0;
  localparam reg_offset_t REG_JOB_REC_CB_STRIDE = 12'h0A4;
  localparam reg_offset_t REG_JOB_REC_CR_BASE = 12'h0A8;
  localparam reg_offset_t REG_JOB_REC_CR_STRIDE = 12'h0AC;
  localparam reg_offset_t REG_JOB_PICTURE = 12'h0B0;
  localparam reg_offset_t REG_JOB_SLICE = 12'h0B4;
  localparam reg_offset_t REG_JOB_CODING = 12'h0B8;
  localparam reg_offset_t REG_JOB_FRAME = 12'h0BC;
  localparam reg_offset_t REG_JOB_PUSH = 12'h0C0;

  // CTRL fields
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int CTRL_ABORT_BIT = 1;

  // STATUS fields
  localparam int STATUS_BUSY_BIT = 0;
  localparam int STATUS_ABORTING_BIT = 1;
  localparam int STATUS_QUEUE_FULL_BIT = 2;
  localparam int STATUS_CPL_VALID_BIT = 3;
  localparam int STATUS_QUEUE_LEVEL_LSB = 8;
  localparam int STATUS_IN_FLIGHT_LSB = 12;
  localparam int STATUS_CPL_LEVEL_LSB = 16;

  // INT_STATUS and INT_ENABLE fields
  localparam int INT_DONE_BIT = 0;
  localparam int INT_ERROR_BIT = 1;

  // ERR_STATUS fields
  localparam int ERR_PUSH_FULL_BIT = 0;
  localparam int ERR_PUSH_INVALID_BIT = 1;
  localparam int ERR_PUSH_ABORT_BIT = 2;
  localparam int ERR_AXI_READ_BIT = 3;
  localparam int ERR_AXI_WRITE_BIT = 4;
  localparam int ERR_CAND_MALFORMED_BIT = 5;
  localparam int ERR_STATUS_WIDTH = 6;

  // ERR_PUSH check bits
  localparam int CHECK_WIDTH_BIT = 0;
  localparam int CHECK_HEIGHT_BIT = 1;
  localparam int CHECK_COUNT_BIT = 2;
  localparam int CHECK_RANGE_BIT = 3;
  localparam int CHECK_QP_BIT = 4;
  localparam int CHECK_FRAME_TYPE_BIT = 5;
  localparam int CHECK_SRC_ALIGN_BIT = 6;
  localparam int CHECK_REC_ALIGN_BIT = 7;
  localparam int CHECK_STRIDE_BIT = 8;
  localparam int CHECK_TAG_BIT = 9;
  localparam int CHECK_RING_BIT = 10;

  // ERR_JOB fields
  localparam int ERR_JOB_TAG_LSB = 0;
  localparam int ERR_JOB_CODE_LSB = 8;
  localparam int ERR_JOB_RESP_LSB = 12;
  localparam int ERR_JOB_CAUSE_LSB = 16;

  // CPL_INFO fields
  localparam int CPL_INFO_TAG_LSB = 0;
  localparam int CPL_INFO_STATUS_LSB = 8;
  localparam int CPL_INFO_VALID_BIT = 31;

  // Staging register fields
  localparam int JOB_PICTURE_WIDTH_LSB = 0;
  localparam int JOB_PICTURE_HEIGHT_LSB = 16;
  localparam int JOB_SLICE_FIRST_LSB = 0;
  localparam int JOB_SLICE_COUNT_LSB = 16;
  localparam int JOB_CODING_FRAME_TYPE_LSB = 0;
  localparam int JOB_CODING_QP_LSB = 8;
  localparam int JOB_CODING_TAG_LSB = 16;
  localparam int JOB_FRAME_NUMBER_LSB = 0;

  // Candidate stream first beat
  localparam int CAND_TAG_LSB = 0;
  localparam int CAND_CTU_ADDR_LSB = 16;

  // Candidate stream record header beat
  localparam int CAND_X_LSB = 0;
  localparam int CAND_Y_LSB = 2;
  localparam int CAND_SIZE_LSB = 4;
  localparam int CAND_COUNT_LSB = 6;
  localparam int CAND_MV_WIDTH = 12;
  localparam int CAND_MV0_X_LSB = 16;
  localparam int CAND_MV0_Y_LSB = 28;
  localparam int CAND_MV1_X_LSB = 40;
  localparam int CAND_MV1_Y_LSB = 52;
  localparam int CAND_MAX_COUNT = 2;
  localparam int MV_MIN = -128;
  localparam int MV_MAX = 127;

  // AXI usage
  localparam logic [1:0] AXI_ID_READ = 2'd0;
  localparam logic [1:0] AXI_ID_BITSTREAM = 2'd0;
  localparam logic [1:0] AXI_ID_RECON = 2'd1;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;
  localparam int AXI_MAX_READS = 4;
  localparam int AXI_MAX_WRITES_PER_ID = 4;
  localparam int AXI_MAX_BITSTREAM_BEATS = 16;

  typedef logic [JOB_INDEX_WIDTH-1:0] job_index_t;
  typedef logic [LEVEL_WIDTH-1:0] level_t;
  typedef logic [TAG_WIDTH-1:0] job_tag_t;
  typedef logic [WORD_ADDR_WIDTH-1:0] word_addr_t;
  typedef logic [WORD_STRIDE_WIDTH-1:0] word_stride_t;
  typedef logic [CTU_ADDR_WIDTH-1:0] ctu_addr_t;
  typedef logic [PUSH_CHECK_WIDTH-1:0] push_check_t;

  typedef enum logic [FRAME_TYPE_WIDTH-1:0] {
    FRAME_I = 2'd0,
    FRAME_P = 2'd1
  } frame_type_e;

  typedef enum logic [STATUS_WIDTH-1:0] {
    JOB_OK          = 3'd0,
    JOB_READ_ERROR  = 3'd1,
    JOB_WRITE_ERROR = 3'd2,
    JOB_MALFORMED   = 3'd3,
    JOB_ABORTED     = 3'd4,
    JOB_DISCARDED   = 3'd5
  } job_status_e;

  typedef enum logic [CAND_CAUSE_WIDTH-1:0] {
    CAUSE_NONE        = 3'd0,
    CAUSE_TUSER       = 3'd1,
    CAUSE_CTU_ADDR    = 3'd2,
    CAUSE_ORDER       = 3'd3,
    CAUSE_COUNT       = 3'd4,
    CAUSE_MV          = 3'd5,
    CAUSE_TLAST_EARLY = 3'd6,
    CAUSE_TLAST_LATE  = 3'd7
  } cand_cause_e;

  typedef enum logic [1:0] {
    CAND_SIZE_8  = 2'd0,
    CAND_SIZE_16 = 2'd1,
    CAND_SIZE_32 = 2'd2
  } cand_size_e;

  // Queue entry contents
  // Bases and strides are held in 8-byte units because the push check has
  // already refused any job whose addresses or strides are not 8-byte aligned.
  typedef struct packed {
    word_addr_t src_y_base;
    word_stride_t src_y_stride;
    word_addr_t src_cb_base;
    word_stride_t src_cb_stride;
    word_addr_t src_cr_base;
    word_stride_t src_cr_stride;
    word_addr_t rec_y_base;
    word_stride_t rec_y_stride;
    word_addr_t rec_cb_base;
    word_stride_t rec_cb_stride;
    word_addr_t rec_cr_base;
    word_stride_t rec_cr_stride;
    logic [PICTURE_WIDTH-1:0] width;
    logic [PICTURE_WIDTH-1:0] height;
    ctu_addr_t first_ctu;
    logic [CTU_COUNT_WIDTH-1:0] ctu_count;
    frame_type_e frame_type;
    logic [QP_WIDTH-1:0] qp;
    job_tag_t tag;
    logic [FRAME_NUMBER_WIDTH-1:0] frame_number;
  } job_desc_t;

  // Completion FIFO record
  typedef struct packed {
    job_tag_t tag;
    job_status_e status;
    logic [LENGTH_WIDTH-1:0] length;
    logic [OFFSET_WIDTH-1:0] offset;
  } cpl_record_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
