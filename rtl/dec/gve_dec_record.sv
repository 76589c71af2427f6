// CU record writer

module gve_dec_record
  import gve_pkg::*;
  import gve_rate_pkg::*;
  import gve_dec_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_flush,
    // Decided CUs in coding order
    input  logic                                       i_cmd_valid,
    output logic                                       o_cmd_ready,
    input  record_cmd_t                                i_cmd,
    // Level slots
    input  logic         [ SLOTS-1:0]                  i_luma_done,
    input  logic         [ SLOTS-1:0]                  i_chroma_done,
    input  logic         [ SLOTS-1:0][GROUP_IDX_W-1:0] i_luma_top,
    output logic         [SLOT_W-1:0]                  o_read_slot,
    output logic         [       2:0]                  o_read_entry,
    input  level_group_t                               i_read_group,
    // Level stream of a regenerated CU
    input  logic                                       i_regen_valid,
    output logic                                       o_regen_ready,
    input  level_group_t                               i_regen_group,
    // Syntax FIFO writes
    output logic                                       o_write_valid,
    input  logic                                       i_write_ready,
    output syntax_beat_t                               o_write,
    output record_part_e                               o_write_part,
    // Slot half released after its part is written
    output logic                                       o_done_valid,
    output logic                                       o_done_chroma,
    output logic         [SLOT_W-1:0]                  o_done_slot,
    output logic                                       o_idle
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_HEADER,
    ST_LUMA,
    ST_CB,
    ST_CR,
    ST_STREAM,
    ST_DONE
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [1:0] entry_r;
  logic [1:0] entry_nxt;
  logic [1:0] blocks_r;
  logic [1:0] blocks_nxt;

  logic cmd_valid;
  logic cmd_pop;
  record_cmd_t cmd;
  logic [1:0] cmd_count;

  gve_fifo #(
      .WIDTH($bits(record_cmd_t)),
      .DEPTH(2)
  ) u_cmd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_cmd_valid),
      .o_push_ready(o_cmd_ready),
      .i_push_data (i_cmd),
      .o_pop_valid (cmd_valid),
      .i_pop_ready (cmd_pop),
      .o_pop_data  (cmd),
      .o_count     (cmd_count)
  );

  // Wait for the blocks of the part
  logic regen;
  logic levels_ready;
  logic write_fire;

  assign regen = (cmd.part == PART_WHOLE);
  always_comb begin
    case (cmd.part)
      PART_LUMA: levels_ready = i_luma_done[cmd.slot];
      PART_CHROMA: levels_ready = i_chroma_done[cmd.slot];
      default: levels_ready = 1'b1;
    endcase
  end
  assign write_fire = o_write_valid && i_write_ready;

  // A regenerated CU sends its luma, Cb and Cr blocks in turn, and only the
  // groups of coded blocks are written
  logic stream_take;
  logic stream_end;

  assign o_regen_ready = (state_r == ST_STREAM) && (i_regen_group.empty || i_write_ready);
  assign stream_take = i_regen_valid && o_regen_ready;
  assign stream_end = stream_take && i_regen_group.last && (blocks_r == 2'd2);

  // Sequencer
  always_comb begin
    state_nxt  = state_r;
    entry_nxt  = entry_r;
    blocks_nxt = blocks_r;
    case (state_r)
      ST_IDLE: begin
        if (cmd_valid && levels_ready) state_nxt = ST_HEADER;
      end
      ST_HEADER: begin
        if (write_fire) begin
          entry_nxt  = i_luma_top[cmd.slot][1:0];
          blocks_nxt = 2'd0;
          if (regen) state_nxt = ST_STREAM;
          else if (cmd.part == PART_LUMA) state_nxt = cmd.header.cbf_luma ? ST_LUMA : ST_DONE;
          else if (cmd.header.cbf_cb) state_nxt = ST_CB;
          else if (cmd.header.cbf_cr) state_nxt = ST_CR;
          else state_nxt = ST_DONE;
        end
      end
      ST_LUMA: begin
        if (write_fire) begin
          if (entry_r != 2'd0) entry_nxt = entry_r - 2'd1;
          else state_nxt = ST_DONE;
        end
      end
      ST_CB: begin
        if (write_fire) state_nxt = cmd.header.cbf_cr ? ST_CR : ST_DONE;
      end
      ST_CR: begin
        if (write_fire) state_nxt = ST_DONE;
      end
      ST_STREAM: begin
        if (stream_take && i_regen_group.last) blocks_nxt = blocks_r + 2'd1;
        if (stream_end) state_nxt = ST_DONE;
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r  <= ST_IDLE;
      entry_r  <= '0;
      blocks_r <= '0;
    end else begin
      state_r  <= state_nxt;
      entry_r  <= entry_nxt;
      blocks_r <= blocks_nxt;
    end
  end

  // Beat selection
  always_comb begin
    o_read_slot = cmd.slot;
    case (state_r)
      ST_CB:   o_read_entry = 3'(SLOT_CB);
      ST_CR:   o_read_entry = 3'(SLOT_CR);
      default: o_read_entry = {1'b0, entry_r};
    endcase
  end

  always_comb begin
    o_write = '0;
    o_write.is_group = (state_r != ST_HEADER);
    o_write.header = cmd.header;
    o_write.group = syntax_group((state_r == ST_STREAM) ? i_regen_group : i_read_group);
  end

  assign o_write_valid = (state_r == ST_HEADER) || (state_r == ST_LUMA) ||
      (state_r == ST_CB) || (state_r == ST_CR) ||
      ((state_r == ST_STREAM) && i_regen_valid && !i_regen_group.empty);
  assign o_write_part = cmd.part;
  assign cmd_pop = (state_r == ST_DONE);
  assign o_done_valid = (state_r == ST_DONE) && !regen;
  assign o_done_chroma = (cmd.part == PART_CHROMA);
  assign o_done_slot = cmd.slot;
  assign o_idle = (state_r == ST_IDLE) && (cmd_count == '0);

  // Assertions
`ifndef SYNTHESIS
  a_write_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_write_valid && !i_write_ready |=> o_write_valid && $stable(
      o_write
  ))
  else $error("record beat changed while stalled");

  a_part_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      write_fire && state_r != ST_HEADER && !regen |->
      (state_r == ST_LUMA) == (cmd.part == PART_LUMA))
  else $error("level group written in the other part of its record");

  a_luma_block_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      write_fire && state_r == ST_LUMA |-> i_read_group.comp == COMP_Y &&
      i_read_group.group == GROUP_IDX_W'(entry_r) && !i_read_group.empty)
  else $error("luma group written out of coding order");

  a_stream_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      stream_take |-> i_regen_group.comp == ((blocks_r == 2'd0) ? COMP_Y :
      (blocks_r == 2'd1) ? COMP_CB : COMP_CR))
  else $error("regenerated block out of coding order");

  a_stream_coded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      stream_take && i_regen_group.first |-> i_regen_group.empty == !((blocks_r == 2'd0) ?
      cmd.header.cbf_luma : (blocks_r == 2'd1) ? cmd.header.cbf_cb : cmd.header.cbf_cr))
  else $error("regenerated block differs from its costed flags");

  a_chroma_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      write_fire && (state_r == ST_CB || state_r == ST_CR) |->
      i_read_group.comp == ((state_r == ST_CB) ? COMP_CB : COMP_CR) && !i_read_group.empty)
  else $error("chroma group does not match its block");
`endif

endmodule
