// Level slots

module gve_dec_slots
  import gve_pkg::*;
  import gve_dec_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_flush,
    // Level broadcast
    input  logic                                       i_level_push,
    input  level_group_t                               i_level,
    output logic                                       o_level_ready,
    // Issued jobs, in issue order
    input  logic                                       i_info_valid,
    output logic                                       o_info_ready,
    input  job_info_t                                  i_info,
    input  tag_t                                       i_info_tag,
    // Allocation of a slot's luma or chroma half clears its status
    input  logic                                       i_clear_valid,
    input  logic                                       i_clear_chroma,
    input  logic         [SLOT_W-1:0]                  i_clear_slot,
    // Slot status
    output logic         [ SLOTS-1:0]                  o_luma_done,
    output logic         [ SLOTS-1:0]                  o_chroma_done,
    output logic         [ SLOTS-1:0][GROUP_IDX_W-1:0] o_luma_top,
    // Record writer read port
    input  logic         [SLOT_W-1:0]                  i_read_slot,
    input  logic         [       2:0]                  i_read_entry,
    output level_group_t                               o_read_group,
    // Levels of regeneration jobs, passed on in order
    output logic                                       o_regen_valid,
    input  logic                                       i_regen_ready,
    output level_group_t                               o_regen_group
);

  localparam int unsigned INFO_DEPTH = 16;

  // Incoming groups
  logic               group_valid;
  logic               group_ready;
  level_group_t       group;

  logic         [1:0] level_count;

  // Take one group per cycle behind a registered ready
  // Two entries are kept, because only the levels of a regeneration job wait
  // here, for the replay lane of the estimator. Two more entries would save
  // under 70 cycles per CTU on the noisiest clip, far inside the cycle budget.
  gve_fifo #(
      .WIDTH($bits(level_group_t)),
      .DEPTH(2)
  ) u_level_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_level_push),
      .o_push_ready(o_level_ready),
      .i_push_data (i_level),
      .o_pop_valid (group_valid),
      .i_pop_ready (group_ready),
      .o_pop_data  (group),
      .o_count     (level_count)
  );

  // Issued jobs waiting for their levels
  typedef struct packed {
    tag_t      tag;
    job_info_t info;
  } pending_t;

  logic     pending_valid;
  logic     pending_ready;
  pending_t pending_in;
  pending_t pending;

  assign pending_in = '{tag: i_info_tag, info: i_info};

  logic [4:0] pending_count;

  gve_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_info_valid),
      .o_push_ready(o_info_ready),
      .i_push_data (pending_in),
      .o_pop_valid (pending_valid),
      .i_pop_ready (pending_ready),
      .o_pop_data  (pending),
      .o_count     (pending_count)
  );

  // Route one group per cycle
  logic store;
  logic job_end;
  logic [2:0] entry;

  logic regen;

  assign regen = pending.info.run == RUN_REGEN;
  assign group_ready = group_valid && pending_valid && (!regen || i_regen_ready);
  assign o_regen_valid = group_valid && pending_valid && regen;
  assign o_regen_group = group;
  assign store = group_ready && (pending.info.run == RUN_STORE);
  assign job_end = group_ready && group.last && (!pending.info.chroma || group.comp == COMP_CR);
  assign pending_ready = job_end;

  always_comb begin
    if (group.comp == COMP_CB) entry = 3'(SLOT_CB);
    else if (group.comp == COMP_CR) entry = 3'(SLOT_CR);
    else entry = 3'(group.group[1:0]);
  end

  logic [SLOTS-1:0][GROUP_IDX_W-1:0] luma_top_r;

  // Level storage
  // Each entry keeps only the 16 levels of its group. The fields that are the
  // same for every group of a block are kept once per block, and the others
  // follow from the entry, so the record writer sees each group as it came in.
  typedef struct packed {
    tag_t       tag;
    tb_size_e   coded_size;
    logic       empty;
    logic [3:0] last_x;
    logic [3:0] last_y;
  } block_side_t;

  localparam int unsigned BLOCKS = 3;

  // Block of an entry: luma, Cb or Cr
  function automatic logic [1:0] block_of(input logic [2:0] slot_entry);
    if (slot_entry == 3'(SLOT_CB)) return 2'd1;
    if (slot_entry == 3'(SLOT_CR)) return 2'd2;
    return 2'd0;
  endfunction

  logic [1:0] block;
  block_side_t side;

  assign block = block_of(entry);

  assign side = '{
          tag: group.tag,
          coded_size: group.coded_size,
          empty: group.empty,
          last_x: group.last_x,
          last_y: group.last_y
      };

  // Packed, so that synthesis keeps the slots in flip-flops instead of
  // inferring a memory above the flow's macro limit
  logic [SLOTS-1:0][SLOT_GROUPS-1:0][GROUP_SIZE-1:0][LEVEL_W-1:0] levels_r;
  block_side_t [SLOTS-1:0][BLOCKS-1:0] sides_r;

  always_ff @(posedge i_clk) begin
    if (store) begin
      levels_r[pending.info.slot][entry] <= group.levels;
      sides_r[pending.info.slot][block]  <= side;
    end
  end

  // Rebuild the group of the read entry
  logic [1:0] read_block;
  block_side_t read_side;
  logic [GROUP_IDX_W-1:0] read_index;

  assign read_block = block_of(i_read_entry);
  assign read_side  = sides_r[i_read_slot][read_block];
  assign read_index = (read_block == 2'd0) ? GROUP_IDX_W'(i_read_entry[1:0]) : '0;

  always_comb begin
    o_read_group = '0;
    o_read_group.tag = read_side.tag;
    o_read_group.comp = (read_block == 2'd1) ? COMP_CB : (read_block == 2'd2) ? COMP_CR : COMP_Y;
    o_read_group.coded_size = read_side.coded_size;
    o_read_group.empty = read_side.empty;
    o_read_group.first = (read_block != 2'd0) || (read_index == luma_top_r[i_read_slot]);
    o_read_group.last = (read_index == '0);
    o_read_group.group = read_index;
    o_read_group.last_x = read_side.last_x;
    o_read_group.last_y = read_side.last_y;
    o_read_group.levels = levels_r[i_read_slot][i_read_entry];
  end

  // Slot status
  logic [SLOTS-1:0] luma_done_r;
  logic [SLOTS-1:0] chroma_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      luma_done_r <= '0;
      chroma_done_r <= '0;
      luma_top_r <= '0;
    end else begin
      if (i_clear_valid && !i_clear_chroma) luma_done_r[i_clear_slot] <= 1'b0;
      if (i_clear_valid && i_clear_chroma) chroma_done_r[i_clear_slot] <= 1'b0;
      if (store && group.comp == COMP_Y && group.first) begin
        luma_top_r[pending.info.slot] <= group.group;
      end
      if (store && job_end) begin
        if (pending.info.chroma) chroma_done_r[pending.info.slot] <= 1'b1;
        else luma_done_r[pending.info.slot] <= 1'b1;
      end
    end
  end

  assign o_luma_done = luma_done_r;
  assign o_chroma_done = chroma_done_r;
  assign o_luma_top = luma_top_r;

  logic unused_count;
  assign unused_count = ^{level_count, pending_count};

  // Assertions
`ifndef SYNTHESIS
  a_group_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      group_ready |-> group.tag == pending.tag)
  else $error("level group tag out of issue order");

  a_group_has_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      group_valid |-> ##[0:64] pending_valid)
  else $error("level group without an issued job");

  a_store_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      store |-> group.coded_size inside {TB_4, TB_8})
  else $error("store job levels larger than a slot");

  a_store_chroma_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      store && group.comp != COMP_Y |-> group.group == '0 && group.first && group.last)
  else $error("chroma group that the slot cannot rebuild");

  a_store_luma_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      store && group.comp == COMP_Y |-> group.group[GROUP_IDX_W-1:2] == '0 &&
      group.last == (group.group == '0) &&
      (group.first || group.group < luma_top_r[pending.info.slot]))
  else $error("luma group that the slot cannot rebuild");

  a_store_block_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      store && !group.first |-> sides_r[pending.info.slot][block] == side)
  else $error("block fields change between the groups of a block");

  a_clear_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_clear_valid && store |-> pending.info.slot != i_clear_slot ||
      pending.info.chroma != i_clear_chroma)
  else $error("slot cleared while its levels arrive");
`endif

endmodule
