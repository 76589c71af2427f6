// Arithmetic coder internal types

package gve_cabac_pkg;

  import gve_pkg::*;

  // Coder state widths
  localparam int unsigned BITS_LEFT_W = 5;
  localparam int unsigned BITS_LEFT_INIT = 23;
  localparam int unsigned BITS_LEFT_WRITE = 12;
  localparam int unsigned LPS_SCALE_W = 8;

  // The low register is held shifted left by (bitsLeft - 5), so the lead byte
  // and its carry always sit in bits 27..19 and renormalization moves nothing.
  // Each addend is shifted into place instead.
  localparam int unsigned LOW_W = 28;
  localparam int unsigned LOW_ALIGN_BIAS = 5;
  localparam int unsigned LEAD_W = 9;
  localparam int unsigned LEAD_LSB = LOW_W - LEAD_W;
  localparam int unsigned ADDEND_W = RANGE_W + BYPASS_LANES;
  localparam int unsigned ALIGN_W = 5;
  localparam int unsigned TAIL_W = 16;

  typedef logic [BITS_LEFT_W-1:0] bits_left_t;
  typedef logic [RANGE_W-1:0] range_t;
  typedef logic [LOW_W-1:0] low_t;

  // Context stage to range stage
  typedef struct packed {
    bin_kind_e               kind;
    logic                    value;
    logic [BYPASS_LANES-1:0] bypass;
    logic [2:0]              bypass_count;
    logic                    start;
    job_idx_t                job;
  } coded_bin_t;

  // Range stage to low stage
  typedef struct packed {
    logic                start;
    logic [ADDEND_W-1:0] addend;
    logic [ALIGN_W-1:0]  align;
    logic                write_out;
    logic                flush;
    logic [TAIL_W-1:0]   tail_mask;
    logic [TAIL_W-1:0]   tail_stop;
    logic                tail_two;
    job_idx_t            job;
  } low_op_t;

  // Low stage to carry stage
  typedef struct packed {
    logic              start;
    logic              write_out;
    logic [LEAD_W-1:0] lead;
    logic              flush;
    logic              carry;
    logic [TAIL_W-1:0] tail;
    logic              tail_two;
    job_idx_t          job;
  } lead_op_t;

  // Bytes released by one carry step, emitted in field order
  typedef struct packed {
    logic                 first_valid;
    logic [7:0]           first;
    logic                 run_valid;
    logic [7:0]           run_value;
    logic [RUN_CNT_W-1:0] run_count;
    logic                 second_valid;
    logic [7:0]           second;
    logic                 tail_valid;
    logic                 tail_two;
    logic [TAIL_W-1:0]    tail;
    job_idx_t             job;
  } byte_group_t;

  localparam int unsigned GROUP_SLOTS = 5;

endpackage
