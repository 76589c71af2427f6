// Neighbor information queries

module gve_nbr_query
  import gve_pkg::*;
  import gve_nbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input gve_job_pkg::job_desc_t i_job_table[gve_job_pkg::QUEUE_DEPTH],
    input logic i_query_valid,
    input nbr_query_t i_query,
    output logic o_query_ready,
    output logic o_info_valid,
    output nbr_info_t o_info,
    input logic i_info_ready,
    input logic i_pending_valid,
    input commit_t i_pending,
    input cu_info_t [CTU_BLOCKS*CTU_BLOCKS-1:0] i_ctu_info,
    input cu_info_t [CTU_BLOCKS-1:0] i_left_info,
    output logic o_info_req,
    output logic [INFO_ADDR_W-1:0] o_info_addr,
    input logic i_info_gnt,
    input cu_info_t i_info_rdata
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  logic stage_valid_r;
  logic stage_from_ram_r;
  nbr_info_t stage_info_r;

  block_coord_t bx;
  block_coord_t by;
  logic left_ok;
  logic above_ok;
  logic accept;
  logic ordered;
  logic space;
  nbr_info_t info;
  nbr_info_t out_info;
  logic [OUT_COUNT_W-1:0] out_count;
  logic unused_push_ready;

  // Slice and picture edges of the queried CTU
  always_comb begin
    // Only the picture width and the first CTU of the job entry are read
    /* verilator lint_off UNUSEDSIGNAL */
    gve_job_pkg::job_desc_t job;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CTU_COORD_W-1:0] width_ctus;

    job = i_job_table[i_query.ctu.job];
    width_ctus = CTU_COORD_W'((job.width + PIC_DIM_W'(CTU_SIZE - 1)) >> CTU_LOG2);
    left_ok = (i_query.ctu.x != '0) && (i_query.ctu.addr - 1'b1 >= job.first_ctu);
    above_ok = (i_query.ctu.y != '0)
        && (i_query.ctu.addr - CTU_ADDR_W'(width_ctus) >= job.first_ctu);
  end

  // Look the neighbors up inside the CTU, in the left column or in the top line
  assign bx = zidx_x(i_query.zidx);
  assign by = zidx_y(i_query.zidx);

  always_comb begin
    info = '0;
    if (bx != '0) begin
      info.left.available = 1'b1;
      {info.left.depth, info.left.intra, info.left.mode, info.left.mv} =
          i_ctu_info[block_zidx(bx-1'b1, by)];
    end else begin
      info.left.available = left_ok;
      {info.left.depth, info.left.intra, info.left.mode, info.left.mv} = i_left_info[by];
    end
    info.above.available = (by != '0) || above_ok;
    if (by != '0) begin
      {info.above.depth, info.above.intra, info.above.mode, info.above.mv} =
          i_ctu_info[block_zidx(bx, by-1'b1)];
    end
  end

  // Accept one query a cycle once the commits of earlier CUs have been applied
  assign ordered = !(i_pending_valid && commit_precedes(i_pending, i_query.ctu, i_query.zidx));
  assign space = (out_count <= OUT_COUNT_W'(OUT_DEPTH - 2));
  assign o_info_req = i_query_valid && ordered && space && (by == '0);
  assign o_info_addr = {i_query.ctu.x, bx};
  assign accept = i_query_valid && ordered && space && ((by != '0) || i_info_gnt);
  assign o_query_ready = accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      stage_from_ram_r <= 1'b0;
    end else begin
      stage_valid_r <= accept && !i_flush;
      stage_from_ram_r <= (by == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      stage_info_r <= info;
    end
  end

  // Join the top-line information read in the previous cycle
  always_comb begin
    out_info = stage_info_r;
    if (stage_from_ram_r) begin
      {out_info.above.depth, out_info.above.intra, out_info.above.mode, out_info.above.mv} =
          i_info_rdata;
    end
  end

  gve_fifo #(
      .WIDTH($bits(nbr_info_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(stage_valid_r),
      .o_push_ready(unused_push_ready),
      .i_push_data (out_info),
      .o_pop_valid (o_info_valid),
      .i_pop_ready (i_info_ready),
      .o_pop_data  (o_info),
      .o_count     (out_count)
  );

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r |-> out_count < OUT_COUNT_W'(OUT_DEPTH))
  else $error("gve_nbr_query: output queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_query_valid && !o_query_ready && !i_flush |=> i_flush || (i_query_valid && $stable(
      i_query
  )))
  else $error("gve_nbr_query: query withdrawn or changed while stalled");
`endif

endmodule
