// Fetch unit types

package gve_fetch_pkg;

  import gve_pkg::*;

  // Source buffer geometry
  // A word holds one 8-byte column of four consecutive rows of one plane.
  localparam int unsigned STRIP_ROWS = 4;
  localparam int unsigned WORD_BITS = STRIP_ROWS * LANES * PIX_W;
  localparam int unsigned SLOT_WORDS = 64;
  localparam int unsigned WORD_ADDR_W = 6;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned READERS = 3;
  localparam int unsigned READER_XFM = 0;
  localparam int unsigned READER_INV = 1;
  localparam int unsigned READER_PRE = 2;

  // Plane placement inside a slot, in words
  localparam logic [WORD_ADDR_W-1:0] LUMA_BASE = 6'd0;
  localparam logic [WORD_ADDR_W-1:0] CB_BASE = 6'd32;
  localparam logic [WORD_ADDR_W-1:0] CR_BASE = 6'd40;

  // Read port prefetch rings
  // A 32-wide strip of the transform and inverse ports holds four words while
  // the next strip's first word is fetched. Pre-selection reads at most two
  // words per strip.
  localparam int unsigned RING_WORDS = 5;
  localparam int unsigned PRE_RING_WORDS = 3;

  // AXI read limits
  localparam int unsigned MAX_READS = 4;
  localparam int unsigned READ_COUNT_W = 3;

  typedef logic [WORD_BITS-1:0] src_word_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  typedef enum logic [1:0] {
    PLANE_Y  = 2'd0,
    PLANE_CB = 2'd1,
    PLANE_CR = 2'd2
  } plane_e;

  // Key that names a CTU held in a slot
  typedef struct packed {
    job_idx_t              job;
    logic [CTU_ADDR_W-1:0] addr;
  } ctu_key_t;

  // One block for a read port
  // Word address of strip s and column c is base + s * pitch + c, with a pitch
  // of 4 words for luma and 2 for chroma.
  typedef struct packed {
    ctu_key_t   key;
    tag_t       tag;
    word_addr_t base;
    logic       chroma_pitch;
    logic [1:0] width_log2;
    logic [2:0] strips_minus1;
    logic       quarter;
    logic       half;
  } block_cmd_t;

  // Word layouts a read port can emit. Raster sends each row of the block,
  // sub sends the even rows and columns of a 16x16 area as an 8x8 block,
  // column sends lane 7 of eight rows (two strips) and row sends row 3 of one
  // word.
  typedef enum logic [1:0] {
    FORM_RASTER = 2'd0,
    FORM_SUB    = 2'd1,
    FORM_COLUMN = 2'd2,
    FORM_ROW    = 2'd3
  } block_form_e;

  // Pre-selection source request: one 8x8 raster block (two strips), one
  // subsampled 8x8 block (four strips, two words wide), one column beat or
  // one row beat, placed by its first strip and word column in the CTU luma
  typedef struct packed {
    ctu_key_t    key;
    block_form_e form;
    logic [2:0]  strip;
    logic [1:0]  column;
  } src_pre_req_t;

  // Job fields that the source read ports use
  typedef struct packed {
    tag_t              tag;
    ctu_key_t          key;
    cu_size_e          size;
    logic [ZIDX_W-1:0] zidx;
    logic              chroma;
  } src_job_t;

  // One AXI read burst
  typedef struct packed {
    job_idx_t   job;
    logic       slot;
    plane_e     plane;
    logic [4:0] row;
    logic [1:0] col;
    logic [1:0] len;
    logic       ctu_last;
  } burst_t;

  // Candidate stream first beat and record header fields
  typedef struct packed {
    logic [1:0] x;
    logic [1:0] y;
    cu_size_e   size;
  } record_pos_t;

  localparam int unsigned RECORDS = 21;
  localparam int unsigned RECORD_IDX_W = 5;
  localparam int unsigned RECORD_32 = 20;

  typedef logic [RECORD_IDX_W-1:0] record_idx_t;

  // Candidate beat on its way into the buffer
  typedef struct packed {
    logic        table_idx;
    record_idx_t record;
    logic        cand;
    logic        chroma;
    logic [6:0]  index;
    logic        section_last;
    logic [63:0] data;
  } cand_beat_t;

  // Job fields that the candidate read ports use
  typedef struct packed {
    tag_t              tag;
    ctu_key_t          key;
    cu_size_e          size;
    logic [ZIDX_W-1:0] zidx;
    logic              chroma;
    logic              intra;
    logic              cand;
  } cand_job_t;

  // Position of record r in stream order: quadrants of a 16x16 record and
  // its four 8x8 records, then the 32x32 record
  function automatic record_pos_t record_position(int unsigned record);
    record_pos_t position;
    int unsigned quadrant;
    int unsigned child;
    position = '0;
    if (record == RECORD_32) begin
      position.size = CU_32;
    end else begin
      quadrant = record / 5;
      child = record % 5;
      position.x = 2'((quadrant % 2) * 2);
      position.y = 2'((quadrant / 2) * 2);
      if (child == 0) begin
        position.size = CU_16;
      end else begin
        position.size = CU_8;
        position.x = position.x + 2'((child - 1) % 2);
        position.y = position.y + 2'((child - 1) / 2);
      end
    end
    return position;
  endfunction

  // Candidate buffer
  localparam int unsigned CAND_BLOCKS = 48;
  localparam int unsigned CAND_BLOCK_W = 6;
  localparam int unsigned CAND_BLOCK_BEATS = 8;
  localparam int unsigned CAND_BANKS = 3;
  localparam int unsigned CAND_BANK_WORDS = 128;
  localparam int unsigned CAND_WORD_W = 7;
  localparam int unsigned CAND_TABLES = 2;

  typedef logic [CAND_BLOCK_W-1:0] cand_block_t;

  // Beat i of block b is beat 8b + i of a space striped over the three banks,
  // so consecutive beats rotate through the banks. These tables give the bank
  // and word of beat 0 of every block.
  function automatic logic [CAND_BLOCKS-1:0][1:0] block_phase_table();
    logic [CAND_BLOCKS-1:0][1:0] table_value;
    for (int block = 0; block < CAND_BLOCKS; block++) begin
      table_value[block] = 2'((block * CAND_BLOCK_BEATS) % CAND_BANKS);
    end
    return table_value;
  endfunction

  function automatic logic [CAND_BLOCKS-1:0][CAND_WORD_W-1:0] block_word_table();
    logic [CAND_BLOCKS-1:0][CAND_WORD_W-1:0] table_value;
    for (int block = 0; block < CAND_BLOCKS; block++) begin
      table_value[block] = CAND_WORD_W'((block * CAND_BLOCK_BEATS) / CAND_BANKS);
    end
    return table_value;
  endfunction

  localparam logic [CAND_BLOCKS-1:0][1:0] BLOCK_PHASE = block_phase_table();
  localparam logic [CAND_BLOCKS-1:0][CAND_WORD_W-1:0] BLOCK_WORD = block_word_table();

  // Bank and word row of stripe position 0 to 9
  function automatic logic [1:0] stripe_bank(logic [3:0] position);
    case (position)
      4'd0, 4'd3, 4'd6, 4'd9: return 2'd0;
      4'd1, 4'd4, 4'd7: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  function automatic logic [1:0] stripe_row(logic [3:0] position);
    case (position)
      4'd0, 4'd1, 4'd2: return 2'd0;
      4'd3, 4'd4, 4'd5: return 2'd1;
      4'd6, 4'd7, 4'd8: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic logic [1:0] add_mod3(logic [1:0] value, logic [1:0] step);
    logic [2:0] sum;
    sum = {1'b0, value} + {1'b0, step};
    return (sum >= 3'd3) ? 2'(sum - 3'd3) : 2'(sum);
  endfunction

endpackage
