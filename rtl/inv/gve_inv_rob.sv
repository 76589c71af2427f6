// Residual reorder buffer

module gve_inv_rob
  import gve_pkg::*;
  import gve_inv_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  logic                        i_alloc,
    input  logic      [            2:0] i_alloc_beats,
    output logic      [  ROB_PTR_W-1:0] o_alloc_beat,
    output logic      [ROB_COUNT_W-1:0] o_free,
    input  op_t                         i_wr_op,
    input  out_half_t                   i_wr_low,
    input  out_half_t                   i_wr_high,
    output logic                        o_head_valid,
    output res_row_t                    o_head,
    input  logic                        i_head_pop
);

  localparam int unsigned HALF_LANES = LANES / 2;

  typedef logic [HALF_LANES-1:0][RES_W-1:0] res_half_t;

  logic [ROB_DEPTH-1:0][1:0][HALF_LANES-1:0][RES_W-1:0] beat_r;
  logic [ROB_DEPTH-1:0][1:0] filled_r;
  logic [ROB_DEPTH-1:0][1:0] filled_nxt;
  logic [ROB_PTR_W-1:0] alloc_r;
  logic [ROB_PTR_W-1:0] alloc_nxt;
  logic [ROB_PTR_W-1:0] read_r;
  logic [ROB_PTR_W-1:0] read_nxt;
  logic [ROB_COUNT_W-1:0] count_r;
  logic [ROB_COUNT_W-1:0] count_nxt;

  logic write;
  logic [1:0][ROB_PTR_W-1:0] wr_beat;
  logic [1:0] wr_half;
  res_half_t [1:0] wr_data;

  assign write = i_wr_op.valid && i_wr_op.pass == PASS_ROW;

  // Place the low and high outputs of this phase
  always_comb begin
    int size_n;
    int x_high;
    size_n  = 4 << int'(i_wr_op.size);
    x_high  = size_n - 4 - 4 * int'(i_wr_op.phase);
    wr_beat = '0;
    wr_half = '0;
    wr_data = '0;
    if (i_wr_op.size == TB_4) begin
      wr_beat[0] = i_wr_op.rob_beat;
      wr_beat[1] = i_wr_op.rob_beat;
      wr_half = 2'b10;
      wr_data[0] = {
        i_wr_high[0][RES_W-1:0],
        i_wr_high[1][RES_W-1:0],
        i_wr_low[1][RES_W-1:0],
        i_wr_low[0][RES_W-1:0]
      };
      wr_data[1] = {
        i_wr_high[2][RES_W-1:0],
        i_wr_high[3][RES_W-1:0],
        i_wr_low[3][RES_W-1:0],
        i_wr_low[2][RES_W-1:0]
      };
    end else begin
      wr_beat[0] = rob_offset(i_wr_op.rob_beat, 3'(i_wr_op.phase[1]));
      wr_half[0] = i_wr_op.phase[0];
      wr_beat[1] = rob_offset(i_wr_op.rob_beat, 3'(x_high >> 3));
      wr_half[1] = 1'(x_high >> 2);
      for (int i = 0; i < HALF_LANES; i++) begin
        wr_data[0][i] = i_wr_low[i][RES_W-1:0];
        wr_data[1][i] = i_wr_high[HALF_LANES-1-i][RES_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write) begin
      beat_r[wr_beat[0]][wr_half[0]] <= wr_data[0];
      beat_r[wr_beat[1]][wr_half[1]] <= wr_data[1];
    end
  end

  // Pointers and fill state
  assign o_head_valid = filled_r[read_r] == 2'b11;
  assign o_head = beat_r[read_r];
  assign o_alloc_beat = alloc_r;
  assign o_free = ROB_COUNT_W'(ROB_DEPTH) - count_r;

  always_comb begin
    filled_nxt = filled_r;
    alloc_nxt  = alloc_r;
    read_nxt   = read_r;
    count_nxt  = count_r;

    if (write) begin
      filled_nxt[wr_beat[0]][wr_half[0]] = 1'b1;
      filled_nxt[wr_beat[1]][wr_half[1]] = 1'b1;
    end

    if (i_head_pop) begin
      filled_nxt[read_r] = 2'b00;
      read_nxt = rob_offset(read_r, 3'd1);
    end

    if (i_alloc) begin
      alloc_nxt = rob_offset(alloc_r, i_alloc_beats);
    end

    count_nxt = count_r + (i_alloc ? ROB_COUNT_W'(i_alloc_beats) : '0) - ROB_COUNT_W'(i_head_pop);

    if (i_flush) begin
      filled_nxt = '0;
      alloc_nxt  = '0;
      read_nxt   = '0;
      count_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
      alloc_r  <= '0;
      read_r   <= '0;
      count_r  <= '0;
    end else begin
      filled_r <= filled_nxt;
      alloc_r  <= alloc_nxt;
      read_r   <= read_nxt;
      count_r  <= count_nxt;
    end
  end

  logic unused_op_fields;
  assign unused_op_fields = ^i_wr_op;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid)
  else $error("gve_inv_rob: pop of an incomplete beat");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> !filled_r[wr_beat[0]][wr_half[0]] && !filled_r[wr_beat[1]][wr_half[1]])
  else $error("gve_inv_rob: half beat written twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> {wr_beat[0], wr_half[0]} != {wr_beat[1], wr_half[1]})
  else $error("gve_inv_rob: both halves of one cycle in one place");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> int'(count_r) + int'(i_alloc_beats) <= ROB_DEPTH)
  else $error("gve_inv_rob: allocation beyond depth");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= ROB_COUNT_W'(ROB_DEPTH))
  else $error("gve_inv_rob: occupancy above depth");
`endif

endmodule
