// Residual context walker

module gve_rate_walk
  import gve_pkg::*;
  import gve_bin_pkg::*;
  import gve_rate_pkg::ctx_bin_t;
#(
    parameter int unsigned BINS = 2
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,
    input  logic                     i_group_valid,
    output logic                     o_group_ready,
    input  syntax_group_t            i_group,
    output logic          [BINS-1:0] o_bin_valid,
    output ctx_bin_t      [BINS-1:0] o_bin,
    output logic                     o_block_done
);

  // Held group and its walk
  resid_group_t held_r;
  resid_walk_t walk_r;
  logic last_r;
  logic [15:0] csbf_map_r;

  // Read the offered group for its first two bins
  // The first two context bins of a group are never level flags, so the
  // offered group needs no coding order in these steps. The held copy gets
  // the full fields when it is taken.
  resid_group_t offered;
  logic [GROUP_SIZE-1:0] offered_sig;
  pos4_t offered_xy;
  logic offered_coded;

  always_comb begin
    for (int n = 0; n < GROUP_SIZE; n++) offered_sig[n] = (i_group.levels[n] != '0);
  end

  assign offered_xy = group_pos(i_group.group, i_group.coded_size);
  assign offered_coded = !i_group.first && (i_group.group != 4'd0);

  always_comb begin
    offered = '0;
    offered.chroma = (i_group.comp != COMP_Y);
    offered.coded = i_group.coded_size;
    offered.group = i_group.group;
    offered.first = i_group.first;
    offered.sig = offered_sig;
    offered.last_x = i_group.last_x;
    offered.last_y = i_group.last_y;
    offered.last_pos = diag4_index('{x: i_group.last_x[1:0], y: i_group.last_y[1:0]});
    offered.prev_csbf = i_group.first ? 2'b00 :
        csbf_neighbours(csbf_map_r, i_group.group, i_group.coded_size);
  end

  // Step each slot through the held group, or through the offered one once
  // the held group is done
  logic held_busy;
  logic [BINS-1:0] fire;
  logic [BINS-1:0] from_offered;
  resid_walk_t slot_walk[BINS];
  resid_step_t slot_step[BINS];
  resid_walk_t walk_nxt;
  logic offered_level_step;

  assign held_busy = (walk_r.phase != RESID_DONE);

  always_comb begin
    resid_group_t group;
    resid_walk_t walk;
    logic on_offered;
    logic fired;
    group = held_r;
    walk = walk_r;
    on_offered = 1'b0;
    fired = 1'b1;
    walk_nxt = walk_r;
    offered_level_step = 1'b0;
    for (int s = 0; s < BINS; s++) begin
      from_offered[s] = (walk.phase == RESID_DONE) && !on_offered;
      if (from_offered[s]) begin
        on_offered = 1'b1;
        group = offered;
        slot_walk[s] = resid_start(offered.first, offered.group, walk.c1);
        fire[s] = fired && i_group_valid;
      end else begin
        slot_walk[s] = walk;
        fire[s] = fired && (walk.phase != RESID_DONE);
      end
      slot_step[s] = resid_step(group, slot_walk[s]);
      if (fire[s]) walk_nxt = slot_step[s].next;
      if (fire[s] && on_offered && slot_walk[s].phase inside {RESID_GT1, RESID_GT2}) begin
        offered_level_step = 1'b1;
      end
      walk  = slot_step[s].next;
      fired = fire[s];
    end
  end

  // Take the offered group in the slot that starts it
  logic take;

  assign o_group_ready = |from_offered;
  assign take = i_group_valid && o_group_ready;

  // Fill in the coding-order fields of a taken group
  coding_order_t in_order;
  logic [RESID_GT1_MAX:0] in_flags;
  resid_group_t taken;
  pos4_t taken_xy;

  assign in_order = coding_order(i_group.levels);
  assign in_flags = resid_level_flags(in_order.abs[RESID_GT1_MAX-1:0]);
  assign taken_xy = offered_xy;

  always_comb begin
    taken = offered;
    taken.count = in_order.count;
    taken.gt1 = in_flags[RESID_GT1_MAX-1:0];
    taken.gt2 = in_flags[RESID_GT1_MAX];
  end

  // Signs and later magnitudes are not needed here
  logic unused_order_fields;
  assign unused_order_fields = ^{in_order.neg, in_order.sig, in_order.abs[GROUP_SIZE-1:RESID_GT1_MAX]};

  always_ff @(posedge i_clk) begin
    if (take) held_r <= taken;
  end

  // End a block when the walk of its last group is done
  logic last_nxt;
  logic block_done_nxt;

  assign last_nxt = take ? i_group.last : last_r;
  assign block_done_nxt = (walk_nxt.phase == RESID_DONE) && last_nxt && (held_busy || take);

  // Set the coded group flag of each group as it is taken
  logic [15:0] csbf_map_nxt;

  always_comb begin
    csbf_map_nxt = csbf_map_r;
    if (take) begin
      if (i_group.first) csbf_map_nxt = '0;
      csbf_map_nxt[{taken_xy.y, taken_xy.x}] = !offered_coded || (|offered_sig);
    end
  end

  // Control state
  logic [BINS-1:0] out_valid_r;
  ctx_bin_t [BINS-1:0] out_bin_r;
  logic block_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      walk_r <= '{phase: RESID_DONE, c1: 2'd1, default: '0};
      last_r <= 1'b0;
      csbf_map_r <= '0;
      out_valid_r <= '0;
      out_bin_r <= '0;
      block_done_r <= 1'b0;
    end else begin
      walk_r <= walk_nxt;
      last_r <= last_nxt;
      csbf_map_r <= csbf_map_nxt;
      out_valid_r <= fire;
      block_done_r <= block_done_nxt;
      for (int s = 0; s < BINS; s++) begin
        if (fire[s]) out_bin_r[s] <= '{ctx: slot_step[s].ctx, value: slot_step[s].value};
      end
    end
  end

  assign o_bin_valid = out_valid_r;
  assign o_bin = out_bin_r;
  assign o_block_done = block_done_r;

  // Assertions
`ifndef SYNTHESIS
  a_slots_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ((out_valid_r + 1'b1) & out_valid_r) == '0)
  else $error("replay bin slot used after an empty one");

  a_offered_no_levels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !offered_level_step)
  else $error("level flag walked from the offered group");

  a_take_one_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $countones(from_offered) <= 1)
  else $error("two groups taken in one cycle");
`endif

endmodule
