// Rate estimator types

package gve_rate_pkg;

  import gve_pkg::*;

  // The rate estimator and the decision controller each use part of these
  /* verilator lint_off UNUSEDPARAM */

  // Record sequence numbers count CU records replayed into a bank half
  localparam int unsigned SEQ_W = 8;

  typedef logic [SEQ_W-1:0] seq_t;

  // Bank channel entries from the decision controller
  // A gate travels with every RDO job and names the record count that the
  // job's half must reach before the job is costed. The other kinds are bank
  // operations that a half applies when its replay count reaches seq.
  typedef enum logic [2:0] {
    BANK_GATE         = 3'd0,
    BANK_SNAP_QUAD    = 3'd1,
    BANK_SNAP_CTU     = 3'd2,
    BANK_RESTORE_QUAD = 3'd3,
    BANK_RESTORE_CTU  = 3'd4,
    BANK_RESET        = 3'd5
  } bank_kind_e;

  // A gate of a 16x16 or 32x32 luma job also names the context of the node's
  // split_cu_flag, which the job is costed with
  typedef struct packed {
    bank_kind_e kind;
    logic       luma;
    logic       chroma;
    seq_t       seq;
    logic       split_coded;
    logic [1:0] split_inc;
  } bank_op_t;

  // Part of a CU record on the replay port. An 8x8 CU's luma part reaches only
  // the luma lane and its chroma part only the chroma lane, while a
  // regenerated CU is replayed whole.
  typedef enum logic [1:0] {
    PART_WHOLE  = 2'd0,
    PART_LUMA   = 2'd1,
    PART_CHROMA = 2'd2
  } record_part_e;

  // Replay beat as the lane FIFOs keep it
  // A lane walks only the context-coded bins, so a level is kept as its
  // magnitude saturated at 3, and a motion vector difference as the two flags
  // of each component. A header beat travels in the low bits of the group.
  localparam int unsigned REPLAY_LEVEL_W = 2;

  typedef struct packed {
    cu_size_e   size;
    logic       split0_coded;
    logic       split0;
    logic [1:0] split0_inc;
    logic       split1_coded;
    logic       split1;
    logic [1:0] split1_inc;
    logic       inter_slice;
    logic       intra;
    logic       mpm_flag;
    logic [1:0] mvd_nonzero;
    logic [1:0] mvd_above_one;
    logic       cbf_luma;
    logic       cbf_cb;
    logic       cbf_cr;
  } replay_header_t;

  typedef struct packed {
    comp_e                                     comp;
    tb_size_e                                  coded_size;
    logic                                      first;
    logic                                      last;
    logic [GROUP_IDX_W-1:0]                    group;
    logic [3:0]                                last_x;
    logic [3:0]                                last_y;
    logic [GROUP_SIZE-1:0][REPLAY_LEVEL_W-1:0] levels;
  } replay_group_t;

  typedef struct packed {
    logic          is_group;
    replay_group_t body;
  } replay_beat_t;

  localparam int unsigned REPLAY_HEADER_W = $bits(replay_header_t);

  // Narrow a record beat for a lane FIFO
  function automatic replay_beat_t replay_narrow(input syntax_beat_t beat);
    replay_beat_t narrow;
    replay_header_t header;
    mvd_comp_t [1:0] mvd;
    logic [LEVEL_W-1:0] magnitude;
    narrow = '0;
    header = '0;
    narrow.is_group = beat.is_group;
    if (beat.is_group) begin
      narrow.body.comp = beat.group.comp;
      narrow.body.coded_size = beat.group.coded_size;
      narrow.body.first = beat.group.first;
      narrow.body.last = beat.group.last;
      narrow.body.group = beat.group.group;
      narrow.body.last_x = beat.group.last_x;
      narrow.body.last_y = beat.group.last_y;
      for (int n = 0; n < GROUP_SIZE; n++) begin
        magnitude = beat.group.levels[n][LEVEL_W-1] ? -beat.group.levels[n] : beat.group.levels[n];
        narrow.body.levels[n] = (magnitude > LEVEL_W'(3)) ? 2'd3 : magnitude[1:0];
      end
    end else begin
      mvd = {beat.header.mvd.y, beat.header.mvd.x};
      header.size = beat.header.size;
      header.split0_coded = beat.header.split0_coded;
      header.split0 = beat.header.split0;
      header.split0_inc = beat.header.split0_inc;
      header.split1_coded = beat.header.split1_coded;
      header.split1 = beat.header.split1;
      header.split1_inc = beat.header.split1_inc;
      header.inter_slice = beat.header.inter_slice;
      header.intra = beat.header.intra;
      header.mpm_flag = beat.header.mpm_flag;
      for (int c = 0; c < 2; c++) begin
        header.mvd_nonzero[c] = (mvd[c] != '0);
        header.mvd_above_one[c] = (mvd[c] != '0) && (mvd[c] != mvd_comp_t'(1)) &&
            (mvd[c] != mvd_comp_t'(-1));
      end
      header.cbf_luma = beat.header.cbf_luma;
      header.cbf_cb = beat.header.cbf_cb;
      header.cbf_cr = beat.header.cbf_cr;
      narrow.body = replay_group_t'($bits(replay_group_t)'(header));
    end
    return narrow;
  endfunction

  // Widen a lane FIFO beat again
  // Levels come back as magnitudes and each difference as 0, 1 or 2, which
  // give the lane the same bins as the original beat.
  function automatic syntax_beat_t replay_widen(input replay_beat_t narrow);
    syntax_beat_t beat;
    replay_header_t header;
    mvd_comp_t [1:0] mvd;
    header = replay_header_t'(narrow.body[REPLAY_HEADER_W-1:0]);
    for (int c = 0; c < 2; c++) begin
      mvd[c] = mvd_comp_t'({
        header.mvd_above_one[c], header.mvd_nonzero[c] && !header.mvd_above_one[c]
      });
    end
    beat = '0;
    beat.is_group = narrow.is_group;
    beat.header.size = header.size;
    beat.header.split0_coded = header.split0_coded;
    beat.header.split0 = header.split0;
    beat.header.split0_inc = header.split0_inc;
    beat.header.split1_coded = header.split1_coded;
    beat.header.split1 = header.split1;
    beat.header.split1_inc = header.split1_inc;
    beat.header.inter_slice = header.inter_slice;
    beat.header.intra = header.intra;
    beat.header.mpm_flag = header.mpm_flag;
    beat.header.mvd = '{y: mvd[1], x: mvd[0]};
    beat.header.cbf_luma = header.cbf_luma;
    beat.header.cbf_cb = header.cbf_cb;
    beat.header.cbf_cr = header.cbf_cr;
    beat.group.comp = narrow.body.comp;
    beat.group.coded_size = narrow.body.coded_size;
    beat.group.first = narrow.body.first;
    beat.group.last = narrow.body.last;
    beat.group.group = narrow.body.group;
    beat.group.last_x = narrow.body.last_x;
    beat.group.last_y = narrow.body.last_y;
    for (int n = 0; n < GROUP_SIZE; n++) beat.group.levels[n] = LEVEL_W'(narrow.body.levels[n]);
    return beat;
  endfunction

  // Level group as the level FIFO keeps it
  // The job tag is left out because only the cost engine's order check reads
  // it. Fields are copied by name, so reordering level_group_t moves no bit.
  typedef struct packed {
    comp_e                              comp;
    tb_size_e                           coded_size;
    logic                               empty;
    logic                               first;
    logic                               last;
    logic [GROUP_IDX_W-1:0]             group;
    logic [3:0]                         last_x;
    logic [3:0]                         last_y;
    logic [GROUP_SIZE-1:0][LEVEL_W-1:0] levels;
  } level_body_t;

  // Drop the job tag of a level group
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic level_body_t level_body(input level_group_t group);
    level_body_t body;
    body.comp = group.comp;
    body.coded_size = group.coded_size;
    body.empty = group.empty;
    body.first = group.first;
    body.last = group.last;
    body.group = group.group;
    body.last_x = group.last_x;
    body.last_y = group.last_y;
    body.levels = group.levels;
    return body;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Join a job tag to a level group body
  function automatic level_group_t level_join(input tag_t tag, input level_body_t body);
    level_group_t group;
    group.tag = tag;
    group.comp = body.comp;
    group.coded_size = body.coded_size;
    group.empty = body.empty;
    group.first = body.first;
    group.last = body.last;
    group.group = body.group;
    group.last_x = body.last_x;
    group.last_y = body.last_y;
    group.levels = body.levels;
    return group;
  endfunction

  // One context bin applied by a replay lane
  typedef struct packed {
    ctx_idx_t ctx;
    logic     value;
  } ctx_bin_t;

  // Cost engine bin list
  localparam int unsigned COST_BINS = 42;
  localparam int unsigned COST_LANES = COST_BINS / 2;
  localparam int unsigned COST_SUM_W = 16;
  localparam int unsigned BYPASS_W = 10;

  typedef struct packed {
    logic     valid;
    ctx_idx_t ctx;
    logic     value;
  } cost_bin_t;

  // Slot indices inside the bin list
  localparam int unsigned BIN_CBF = 0;
  localparam int unsigned BIN_HEAD = 1;
  localparam int unsigned BIN_LAST = 1;
  localparam int unsigned BIN_CSBF = 15;
  localparam int unsigned BIN_SIG = 16;
  localparam int unsigned BIN_GT1 = 32;
  localparam int unsigned BIN_GT2 = 40;

  // Length of a level remainder codeword
  // The length follows from the quotient by the Rice parameter alone. An
  // escape code (quotient of 3 or more) has twice the bit length of the
  // quotient less 2, plus 2, bits ahead of its Rice suffix.
  function automatic logic [5:0] remainder_length(input logic [LEVEL_W-2:0] value,
                                                  input logic [2:0] rice);
    logic [LEVEL_W-2:0] quotient;
    logic [LEVEL_W-2:0] excess;
    logic [3:0] excess_bits;
    quotient = value >> rice;
    excess = quotient - (LEVEL_W - 1)'(2);
    excess_bits = '0;
    for (int i = 0; i < LEVEL_W - 1; i++) begin
      if (excess[i]) excess_bits = 4'(i + 1);
    end
    if (quotient < (LEVEL_W - 1)'(3)) return 6'(quotient) + 6'd1 + 6'(rice);
    return {1'b0, excess_bits, 1'b0} + 6'd2 + 6'(rice);
  endfunction

  // Modular comparison of record counts
  function automatic logic seq_reached(input seq_t count, input seq_t target);
    seq_t difference;
    difference = count - target;
    return !difference[SEQ_W-1];
  endfunction

  // Context adaptation after one bin
  function automatic ctx_state_t ctx_update(input ctx_state_t state, input logic value);
    ctx_state_t next;
    logic [PROB_W:0] headroom;
    logic [PROB_W-1:0] step;
    headroom = (PROB_W + 1)'(32768) - (PROB_W + 1)'(state.prob);
    if (value) begin
      step = (state.count < 2'd3) ? PROB_W'(headroom >> 4) : PROB_W'(headroom >> 7);
      next.prob = state.prob + step;
    end else begin
      step = (state.count < 2'd3) ? (state.prob >> 4) : (state.prob >> 7);
      next.prob = state.prob - step;
    end
    next.count = (state.count == 2'd3) ? 2'd3 : state.count + 2'd1;
    return next;
  endfunction

  function automatic ctx_state_t ctx_initial(input ctx_idx_t index);
    ctx_state_t state;
    state.prob  = {CTX_INIT[index], 7'd0};
    state.count = '0;
    return state;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
