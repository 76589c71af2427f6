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
    output pix_t [CTU_BLOCKS-1:0][CTU_ROWS_LUMA-1:0] o_column_luma,
    output pix_t [1:0][CTU_BLOCKS-1:0][CTU_ROWS_CHROMA-1:0] o_column_chroma,
    output pix_t [CTU_ROWS_LUMA-1:0] o_left_luma,
    output pix_t [1:0][CTU_ROWS_CHROMA-1:0] o_left_chroma,
    output pix_t [2:0] o_corner
);

  pix_t [CTU_BLOCKS-1:0][CTU_ROWS_LUMA-1:0] column_luma_r;
  pix_t [1:0][CTU_BLOCKS-1:0][CTU_ROWS_CHROMA-1:0] column_chroma_r;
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

  // Decode the plane word
  assign is_luma = i_plane_write.valid && !i_plane_write.addr[7];
  assign is_chroma = i_plane_write.valid && (i_plane_write.addr[7:6] == 2'b10);
  assign luma_row = i_plane_write.addr[6:2];
  assign luma_column = i_plane_write.addr[1:0];
  assign chroma_cr = i_plane_write.addr[5];
  assign row_pair = i_plane_write.addr[4:2];
  assign tile = i_plane_write.addr[1:0];

  // Capture the right column of every 8x8 luma and 4x4 chroma block
  always_ff @(posedge i_clk) begin
    if (is_luma) begin
      column_luma_r[luma_column][luma_row] <= i_plane_write.data[LANES-1];
    end
    if (is_chroma) begin
      column_chroma_r[chroma_cr][tile][{row_pair, 1'b0}] <= i_plane_write.data[3];
      column_chroma_r[chroma_cr][tile][{row_pair, 1'b1}] <= i_plane_write.data[7];
    end
  end

  // Copy the right column of a final CTU for the next one
  always_ff @(posedge i_clk) begin
    if (i_load_left) begin
      left_luma_r <= column_luma_r[CTU_BLOCKS-1];
      left_chroma_r[0] <= column_chroma_r[0][CTU_BLOCKS-1];
      left_chroma_r[1] <= column_chroma_r[1][CTU_BLOCKS-1];
    end
    if (i_corner_valid) begin
      corner_r <= i_corner;
    end
  end

  assign o_column_luma = column_luma_r;
  assign o_column_chroma = column_chroma_r;
  assign o_left_luma = left_luma_r;
  assign o_left_chroma = left_chroma_r;
  assign o_corner = corner_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load_left && (is_luma || is_chroma)))
  else $error("gve_nbr_edge: split-path write while the left column is loaded");
`endif

endmodule
