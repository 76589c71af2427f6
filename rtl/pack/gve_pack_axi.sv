// Packer AXI4 write port

module gve_pack_axi
  import gve_pack_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic                            i_stop,
    input  logic                            i_stream_data_valid,
    output logic                            o_stream_data_ready,
    input  word_t                           i_stream_data,
    input  logic                            i_stream_burst_valid,
    output logic                            o_stream_burst_ready,
    input  stream_burst_t                   i_stream_burst,
    input  logic                            i_slice_valid,
    output logic                            o_slice_ready,
    input  slice_info_t                     i_slice,
    input  logic                            i_recon_data_valid,
    output logic                            o_recon_data_ready,
    input  recon_word_t                     i_recon_data,
    input  logic                            i_recon_burst_valid,
    output logic                            o_recon_burst_ready,
    input  recon_burst_t                    i_recon_burst,
    input  offset_t                         i_ring_base,
    input  offset_t                         i_ring_size,
    input  offset_t                         i_ring_rdptr,
    input  logic                            i_ring_restart,
    output offset_t                         o_ring_wrptr,
    output logic                     [ 1:0] o_axi_awid,
    output logic                     [31:0] o_axi_awaddr,
    output logic                     [ 7:0] o_axi_awlen,
    output logic                     [ 2:0] o_axi_awsize,
    output logic                     [ 1:0] o_axi_awburst,
    output logic                     [ 3:0] o_axi_awcache,
    output logic                     [ 2:0] o_axi_awprot,
    output logic                            o_axi_awvalid,
    input  logic                            i_axi_awready,
    output logic                     [63:0] o_axi_wdata,
    output logic                     [ 7:0] o_axi_wstrb,
    output logic                            o_axi_wlast,
    output logic                            o_axi_wvalid,
    input  logic                            i_axi_wready,
    input  logic                     [ 1:0] i_axi_bid,
    input  logic                     [ 1:0] i_axi_bresp,
    input  logic                            i_axi_bvalid,
    output logic                            o_axi_bready,
    output logic                            o_done_valid,
    output gve_pkg::job_idx_t               o_done_job,
    output gve_job_pkg::job_status_e        o_done_status,
    output length_t                         o_done_length,
    output offset_t                         o_done_offset,
    output logic                            o_idle,
    output logic                            o_err_write_valid,
    output gve_pkg::job_idx_t               o_err_write_job,
    output logic                     [ 1:0] o_err_write_resp,
    output offset_t                         o_err_write_addr
);

  localparam int DIFF_WIDTH = OFFSET_WIDTH + 1;
  localparam int BURST_BYTES_WIDTH = STREAM_LEN_WIDTH + 1 + BYTE_INDEX_WIDTH;
  localparam int ORDER_COUNT_WIDTH = $clog2(ORDER_DEPTH + 1);
  localparam int SLICE_COUNT_WIDTH = $clog2(gve_job_pkg::QUEUE_DEPTH + 1);
  localparam int PENDING_COUNT_WIDTH = $clog2(gve_job_pkg::AXI_MAX_WRITES_PER_ID + 1);
  localparam int STREAM_ENTRY_WIDTH = WORD_ADDR_WIDTH + $bits(stream_pending_t);
  localparam int RECON_ENTRY_WIDTH = WORD_ADDR_WIDTH + $bits(recon_pending_t);
  localparam logic [OUTSTANDING_WIDTH-1:0] MAX_OUTSTANDING =
      OUTSTANDING_WIDTH'(gve_job_pkg::AXI_MAX_WRITES_PER_ID);
  localparam logic [2:0] AXI_SIZE_8_BYTES = 3'd3;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // Ring space
  logic [DIFF_WIDTH-1:0] space_diff_r;
  offset_t space_wrapped_r;
  offset_t stream_addr_r;
  logic space_fresh_r;
  offset_t space_free;
  logic [BURST_BYTES_WIDTH-1:0] stream_bytes;
  logic space_ok;

  // Address channel
  logic aw_valid_r;
  logic aw_valid_nxt;
  logic [1:0] aw_id_r;
  offset_t aw_addr_r;
  logic [STREAM_LEN_WIDTH-1:0] aw_len_r;
  source_e aw_source_r;
  stream_pending_t aw_stream_r;
  recon_pending_t aw_recon_r;
  logic last_recon_r;
  logic last_recon_nxt;
  logic [OUTSTANDING_WIDTH-1:0] stream_outstanding_r;
  logic [OUTSTANDING_WIDTH-1:0] stream_outstanding_nxt;
  logic [OUTSTANDING_WIDTH-1:0] recon_outstanding_r;
  logic [OUTSTANDING_WIDTH-1:0] recon_outstanding_nxt;
  logic issue_hold;
  logic stream_eligible;
  logic recon_eligible;
  logic aw_free;
  logic load_stream;
  logic load_recon;
  logic aw_fire;

  // Data channel
  logic w_valid_r;
  logic w_valid_nxt;
  word_t w_data_r;
  logic [WORD_BYTES-1:0] w_strobe_r;
  logic w_last_r;
  logic [STREAM_LEN_WIDTH-1:0] w_beat_r;
  logic [STREAM_LEN_WIDTH-1:0] w_beat_nxt;
  logic w_free;
  logic w_load;
  logic w_source_valid;
  logic w_beat_last;
  logic order_valid;
  order_t order_head;
  order_t order_entry;
  logic order_push_ready;
  logic [ORDER_COUNT_WIDTH-1:0] order_count;

  // Response channel
  logic active_r;
  logic b_fire;
  logic b_recon;
  logic b_error;
  offset_t wrptr_r;
  offset_t wrptr_nxt;
  logic stream_pending_valid;
  logic stream_pending_ready;
  logic [STREAM_ENTRY_WIDTH-1:0] stream_pending_entry;
  stream_pending_t stream_pending;
  word_addr_t stream_pending_addr;
  logic recon_pending_valid;
  logic recon_pending_ready;
  logic [RECON_ENTRY_WIDTH-1:0] recon_pending_entry;
  recon_pending_t recon_pending;
  word_addr_t recon_pending_addr;
  logic stream_pending_push_ready;
  logic recon_pending_push_ready;
  logic [PENDING_COUNT_WIDTH-1:0] stream_pending_count;
  logic [PENDING_COUNT_WIDTH-1:0] recon_pending_count;
  logic err_valid_r;
  gve_pkg::job_idx_t err_job_r;
  logic [1:0] err_resp_r;
  word_addr_t err_addr_r;
  logic write_error_r;

  // Completion
  logic [SLICE_COUNT_WIDTH-1:0] slices_written_r;
  logic [SLICE_COUNT_WIDTH-1:0] slices_written_nxt;
  logic recon_done_push;
  logic recon_done_valid;
  gve_pkg::job_idx_t recon_done_job;
  logic recon_done_push_ready;
  logic [SLICE_COUNT_WIDTH-1:0] recon_done_count;
  logic done_join;
  logic done_valid_r;
  gve_pkg::job_idx_t done_job_r;
  gve_job_pkg::job_status_e done_status_r;
  length_t done_length_r;
  offset_t done_offset_r;

  // Compute the ring space ahead of the head burst
  // The two adds are registered, so a new head burst waits one cycle for a space figure that
  // was computed from its own offset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      space_fresh_r <= 1'b0;
    end else begin
      space_fresh_r <= i_stream_burst_valid && !o_stream_burst_ready && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    space_diff_r <= {1'b0, i_ring_rdptr} - {1'b0, i_stream_burst.offset} - DIFF_WIDTH'(WORD_BYTES);
    space_wrapped_r <= i_ring_rdptr - i_stream_burst.offset - offset_t'(WORD_BYTES) + i_ring_size;
    stream_addr_r <= i_ring_base + i_stream_burst.offset;
  end

  assign space_free = space_diff_r[DIFF_WIDTH-1] ? space_wrapped_r : space_diff_r[OFFSET_WIDTH-1:0];
  assign stream_bytes = {1'b0, i_stream_burst.len, {BYTE_INDEX_WIDTH{1'b0}}}
      + BURST_BYTES_WIDTH'(WORD_BYTES);
  assign space_ok = space_fresh_r && (space_free >= offset_t'(stream_bytes));

  // Choose the next burst, alternating when both are ready
  // The flush holds issue as well, because the stop need not be up in the flush cycle and a burst
  // taken then would outlive the queues that the flush empties. The first cycle after reset holds
  // it too, because the order queue takes no push in that cycle.
  assign issue_hold = i_stop || i_flush || !active_r;
  assign aw_free = !aw_valid_r || i_axi_awready;
  assign stream_eligible = i_stream_burst_valid && space_ok
      && (stream_outstanding_r < MAX_OUTSTANDING) && !issue_hold;
  assign recon_eligible = i_recon_burst_valid && (recon_outstanding_r < MAX_OUTSTANDING)
      && !issue_hold;
  assign load_stream = aw_free && stream_eligible && (!recon_eligible || last_recon_r);
  assign load_recon = aw_free && recon_eligible && (!stream_eligible || !last_recon_r);
  assign o_stream_burst_ready = load_stream;
  assign o_recon_burst_ready = load_recon;
  assign aw_fire = aw_valid_r && i_axi_awready;

  always_comb begin
    aw_valid_nxt   = aw_valid_r && !i_axi_awready;
    last_recon_nxt = last_recon_r;
    if (load_stream || load_recon) begin
      aw_valid_nxt   = 1'b1;
      last_recon_nxt = load_recon;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_stream) begin
      aw_id_r <= gve_job_pkg::AXI_ID_BITSTREAM;
      aw_addr_r <= stream_addr_r;
      aw_len_r <= i_stream_burst.len;
      aw_source_r <= SOURCE_STREAM;
      aw_stream_r.end_offset <= i_stream_burst.end_offset;
      aw_stream_r.slice_last <= i_stream_burst.slice_last;
      aw_stream_r.job <= i_stream_burst.job;
    end else if (load_recon) begin
      aw_id_r <= gve_job_pkg::AXI_ID_RECON;
      aw_addr_r <= {i_recon_burst.addr, {BYTE_INDEX_WIDTH{1'b0}}};
      aw_len_r <= STREAM_LEN_WIDTH'(i_recon_burst.len);
      aw_source_r <= SOURCE_RECON;
      aw_recon_r.job <= i_recon_burst.job;
      aw_recon_r.job_last <= i_recon_burst.job_last;
    end
  end

  // Count bursts from their AW until their response
  always_comb begin
    stream_outstanding_nxt = stream_outstanding_r;
    recon_outstanding_nxt  = recon_outstanding_r;
    if (load_stream) begin
      stream_outstanding_nxt = stream_outstanding_nxt + 1'b1;
    end
    if (load_recon) begin
      recon_outstanding_nxt = recon_outstanding_nxt + 1'b1;
    end
    if (b_fire && !b_recon) begin
      stream_outstanding_nxt = stream_outstanding_nxt - 1'b1;
    end
    if (b_fire && b_recon) begin
      recon_outstanding_nxt = recon_outstanding_nxt - 1'b1;
    end
  end

  // Queue the data owed to each AW as it is loaded
  // The W beats then follow the AW's presentation and never wait for AWREADY, which AXI4 forbids
  // because a subordinate may wait for WVALID before it raises AWREADY.
  always_comb begin
    order_entry = '0;
    order_entry.source = load_recon ? SOURCE_RECON : SOURCE_STREAM;
    order_entry.len = load_recon ? STREAM_LEN_WIDTH'(i_recon_burst.len) : i_stream_burst.len;
  end

  gve_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(load_stream || load_recon),
      .o_push_ready(order_push_ready),
      .i_push_data (order_entry),
      .o_pop_valid (order_valid),
      .i_pop_ready (w_load && w_beat_last),
      .o_pop_data  (order_head),
      .o_count     (order_count)
  );

  // Send the write data in AW order
  assign w_free = !w_valid_r || i_axi_wready;
  assign w_source_valid = (order_head.source == SOURCE_RECON) ? i_recon_data_valid
      : i_stream_data_valid;
  assign w_load = w_free && order_valid && w_source_valid;
  assign w_beat_last = (w_beat_r == order_head.len);
  assign o_stream_data_ready = w_load && (order_head.source == SOURCE_STREAM);
  assign o_recon_data_ready = w_load && (order_head.source == SOURCE_RECON);

  always_comb begin
    w_valid_nxt = w_valid_r && !i_axi_wready;
    w_beat_nxt  = w_beat_r;
    if (w_load) begin
      w_valid_nxt = 1'b1;
      w_beat_nxt  = w_beat_last ? '0 : w_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      if (order_head.source == SOURCE_RECON) begin
        w_data_r   <= i_recon_data.data;
        w_strobe_r <= i_recon_data.strobe;
      end else begin
        w_data_r   <= i_stream_data;
        w_strobe_r <= '1;
      end
      w_last_r <= w_beat_last;
    end
  end

  // Match responses to bursts in order per ID, keeping each burst's address for error reports
  assign b_fire = i_axi_bvalid && o_axi_bready;
  assign b_recon = (i_axi_bid == gve_job_pkg::AXI_ID_RECON);
  assign b_error = i_axi_bresp[1];
  assign stream_pending_ready = b_fire && !b_recon;
  assign recon_pending_ready = b_fire && b_recon;

  gve_fifo #(
      .WIDTH(STREAM_ENTRY_WIDTH),
      .DEPTH(gve_job_pkg::AXI_MAX_WRITES_PER_ID)
  ) u_stream_pending_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(aw_fire && (aw_source_r == SOURCE_STREAM)),
      .o_push_ready(stream_pending_push_ready),
      .i_push_data ({aw_addr_r[OFFSET_WIDTH-1:BYTE_INDEX_WIDTH], aw_stream_r}),
      .o_pop_valid (stream_pending_valid),
      .i_pop_ready (stream_pending_ready),
      .o_pop_data  (stream_pending_entry),
      .o_count     (stream_pending_count)
  );

  gve_fifo #(
      .WIDTH(RECON_ENTRY_WIDTH),
      .DEPTH(gve_job_pkg::AXI_MAX_WRITES_PER_ID)
  ) u_recon_pending_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(aw_fire && (aw_source_r == SOURCE_RECON)),
      .o_push_ready(recon_pending_push_ready),
      .i_push_data ({aw_addr_r[OFFSET_WIDTH-1:BYTE_INDEX_WIDTH], aw_recon_r}),
      .o_pop_valid (recon_pending_valid),
      .i_pop_ready (recon_pending_ready),
      .o_pop_data  (recon_pending_entry),
      .o_count     (recon_pending_count)
  );

  assign {stream_pending_addr, stream_pending} = stream_pending_entry;
  assign {recon_pending_addr, recon_pending}   = recon_pending_entry;

  // Advance the write pointer on bitstream responses
  always_comb begin
    wrptr_nxt = wrptr_r;
    if (stream_pending_ready) begin
      wrptr_nxt = stream_pending.end_offset;
    end
    if (i_ring_restart) begin
      wrptr_nxt = '0;
    end
  end

  // Join the bitstream and recon completions of each job
  assign recon_done_push = recon_pending_ready && recon_pending.job_last;
  assign done_join = i_slice_valid && (slices_written_r != '0) && recon_done_valid;
  assign o_slice_ready = done_join;

  gve_fifo #(
      .WIDTH($bits(gve_pkg::job_idx_t)),
      .DEPTH(gve_job_pkg::QUEUE_DEPTH)
  ) u_recon_done_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(recon_done_push),
      .o_push_ready(recon_done_push_ready),
      .i_push_data (recon_pending.job),
      .o_pop_valid (recon_done_valid),
      .i_pop_ready (done_join),
      .o_pop_data  (recon_done_job),
      .o_count     (recon_done_count)
  );

  always_comb begin
    slices_written_nxt = slices_written_r;
    if (stream_pending_ready && stream_pending.slice_last) begin
      slices_written_nxt = slices_written_nxt + 1'b1;
    end
    if (done_join) begin
      slices_written_nxt = slices_written_nxt - 1'b1;
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      aw_valid_r <= 1'b0;
      last_recon_r <= 1'b0;
      stream_outstanding_r <= '0;
      recon_outstanding_r <= '0;
      w_valid_r <= 1'b0;
      w_beat_r <= '0;
      wrptr_r <= '0;
      slices_written_r <= '0;
      err_valid_r <= 1'b0;
      write_error_r <= 1'b0;
      done_valid_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
      aw_valid_r <= aw_valid_nxt;
      last_recon_r <= last_recon_nxt;
      stream_outstanding_r <= stream_outstanding_nxt;
      recon_outstanding_r <= recon_outstanding_nxt;
      w_valid_r <= w_valid_nxt;
      w_beat_r <= w_beat_nxt;
      wrptr_r <= wrptr_nxt;
      slices_written_r <= i_flush ? '0 : slices_written_nxt;
      err_valid_r <= b_fire && b_error;
      write_error_r <= !i_flush && (write_error_r || (b_fire && b_error));
      done_valid_r <= done_join && !i_flush;
    end
  end

  // Data registers
  always_ff @(posedge i_clk) begin
    if (b_fire) begin
      err_job_r  <= b_recon ? recon_pending.job : stream_pending.job;
      err_resp_r <= i_axi_bresp;
      err_addr_r <= b_recon ? recon_pending_addr : stream_pending_addr;
    end
    if (done_join) begin
      done_job_r <= i_slice.job;
      done_status_r <= (write_error_r || (b_fire && b_error)) ? gve_job_pkg::JOB_WRITE_ERROR
          : gve_job_pkg::JOB_OK;
      done_length_r <= i_slice.length;
      done_offset_r <= i_slice.offset;
    end
  end

  // Outputs
  assign o_ring_wrptr = wrptr_r;
  assign o_axi_awid = aw_id_r;
  assign o_axi_awaddr = aw_addr_r;
  assign o_axi_awlen = 8'(aw_len_r);
  assign o_axi_awsize = AXI_SIZE_8_BYTES;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = gve_job_pkg::AXI_CACHE;
  assign o_axi_awprot = gve_job_pkg::AXI_PROT;
  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_wdata = w_data_r;
  assign o_axi_wstrb = w_strobe_r;
  assign o_axi_wlast = w_last_r;
  assign o_axi_wvalid = w_valid_r;
  assign o_axi_bready = active_r;
  assign o_done_valid = done_valid_r;
  assign o_done_job = done_job_r;
  assign o_done_status = done_status_r;
  assign o_done_length = done_length_r;
  assign o_done_offset = done_offset_r;
  assign o_err_write_valid = err_valid_r;
  assign o_err_write_job = err_job_r;
  assign o_err_write_resp = err_resp_r;
  assign o_err_write_addr = {err_addr_r, {BYTE_INDEX_WIDTH{1'b0}}};
  assign o_idle = !aw_valid_r && !w_valid_r && !order_valid && (stream_outstanding_r == '0)
      && (recon_outstanding_r == '0);

  // Assertions
`ifndef SYNTHESIS
  localparam int TRACK_DEPTH = gve_job_pkg::AXI_MAX_WRITES_PER_ID;
  localparam int TRACK_PTR_WIDTH = $clog2(TRACK_DEPTH);

  offset_t accepted_addr_r[2][TRACK_DEPTH];
  logic [TRACK_PTR_WIDTH-1:0] accepted_head_r[2];
  logic [TRACK_PTR_WIDTH-1:0] accepted_tail_r[2];
  logic aw_recon;
  offset_t oldest_addr;

  // Track accepted write addresses per ID in response order
  assign aw_recon = (o_axi_awid == gve_job_pkg::AXI_ID_RECON);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      accepted_head_r <= '{default: '0};
      accepted_tail_r <= '{default: '0};
    end else begin
      if (aw_fire) begin
        accepted_tail_r[aw_recon] <= accepted_tail_r[aw_recon] + 1'b1;
      end
      if (b_fire) begin
        accepted_head_r[b_recon] <= accepted_head_r[b_recon] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      accepted_addr_r[aw_recon][accepted_tail_r[aw_recon]] <= o_axi_awaddr;
    end
  end

  assign oldest_addr = accepted_addr_r[b_recon][accepted_head_r[b_recon]];

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire && b_error |=> o_err_write_addr == $past(
      oldest_addr
  ))
  else $error("gve_pack_axi: error address is not that of the oldest burst of its ID");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awid
  ) && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ))
  else $error("gve_pack_axi: AW changed before its handshake");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wstrb
  ) && $stable(
      o_axi_wlast
  ))
  else $error("gve_pack_axi: W changed before its handshake");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> o_axi_awaddr[BYTE_INDEX_WIDTH-1:0] == '0
      && ({1'b0, o_axi_awaddr[11:0]} + {1'b0, o_axi_awlen, 3'b000}) < 13'h1000)
  else $error("gve_pack_axi: burst misaligned or crossing 4 KB");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_outstanding_r <= MAX_OUTSTANDING && recon_outstanding_r <= MAX_OUTSTANDING)
  else $error("gve_pack_axi: too many outstanding writes");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_stream || load_recon |-> order_push_ready && order_count < ORDER_COUNT_WIDTH'(ORDER_DEPTH))
  else $error("gve_pack_axi: write order queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_fire |-> (aw_source_r == SOURCE_RECON ? recon_pending_push_ready
      : stream_pending_push_ready))
  else $error("gve_pack_axi: response bookkeeping overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire |-> (b_recon ? recon_pending_valid : stream_pending_valid))
  else $error("gve_pack_axi: write response without an outstanding burst");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid |-> i_axi_bid == gve_job_pkg::AXI_ID_BITSTREAM
      || i_axi_bid == gve_job_pkg::AXI_ID_RECON)
  else $error("gve_pack_axi: write response with an unknown ID");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_load |-> (order_head.source == SOURCE_RECON ? i_recon_data_valid : i_stream_data_valid))
  else $error("gve_pack_axi: write data missing behind an accepted AW");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_valid && w_free |-> w_source_valid)
  else $error("gve_pack_axi: write data not buffered for its burst");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      recon_done_push |-> recon_done_push_ready)
  else $error("gve_pack_axi: recon completion queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_join |-> recon_done_job == i_slice.job)
  else $error("gve_pack_axi: bitstream and recon completions out of step");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_pending_count <= PENDING_COUNT_WIDTH'(gve_job_pkg::AXI_MAX_WRITES_PER_ID)
      && recon_pending_count <= PENDING_COUNT_WIDTH'(gve_job_pkg::AXI_MAX_WRITES_PER_ID)
      && recon_done_count <= SLICE_COUNT_WIDTH'(gve_job_pkg::QUEUE_DEPTH))
  else $error("gve_pack_axi: queue occupancy above depth");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_stream |-> space_free >= offset_t'(stream_bytes))
  else $error("gve_pack_axi: bitstream burst issued without ring space");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> o_idle)
  else $error("gve_pack_axi: flush while writes are outstanding");
`endif

endmodule
