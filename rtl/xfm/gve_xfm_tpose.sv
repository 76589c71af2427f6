// Transpose buffers between the two passes

module gve_xfm_tpose
  import gve_pkg::*;
  import gve_xfm_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  tb_size_e                        i_row_size,
    output logic                            o_slot_ok,
    output logic         [SLOT_INDEX_W-1:0] o_slot_id,
    input  logic                            i_slot_alloc,
    output logic                            o_bank_ok,
    input  logic                            i_bank_alloc,
    input  logic                            i_write_valid,
    input  coef_beat_t                      i_write,
    input  result_meta_t                    i_write_meta,
    output logic                            o_column_valid,
    input  logic                            i_column_ready,
    output coef_beat_t                      o_column,
    output beat_meta_t                      o_column_meta
);

  localparam int BANK_W = 20;
  localparam int BANK_DEPTH = 64;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int SMALL_SLOTS = 2;
  localparam int SMALL_SIZE = 8;
  localparam int COLUMN_DEPTH = 5;
  localparam int COUNT_W = $clog2(COLUMN_DEPTH + 1);
  localparam int ORDER_DEPTH = 4;
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  // Slot state
  slot_state_e [SLOTS-1:0] slot_state_r;
  slot_state_e [SLOTS-1:0] slot_state_nxt;
  block_meta_t [SLOTS-1:0] slot_meta_r;
  logic wide_r;
  logic wide_nxt;
  logic lower_free;
  logic upper_free;

  // Flip-flop slots for 8x8, 4x4 and the first rows of 32x32
  coef_t small_r[SMALL_SLOTS][SMALL_SIZE][SMALL_SIZE];

  // Block order
  logic order_push;
  logic order_push_ready;
  logic order_valid;
  logic order_pop;
  logic [SLOT_INDEX_W-1:0] order_head;
  logic [ORDER_COUNT_W-1:0] order_count;

  // Column reader
  logic reading_r;
  logic reading_nxt;
  logic [SLOT_INDEX_W-1:0] read_slot_r;
  logic [LINE_W-1:0] read_line_r;
  logic [LINE_W-1:0] read_line_nxt;
  logic [BEAT_W-1:0] read_beat_r;
  logic [BEAT_W-1:0] read_beat_nxt;
  logic [SLOT_INDEX_W-1:0] read_slot;
  logic [LINE_W-1:0] read_line;
  logic [LINE_W-1:0] read_column;
  logic [BEAT_W-1:0] read_beat;
  logic read_active;
  logic start;
  logic read_issue;
  logic read_large;
  logic read_wide;
  logic read_head;
  logic read_end;
  logic read_last_line;
  logic read_last_beat;
  logic write_last;
  block_meta_t read_block;
  beat_meta_t read_meta;

  // Read data stage
  logic rd_valid_r;
  logic rd_large_r;
  logic rd_head_r;
  logic [3:0] rd_column_r;
  logic rd_wide_r;
  logic rd_pair_r;
  logic rd_slot_r;
  beat_meta_t rd_meta_r;
  coef_beat_t small_column;
  coef_beat_t read_data;

  // Banks
  logic write_large;
  logic [BANK_ADDR_W-1:0] write_addr;
  logic [LANES-1:0] bank_en;
  logic [LANES-1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [LANES-1:0][BANK_W-1:0] bank_wdata;
  logic [LANES-1:0][BANK_W-1:0] bank_rdata;
  logic [LANES-1:0][BANK_ADDR_W-1:0] read_addr;

  // Column FIFO
  logic [COUNT_W-1:0] column_count;
  logic column_push_ready;
  logic read_credit;

  // Offer a free slot to the first row of a block
  assign lower_free = (slot_state_r[SLOT_LOWER] == SLOT_FREE);
  assign upper_free = (slot_state_r[SLOT_UPPER] == SLOT_FREE) && !wide_r;

  always_comb begin
    case (i_row_size)
      TB_16: begin
        o_slot_ok = (lower_free || upper_free) && order_push_ready;
        o_slot_id = lower_free ? SLOT_LOWER : SLOT_UPPER;
      end
      default: begin
        o_slot_ok = ((slot_state_r[SLOT_SMALL0] == SLOT_FREE)
            || (slot_state_r[SLOT_SMALL1] == SLOT_FREE)) && order_push_ready;
        o_slot_id = (slot_state_r[SLOT_SMALL0] == SLOT_FREE) ? SLOT_SMALL0 : SLOT_SMALL1;
      end
    endcase
  end

  // Offer both halves to the first bank row of a 32x32 block
  assign o_bank_ok  = lower_free && upper_free;

  assign order_push = i_slot_alloc;

  gve_fifo #(
      .WIDTH(SLOT_INDEX_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(order_push),
      .o_push_ready(order_push_ready),
      .i_push_data (o_slot_id),
      .o_pop_valid (order_valid),
      .i_pop_ready (order_pop),
      .o_pop_data  (order_head),
      .o_count     (order_count)
  );

  // Start reading the oldest full slot. The level buffer is taken later, as
  // the first column enters the datapath, so columns are fetched ahead.
  assign start = !reading_r && order_valid && (slot_state_r[order_head] == SLOT_FULL);
  assign order_pop = start;

  // Track slot state
  assign write_last = i_write_valid && i_write_meta.line.last_line
      && (i_write_meta.group == is_large(
      i_write_meta.line.block.size
  ));

  always_comb begin
    slot_state_nxt = slot_state_r;

    if (i_slot_alloc) begin
      slot_state_nxt[o_slot_id] = SLOT_FILL;
    end

    if (i_bank_alloc) begin
      slot_state_nxt[SLOT_LOWER] = SLOT_FILL;
    end

    if (write_last) begin
      slot_state_nxt[i_write_meta.line.slot] = SLOT_FULL;
    end

    if (start) begin
      slot_state_nxt[order_head] = SLOT_READ;
    end

    if (read_issue && read_end) begin
      slot_state_nxt[read_slot] = SLOT_FREE;
      if (read_wide) begin
        slot_state_nxt[SLOT_LOWER] = SLOT_FREE;
      end
    end

    if (i_flush) begin
      slot_state_nxt = {SLOTS{SLOT_FREE}};
    end
  end

  // Hold the upper half while a 32x32 block owns the lower one
  always_comb begin
    wide_nxt = wide_r;
    if (i_bank_alloc) begin
      wide_nxt = 1'b1;
    end else if (read_issue && read_end && read_wide) begin
      wide_nxt = 1'b0;
    end
    if (i_flush) begin
      wide_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wide_r <= 1'b0;
    end else begin
      wide_r <= wide_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_state_r <= {SLOTS{SLOT_FREE}};
    end else begin
      slot_state_r <= slot_state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write_valid) begin
      slot_meta_r[i_write_meta.line.slot] <= i_write_meta.line.block;
    end
  end

  // Write rows into the flip-flop slots
  always_ff @(posedge i_clk) begin
    if (i_write_valid && is_head(i_write_meta.line.block.size, i_write_meta.line.line)) begin
      for (int lane = 0; lane < LANES; lane++) begin
        small_r[i_write_meta.line.slot[0]][{
          i_write_meta.line.line[1:0], i_write_meta.group
        }][lane] <= i_write[lane];
      end
    end else if (i_write_valid && !is_large(i_write_meta.line.block.size)) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_write_meta.line.block.size == TB_4) begin
          small_r[i_write_meta.line.slot[0]][2*i_write_meta.line.line[0]+lane/4][lane%4]
              <= i_write[lane];
        end else begin
          small_r[i_write_meta.line.slot[0]][i_write_meta.line.line[2:0]][lane] <= i_write[lane];
        end
      end
    end
  end

  // Write rows into the skewed banks: row r, column c goes to bank (r + c) mod 8
  assign write_large = i_write_valid && is_large(
      i_write_meta.line.block.size
  ) && !is_head(
      i_write_meta.line.block.size, i_write_meta.line.line
  );
  assign write_addr = {
    i_write_meta.line.line[4] || (i_write_meta.line.slot == SLOT_UPPER),
    i_write_meta.line.line[3:0],
    i_write_meta.group
  };

  // Walk the columns of the slot being read, from the start cycle on
  assign read_active = reading_r || start;
  assign read_slot = reading_r ? read_slot_r : order_head;
  assign read_line = reading_r ? read_line_r : '0;
  assign read_beat = reading_r ? read_beat_r : '0;

  assign read_block = slot_meta_r[read_slot];
  assign read_large = is_large(read_block.size);
  assign read_wide = (read_block.size == TB_32);
  assign read_head = read_wide && (read_beat == '0);
  assign read_credit = (column_count + COUNT_W'(rd_valid_r)) < COUNT_W'(COLUMN_DEPTH);
  // Rows of the next block have the banks first, so a column read waits for a free cycle
  assign read_issue = read_active && read_credit && !(read_large && write_large);
  assign read_last_line = (read_line == last_line_of(read_block.size, 1'b1));

  // Read columns from the first one up. The inverse path reads the previous
  // block's levels in that order, so its left-hand columns are the first ones
  // free for the new block.
  assign read_column = read_line;
  assign read_last_beat = (read_beat == last_beat_of(read_block.size));
  assign read_end = read_last_line && read_last_beat;

  always_comb begin
    read_meta                 = '0;
    read_meta.line.block      = read_block;
    read_meta.line.line       = read_column;
    read_meta.line.first_line = (read_line == '0);
    read_meta.line.last_line  = read_last_line;
    read_meta.line.slot       = read_slot;
    read_meta.beat            = read_beat;
    read_meta.last_beat       = read_last_beat;
  end

  always_comb begin
    reading_nxt   = reading_r;
    read_line_nxt = read_line_r;
    read_beat_nxt = read_beat_r;

    if (read_issue) begin
      reading_nxt = !read_end;
      if (read_last_beat) begin
        read_beat_nxt = '0;
        read_line_nxt = read_line + 1'b1;
      end else begin
        read_beat_nxt = read_beat + 1'b1;
        read_line_nxt = read_line;
      end
    end else if (start) begin
      reading_nxt   = 1'b1;
      read_line_nxt = '0;
      read_beat_nxt = '0;
    end

    if (i_flush) begin
      reading_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r   <= 1'b0;
      read_line_r <= '0;
      read_beat_r <= '0;
    end else begin
      reading_r   <= reading_nxt;
      read_line_r <= read_line_nxt;
      read_beat_r <= read_beat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      read_slot_r <= order_head;
    end
  end

  // Address rows 8j to 8j + 7 of column c
  always_comb begin
    for (int bank = 0; bank < LANES; bank++) begin
      logic [2:0] row_low;
      row_low = 3'(bank) - read_column[2:0];
      read_addr[bank] = {
        read_beat[1] || (read_slot == SLOT_UPPER), read_beat[0], row_low, read_column[3]
      };
    end
  end

  // Drive the bank ports
  always_comb begin
    for (int bank = 0; bank < LANES; bank++) begin
      logic [2:0] lane;
      lane = 3'(bank) - i_write_meta.line.line[2:0];
      bank_en[bank] = write_large || (read_issue && read_large);
      bank_addr[bank] = write_large ? write_addr : read_addr[bank];
      bank_wdata[bank] = {{(BANK_W - COEF_W) {1'b0}}, i_write[lane]};
    end
  end

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    gve_ram_sp #(
        .WIDTH      (BANK_W),
        .DEPTH      (BANK_DEPTH),
        .MACRO      ("fakeram_64x20"),
        .FORCE_MACRO(1'b1)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_en[bank]),
        .i_we   (write_large),
        .i_addr (bank_addr[bank]),
        .i_wdata(bank_wdata[bank]),
        .o_rdata(bank_rdata[bank])
    );
  end

  // Register the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= read_issue && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_issue) begin
      rd_large_r  <= read_large;
      rd_head_r   <= read_head;
      rd_column_r <= read_column[3:0];
      rd_wide_r   <= read_wide;
      rd_pair_r   <= (read_block.size == TB_4);
      rd_slot_r   <= read_slot[0];
      rd_meta_r   <= read_meta;
    end
  end

  // Read a column of a flip-flop slot, or the first rows of a 32x32 column, in
  // the cycle after the issue. The slot cannot be written again before then,
  // because its next rows are still in the datapath.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (rd_wide_r) begin
        small_column[lane] = small_r[rd_slot_r][{2'(lane), rd_column_r[3]}][rd_column_r[2:0]];
      end else if (rd_pair_r) begin
        small_column[lane] = small_r[rd_slot_r][lane%4][2*rd_column_r[0]+lane/4];
      end else begin
        small_column[lane] = small_r[rd_slot_r][lane][rd_column_r[2:0]];
      end
    end
  end

  // Undo the skew: lane i of column c sits in bank (i + c) mod 8
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [2:0] bank;
      bank = 3'(lane) + rd_column_r[2:0];
      if (rd_large_r && !(rd_head_r && lane < HEAD_ROWS)) begin
        read_data[lane] = bank_rdata[bank][COEF_W-1:0];
      end else begin
        read_data[lane] = small_column[lane];
      end
    end
  end

  gve_fifo #(
      .WIDTH($bits(coef_beat_t) + $bits(beat_meta_t)),
      .DEPTH(COLUMN_DEPTH)
  ) u_column (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(rd_valid_r),
      .o_push_ready(column_push_ready),
      .i_push_data ({read_data, rd_meta_r}),
      .o_pop_valid (o_column_valid),
      .i_pop_ready (i_column_ready),
      .o_pop_data  ({o_column, o_column_meta}),
      .o_count     (column_count)
  );

  // Bank padding bits and the pass flag of row writes
  logic unused_bits;
  assign unused_bits = ^{bank_rdata, i_write_meta.pass};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(write_large && read_issue && read_large))
  else $error("gve_xfm_tpose: bank written and read in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid |-> slot_state_r[i_write_meta.line.slot] == SLOT_FILL)
  else $error("gve_xfm_tpose: row written to a slot that is not filling");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_alloc |-> o_slot_ok)
  else $error("gve_xfm_tpose: slot taken while none is free");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_alloc |-> o_bank_ok)
  else $error("gve_xfm_tpose: banks taken while a block holds them");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_valid_r && (rd_wide_r || !rd_large_r) && i_write_valid
      && (is_head(
      i_write_meta.line.block.size, i_write_meta.line.line
  ) || !is_large(
      i_write_meta.line.block.size
  )) |-> i_write_meta.line.slot[0] != rd_slot_r)
  else $error("gve_xfm_tpose: flip-flop slot written before its column was read");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> column_push_ready)
  else $error("gve_xfm_tpose: column FIFO overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count <= ORDER_COUNT_W'(SLOTS))
  else $error("gve_xfm_tpose: more blocks in order than slots");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_column_valid && !i_column_ready && !i_flush |=> o_column_valid && $stable(
      o_column
  ) && $stable(
      o_column_meta
  ))
  else $error("gve_xfm_tpose: column changed while stalled");
`endif

endmodule
