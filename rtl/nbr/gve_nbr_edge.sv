// Neighbor store column edges

module gve_nbr_edge
  import gve_pkg::*;
  import gve_nbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input plane_write_t i_plane_write,
    input logic i_load_left,
    input logic i_corner_valid,
    input pix_t [2:0] i_corner,
    output logic o_column_we,
    output top_addr_t o_column_addr,
    output pix_row_t o_column_wdata,
    output pix_t [CTU_ROWS_LUMA-1:0] o_left_luma,
    output pix_t [1:0][CTU_ROWS_CHROMA-1:0] o_left_chroma,
    output pix_t [2:0] o_corner
);

  localparam int unsigned INNER_COLUMNS = CTU_BLOCKS - 1;
  localparam int unsigned LUMA_STAGED = LANES - 1;
  localparam int unsigned CHROMA_STAGED = LANES - 2;

  pix_t [INNER_COLUMNS-1:0][LUMA_STAGED-1:0] luma_staged_r;
  pix_t [1:0][INNER_COLUMNS-1:0][CHROMA_STAGED-1:0] chroma_staged_r;
  pix_t [CTU_ROWS_LUMA-1:0] right_luma_r;
  pix_t [1:0][CTU_ROWS_CHROMA-1:0] right_chroma_r;
  pix_t [CTU_ROWS_LUMA-1:0] left_luma_r;
  pix_t [1:0][CTU_ROWS_CHROMA-1:0] left_chroma_r;
  pix_t [2:0] corner_r;

  logic is_luma;
  logic is_chroma;
  logic [4:0] luma_row;
  logic [1:0] luma_column;
  logic chroma_cr;
  logic [2:0] row_pair;
  logic [1:0] tile;
  logic luma_inner;
  logic chroma_inner;
  pix_row_t luma_column_word;
  pix_row_t chroma_column_word;

  // Decode the plane word
  assign is_luma = i_plane_write.valid && !i_plane_write.addr[7];
  assign is_chroma = i_plane_write.valid && (i_plane_write.addr[7:6] == 2'b10);
  assign luma_row = i_plane_write.addr[6:2];
  assign luma_column = i_plane_write.addr[1:0];
  assign chroma_cr = i_plane_write.addr[5];
  assign row_pair = i_plane_write.addr[4:2];
  assign tile = i_plane_write.addr[1:0];
  assign luma_inner = luma_column != 2'(CTU_BLOCKS - 1);
  assign chroma_inner = tile != 2'(CTU_BLOCKS - 1);

  // Stage the right column of the inner blocks until a column word is complete
  always_ff @(posedge i_clk) begin
    if (is_luma && luma_inner && luma_row[2:0] != 3'(LUMA_STAGED)) begin
      luma_staged_r[luma_column][luma_row[2:0]] <= i_plane_write.data[LANES-1];
    end
    if (is_chroma && chroma_inner && row_pair[1:0] != 2'd3) begin
      chroma_staged_r[chroma_cr][tile][{row_pair[1:0], 1'b0}] <= i_plane_write.data[3];
      chroma_staged_r[chroma_cr][tile][{row_pair[1:0], 1'b1}] <= i_plane_write.data[7];
    end
  end

  // Write a luma word with its eighth row, and a chroma word with each of its
  // two 4x4 blocks. The first chroma write carries stale lower rows, which
  // nothing reads before the block below writes them.
  always_comb begin
    luma_column_word = {i_plane_write.data[LANES-1], luma_staged_r[luma_column]};

    chroma_column_word = {
      i_plane_write.data[7], i_plane_write.data[3], chroma_staged_r[chroma_cr][tile]
    };
    chroma_column_word[{row_pair[1:0], 1'b0}] = i_plane_write.data[3];
    chroma_column_word[{row_pair[1:0], 1'b1}] = i_plane_write.data[7];

    o_column_we = 1'b0;
    o_column_addr = column_luma_word(luma_column, luma_row[4:3]);
    o_column_wdata = luma_column_word;
    if (is_luma && luma_inner && luma_row[2:0] == 3'(LUMA_STAGED)) begin
      o_column_we = 1'b1;
    end
    if (is_chroma && chroma_inner && row_pair[0]) begin
      o_column_we = 1'b1;
      o_column_addr = column_chroma_word(chroma_cr, tile, row_pair[2]);
      o_column_wdata = chroma_column_word;
    end
  end

  // Capture the right column of the CTU
  always_ff @(posedge i_clk) begin
    if (is_luma && !luma_inner) begin
      right_luma_r[luma_row] <= i_plane_write.data[LANES-1];
    end
    if (is_chroma && !chroma_inner) begin
      right_chroma_r[chroma_cr][{row_pair, 1'b0}] <= i_plane_write.data[3];
      right_chroma_r[chroma_cr][{row_pair, 1'b1}] <= i_plane_write.data[7];
    end
  end

  // Copy the right column of a final CTU for the next one
  always_ff @(posedge i_clk) begin
    if (i_load_left) begin
      left_luma_r   <= right_luma_r;
      left_chroma_r <= right_chroma_r;
    end
    if (i_corner_valid) begin
      corner_r <= i_corner;
    end
  end

  assign o_left_luma = left_luma_r;
  assign o_left_chroma = left_chroma_r;
  assign o_corner = corner_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load_left && (is_luma || is_chroma)))
  else $error("gve_nbr_edge: split-path write while the left column is loaded");
`endif

endmodule
