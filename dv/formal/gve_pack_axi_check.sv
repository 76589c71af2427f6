// Write drain checker of the packer

module gve_pack_axi_check (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_flush,
    input logic       i_stop,
    input logic       i_awvalid,
    input logic       i_awready,
    input logic [1:0] i_awid,
    input logic       i_wvalid,
    input logic       i_wready,
    input logic       i_wlast,
    input logic       i_bvalid,
    input logic       i_bready,
    input logic [1:0] i_bid,
    input logic       i_idle,
    // Internal state for the induction
    input logic [2:0] i_stream_open,
    input logic [2:0] i_recon_open,
    input logic [3:0] i_order_count,
    input logic [2:0] i_order_read_ptr,
    input logic [2:0] i_order_write_ptr,
    input logic [3:0] i_order_head_len,
    input logic [4:0] i_order          [8],
    input logic       i_aw_recon,
    input logic [3:0] i_w_beat
);

  localparam int MAX_WRITES = gve_job_pkg::AXI_MAX_WRITES_PER_ID;
  localparam logic [1:0] ID_STREAM = gve_job_pkg::AXI_ID_BITSTREAM;
  localparam logic [1:0] ID_RECON = gve_job_pkg::AXI_ID_RECON;

  logic       aw_fire;
  logic       aw_new;
  logic       aw_held_r;
  logic       aw_done;
  logic       last_fire;
  logic       b_fire;
  logic [2:0] stream_owed_r;
  logic [2:0] recon_owed_r;
  logic [3:0] data_owed_r;
  logic       response_owed;
  logic       stop_idle_r;
  logic       id_r           [16];
  logic [3:0] id_head_r;
  logic [3:0] id_tail_r;
  logic [2:0] stream_done_r;
  logic [2:0] recon_done_r;
  logic [2:0] stream_waiting;
  logic       done_recon;

  assign aw_fire = i_awvalid && i_awready;
  assign aw_new = i_awvalid && !aw_held_r;
  assign last_fire = i_wvalid && i_wready && i_wlast;
  assign b_fire = i_bvalid && i_bready;
  assign done_recon = id_r[id_head_r];

  // The W beats may all be taken before the AW, and that burst is owed no response yet
  assign aw_done = i_awvalid && !aw_new && (data_owed_r == '0);
  assign response_owed = (i_bid == ID_STREAM) ?
      (stream_done_r > 3'(aw_done && i_awid == ID_STREAM)) :
      (i_bid == ID_RECON) && (recon_done_r > 3'(aw_done && i_awid == ID_RECON));

  // Keep the ID of every burst owed its data, in the order of the first cycle of its AW, and count
  // per ID the bursts whose data is complete but whose response is owed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_head_r <= '0;
      id_tail_r <= '0;
      stream_done_r <= '0;
      recon_done_r <= '0;
    end else begin
      id_tail_r <= id_tail_r + 4'(aw_new);
      id_head_r <= id_head_r + 4'(last_fire);
      stream_done_r <= stream_done_r + 3'(last_fire && !done_recon)
          - 3'(b_fire && i_bid == ID_STREAM);
      recon_done_r <= recon_done_r + 3'(last_fire && done_recon) - 3'(b_fire && i_bid == ID_RECON);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_new) begin
      id_r[id_tail_r] <= (i_awid == ID_RECON);
    end
  end

  always_comb begin
    stream_waiting = '0;
    for (int k = 0; k < 16; k++) begin
      if (4'(k) < data_owed_r && !id_r[id_head_r+4'(k)]) begin
        stream_waiting = stream_waiting + 1'b1;
      end
    end
  end

  // Count bursts owed a response per ID and bursts owed their last W beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_owed_r <= '0;
      recon_owed_r  <= '0;
      data_owed_r   <= '0;
      stop_idle_r   <= 1'b0;
      aw_held_r     <= 1'b0;
    end else begin
      stream_owed_r <= stream_owed_r + 3'(aw_fire && i_awid == ID_STREAM)
          - 3'(b_fire && i_bid == ID_STREAM);
      recon_owed_r <= recon_owed_r + 3'(aw_fire && i_awid == ID_RECON)
          - 3'(b_fire && i_bid == ID_RECON);
      data_owed_r <= data_owed_r + 4'(aw_new) - 4'(last_fire);
      stop_idle_r <= i_stop && !i_awvalid;
      aw_held_r <= i_awvalid && !i_awready;
    end
  end

  // Proof form: AXI4 rules on the subordinate side and one-expression checks
`ifdef FORMAL
  logic started_r = 1'b0;
  logic running_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    running_r <= i_rst_n;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      // AXI4 usage: a response only for a burst of its ID whose AW was accepted
      assume (!i_bvalid || response_owed);
      // Abort: the flush follows the wait for outstanding responses, with the stop up or down
      assume (!i_flush || i_idle);

      // Relate the RTL's counters and order FIFO to the bursts on the bus
      assert (i_stream_open == stream_owed_r + 3'(i_awvalid && i_awid == ID_STREAM));
      assert (i_recon_open == recon_owed_r + 3'(i_awvalid && i_awid == ID_RECON));
      assert (i_order_count + 4'(i_wvalid && i_wlast) == data_owed_r + 4'(aw_new));
      assert (i_order_read_ptr + i_order_count[2:0] == i_order_write_ptr);
      assert (i_order_count <= 4'd8);
      assert (id_tail_r - id_head_r == data_owed_r);
      assert (!aw_held_r || i_awvalid);
      assert (!aw_done || (i_awid == ID_RECON ? recon_done_r != '0 : stream_done_r != '0));
      assert (!i_awvalid || aw_new || data_owed_r == '0
              || id_r[id_tail_r-4'd1] == (i_awid == ID_RECON));
      assert (!i_awvalid || i_awid == (i_aw_recon ? ID_RECON : ID_STREAM));
      assert (stream_owed_r <= 3'(MAX_WRITES) && recon_owed_r <= 3'(MAX_WRITES));
      assert (5'(stream_owed_r) + 5'(i_awvalid && i_awid == ID_STREAM) == 5'(stream_done_r)
              + 5'(stream_waiting) + 5'(aw_new && i_awid == ID_STREAM));
      assert (5'(recon_owed_r) + 5'(i_awvalid && i_awid == ID_RECON) == 5'(recon_done_r)
              + 5'(data_owed_r) - 5'(stream_waiting) + 5'(aw_new && i_awid == ID_RECON));
      for (int k = 0; k < 8; k++) begin
        if (4'(k) < i_order_count) begin
          if (4'(k) + 4'(i_wvalid && i_wlast) < data_owed_r) begin
            assert (i_order[i_order_read_ptr+3'(k)][4] ==
                    id_r[id_head_r+4'(k)+4'(i_wvalid && i_wlast)]);
          end else begin
            assert (i_order[i_order_read_ptr+3'(k)][4] == (i_awid == ID_RECON));
          end
        end
      end
      assert (i_order_count == '0 ? i_w_beat == '0 : i_w_beat <= i_order_head_len);
      assert (i_stream_open <= 3'(MAX_WRITES) && i_recon_open <= 3'(MAX_WRITES));

      assert (!i_idle || (stream_owed_r == '0 && recon_owed_r == '0 && data_owed_r == '0
                          && !i_awvalid && !i_wvalid));
      assert (!stop_idle_r || !i_awvalid);
`ifdef FORMAL_BREADY
      if (running_r) begin
        assert (i_bready);
      end
`endif
    end
  end
`elsif SYNTHESIS
`else
  // Input rules, which the proof assumes
  a_response_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> response_owed)
  else $error("gve_pack_axi_check: write response that the block did not request");

  a_flush_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> i_idle)
  else $error("gve_pack_axi_check: flush before the writes were drained");

  // Drain
  a_idle_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_idle |-> stream_owed_r == '0 && recon_owed_r == '0 && data_owed_r == '0
      && !i_awvalid && !i_wvalid)
  else $error("gve_pack_axi_check: idle with responses or data owed");

  a_no_request_in_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop && !i_awvalid |=> !i_awvalid)
  else $error("gve_pack_axi_check: new write request during a stop");

  a_write_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_owed_r <= 3'(MAX_WRITES) && recon_owed_r <= 3'(MAX_WRITES))
  else $error("gve_pack_axi_check: more than %0d writes of one ID outstanding", MAX_WRITES);

  // Ready
  a_bready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> i_bready)
  else $error("gve_pack_axi_check: BREADY low after the first cycle out of reset");
`endif

endmodule
