// Early stop of a quadrant's split path

module gve_dec_stop
  import gve_pkg::*;
  import gve_dec_pkg::*;
  import gve_dec_seq_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    // Split comparison already lost, and the sequencer's position
    input  logic                    i_stop_ready,
    input  dec_state_e              i_state,
    input  logic                    i_inter_slice,
    input  logic       [       1:0] i_quad,
    input  logic       [ZIDX_W-1:0] i_zidx,
    input  logic       [       3:0] i_quad_blocks,
    input  logic       [       1:0] i_cand,
    input  logic       [       1:0] i_inter8,
    input  logic                    i_cu_take,
    input  logic       [       1:0] i_ahead,
    input  logic                    i_ahead_take,
    // Split-path jobs taken and results popped
    input  logic                    i_split_take,
    input  logic                    i_split_pop,
    // Luma halves taken by 8x8 candidates, and those held by decided winners
    input  logic                    i_decide8,
    input  logic       [ SLOTS-1:0] i_luma_busy,
    input  logic       [ SLOTS-1:0] i_winner_held,
    // Stop, the drop of the jobs in flight, and what it frees
    output logic                    o_stop,
    output logic       [       2:0] o_skipped,
    output logic                    o_drop,
    output logic                    o_drop_open,
    output logic       [ SLOTS-1:0] o_slot_release,
    output logic                    o_cancel_valid,
    output logic       [       3:0] o_cancel_cus
);

  // Stop at most once per quadrant, while its 8x8 CUs are in decision
  logic cu_phase;
  logic drop_open_r;

  assign cu_phase = i_state inside {ST_CU_START, ST_CU_ISSUE, ST_CU_WAIT};
  assign o_stop   = i_stop_ready && cu_phase && !drop_open_r;

  // Count the CUs that no job reached. The CU in ST_CU_START has jobs only if
  // its inter candidates went ahead, and the next CU has jobs once one of its
  // candidates goes ahead. Jobs taken in the cycle of the stop count too.
  logic [3:0] later;
  logic current_idle;
  logic next_started;

  always_comb begin
    for (int i = 0; i < 4; i++) later[i] = i_quad_blocks[i] && (2'(i) > i_zidx[1:0]);
    current_idle = ((i_state == ST_CU_START) && (i_ahead == 2'd0)) ||
        ((i_state == ST_CU_ISSUE) && (i_cand == 2'd0) && (i_inter8 == 2'd0) && !i_cu_take);
    next_started = (i_state == ST_CU_WAIT) && (i_ahead != 2'd0 || i_ahead_take);
    o_skipped = 3'($countones(later)) + 3'(current_idle) - 3'(next_started);
  end

  // Drop window
  // Split-path jobs come back in issue order, and after a stop none is issued
  // until the window closes, so every 8x8 result popped inside it is dropped.
  logic [4:0] split_out_r;
  logic [4:0] split_out_nxt;
  logic drop_close;

  assign split_out_nxt = split_out_r + 5'(i_split_take) - 5'(i_split_pop);
  assign o_drop = drop_open_r || o_stop;
  assign drop_close = o_drop && (split_out_nxt == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      split_out_r <= '0;
      drop_open_r <= 1'b0;
    end else begin
      split_out_r <= split_out_nxt;
      drop_open_r <= o_drop && !drop_close;
    end
  end

  // Luma halves of undecided candidates
  // They are returned together once the last dropped job has left the pipe,
  // because a dropped job still writes its levels and recon into its slot.
  logic [SLOTS-1:0] undecided;

  assign undecided = i_luma_busy & ~i_winner_held;
  assign o_slot_release = drop_close ? undecided : '0;

  // The rate estimator sees the registered window. Its dropped jobs wait one
  // cycle longer, and no store job that is kept reaches it inside the window.
  assign o_drop_open = drop_open_r;

  // Candidate frees of the quadrant's undecided CUs, from the CU in decision on
  always_comb begin
    for (int i = 0; i < 4; i++) o_cancel_cus[i] = i_quad_blocks[i] && (2'(i) >= i_zidx[1:0]);
  end

  assign o_cancel_valid = o_stop && i_inter_slice && (o_cancel_cus != '0);

  logic unused_quad;
  assign unused_quad = ^{i_quad, i_zidx[ZIDX_W-1:2]};

  // Assertions
`ifndef SYNTHESIS
  a_stop_in_quad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_stop |-> i_zidx[ZIDX_W-1:2] == i_quad && o_skipped <= 3'd3)
  else $error("early stop outside the quadrant in decision");

  a_drop_no_cost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_drop |-> !i_decide8)
  else $error("dropped result decided an 8x8 CU");

  a_drop_no_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) drop_open_r |-> !i_split_take)
  else $error("split-path job issued while the stopped quadrant drops its jobs");

  a_split_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      split_out_r <= 5'd16 && !(i_split_pop && split_out_r == '0))
  else $error("split-path jobs in flight miscounted");

  a_restore_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_state inside {ST_QUAD_REGEN, ST_CTU_REGEN} |-> !o_drop && split_out_r == '0)
  else $error("bank restored before the last dropped job left the rate estimator");

  a_undecided_quad_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_state == ST_QUAD_NEXT |-> undecided == '0 && !o_drop)
  else $error("quadrant ends with an undecided candidate holding a slot");
`endif

endmodule
