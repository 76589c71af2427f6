// Read drain checker of the fetch unit

module gve_fetch_axi_check #(
    parameter int INFO_W = 40,
    parameter int DRAIN_BOUND = 16
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush,
    input logic              i_stop,
    input logic              i_arvalid,
    input logic              i_arready,
    input logic [       7:0] i_arlen,
    input logic [       1:0] i_rid,
    input logic              i_rlast,
    input logic              i_rvalid,
    input logic              i_rready,
    input logic              i_idle,
    // Internal state for the induction
    input logic [       2:0] i_reads,
    input logic [       1:0] i_index,
    input logic [INFO_W-1:0] i_info          [gve_job_pkg::AXI_MAX_READS],
    input logic [       1:0] i_info_read_ptr,
    input logic [       1:0] i_info_write_ptr,
    input logic [       2:0] i_info_count
);

  localparam int MAX_READS = gve_job_pkg::AXI_MAX_READS;
  localparam logic [2:0] READ_LIMIT = 3'(MAX_READS);

  logic       ar_fire;
  logic       r_fire;
  logic       last_fire;
  logic [1:0] length_r      [MAX_READS];
  logic [1:0] oldest_r;
  logic [1:0] newest_r;
  logic [2:0] open_r;
  logic [1:0] beat_r;
  logic       beat_owed;
  logic       last_due;
  logic       stop_idle_r;
  logic [5:0] stop_cycles_r;
  logic [6:0] beats_owed;

  assign ar_fire = i_arvalid && i_arready;
  assign r_fire = i_rvalid && i_rready;
  assign beat_owed = (open_r != '0);
  assign last_due = (beat_r == length_r[oldest_r]);
  assign last_fire = r_fire && i_rlast;

  // Follow the bursts between AR and last R beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_r <= '0;
      newest_r <= '0;
      open_r   <= '0;
      beat_r   <= '0;
    end else begin
      if (ar_fire) begin
        newest_r <= newest_r + 1'b1;
      end
      if (last_fire) begin
        oldest_r <= oldest_r + 1'b1;
        beat_r   <= '0;
      end else if (r_fire) begin
        beat_r <= beat_r + 1'b1;
      end
      open_r <= open_r + 3'(ar_fire) - 3'(last_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      length_r[newest_r] <= i_arlen[1:0];
    end
  end

  // Count the beats still owed to the block
  always_comb begin
    beats_owed = '0;
    for (int k = 0; k < MAX_READS; k++) begin
      if (3'(k) < open_r) begin
        beats_owed = beats_owed + 7'(length_r[oldest_r+2'(k)]) + 7'd1;
      end
    end
    beats_owed = beats_owed - 7'(beat_r);
  end

  // Count the cycles of a stop, and note a stop without a request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_idle_r   <= 1'b0;
      stop_cycles_r <= '0;
    end else begin
      stop_idle_r <= i_stop && !i_arvalid;
      if (!i_stop) begin
        stop_cycles_r <= '0;
      end else if (stop_cycles_r != '1) begin
        stop_cycles_r <= stop_cycles_r + 1'b1;
      end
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
      // AXI4 usage: beats only for accepted bursts, in order on ID 0, RLAST on the last
      assume (!i_rvalid || beat_owed);
      assume (!i_rvalid || i_rid == gve_job_pkg::AXI_ID_READ);
      assume (!i_rvalid || i_rlast == last_due);
      // Abort: the flush follows the wait for outstanding beats
      assume (!i_flush || (i_stop && i_idle));
`ifdef FORMAL_ANSWERING
      // Memory that answers at once: every AR is taken and every owed beat is offered
      assume (!i_arvalid || i_arready);
      assume (!beat_owed || i_rvalid);
      assert (stop_cycles_r == '0 || !i_arvalid);
      assert (stop_cycles_r == '0 || beats_owed == '0 || beats_owed + stop_cycles_r <= 7'(DRAIN_BOUND));
      assert (stop_cycles_r < 6'(DRAIN_BOUND) || i_idle);
`endif
      // Relate the RTL's burst records to the bursts on the bus
      assert (i_reads == open_r + 3'(i_arvalid));
      assert (i_idle == (i_reads == '0));
      assert (i_reads <= READ_LIMIT);
      assert (i_info_count == i_reads);
      assert (i_info_read_ptr + i_info_count[1:0] == i_info_write_ptr);
      assert (i_index == beat_r);
      assert (beat_owed || beat_r == '0);
      assert (!beat_owed || beat_r <= length_r[oldest_r]);
      assert (oldest_r + open_r[1:0] == newest_r);
      for (int k = 0; k < MAX_READS; k++) begin
        if (3'(k) < open_r) begin
          assert (i_info[i_info_read_ptr+2'(k)][2:1] == length_r[oldest_r+2'(k)]);
        end
      end
      if (i_arvalid) begin
        assert (i_info[i_info_read_ptr+open_r[1:0]][2:1] == i_arlen[1:0]);
      end

      assert (!i_idle || (!beat_owed && !i_arvalid));
      assert (!stop_idle_r || !i_arvalid);
      assert (open_r <= READ_LIMIT);
      assert (!i_arvalid || i_arlen < 8'd4);
`ifdef FORMAL_RREADY
      if (running_r) begin
        assert (i_rready);
      end
`endif
    end
  end
`elsif SYNTHESIS
`else
  // Input rules, which the proof assumes
  a_beat_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rvalid |-> beat_owed && i_rid == gve_job_pkg::AXI_ID_READ && i_rlast == last_due)
  else $error("gve_fetch_axi_check: read beat that the block did not request");

  a_flush_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> i_stop && i_idle)
  else $error("gve_fetch_axi_check: flush before the reads were drained");

  // Drain
  a_idle_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_idle |-> !beat_owed && !i_arvalid)
  else $error("gve_fetch_axi_check: idle with %0d bursts outstanding", open_r);

  a_no_request_in_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop && !i_arvalid |=> !i_arvalid)
  else $error("gve_fetch_axi_check: new read request during a stop");

  a_read_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r <= READ_LIMIT && (!i_arvalid || i_arlen < 8'd4))
  else $error("gve_fetch_axi_check: %0d reads outstanding", open_r);

  // Ready
  a_rready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> i_rready)
  else $error("gve_fetch_axi_check: RREADY low after the first cycle out of reset");
`endif

endmodule
