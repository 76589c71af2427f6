// Arithmetic coder

module gve_cabac
  import gve_pkg::*;
  import gve_cabac_pkg::*;
#(
    parameter int OUT_DEPTH = 4
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  logic      i_bin_valid,
    output logic      o_bin_ready,
    input  bin_t      i_bin,
    output logic      o_run_valid,
    input  logic      i_run_ready,
    output byte_run_t o_run
);

  // Every stage moves together while the output FIFO has room for a group
  logic                          advance;
  logic                          load;

  logic                          ctx_valid;
  coded_bin_t                    ctx_bin;
  logic                          ctx_mps;
  logic        [LPS_SCALE_W-1:0] ctx_lps_scale;

  logic                          range_valid;
  low_op_t                       range_op;

  logic                          low_valid;
  lead_op_t                      low_op;

  logic                          group_valid;
  logic                          group_ready;
  byte_group_t                   group;

  assign advance = group_ready;
  assign load = i_bin_valid && advance;
  assign o_bin_ready = advance;

  gve_cabac_ctx u_ctx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_advance  (advance),
      .i_load     (load),
      .i_bin      (i_bin),
      .o_valid    (ctx_valid),
      .o_bin      (ctx_bin),
      .o_mps      (ctx_mps),
      .o_lps_scale(ctx_lps_scale)
  );

  gve_cabac_range u_range (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_advance  (advance),
      .i_valid    (ctx_valid),
      .i_bin      (ctx_bin),
      .i_mps      (ctx_mps),
      .i_lps_scale(ctx_lps_scale),
      .o_valid    (range_valid),
      .o_op       (range_op)
  );

  gve_cabac_low u_low (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (i_flush),
      .i_advance(advance),
      .i_valid  (range_valid),
      .i_op     (range_op),
      .o_valid  (low_valid),
      .o_op     (low_op)
  );

  gve_cabac_carry u_carry (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_advance    (advance),
      .i_valid      (low_valid),
      .i_op         (low_op),
      .o_group_valid(group_valid),
      .o_group      (group)
  );

  gve_cabac_out #(
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_group_valid(group_valid),
      .o_group_ready(group_ready),
      .i_group      (group),
      .o_run_valid  (o_run_valid),
      .i_run_ready  (i_run_ready),
      .o_run        (o_run)
  );

  // Assertions
`ifndef SYNTHESIS
  // Count terminating 1s accepted and slices ended, and expect a context
  // reset on the first beat after reset and after every terminating 1.
  int unsigned open_flushes;
  logic        expect_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      open_flushes <= 0;
      expect_start <= 1'b1;
    end else begin
      open_flushes <= open_flushes
          + ((load && i_bin.kind == BIN_TERM && i_bin.value) ? 1 : 0)
          - ((o_run_valid && i_run_ready && o_run.slice_end) ? 1 : 0);
      if (load) begin
        expect_start <= i_bin.kind == BIN_TERM && i_bin.value;
      end
    end
  end

  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bin_valid && !o_bin_ready && !i_flush |=> i_flush || (i_bin_valid && $stable(
      i_bin
  )))
  else $error("gve_cabac: bin withdrawn or changed while stalled");

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run_valid && !i_run_ready && !i_flush |=> o_run_valid && $stable(
      o_run
  ))
  else $error("gve_cabac: beat changed while stalled");

  a_group_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_valid |-> group_ready)
  else $error("gve_cabac: output FIFO overflow");

  a_flush_after_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run_valid && o_run.slice_end |-> open_flushes != 0)
  else $error("gve_cabac: slice ended without a terminating 1");

  a_low_flush_after_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      range_valid && range_op.flush |-> open_flushes != 0)
  else $error("gve_cabac: flush without a terminating 1");

  a_slice_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && expect_start |-> i_bin.ctx_reset)
  else $error("gve_cabac: slice started without a context reset");
`endif

endmodule
