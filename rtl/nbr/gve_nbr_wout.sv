// Neighbor store recon write-out

module gve_nbr_wout
  import gve_pkg::*;
  import gve_nbr_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  gve_job_pkg::job_desc_t       i_job_table   [gve_job_pkg::QUEUE_DEPTH],
    input  logic                         i_start,
    input  ctu_tag_t                     i_ctu,
    output logic                         o_idle,
    output logic                   [3:0] o_quad_release,
    output logic                         o_plane_req,
    output plane_addr_t                  o_plane_addr,
    input  logic                         i_plane_gnt,
    input  pix_row_t                     i_plane_rdata,
    output logic                         o_wout_valid,
    output writeout_beat_t               o_wout,
    input  logic                         i_wout_ready
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned HALF_LANES = LANES / 2;

  // Item read in the previous cycle
  typedef struct packed {
    logic                 valid;
    comp_e                comp;
    logic                 half;
    logic                 odd_row;
    logic [PIC_DIM_W-1:0] x;
    logic [PIC_DIM_W-1:0] y;
    logic [LANES-1:0]     strobe;
    logic                 ctu_last;
  } item_t;

  logic busy_r;
  logic busy_nxt;
  ctu_tag_t ctu_r;
  logic [1:0] quad_r;
  logic [1:0] quad_nxt;
  comp_e comp_r;
  comp_e comp_nxt;
  logic [3:0] row_r;
  logic [3:0] row_nxt;
  logic segment_r;
  logic segment_nxt;
  item_t item_r;
  pix_row_t hold_r;

  logic [PIC_DIM_W-1:0] width_r;
  logic [PIC_DIM_W-1:0] height_r;
  logic [PIC_DIM_W-1:0] item_x;
  logic [PIC_DIM_W-1:0] item_y;
  logic [PIC_DIM_W-1:0] limit_x;
  logic [PIC_DIM_W-1:0] limit_y;
  logic in_picture;
  logic [1:0] last_quad;
  logic item_last;
  logic quad_end;
  logic space;
  logic advance;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_push;
  writeout_beat_t out_beat;
  logic unused_push_ready;
  item_t item;

  // Latch the picture size at the start, because the job's queue entry can be
  // freed and reused once its last beat has left, while the walk goes on
  // through quadrants outside the picture.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      width_r  <= i_job_table[i_ctu.job].width;
      height_r <= i_job_table[i_ctu.job].height;
    end
  end

  // Position of the current item in its plane
  always_comb begin
    if (comp_r == COMP_Y) begin
      item_x  = {ctu_r.x, quad_r[0], segment_r, 3'b000};
      item_y  = {ctu_r.y, quad_r[1], row_r};
      limit_x = width_r;
      limit_y = height_r;
    end else begin
      item_x  = PIC_DIM_W'({ctu_r.x, quad_r[0], 3'b000});
      item_y  = PIC_DIM_W'({ctu_r.y, quad_r[1], row_r[2:0]});
      limit_x = width_r >> 1;
      limit_y = height_r >> 1;
    end
    in_picture = (item_x < limit_x) && (item_y < limit_y);
    last_quad  = {{ctu_r.y, 5'b10000} < height_r, {ctu_r.x, 5'b10000} < width_r};
  end

  // Walk luma rows, then Cb and Cr rows, in each quadrant
  assign item_last = (comp_r == COMP_Y) ? (row_r == 4'd15 && segment_r)
      : (row_r[2:0] == 3'd7 && segment_r);
  assign quad_end = item_last && (comp_r == COMP_CR);
  assign space = (out_count <= OUT_COUNT_W'(OUT_DEPTH - 2));
  assign o_plane_req = busy_r && in_picture && space;
  assign advance = busy_r && (!in_picture || (o_plane_req && i_plane_gnt));

  always_comb begin
    if (comp_r == COMP_Y) begin
      o_plane_addr = luma_word({quad_r[1], row_r}, {quad_r[0], segment_r});
    end else begin
      o_plane_addr =
          chroma_word(comp_r == COMP_CR, {quad_r[1], row_r[2:1]}, {quad_r[0], segment_r});
    end
  end

  always_comb begin
    busy_nxt = busy_r;
    quad_nxt = quad_r;
    comp_nxt = comp_r;
    row_nxt = row_r;
    segment_nxt = segment_r;
    o_quad_release = '0;

    if (advance) begin
      segment_nxt = !segment_r;
      if (segment_r) begin
        row_nxt = row_r + 1'b1;
      end
      if (item_last) begin
        row_nxt  = '0;
        comp_nxt = (comp_r == COMP_Y) ? COMP_CB : (comp_r == COMP_CB) ? COMP_CR : COMP_Y;
      end
      if (quad_end) begin
        o_quad_release[quad_r] = 1'b1;
        quad_nxt = quad_r + 1'b1;
        if (quad_r == 2'd3) begin
          busy_nxt = 1'b0;
        end
      end
    end

    if (i_start) begin
      busy_nxt = 1'b1;
      quad_nxt = '0;
      comp_nxt = COMP_Y;
      row_nxt = '0;
      segment_nxt = 1'b0;
    end
    if (i_flush) begin
      busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      quad_r <= '0;
      comp_r <= COMP_Y;
      row_r <= '0;
      segment_r <= 1'b0;
      item_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      quad_r <= quad_nxt;
      comp_r <= comp_nxt;
      row_r <= row_nxt;
      segment_r <= segment_nxt;
      item_r <= (advance && in_picture && !i_flush) ? item : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      ctu_r <= i_ctu;
    end
  end

  // Describe the item being read
  always_comb begin
    item = '0;
    item.valid = 1'b1;
    item.comp = comp_r;
    item.half = segment_r;
    item.odd_row = row_r[0];
    item.x = item_x;
    item.y = item_y;
    if (comp_r == COMP_Y) begin
      item.strobe = '1;
    end else begin
      item.strobe = (item_x + PIC_DIM_W'(HALF_LANES) < limit_x) ? '1
          : LANES'((1 << HALF_LANES) - 1);
    end
    item.ctu_last = (quad_r == last_quad) && (comp_r == COMP_CR) && segment_r
        && ((row_r[2:0] == 3'd7) || (item_y + 1'b1 >= limit_y));
  end

  // Turn plane words into row segments
  always_comb begin
    out_beat = '0;
    out_beat.ctu = ctu_r;
    out_beat.comp = item_r.comp;
    out_beat.x = item_r.x;
    out_beat.y = item_r.y;
    out_beat.strobe = item_r.strobe;
    out_beat.ctu_last = item_r.ctu_last;
    if (item_r.comp == COMP_Y) begin
      out_beat.samples = i_plane_rdata;
    end else begin
      out_beat.samples = hold_r;
      for (int lane = 0; lane < HALF_LANES; lane++) begin
        out_beat.samples[HALF_LANES+lane] = i_plane_rdata[HALF_LANES*item_r.odd_row+lane];
      end
    end
    out_push = item_r.valid && ((item_r.comp == COMP_Y) || item_r.half);
  end

  always_ff @(posedge i_clk) begin
    if (item_r.valid && item_r.comp != COMP_Y && !item_r.half) begin
      hold_r <= '0;
      for (int lane = 0; lane < HALF_LANES; lane++) begin
        hold_r[lane] <= i_plane_rdata[HALF_LANES*item_r.odd_row+lane];
      end
    end
  end

  // Output queue to the packer
  gve_fifo #(
      .WIDTH($bits(writeout_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(out_push),
      .o_push_ready(unused_push_ready),
      .i_push_data (out_beat),
      .o_pop_valid (o_wout_valid),
      .i_pop_ready (i_wout_ready),
      .o_pop_data  (o_wout),
      .o_count     (out_count)
  );

  assign o_idle = !busy_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_push |-> out_count < OUT_COUNT_W'(OUT_DEPTH))
  else $error("gve_nbr_wout: output queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("gve_nbr_wout: start while busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wout_valid && !i_wout_ready && !i_flush |=> i_flush || (o_wout_valid && $stable(
      o_wout
  )))
  else $error("gve_nbr_wout: beat changed while stalled");
`endif

endmodule
