// Pre-selection reference line

module gve_intra_presel_line
  import gve_pkg::*;
  import gve_intra_pkg::*;
#(
    parameter int unsigned SIDE = 64
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    input  logic      [         2:0] i_log2_size,
    input  logic      [  SIDE/8-1:0] i_left_avail,
    input  logic      [  SIDE/8-1:0] i_top_avail,
    input  logic                     i_corner_avail,
    input  logic                     i_left_saved,
    input  pix_t      [CTU_SIZE-1:0] i_saved_column,
    input  logic      [         1:0] i_saved_block,
    input  logic                     i_corner_set,
    input  pix_t                     i_corner_value,
    input  logic                     i_write_valid,
    input  ref_side_e                i_write_side,
    input  logic      [         2:0] i_write_chunk,
    input  pix_row_t                 i_write_samples,
    input  logic                     i_write_avail_valid,
    input  logic                     i_write_avail,
    input  logic                     i_substitute,
    input  logic                     i_take_dc,
    output pix_t      [    SIDE-1:0] o_left,
    output pix_t      [    SIDE-1:0] o_top,
    output pix_t                     o_corner,
    output pix_t                     o_dc
);

  localparam int unsigned CHUNKS = SIDE / 8;
  localparam int unsigned CHUNK_IDX_W = $clog2(CHUNKS);
  localparam int unsigned MISSING_FILL = 128;
  localparam int unsigned SUM_W = 15;

  pix_t [SIDE-1:0] left_r;
  pix_t [SIDE-1:0] top_r;
  pix_t corner_r;
  pix_t dc_r;
  logic [CHUNKS-1:0] left_avail_r;
  logic [CHUNKS-1:0] top_avail_r;
  logic corner_avail_r;
  logic [2:0] log2_size_r;
  logic [CHUNK_IDX_W-1:0] write_chunk;

  assign write_chunk = i_write_chunk[CHUNK_IDX_W-1:0];

  pix_t [SIDE-1:0] subst_left;
  pix_t [SIDE-1:0] subst_top;
  pix_t subst_corner;
  pix_t dc;

  // Substitute whole chunks in visiting order
  always_comb begin
    int unsigned chunks;
    logic found;
    pix_t running;

    chunks = 1 << (log2_size_r - 3'd2);
    subst_left = left_r;
    subst_top = top_r;
    subst_corner = corner_r;
    found = 1'b0;
    running = pix_t'(MISSING_FILL);

    for (int chunk = CHUNKS - 1; chunk >= 0; chunk--) begin
      if (chunk < chunks && left_avail_r[chunk] && !found) begin
        found   = 1'b1;
        running = left_r[chunk*8+7];
      end
    end
    if (corner_avail_r && !found) begin
      found   = 1'b1;
      running = corner_r;
    end
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      if (chunk < chunks && top_avail_r[chunk] && !found) begin
        found   = 1'b1;
        running = top_r[chunk*8];
      end
    end

    for (int chunk = CHUNKS - 1; chunk >= 0; chunk--) begin
      if (chunk < chunks) begin
        if (left_avail_r[chunk]) begin
          running = left_r[chunk*8];
        end else begin
          for (int lane = 0; lane < 8; lane++) begin
            subst_left[chunk*8+lane] = running;
          end
        end
      end
    end
    if (corner_avail_r) begin
      running = corner_r;
    end else begin
      subst_corner = running;
    end
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      if (chunk < chunks) begin
        if (top_avail_r[chunk]) begin
          running = top_r[chunk*8+7];
        end else begin
          for (int lane = 0; lane < 8; lane++) begin
            subst_top[chunk*8+lane] = running;
          end
        end
      end
    end
  end

  // Add the DC references as a balanced tree
  // A running sum over 64 references is a 64-adder chain that misses the clock, so the masked
  // references are added in pairs, six levels deep.
  always_comb begin
    logic [SIDE-1:0][SUM_W-1:0] partial;

    for (int index = 0; index < SIDE / 2; index++) begin
      if (index < (1 << log2_size_r)) begin
        partial[2*index]   = SUM_W'(left_r[index]);
        partial[2*index+1] = SUM_W'(top_r[index]);
      end else begin
        partial[2*index]   = '0;
        partial[2*index+1] = '0;
      end
    end
    for (int width = SIDE / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        partial[index] = partial[2*index] + partial[2*index+1];
      end
    end
    dc = PIX_W'((partial[0] + SUM_W'(1 << log2_size_r)) >> (log2_size_r + 3'd1));
  end

  // Load, substitute and take the DC value
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      log2_size_r <= i_log2_size;
      left_avail_r <= i_left_avail;
      top_avail_r <= i_top_avail;
      corner_avail_r <= i_corner_avail;
      if (i_left_saved) begin
        for (int index = 0; index < SIDE; index++) begin
          if (32'(i_saved_block) * 8 + index < CTU_SIZE) begin
            left_r[index] <= i_saved_column[32'(i_saved_block)*8+index];
          end
        end
      end
      if (i_corner_set) begin
        corner_r <= i_corner_value;
      end
    end else if (i_write_valid) begin
      case (i_write_side)
        SEL_LEFT: begin
          for (int lane = 0; lane < 8; lane++) begin
            left_r[{write_chunk, 3'(lane)}] <= i_write_samples[lane];
          end
          if (i_write_avail_valid) begin
            left_avail_r[write_chunk] <= i_write_avail;
          end
        end
        SEL_TOP: begin
          for (int lane = 0; lane < 8; lane++) begin
            top_r[{write_chunk, 3'(lane)}] <= i_write_samples[lane];
          end
          if (i_write_avail_valid) begin
            top_avail_r[write_chunk] <= i_write_avail;
          end
        end
        default: begin
          corner_r <= i_write_samples[0];
          if (i_write_avail_valid) begin
            corner_avail_r <= i_write_avail;
          end
        end
      endcase
    end else if (i_substitute) begin
      left_r   <= subst_left;
      top_r    <= subst_top;
      corner_r <= subst_corner;
    end else if (i_take_dc) begin
      dc_r <= dc;
    end
  end

  assign o_left = left_r;
  assign o_top = top_r;
  assign o_corner = corner_r;
  assign o_dc = dc_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_log2_size >= 3'd3
      && (1 << (i_log2_size - 3'd2)) <= CHUNKS)
  else $error("gve_intra_presel_line: block too large for this line");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid |-> (32'(i_write_chunk) < CHUNKS))
  else $error("gve_intra_presel_line: chunk outside the line");
`endif

endmodule
