// Packer bitstream burst builder

module gve_pack_bursts
  import gve_pack_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_flush,
    input  logic          i_word_valid,
    output logic          o_word_ready,
    input  stream_word_t  i_word,
    input  offset_t       i_ring_size,
    input  logic          i_ring_restart,
    input  offset_t       i_ring_wrptr,
    output logic          o_data_valid,
    input  logic          i_data_ready,
    output word_t         o_data,
    output logic          o_burst_valid,
    input  logic          i_burst_ready,
    output stream_burst_t o_burst,
    output logic          o_slice_valid,
    input  logic          i_slice_ready,
    output slice_info_t   o_slice
);

  localparam int PAGE_LSB = BYTE_INDEX_WIDTH + STREAM_LEN_WIDTH;
  localparam int PAGE_MSB = BYTE_INDEX_WIDTH + PAGE_WORD_WIDTH - 1;
  localparam int DATA_COUNT_WIDTH = $clog2(STREAM_BUFFER_DEPTH + 1);
  localparam int BURST_COUNT_WIDTH = $clog2(STREAM_BURST_DEPTH + 1);
  localparam int SLICE_COUNT_WIDTH = $clog2(gve_job_pkg::QUEUE_DEPTH + 1);
  localparam int PAGE_CHECK_WIDTH = PAGE_MSB + 2;
  localparam logic [STREAM_BEAT_COUNT_WIDTH-1:0] MAX_BEATS =
      STREAM_BEAT_COUNT_WIDTH'(STREAM_MAX_BEATS);

  offset_t position_r;
  offset_t position_nxt;
  offset_t burst_offset_r;
  offset_t burst_offset_nxt;
  logic [STREAM_BEAT_COUNT_WIDTH-1:0] burst_count_r;
  logic [STREAM_BEAT_COUNT_WIDTH-1:0] burst_count_nxt;
  logic [STREAM_BEAT_COUNT_WIDTH-1:0] burst_limit_r;
  logic [STREAM_BEAT_COUNT_WIDTH-1:0] burst_limit_nxt;
  offset_t slice_offset_r;
  offset_t slice_offset_nxt;

  logic accept;
  logic opening;
  offset_t start;
  offset_t next_position;
  logic [STREAM_BEAT_COUNT_WIDTH-1:0] limit;
  logic [STREAM_BEAT_COUNT_WIDTH-1:0] page_limit;
  logic [STREAM_BEAT_COUNT_WIDTH-1:0] beats;
  logic close;
  stream_burst_t burst;
  slice_info_t slice;
  logic data_push_ready;
  logic burst_push_ready;
  logic slice_push_ready;
  logic [DATA_COUNT_WIDTH-1:0] data_count;
  logic [BURST_COUNT_WIDTH-1:0] burst_queue_count;
  logic [SLICE_COUNT_WIDTH-1:0] slice_count;

  // Accept a word when every queue has room
  assign o_word_ready = data_push_ready && burst_push_ready && slice_push_ready;
  assign accept = i_word_valid && o_word_ready;

  // Stop a burst at the next 4 KB boundary
  assign page_limit = (position_r[PAGE_MSB:PAGE_LSB] == '1)
      ? MAX_BEATS - STREAM_BEAT_COUNT_WIDTH'(position_r[PAGE_LSB-1:BYTE_INDEX_WIDTH]) : MAX_BEATS;

  // Place the word in its burst
  always_comb begin
    opening = (burst_count_r == '0);
    start = opening ? position_r : burst_offset_r;
    limit = opening ? page_limit : burst_limit_r;
    beats = burst_count_r + 1'b1;
    next_position = position_r + offset_t'(WORD_BYTES);
    if (next_position == i_ring_size) begin
      next_position = '0;
    end
    close = (beats == limit) || i_word.last;

    burst = '0;
    burst.offset = start;
    burst.end_offset = next_position;
    burst.len = STREAM_LEN_WIDTH'(beats - 1'b1);
    burst.slice_last = i_word.last;
    burst.job = i_word.job;

    slice = '0;
    slice.job = i_word.job;
    slice.length = i_word.length;
    slice.offset = slice_offset_r;
  end

  // Advance the write position
  always_comb begin
    position_nxt = position_r;
    burst_offset_nxt = burst_offset_r;
    burst_count_nxt = burst_count_r;
    burst_limit_nxt = burst_limit_r;
    slice_offset_nxt = slice_offset_r;

    if (accept) begin
      position_nxt = next_position;
      burst_offset_nxt = start;
      burst_limit_nxt = limit;
      burst_count_nxt = close ? '0 : beats;
      if (i_word.first) begin
        slice_offset_nxt = position_r;
      end
    end

    // Restart at the ring start or at the write pointer
    if (i_ring_restart) begin
      position_nxt = '0;
      burst_count_nxt = '0;
    end
    if (i_flush) begin
      position_nxt = i_ring_wrptr;
      burst_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
      burst_offset_r <= '0;
      burst_count_r <= '0;
      burst_limit_r <= '0;
      slice_offset_r <= '0;
    end else begin
      position_r <= position_nxt;
      burst_offset_r <= burst_offset_nxt;
      burst_count_r <= burst_count_nxt;
      burst_limit_r <= burst_limit_nxt;
      slice_offset_r <= slice_offset_nxt;
    end
  end

  // Word, burst and slice queues
  gve_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(STREAM_BUFFER_DEPTH)
  ) u_data_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(accept),
      .o_push_ready(data_push_ready),
      .i_push_data (i_word.data),
      .o_pop_valid (o_data_valid),
      .i_pop_ready (i_data_ready),
      .o_pop_data  (o_data),
      .o_count     (data_count)
  );

  gve_fifo #(
      .WIDTH($bits(stream_burst_t)),
      .DEPTH(STREAM_BURST_DEPTH)
  ) u_burst_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(accept && close),
      .o_push_ready(burst_push_ready),
      .i_push_data (burst),
      .o_pop_valid (o_burst_valid),
      .i_pop_ready (i_burst_ready),
      .o_pop_data  (o_burst),
      .o_count     (burst_queue_count)
  );

  gve_fifo #(
      .WIDTH($bits(slice_info_t)),
      .DEPTH(gve_job_pkg::QUEUE_DEPTH)
  ) u_slice_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(accept && i_word.last),
      .o_push_ready(slice_push_ready),
      .i_push_data (slice),
      .o_pop_valid (o_slice_valid),
      .i_pop_ready (i_slice_ready),
      .o_pop_data  (o_slice),
      .o_count     (slice_count)
  );

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word_valid && !o_word_ready && !i_flush |=> i_word_valid && $stable(
      i_word
  ))
  else $error("gve_pack_bursts: word withdrawn or changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_count_r < MAX_BEATS)
  else $error("gve_pack_bursts: open burst at its limit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && close |-> beats <= MAX_BEATS && beats != '0)
  else $error("gve_pack_bursts: burst length out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && close |-> PAGE_CHECK_WIDTH'(start[PAGE_MSB:0]) + PAGE_CHECK_WIDTH'({beats, 3'b000})
      <= PAGE_CHECK_WIDTH'(1 << (PAGE_MSB + 1)))
  else $error("gve_pack_bursts: burst crosses a 4 KB boundary");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_word.first |-> opening && position_r[BYTE_INDEX_WIDTH-1:0] == '0)
  else $error("gve_pack_bursts: slice does not open a burst");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring_size != '0 && !i_ring_restart |-> position_r < i_ring_size)
  else $error("gve_pack_bursts: write position outside the ring");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_count <= DATA_COUNT_WIDTH'(STREAM_BUFFER_DEPTH)
      && burst_queue_count <= BURST_COUNT_WIDTH'(STREAM_BURST_DEPTH)
      && slice_count <= SLICE_COUNT_WIDTH'(gve_job_pkg::QUEUE_DEPTH))
  else $error("gve_pack_bursts: queue occupancy above depth");
`endif

endmodule
