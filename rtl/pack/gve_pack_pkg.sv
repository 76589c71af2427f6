// Packer types

package gve_pack_pkg;

  localparam int WORD_WIDTH = 64;
  localparam int WORD_BYTES = 8;
  localparam int BYTE_WIDTH = 8;
  localparam int BYTE_INDEX_WIDTH = 3;
  localparam int BYTE_COUNT_WIDTH = 4;
  localparam int OFFSET_WIDTH = 32;
  localparam int LENGTH_WIDTH = 32;
  localparam int WORD_ADDR_WIDTH = OFFSET_WIDTH - BYTE_INDEX_WIDTH;

  // Bitstream bursts
  localparam int STREAM_MAX_BEATS = gve_job_pkg::AXI_MAX_BITSTREAM_BEATS;
  localparam int STREAM_LEN_WIDTH = 4;
  localparam int STREAM_BEAT_COUNT_WIDTH = STREAM_LEN_WIDTH + 1;
  // The coder makes well under one byte per cycle, so a burst drains long before the next one
  // fills, and one burst of buffer is enough.
  localparam int STREAM_BUFFER_DEPTH = STREAM_MAX_BEATS;
  localparam int STREAM_BURST_DEPTH = 4;
  localparam int PAGE_WORD_WIDTH = 9;

  // Recon bursts
  localparam int RECON_MAX_BEATS = 4;
  localparam int RECON_LEN_WIDTH = 2;
  // The recon queue must hold the three beats of the address pipeline and an open burst.
  localparam int RECON_BUFFER_DEPTH = 2 * RECON_MAX_BEATS;
  localparam int RECON_BURST_DEPTH = 4;

  // Outstanding writes
  localparam int OUTSTANDING_WIDTH = $clog2(gve_job_pkg::AXI_MAX_WRITES_PER_ID + 1);
  localparam int ORDER_DEPTH = 2 * gve_job_pkg::AXI_MAX_WRITES_PER_ID;

  // Slice header
  localparam int HEADER_BYTES = 16;
  localparam logic [BYTE_WIDTH-1:0] HEADER_MAGIC_FIRST = 8'h47;
  localparam logic [BYTE_WIDTH-1:0] HEADER_MAGIC_SECOND = 8'h56;
  localparam logic [BYTE_WIDTH-1:0] FORMAT_VERSION = 8'd1;
  localparam int HEADER_FIELD_WIDTH = 16;

  typedef logic [WORD_WIDTH-1:0] word_t;
  typedef logic [OFFSET_WIDTH-1:0] offset_t;
  typedef logic [LENGTH_WIDTH-1:0] length_t;
  typedef logic [WORD_ADDR_WIDTH-1:0] word_addr_t;

  // Packed bitstream word
  typedef struct packed {
    word_t             data;
    logic              first;
    logic              last;
    gve_pkg::job_idx_t job;
    length_t           length;
  } stream_word_t;

  // Bitstream burst ready for its AW
  typedef struct packed {
    offset_t                     offset;
    offset_t                     end_offset;
    logic [STREAM_LEN_WIDTH-1:0] len;
    logic                        slice_last;
    gve_pkg::job_idx_t           job;
  } stream_burst_t;

  // Slice waiting for its last write response
  typedef struct packed {
    gve_pkg::job_idx_t job;
    length_t           length;
    offset_t           offset;
  } slice_info_t;

  // Recon beat with its byte strobes
  typedef struct packed {
    word_t                 data;
    logic [WORD_BYTES-1:0] strobe;
  } recon_word_t;

  // Recon burst ready for its AW
  typedef struct packed {
    word_addr_t                 addr;
    logic [RECON_LEN_WIDTH-1:0] len;
    gve_pkg::job_idx_t          job;
    logic                       job_last;
  } recon_burst_t;

  // Recon beat on its way through the address pipeline
  typedef struct packed {
    gve_pkg::job_idx_t job;
    logic              job_last;
    logic              close;
    logic              row_start;
  } recon_stage_t;

  // Write data owed to an accepted AW
  typedef enum logic {
    SOURCE_STREAM = 1'b0,
    SOURCE_RECON  = 1'b1
  } source_e;

  typedef struct packed {
    source_e                     source;
    logic [STREAM_LEN_WIDTH-1:0] len;
  } order_t;

  // Write response bookkeeping
  typedef struct packed {
    offset_t           end_offset;
    logic              slice_last;
    gve_pkg::job_idx_t job;
  } stream_pending_t;

  typedef struct packed {
    gve_pkg::job_idx_t job;
    logic              job_last;
  } recon_pending_t;

endpackage
