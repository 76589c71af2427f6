// Packer recon write-out

module gve_pack_recon
  import gve_pack_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_wout_valid,
    output logic                    o_wout_ready,
    input  gve_pkg::writeout_beat_t i_wout,
    input  gve_job_pkg::job_desc_t  i_job_table  [gve_job_pkg::QUEUE_DEPTH],
    output logic                    o_data_valid,
    input  logic                    i_data_ready,
    output recon_word_t             o_data,
    output logic                    o_burst_valid,
    input  logic                    i_burst_ready,
    output recon_burst_t            o_burst
);

  localparam int PICTURE_DIM_WIDTH = gve_pkg::PIC_DIM_W;
  localparam int COLUMN_WIDTH = PICTURE_DIM_WIDTH - BYTE_INDEX_WIDTH;
  localparam int STRIDE_WIDTH = gve_job_pkg::WORD_STRIDE_WIDTH;
  localparam int PRODUCT_WIDTH = PICTURE_DIM_WIDTH + STRIDE_WIDTH;
  localparam int PAGE_WORD_MSB = PAGE_WORD_WIDTH - 1;
  localparam int BEAT_COUNT_WIDTH = RECON_LEN_WIDTH + 1;
  localparam int DATA_COUNT_WIDTH = $clog2(RECON_BUFFER_DEPTH + 1);
  localparam int BURST_COUNT_WIDTH = $clog2(RECON_BURST_DEPTH + 1);
  localparam logic [BEAT_COUNT_WIDTH-1:0] MAX_BEATS = BEAT_COUNT_WIDTH'(RECON_MAX_BEATS);

  // Pipeline stages
  logic lookup_valid_r;
  recon_stage_t lookup_r;
  gve_pkg::comp_e lookup_comp_r;
  logic [COLUMN_WIDTH-1:0] lookup_column_r;
  logic [PICTURE_DIM_WIDTH-1:0] lookup_y_r;
  logic multiply_valid_r;
  recon_stage_t multiply_r;
  word_addr_t multiply_base_r;
  logic [PRODUCT_WIDTH-1:0] multiply_product_r;
  logic [COLUMN_WIDTH-1:0] multiply_column_r;
  logic address_valid_r;
  recon_stage_t address_r;
  word_addr_t address_word_r;

  // Open burst
  logic pending_valid_r;
  logic pending_valid_nxt;
  logic pending_closed_r;
  logic pending_closed_nxt;
  word_addr_t pending_addr_r;
  word_addr_t pending_addr_nxt;
  word_addr_t pending_next_r;
  word_addr_t pending_next_nxt;
  logic [BEAT_COUNT_WIDTH-1:0] pending_count_r;
  logic [BEAT_COUNT_WIDTH-1:0] pending_count_nxt;
  gve_pkg::job_idx_t pending_job_r;
  gve_pkg::job_idx_t pending_job_nxt;
  logic pending_job_last_r;
  logic pending_job_last_nxt;

  logic advance;
  logic beat_accept;
  logic continues;
  logic need_push;
  logic burst_push;
  logic tail_accept;
  word_addr_t plane_base;
  logic [STRIDE_WIDTH-1:0] plane_stride;
  recon_stage_t incoming;
  recon_word_t incoming_word;
  recon_burst_t burst;
  logic data_push_ready;
  logic burst_push_ready;
  logic [PICTURE_DIM_WIDTH-1:0] last_y_r;
  logic [DATA_COUNT_WIDTH-1:0] data_count;
  logic [BURST_COUNT_WIDTH-1:0] burst_count;

  // Move the pipeline whenever its last stage is free
  // The samples go into the data queue as the beat arrives, and only the tags wait for the
  // address. The queue keeps arrival order, which is also the order of the bursts.
  assign advance = !address_valid_r || tail_accept;
  assign o_wout_ready = advance && data_push_ready;
  assign beat_accept = i_wout_valid && o_wout_ready;

  // Describe the incoming beat
  always_comb begin
    incoming = '0;
    incoming.job = i_wout.ctu.job;
    incoming.job_last = i_wout.ctu_last && i_wout.ctu.last;
    incoming.close = i_wout.ctu_last || (i_wout.strobe != '1);
    incoming.row_start = i_wout.y != last_y_r;
    incoming_word.data = i_wout.samples;
    incoming_word.strobe = i_wout.strobe;
  end

  // Look up the plane of the beat
  always_comb begin
    case (lookup_comp_r)
      gve_pkg::COMP_CB: begin
        plane_base   = i_job_table[lookup_r.job].rec_cb_base;
        plane_stride = i_job_table[lookup_r.job].rec_cb_stride;
      end
      gve_pkg::COMP_CR: begin
        plane_base   = i_job_table[lookup_r.job].rec_cr_base;
        plane_stride = i_job_table[lookup_r.job].rec_cr_stride;
      end
      default: begin
        plane_base   = i_job_table[lookup_r.job].rec_y_base;
        plane_stride = i_job_table[lookup_r.job].rec_y_stride;
      end
    endcase
  end

  // Remember the row of the last beat
  // Rows of a narrow picture can be contiguous in memory, and a burst must still stay within one
  // row segment.
  always_ff @(posedge i_clk) begin
    if (beat_accept) begin
      last_y_r <= i_wout.y;
    end
  end

  // Address pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r   <= 1'b0;
      multiply_valid_r <= 1'b0;
      address_valid_r  <= 1'b0;
    end else if (i_flush) begin
      lookup_valid_r   <= 1'b0;
      multiply_valid_r <= 1'b0;
      address_valid_r  <= 1'b0;
    end else if (advance) begin
      lookup_valid_r   <= beat_accept;
      multiply_valid_r <= lookup_valid_r;
      address_valid_r  <= multiply_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      lookup_r <= incoming;
      lookup_comp_r <= i_wout.comp;
      lookup_column_r <= i_wout.x[PICTURE_DIM_WIDTH-1:BYTE_INDEX_WIDTH];
      lookup_y_r <= i_wout.y;

      multiply_r <= lookup_r;
      multiply_base_r <= plane_base;
      multiply_product_r <= lookup_y_r * plane_stride;
      multiply_column_r <= lookup_column_r;

      address_r <= multiply_r;
      address_word_r <= multiply_base_r + word_addr_t'(multiply_product_r)
          + word_addr_t'(multiply_column_r);
    end
  end

  // Join the beat to the open burst
  // A burst stops at a partial strobe, at the end of the CTU and before a 4 KB boundary.
  assign continues = pending_valid_r && !pending_closed_r && (address_word_r == pending_next_r)
      && (address_r.job == pending_job_r) && !address_r.row_start
      && (address_word_r[PAGE_WORD_MSB:0] != '0);
  assign need_push = pending_valid_r && (pending_closed_r || (address_valid_r && !continues));
  assign burst_push = need_push && burst_push_ready;
  assign tail_accept = address_valid_r && (!need_push || burst_push_ready);

  always_comb begin
    pending_valid_nxt = pending_valid_r;
    pending_closed_nxt = pending_closed_r;
    pending_addr_nxt = pending_addr_r;
    pending_next_nxt = pending_next_r;
    pending_count_nxt = pending_count_r;
    pending_job_nxt = pending_job_r;
    pending_job_last_nxt = pending_job_last_r;

    if (burst_push) begin
      pending_valid_nxt = 1'b0;
    end

    if (tail_accept) begin
      pending_valid_nxt = 1'b1;
      pending_next_nxt  = address_word_r + 1'b1;
      if (continues) begin
        pending_count_nxt = pending_count_r + 1'b1;
        pending_closed_nxt = address_r.close || (pending_count_nxt == MAX_BEATS);
        pending_job_last_nxt = pending_job_last_r || address_r.job_last;
      end else begin
        pending_addr_nxt = address_word_r;
        pending_count_nxt = BEAT_COUNT_WIDTH'(1);
        pending_closed_nxt = address_r.close;
        pending_job_nxt = address_r.job;
        pending_job_last_nxt = address_r.job_last;
      end
    end

    if (i_flush) begin
      pending_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= 1'b0;
      pending_closed_r <= 1'b0;
      pending_addr_r <= '0;
      pending_next_r <= '0;
      pending_count_r <= '0;
      pending_job_r <= '0;
      pending_job_last_r <= 1'b0;
    end else begin
      pending_valid_r <= pending_valid_nxt;
      pending_closed_r <= pending_closed_nxt;
      pending_addr_r <= pending_addr_nxt;
      pending_next_r <= pending_next_nxt;
      pending_count_r <= pending_count_nxt;
      pending_job_r <= pending_job_nxt;
      pending_job_last_r <= pending_job_last_nxt;
    end
  end

  // Describe the closed burst
  always_comb begin
    burst = '0;
    burst.addr = pending_addr_r;
    burst.len = RECON_LEN_WIDTH'(pending_count_r - 1'b1);
    burst.job = pending_job_r;
    burst.job_last = pending_job_last_r;
  end

  // Beat and burst queues
  gve_fifo #(
      .WIDTH($bits(recon_word_t)),
      .DEPTH(RECON_BUFFER_DEPTH)
  ) u_data_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(beat_accept),
      .o_push_ready(data_push_ready),
      .i_push_data (incoming_word),
      .o_pop_valid (o_data_valid),
      .i_pop_ready (i_data_ready),
      .o_pop_data  (o_data),
      .o_count     (data_count)
  );

  gve_fifo #(
      .WIDTH($bits(recon_burst_t)),
      .DEPTH(RECON_BURST_DEPTH)
  ) u_burst_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(burst_push),
      .o_push_ready(burst_push_ready),
      .i_push_data (burst),
      .o_pop_valid (o_burst_valid),
      .i_pop_ready (i_burst_ready),
      .o_pop_data  (o_burst),
      .o_count     (burst_count)
  );

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wout_valid && !o_wout_ready && !i_flush |=> i_wout_valid && $stable(
      i_wout
  ))
  else $error("gve_pack_recon: beat withdrawn or changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_valid_r |-> pending_count_r != '0 && pending_count_r <= MAX_BEATS)
  else $error("gve_pack_recon: open burst length out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_valid_r |-> pending_next_r == pending_addr_r + word_addr_t'(pending_count_r))
  else $error("gve_pack_recon: open burst not contiguous");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_push |->
      {1'b0, pending_addr_r[PAGE_WORD_MSB:0]} + (PAGE_WORD_WIDTH + 1)'(pending_count_r)
      <= (PAGE_WORD_WIDTH + 1)'(1 << PAGE_WORD_WIDTH))
  else $error("gve_pack_recon: burst crosses a 4 KB boundary");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_count <= DATA_COUNT_WIDTH'(RECON_BUFFER_DEPTH)
      && burst_count <= BURST_COUNT_WIDTH'(RECON_BURST_DEPTH))
  else $error("gve_pack_recon: queue occupancy above depth");
`endif

endmodule
