// Rate cost engine

module gve_rate_cost
  import gve_pkg::*;
  import gve_bin_pkg::*;
  import gve_rate_pkg::*;
  import gve_rate_tables_pkg::COST_TAB;
  import gve_rate_tables_pkg::COST_TAB_W;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_flush,
    // Job descriptor with its gate
    input  logic                                        i_job_valid,
    input  rdo_job_t                                    i_job,
    input  logic                                        i_gate_valid,
    input  bank_op_t                                    i_gate,
    // A dropped job passes its gate, and its rate is thrown away
    input  logic                                        i_gate_pass,
    output logic                                        o_job_pop,
    // Levels of the job
    input  logic                                        i_level_valid,
    input  level_group_t                                i_level,
    output logic                                        o_level_pop,
    // Replay progress of both halves
    input  seq_t                                        i_luma_count,
    input  seq_t                                        i_chroma_count,
    input  logic                                        i_luma_op_valid,
    input  seq_t                                        i_luma_op_seq,
    input  logic                                        i_chroma_op_valid,
    input  seq_t                                        i_chroma_op_seq,
    // Frozen bank
    output logic                                        o_freeze,
    output bank_e                                       o_freeze_bank,
    output logic                                        o_freeze_chroma,
    input  logic         [NUM_CTX_LUMA-1:0][PROB_W-1:0] i_frozen,
    // Results in issue order
    output logic                                        o_rate_valid,
    input  logic                                        i_rate_ready,
    output rate_result_t                                o_rate
);

  localparam int unsigned ABS_W = LEVEL_W - 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FREEZE,
    ST_HEADER,
    ST_BLOCKS,
    ST_DRAIN,
    ST_RESULT
  } state_e;

  // Item in the pipeline: the job header or one level group
  typedef struct packed {
    logic         header;
    logic         chroma;
    logic         intra;
    logic         inter_slice;
    logic         mpm_flag;
    logic [1:0]   mpm_idx;
    mvd_t         mvd;
    logic         split_coded;
    logic [1:0]   split_inc;
    level_group_t group;
  } item_t;

  state_e state_r;
  state_e state_nxt;

  // Gate: the job's half has replayed the records it needs
  logic   gate_open;
  logic   luma_open;
  logic   chroma_open;

  assign luma_open = seq_reached(
      i_luma_count, i_gate.seq
  ) && !(i_luma_op_valid && i_luma_op_seq == i_luma_count);
  assign chroma_open = seq_reached(
      i_chroma_count, i_gate.seq
  ) && !(i_chroma_op_valid && i_chroma_op_seq == i_chroma_count);
  assign gate_open = i_gate_pass || (i_job.chroma ? chroma_open : luma_open);

  // Pipeline registers
  logic  valid0_r;
  item_t item0_r;
  logic  valid1_r;
  logic  valid2_r;
  logic  phase_r;
  logic  valid3_r;
  logic  push0;
  logic  move01;
  logic  move12;

  assign move12 = valid1_r && (!valid2_r || phase_r);
  assign move01 = valid0_r && (!valid1_r || move12);

  // Sequencer
  logic second_block_r;
  logic item_is_group;
  logic pipe_empty;

  assign pipe_empty = !valid0_r && !valid1_r && !valid2_r && !valid3_r;
  assign item_is_group = (state_r == ST_BLOCKS) && i_level_valid && (!valid0_r || move01);
  assign push0 = ((state_r == ST_HEADER) && (!valid0_r || move01)) || item_is_group;
  assign o_level_pop = item_is_group;
  assign o_freeze = (state_r == ST_IDLE) && i_job_valid && i_gate_valid && gate_open;
  assign o_freeze_bank = i_job.bank;
  assign o_freeze_chroma = i_job.chroma;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:   if (o_freeze) state_nxt = ST_FREEZE;
      ST_FREEZE: state_nxt = ST_HEADER;
      ST_HEADER: if (push0) state_nxt = ST_BLOCKS;
      ST_BLOCKS: begin
        if (item_is_group && i_level.last && (!i_job.chroma || second_block_r))
          state_nxt = ST_DRAIN;
      end
      ST_DRAIN:  if (pipe_empty) state_nxt = ST_RESULT;
      ST_RESULT: if (i_rate_ready) state_nxt = ST_IDLE;
      default:   state_nxt = ST_IDLE;
    endcase
  end

  assign o_job_pop = (state_r == ST_RESULT) && i_rate_ready;

  // Stage 0: capture
  item_t item_in;

  always_comb begin
    item_in = '0;
    item_in.header = (state_r == ST_HEADER);
    item_in.chroma = i_job.chroma;
    item_in.intra = i_job.intra;
    item_in.inter_slice = i_job.inter_slice;
    item_in.mpm_flag = i_job.mpm_flag;
    item_in.mpm_idx = i_job.mpm_idx;
    item_in.mvd = i_job.mvd;
    item_in.split_coded = i_gate.split_coded && !i_job.chroma;
    item_in.split_inc = i_gate.split_inc;
    item_in.group = i_level;
  end

  always_ff @(posedge i_clk) begin
    if (push0) item0_r <= item_in;
  end

  // Block state for the coded group flags and the last position
  logic [15:0] csbf_map_r;
  logic [GROUP_IDX_W-1:0] last_group_r;
  logic [3:0] last_pos_r;
  logic [1:0] c1_r;

  // Stage 1: significance, last position and coded group flag bins
  level_group_t group0;
  logic chroma0;
  coding_order_t order0;
  logic unused_signs0;
  logic [GROUP_SIZE-1:0] sig0;
  logic [GROUP_SIZE-1:0][ABS_W-1:0] packed0;
  logic [4:0] sig_count0;
  logic [GROUP_IDX_W-1:0] last_group0;
  logic [3:0] last_pos0;
  pos4_t group_xy0;
  logic [3:0] raster0;
  logic [1:0] csbf_next0;
  logic [15:0] csbf_map0;
  logic group_coded0;
  cost_bin_t [COST_BINS-1:0] bins1_nxt;
  logic [BYPASS_W-1:0] bypass1_nxt;
  mvd_comp_t [1:0] mvd0;

  assign group0 = item0_r.group;
  assign chroma0 = item0_r.chroma;
  assign last_group0 = group0.first ? group0.group : last_group_r;
  assign last_pos0 = group0.first ? diag4_index(
      '{x: group0.last_x[1:0], y: group0.last_y[1:0]}
  ) : last_pos_r;
  assign group_xy0 = group_pos(group0.group, group0.coded_size);
  assign raster0 = {group_xy0.y, group_xy0.x};
  assign csbf_map0 = group0.first ? 16'd0 : csbf_map_r;
  assign csbf_next0 = csbf_neighbours(csbf_map0, group0.group, group0.coded_size);
  assign mvd0 = {item0_r.mvd.y, item0_r.mvd.x};

  assign order0 = coding_order(group0.levels);
  assign sig0 = order0.sig;
  assign packed0 = order0.abs;
  assign sig_count0 = order0.count;
  assign unused_signs0 = ^order0.neg;

  // Only the length of a codeword is counted, so its bits stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic [2:0] x_prefix;
    logic [2:0] y_prefix;
    logic [2:0] cmax;
    logic infer_dc;
    logic csbf_coded;
    logic [3:0] sig_start;
    logic [1:0] prev_csbf;
    logic nonzero;
    logic above_one;
    codeword_t code;
    logic coded;

    bins1_nxt = '0;
    bypass1_nxt = '0;
    nonzero = 1'b0;
    above_one = 1'b0;
    code = '0;
    coded = 1'b0;
    group_coded0 = 1'b0;
    prev_csbf = csbf_next0;
    x_prefix = last_prefix(group0.last_x);
    y_prefix = last_prefix(group0.last_y);
    cmax = last_cmax(group0.coded_size);
    csbf_coded = !group0.first && (group0.group != '0);
    infer_dc = csbf_coded && (sig0[15:1] == '0);
    sig_start = group0.first ? last_pos0 : 4'd15;

    if (item0_r.header) begin
      // Unsplit flag of a 16x16 or 32x32 node, then the prediction syntax
      bins1_nxt[BIN_HEAD+5] = '{
          valid: item0_r.split_coded,
          ctx: CTX_SPLIT + ctx_idx_t'(item0_r.split_inc),
          value: 1'b0
      };
      if (!chroma0) begin
        bins1_nxt[BIN_HEAD] = '{
            valid: item0_r.inter_slice,
            ctx: CTX_INTER,
            value: !item0_r.intra
        };
        if (item0_r.intra) begin
          bins1_nxt[BIN_HEAD+1] = '{valid: 1'b1, ctx: CTX_MPM_FLAG, value: item0_r.mpm_flag};
          if (!item0_r.mpm_flag) bypass1_nxt = BYPASS_W'(5);
          else if (item0_r.mpm_idx == 2'd0) bypass1_nxt = BYPASS_W'(1);
          else bypass1_nxt = BYPASS_W'(2);
        end else begin
          for (int c = 0; c < 2; c++) begin
            nonzero = (mvd0[c] != '0);
            above_one = nonzero && (mvd0[c] != mvd_comp_t'(1)) && (mvd0[c] != mvd_comp_t'(-1));
            code = mvd_code(mvd0[c], above_one);
            bins1_nxt[BIN_HEAD+1+c] = '{valid: 1'b1, ctx: CTX_MVD_GT0, value: nonzero};
            bins1_nxt[BIN_HEAD+3+c] = '{valid: nonzero, ctx: CTX_MVD_GT1, value: above_one};
            if (nonzero) bypass1_nxt = bypass1_nxt + BYPASS_W'(code.length);
          end
        end
      end
    end else begin
      // Coded block flag on the first beat of a block
      if (group0.first) begin
        bins1_nxt[BIN_CBF].valid = 1'b1;
        bins1_nxt[BIN_CBF].value = !group0.empty;
        bins1_nxt[BIN_CBF].ctx = (chroma0 ? CTX_CBF_CHROMA : CTX_CBF_LUMA) +
            ctx_idx_t'(item0_r.intra);
      end

      if (!group0.empty) begin
        // Last position prefixes and suffixes
        if (group0.first) begin
          for (int i = 0; i < 7; i++) begin
            if (3'(i) <= x_prefix && 3'(i) < cmax) begin
              bins1_nxt[BIN_LAST+i] = '{
                  valid: 1'b1,
                  ctx: last_ctx(chroma0, 1'b0, group0.coded_size, 3'(i)),
                  value: (3'(i) < x_prefix)
              };
            end
            if (3'(i) <= y_prefix && 3'(i) < cmax) begin
              bins1_nxt[BIN_LAST+7+i] = '{
                  valid: 1'b1,
                  ctx: last_ctx(chroma0, 1'b1, group0.coded_size, 3'(i)),
                  value: (3'(i) < y_prefix)
              };
            end
          end
          if (x_prefix > 3'd3) bypass1_nxt = bypass1_nxt + BYPASS_W'(x_prefix[2:1]) - BYPASS_W'(1);
          if (y_prefix > 3'd3) bypass1_nxt = bypass1_nxt + BYPASS_W'(y_prefix[2:1]) - BYPASS_W'(1);
        end

        // Coded group flag between the last group and group 0
        group_coded0 = !csbf_coded || (sig0 != '0);
        bins1_nxt[BIN_CSBF] = '{
            valid: csbf_coded,
            ctx: (chroma0 ? CTX_CSBF_CHROMA : CTX_CSBF_LUMA) + ctx_idx_t'(|csbf_next0),
            value: (sig0 != '0)
        };

        // Significance flags below the last position
        for (int n = 0; n < GROUP_SIZE; n++) begin
          coded = group_coded0 && (group0.first ? (4'(n) < sig_start) : 1'b1) &&
              !(n == 0 && infer_dc);
          bins1_nxt[BIN_SIG+n] = '{
              valid: coded,
              ctx: sig_ctx(chroma0, group0.coded_size, group_xy0, group0.group, 4'(n), prev_csbf),
              value: sig0[n]
          };
        end

        // Signs
        bypass1_nxt = bypass1_nxt + BYPASS_W'(sig_count0);
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 1 registers
  cost_bin_t [COST_BINS-1:0] bins1_r;
  logic [BYPASS_W-1:0] bypass1_r;
  logic [GROUP_SIZE-1:0][ABS_W-1:0] packed1_r;
  logic [GROUP_SIZE-1:0][3:0] above1_r;
  logic [4:0] sig_count1_r;
  logic first1_r;
  logic chroma1_r;
  logic luma_outer1_r;
  logic levels1_r;

  always_ff @(posedge i_clk) begin
    if (move01) begin
      bins1_r   <= bins1_nxt;
      bypass1_r <= bypass1_nxt;
      packed1_r <= packed0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        for (int r = 0; r < 4; r++) above1_r[k][r] <= packed0[k] > (ABS_W'(3) << r);
      end
      sig_count1_r <= (item0_r.header || group0.empty) ? 5'd0 : sig_count0;
      first1_r <= !item0_r.header && group0.first;
      chroma1_r <= chroma0;
      luma_outer1_r <= !chroma0 && (group0.group != '0);
      levels1_r <= !item0_r.header && !group0.empty;
    end
  end

  // Stage 2: greater-than flags and Rice parameters
  cost_bin_t [COST_BINS-1:0] bins2_nxt;
  logic [1:0] c1_next;
  logic [GROUP_SIZE-1:0][ABS_W-1:0] rem_value2_nxt;
  logic [GROUP_SIZE-1:0][2:0] rem_rice2_nxt;
  logic [GROUP_SIZE-1:0] rem_coded2_nxt;

  always_comb begin
    logic [1:0] c1;
    logic [1:0] ctx_set;
    logic [4:0] gt2_index;
    logic [2:0] rice;
    logic [ABS_W-1:0] base;
    ctx_idx_t gt1_base;
    ctx_idx_t gt2_base;

    bins2_nxt = bins1_r;
    c1 = first1_r ? 2'd1 : c1_r;
    c1_next = c1;
    ctx_set = (luma_outer1_r ? 2'd2 : 2'd0) + ((c1 == 2'd0) ? 2'd1 : 2'd0);
    gt1_base = chroma1_r ? CTX_GT1_CHROMA : CTX_GT1_LUMA;
    gt2_base = chroma1_r ? CTX_GT2_CHROMA : CTX_GT2_LUMA;
    gt2_index = 5'd16;
    rice = 3'd0;
    base = '0;
    rem_value2_nxt = '0;
    rem_rice2_nxt = '0;
    rem_coded2_nxt = '0;

    if (levels1_r && sig_count1_r != '0) begin
      c1 = 2'd1;
      for (int k = 0; k < 8; k++) begin
        if (5'(k) < sig_count1_r) begin
          bins2_nxt[BIN_GT1+k] = '{
              valid: 1'b1,
              ctx: gt1_base + ctx_idx_t'({ctx_set, c1}),
              value: (packed1_r[k] > ABS_W'(1))
          };
          if (packed1_r[k] > ABS_W'(1)) begin
            c1 = 2'd0;
            if (gt2_index == 5'd16) gt2_index = 5'(k);
          end else if (c1 == 2'd1 || c1 == 2'd2) begin
            c1 = c1 + 2'd1;
          end
        end
      end
      c1_next = c1;
      if (gt2_index != 5'd16) begin
        bins2_nxt[BIN_GT2] = '{
            valid: 1'b1,
            ctx: gt2_base + ctx_idx_t'(ctx_set),
            value: (packed1_r[gt2_index[3:0]] > ABS_W'(2))
        };
      end

      // Remainders with the adaptive Rice parameter
      // The magnitude compares are made ahead of the chain, so each step of
      // the chain is only a select and a 3-bit increment.
      rice = 3'd0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        if (k >= 8) base = ABS_W'(1);
        else if (5'(k) == gt2_index) base = ABS_W'(3);
        else base = ABS_W'(2);
        rem_coded2_nxt[k] = (5'(k) < sig_count1_r) && (packed1_r[k] >= base);
        rem_value2_nxt[k] = packed1_r[k] - base;
      end
      for (int k = 0; k < GROUP_SIZE; k++) begin
        rem_rice2_nxt[k] = rice;
        if (rem_coded2_nxt[k] && rice != 3'd4 && above1_r[k][rice[1:0]]) rice = rice + 3'd1;
      end
    end
  end

  // Stage 2 registers, held for two lookup phases
  cost_bin_t [COST_BINS-1:0] bins2_r;
  logic [BYPASS_W-1:0] bypass2_r;
  logic [GROUP_SIZE-1:0][ABS_W-1:0] rem_value2_r;
  logic [GROUP_SIZE-1:0][2:0] rem_rice2_r;
  logic [GROUP_SIZE-1:0] rem_coded2_r;

  always_ff @(posedge i_clk) begin
    if (move12) begin
      bins2_r <= bins2_nxt;
      bypass2_r <= bypass1_r;
      rem_value2_r <= rem_value2_nxt;
      rem_rice2_r <= rem_rice2_nxt;
      rem_coded2_r <= rem_coded2_nxt;
    end
  end

  // Stage 3: half of the bins per cycle through the cost table
  logic [COST_LANES-1:0][COST_TAB_W-1:0] lane_cost;
  logic [BYPASS_W-1:0] rem_bins;

  // Table address of each context, formed once for all lanes
  // A lane selects only the address bits of a probability and a flag for a
  // zero low byte, because the address of 32768 - p is ~p[14:8] + 1 when the
  // low byte of p is zero and ~p[14:8] otherwise.
  localparam int unsigned ADDR_W = PROB_W - 8;

  typedef struct packed {
    logic [ADDR_W-1:0] high;
    logic              low_zero;
  } prob_key_t;

  prob_key_t [NUM_CTX_LUMA-1:0] prob_key;

  always_comb begin
    for (int c = 0; c < NUM_CTX_LUMA; c++) begin
      prob_key[c].high = i_frozen[c][PROB_W-1:8];
      prob_key[c].low_zero = (i_frozen[c][7:0] == '0);
    end
  end

  always_comb begin
    cost_bin_t bin;
    ctx_idx_t local_ctx;
    prob_key_t key;
    logic [ADDR_W-1:0] address;
    bin = '0;
    local_ctx = '0;
    key = '0;
    address = '0;
    for (int lane = 0; lane < COST_LANES; lane++) begin
      bin = bins2_r[phase_r?lane+COST_LANES : lane];
      local_ctx = bin.ctx - (i_job.chroma ? ctx_idx_t'(NUM_CTX_LUMA) : ctx_idx_t'(0));
      key = (local_ctx < ctx_idx_t'(NUM_CTX_LUMA)) ? prob_key[local_ctx[5:0]] : '{
          high: '0,
          low_zero: 1'b1
      };
      address = bin.value ? key.high : ~key.high + ADDR_W'(key.low_zero);
      lane_cost[lane] = bin.valid ? COST_TAB[address] : '0;
    end
    rem_bins = '0;
    for (int k = 0; k < GROUP_SIZE; k++) begin
      if (rem_coded2_r[k]) begin
        rem_bins = rem_bins + BYPASS_W'(remainder_length(rem_value2_r[k], rem_rice2_r[k]));
      end
    end
  end

  logic [COST_LANES-1:0][COST_TAB_W-1:0] lane_cost3_r;
  logic [BYPASS_W-1:0] bypass3_r;

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      lane_cost3_r <= lane_cost;
      bypass3_r <= phase_r ? '0 : bypass2_r + rem_bins;
    end
  end

  // Stage 4: sum and accumulate
  logic [COST_SUM_W-1:0] group_sum;

  always_comb begin
    group_sum = COST_SUM_W'(bypass3_r) << 5;
    for (int lane = 0; lane < COST_LANES; lane++)
    group_sum = group_sum + COST_SUM_W'(lane_cost3_r[lane]);
  end

  logic [RATE_W-1:0] rate_r;
  logic cbf_r;
  logic cbf_cr_r;
  logic [FLAG_RATE_W-1:0] split_rate_r;

  // Rate of split_cu_flag = 1, read once the bank is frozen
  // Only the probability bits that address the table are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PROB_W-1:0] split_prob;
  /* verilator lint_on UNUSEDSIGNAL */

  assign split_prob = i_frozen[CTX_SPLIT[5:0]+6'(i_gate.split_inc)];

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
      valid0_r <= 1'b0;
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      phase_r <= 1'b0;
      valid3_r <= 1'b0;
      second_block_r <= 1'b0;
      csbf_map_r <= '0;
      last_group_r <= '0;
      last_pos_r <= '0;
      c1_r <= 2'd1;
      rate_r <= '0;
      cbf_r <= 1'b0;
      cbf_cr_r <= 1'b0;
      split_rate_r <= '0;
    end else begin
      state_r <= state_nxt;

      if (push0) valid0_r <= 1'b1;
      else if (move01) valid0_r <= 1'b0;
      if (move01) valid1_r <= 1'b1;
      else if (move12) valid1_r <= 1'b0;
      if (move12) begin
        valid2_r <= 1'b1;
        phase_r  <= 1'b0;
      end else if (valid2_r) begin
        valid2_r <= !phase_r;
        phase_r  <= !phase_r;
      end
      valid3_r <= valid2_r;

      // Block state follows the groups through stages 1 and 2
      if (move01 && !item0_r.header) begin
        csbf_map_r <= csbf_map0;
        if (!group0.empty) csbf_map_r[raster0] <= group_coded0;
        last_group_r <= last_group0;
        last_pos_r   <= last_pos0;
      end
      if (move12 && levels1_r && sig_count1_r != '0) c1_r <= c1_next;
      else if (move12 && first1_r) c1_r <= 2'd1;

      // Blocks and coded block flags of the job
      if (state_r == ST_FREEZE) begin
        second_block_r <= 1'b0;
        rate_r <= '0;
        cbf_r <= 1'b0;
        cbf_cr_r <= 1'b0;
        split_rate_r <= '0;
      end
      if (state_r == ST_HEADER && i_gate.split_coded && !i_job.chroma) begin
        split_rate_r <= COST_TAB[split_prob[PROB_W-1:8]];
      end
      if (item_is_group && i_level.last) second_block_r <= 1'b1;
      if (item_is_group && i_level.first) begin
        if (second_block_r) cbf_cr_r <= !i_level.empty;
        else cbf_r <= !i_level.empty;
      end
      if (valid3_r) rate_r <= rate_r + RATE_W'(group_sum);
    end
  end

  assign o_rate_valid = (state_r == ST_RESULT);
  assign o_rate = '{
          tag: i_job.tag,
          rate: rate_r,
          cbf: cbf_r,
          cbf_cr: cbf_cr_r,
          split_rate: split_rate_r
      };

  // Fields that other units use
  logic unused_fields;
  assign unused_fields = ^{i_job, i_gate, group0.tag, group0.comp, group0.last};

  // Assertions
`ifndef SYNTHESIS
  a_level_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_level_pop |-> i_level.tag == i_job.tag)
  else $error("level group of another job at the cost engine");

  a_job_with_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_job_valid |-> ##[0:8] i_gate_valid)
  else $error("RDO job without its gate");

  a_gate_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_freeze |-> i_gate.kind == BANK_GATE && i_gate.chroma == i_job.chroma)
  else $error("gate does not match its job");

  // The working bank must hold exactly the records before the job's CU,
  // unless the job is dropped and its rate thrown away
  a_work_bank_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_freeze && i_job.bank == BANK_WORK && !i_gate_pass |->
      (i_job.chroma ? i_chroma_count : i_luma_count) == i_gate.seq)
  else $error("working bank frozen past the job's CU");

  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_rate_valid && !i_rate_ready |=> o_rate_valid && $stable(
      o_rate
  ))
  else $error("rate result changed while stalled");

  a_pipe_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) push0 |-> !valid0_r || move01)
  else $error("cost pipeline item overwritten");

  // Check the counted remainder length against the binarizer's codeword
  for (genvar k = 0; k < GROUP_SIZE; k++) begin : g_rem_length
    logic [5:0] counted;
    logic [5:0] coded;

    assign counted = remainder_length(rem_value2_r[k], rem_rice2_r[k]);
    assign coded   = remainder_code(rem_value2_r[k], rem_rice2_r[k]).length;

    a_rem_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        rem_coded2_r[k] |-> counted == coded)
    else $error("remainder length differs from the binarizer's codeword");
  end
`endif

endmodule
