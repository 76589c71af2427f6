// Register unit types

package gve_regs_pkg;

  localparam int QUEUE_PTR_WIDTH = gve_job_pkg::JOB_INDEX_WIDTH + 1;
  localparam int CPL_COUNT_WIDTH = $clog2(gve_job_pkg::CPL_DEPTH + 1);

  typedef logic [QUEUE_PTR_WIDTH-1:0] queue_ptr_t;

  // Abort sequence
  typedef enum logic [1:0] {
    ABORT_IDLE  = 2'd0,
    ABORT_DRAIN = 2'd1,
    ABORT_FLUSH = 2'd2,
    ABORT_WRITE = 2'd3
  } abort_state_e;

  // Error that starts an abort
  typedef struct packed {
    logic                     valid;
    gve_pkg::job_idx_t        job;
    gve_job_pkg::job_status_e code;
  } abort_error_t;

  // Completion report of a job whose record is still waiting
  typedef struct packed {
    gve_job_pkg::job_status_e             status;
    logic [gve_job_pkg::LENGTH_WIDTH-1:0] length;
    logic [gve_job_pkg::OFFSET_WIDTH-1:0] offset;
  } done_entry_t;

endpackage
