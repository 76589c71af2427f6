// Inverse transform transpose buffers

module gve_inv_tbuf
  import gve_pkg::*;
  import gve_inv_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  op_t                             i_rd_op,
    output vec_t                            o_ff_vec,
    output logic      [BANKS-1:0][XF_W-1:0] o_ram_rdata,
    input  op_t                             i_wr_op,
    input  out_half_t                       i_wr_low,
    input  out_half_t                       i_wr_high
);

  localparam int unsigned FF_BUFFERS = 2;
  localparam int unsigned FF_SIZE = 8;

  logic [ FF_BUFFERS-1:0][    FF_SIZE-1:0][FF_SIZE-1:0][XF_W-1:0] ff_r;

  logic                                                           wr_large;
  logic                                                           rd_large;
  logic [      BANKS-1:0][       XF_W-1:0]                        wr_value;
  logic [      BANKS-1:0][            2:0]                        wr_row_low;
  logic [      BANKS-1:0][            4:0]                        wr_row;
  logic [      BANKS-1:0][            3:0]                        wr_col;
  logic [      BANKS-1:0]                                         bank_we;
  logic [      BANKS-1:0][BANK_ADDR_W-1:0]                        bank_waddr;
  logic [      BANKS-1:0][       XF_W-1:0]                        bank_wdata;
  logic                                                           rd_en;
  logic [BANK_ADDR_W-1:0]                                         rd_addr;
  logic                                                           wr_tail;
  logic                                                           wr_buffer;
  logic                                                           rd_tail;
  logic                                                           rd_buffer;

  assign wr_tail = i_wr_op.valid && is_tail(
      i_wr_op.pass, i_wr_op.size, i_wr_op.phase, i_wr_op.vec[3]
  );
  assign wr_large = i_wr_op.valid && i_wr_op.pass == PASS_COL && is_large(i_wr_op.size) && !wr_tail;
  assign rd_large = is_large(i_rd_op.size);

  // Buffer of an 8x8 block, or tail buffer of a large one
  assign wr_buffer = is_large(i_wr_op.size) ? (i_wr_op.slot == SLOT_RAM_ALT) : i_wr_op.slot[1];

  // Row and column of each first-pass output
  always_comb begin
    for (int j = 0; j < BANKS; j++) begin
      int i;
      int n;
      int size_n;
      i = j % OUTS;
      size_n = 4 << int'(i_wr_op.size);
      wr_value[j] = (j < OUTS) ? i_wr_low[i] : i_wr_high[i];
      wr_col[j] = i_wr_op.vec[3:0];
      wr_row_low[j] = '0;
      if (i_wr_op.size == TB_4) begin
        n = (i < 2) ? i : i - 2;
        wr_row[j] = 5'((j < OUTS) ? n : 3 - n);
        wr_col[j] = 4'(2 * int'(i_wr_op.vec[0]) + ((i < 2) ? 0 : 1));
      end else begin
        n = 4 * int'(i_wr_op.phase) + i;
        wr_row[j] = 5'((j < OUTS) ? n : size_n - 1 - n);
      end
      wr_row_low[j] = wr_row[j][2:0];
    end
  end

  // Flip-flop buffers for 8x8, with a 4x4 block in each half. The tail of a
  // large block sits at row mod 8, column mod 8, like an 8x8 block.
  always_ff @(posedge i_clk) begin
    if (wr_tail || (i_wr_op.valid && i_wr_op.pass == PASS_COL && !is_large(i_wr_op.size))) begin
      for (int j = 0; j < BANKS; j++) begin
        if (i_wr_op.size == TB_4) begin
          ff_r[wr_buffer][{i_wr_op.slot[0], wr_row_low[j][1:0]}][wr_col[j][2:0]] <= wr_value[j];
        end else begin
          ff_r[wr_buffer][wr_row_low[j]][wr_col[j][2:0]] <= wr_value[j];
        end
      end
    end
  end

  always_comb begin
    o_ff_vec = '0;
    if (i_rd_op.size == TB_4) begin
      for (int m = 0; m < 4; m++) begin
        o_ff_vec[m]   = ff_r[rd_buffer][{i_rd_op.slot[0], i_rd_op.vec[0], 1'b0}][m];
        o_ff_vec[m+8] = ff_r[rd_buffer][{i_rd_op.slot[0], i_rd_op.vec[0], 1'b1}][m];
      end
    end else begin
      for (int m = 0; m < FF_SIZE; m++) begin
        o_ff_vec[m] = ff_r[rd_buffer][i_rd_op.vec[2:0]][m];
      end
    end
  end

  // Skewed banks. Sample (y, l) sits in bank (y + l) mod 8 at word 2y + l / 8.
  always_comb begin
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int j = 0; j < BANKS; j++) begin
        if (wr_large && 3'(wr_row[j] + 5'(wr_col[j])) == 3'(b)) begin
          bank_we[b]    = 1'b1;
          bank_waddr[b] = {wr_row[j], wr_col[j][3]};
          bank_wdata[b] = wr_value[j];
        end
      end
    end
  end

  // Second-pass reads. Columns 8 to 15 of the tail rows come from the
  // flip-flop line read, which the operand fetch takes instead of the banks.
  assign rd_tail = is_tail_read(
      i_rd_op.valid, i_rd_op.pass, i_rd_op.size, i_rd_op.phase, i_rd_op.vec
  );
  assign rd_buffer = rd_large ? (i_rd_op.slot == SLOT_RAM_ALT) : i_rd_op.slot[1];
  assign rd_en = i_rd_op.valid && i_rd_op.pass == PASS_ROW && rd_large && i_rd_op.phase < 2'd2
      && !rd_tail;
  assign rd_addr = {i_rd_op.vec, i_rd_op.phase[0]};

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    gve_ram_sp #(
        .WIDTH      (XF_W),
        .DEPTH      (BANK_DEPTH),
        .MACRO      ("fakeram_64x20"),
        .FORCE_MACRO(1'b1)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_we[b] || rd_en),
        .i_we   (bank_we[b]),
        .i_addr (bank_we[b] ? bank_waddr[b] : rd_addr),
        .i_wdata(bank_wdata[b]),
        .o_rdata(o_ram_rdata[b])
    );
  end

  logic unused_op_fields;
  assign unused_op_fields = ^{i_rd_op, i_wr_op};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_en && wr_large))
  else $error("gve_inv_tbuf: transpose RAM read and written in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_large |-> &bank_we)
  else $error("gve_inv_tbuf: first-pass outputs share a bank");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_tail |-> i_wr_op.slot == SLOT_RAM || i_wr_op.slot == SLOT_RAM_ALT)
  else $error("gve_inv_tbuf: tail of a block outside the RAM slots");
`endif

endmodule
