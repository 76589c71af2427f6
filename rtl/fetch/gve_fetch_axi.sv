// Fetch AXI read channel

module gve_fetch_axi
  import gve_pkg::*;
  import gve_job_pkg::AXI_ID_READ;
  import gve_job_pkg::AXI_CACHE;
  import gve_job_pkg::AXI_PROT;
  import gve_fetch_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush,
    input  logic              i_stop,
    input  logic              i_burst_valid,
    input  burst_t            i_burst,
    input  logic       [28:0] i_burst_addr,
    output logic              o_burst_ready,
    output logic       [ 1:0] o_axi_arid,
    output logic       [31:0] o_axi_araddr,
    output logic       [ 7:0] o_axi_arlen,
    output logic       [ 2:0] o_axi_arsize,
    output logic       [ 1:0] o_axi_arburst,
    output logic       [ 3:0] o_axi_arcache,
    output logic       [ 2:0] o_axi_arprot,
    output logic              o_axi_arvalid,
    input  logic              i_axi_arready,
    input  logic       [ 1:0] i_axi_rid,
    input  logic       [63:0] i_axi_rdata,
    input  logic       [ 1:0] i_axi_rresp,
    input  logic              i_axi_rlast,
    input  logic              i_axi_rvalid,
    output logic              o_axi_rready,
    output logic              o_write_valid,
    output logic              o_write_slot,
    output word_addr_t        o_write_addr,
    output src_word_t         o_write_data,
    output logic              o_fill_done,
    output logic              o_fill_slot,
    output logic              o_err_valid,
    output job_idx_t          o_err_job,
    output logic       [ 1:0] o_err_resp,
    output logic       [31:0] o_err_addr,
    output logic              o_idle
);

  localparam logic [READ_COUNT_W-1:0] READ_LIMIT = READ_COUNT_W'(MAX_READS);
  localparam int BURST_ADDR_W = 29;
  localparam int INFO_W = BURST_ADDR_W + $bits(burst_t);

  logic active_r;
  logic ar_valid_r;
  logic [BURST_ADDR_W-1:0] ar_addr_r;
  logic [1:0] ar_len_r;
  logic ar_free;
  logic ar_load;
  logic ar_fire;
  logic [READ_COUNT_W-1:0] reads_r;
  logic [READ_COUNT_W-1:0] reads_nxt;

  // Outstanding burst records
  logic info_push_ready;
  logic info_valid;
  logic [INFO_W-1:0] info_data;
  burst_t info;
  logic [BURST_ADDR_W-1:0] info_addr;
  logic info_pop;
  logic [READ_COUNT_W-1:0] info_count;

  // Read data stages
  logic r_fire;
  logic [1:0] index_r;
  logic beat_valid_r;
  logic [63:0] beat_data_r;
  logic beat_last_r;
  logic beat_slot_r;
  plane_e beat_plane_r;
  logic [4:0] beat_row_r;
  logic beat_ctu_last_r;
  logic [1:0] beat_column_r;
  logic [1:0] strip_row;
  logic [63:0] gather_r[STRIP_ROWS-1][STRIP_ROWS];
  logic fill_done_r;
  logic fill_slot_r;
  logic idle_r;
  logic err_valid_r;
  job_idx_t err_job_r;
  logic [1:0] err_resp_r;
  logic [BURST_ADDR_W-1:0] err_addr_r;
  word_addr_t word_addr;
  logic unused_rid;

  // Keep every port quiet in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // Issue a read address while fewer than four bursts are open
  // A burst counts from the cycle its AR is presented, so the limit holds
  // against accepted bursts with room to spare.
  assign ar_free = !ar_valid_r || i_axi_arready;
  assign ar_load = active_r && ar_free && i_burst_valid && !i_stop && (reads_r < READ_LIMIT)
      && info_push_ready;
  assign o_burst_ready = ar_load;
  assign ar_fire = ar_valid_r && i_axi_arready;
  assign r_fire = i_axi_rvalid && o_axi_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (i_flush) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_addr_r <= i_burst_addr;
      ar_len_r  <= i_burst.len;
    end
  end

  always_comb begin
    reads_nxt = reads_r;
    if (ar_load && !info_pop) begin
      reads_nxt = reads_r + 1'b1;
    end else if (info_pop && !ar_load) begin
      reads_nxt = reads_r - 1'b1;
    end
    if (i_flush) begin
      reads_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
      idle_r  <= 1'b1;
    end else begin
      reads_r <= reads_nxt;
      idle_r  <= (reads_nxt == '0);
    end
  end

  assign o_axi_arid = AXI_ID_READ;
  assign o_axi_araddr = {ar_addr_r, 3'b000};
  assign o_axi_arlen = {6'd0, ar_len_r};
  assign o_axi_arsize = 3'd3;
  assign o_axi_arburst = 2'b01;
  assign o_axi_arcache = AXI_CACHE;
  assign o_axi_arprot = AXI_PROT;
  assign o_axi_arvalid = ar_valid_r;
  assign o_axi_rready = active_r;
  assign o_idle = idle_r;

  // Remember each burst and its address until its last beat
  gve_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(MAX_READS)
  ) u_info (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(ar_load),
      .o_push_ready(info_push_ready),
      .i_push_data ({i_burst_addr, i_burst}),
      .o_pop_valid (info_valid),
      .i_pop_ready (info_pop),
      .o_pop_data  (info_data),
      .o_count     (info_count)
  );

  assign {info_addr, info} = info_data;

  // Count the beats of the oldest burst as they are accepted
  assign info_pop = r_fire && (index_r == info.len);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
    end else if (i_flush || info_pop) begin
      index_r <= '0;
    end else if (r_fire) begin
      index_r <= index_r + 1'b1;
    end
  end

  // Register each read beat with its place in the slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else if (i_flush) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= r_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire) begin
      beat_data_r   <= i_axi_rdata;
      beat_last_r   <= info_pop;
      beat_slot_r   <= info.slot;
      beat_plane_r  <= info.plane;
      beat_row_r    <= info.row;
      beat_ctu_last_r <= info.ctu_last;
      beat_column_r <= info.col + index_r;
    end
  end

  // Collect three rows of a strip and write the word with the fourth
  assign strip_row = beat_row_r[1:0];

  always_comb begin
    case (beat_plane_r)
      PLANE_CB: word_addr = CB_BASE + {3'b000, beat_row_r[3:2], beat_column_r[0]};
      PLANE_CR: word_addr = CR_BASE + {3'b000, beat_row_r[3:2], beat_column_r[0]};
      default:  word_addr = LUMA_BASE + {1'b0, beat_row_r[4:2], beat_column_r};
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r && strip_row != 2'd3) begin
      gather_r[strip_row][beat_column_r] <= beat_data_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_done_r <= 1'b0;
    end else if (i_flush) begin
      fill_done_r <= 1'b0;
    end else begin
      fill_done_r <= beat_valid_r && beat_last_r && beat_ctu_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r) begin
      fill_slot_r <= beat_slot_r;
    end
  end

  // Report an error response in the cycle after its beat, unless a flush falls in either cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= r_fire && i_axi_rresp[1] && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire && i_axi_rresp[1]) begin
      err_job_r  <= info.job;
      err_resp_r <= i_axi_rresp;
      err_addr_r <= info_addr;
    end
  end

  // Drop a report that meets a flush, which ends the abort the report would start
  assign o_err_valid = err_valid_r && !i_flush;
  assign o_err_job = err_job_r;
  assign o_err_resp = err_resp_r;
  assign o_err_addr = {err_addr_r, 3'b000};

  // Write the word straight from the gather registers
  // The source buffer takes it in the cycle of the fourth beat, which saves a 256-bit stage, and
  // the fill is reported one cycle after its last write.
  assign o_write_valid = beat_valid_r && (strip_row == 2'd3) && !i_flush;
  assign o_write_slot = beat_slot_r;
  assign o_write_addr = word_addr;
  assign o_write_data = {
    beat_data_r, gather_r[2][beat_column_r], gather_r[1][beat_column_r], gather_r[0][beat_column_r]
  };
  assign o_fill_done = fill_done_r;
  assign o_fill_slot = fill_slot_r;

  assign unused_rid = ^{i_axi_rid, info_valid};

  // Assertions
`ifndef SYNTHESIS
  logic [31:0] accepted_addr_r[MAX_READS];
  logic [$clog2(MAX_READS)-1:0] accepted_head_r;
  logic [$clog2(MAX_READS)-1:0] accepted_tail_r;
  logic [31:0] oldest_addr;

  // Track accepted read addresses in return order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      accepted_head_r <= '0;
      accepted_tail_r <= '0;
    end else begin
      if (ar_fire) begin
        accepted_tail_r <= accepted_tail_r + 1'b1;
      end
      if (info_pop) begin
        accepted_head_r <= accepted_head_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      accepted_addr_r[accepted_tail_r] <= o_axi_araddr;
    end
  end

  assign oldest_addr = accepted_addr_r[accepted_head_r];

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_fire && i_axi_rresp[1] && !i_flush |=> o_err_valid == !i_flush && o_err_addr == $past(
      oldest_addr
  ))
  else $error("gve_fetch_axi: error address is not that of the oldest outstanding read");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ))
  else $error("gve_fetch_axi: AR changed before acceptance");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) info_pop |-> info_valid)
  else $error("gve_fetch_axi: read beat with no burst record");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_r <= READ_LIMIT)
  else $error("gve_fetch_axi: more than four reads outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_r == info_count)
  else $error("gve_fetch_axi: burst records out of step with the read count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> info_count != '0)
  else $error("gve_fetch_axi: read beat with no burst outstanding");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> i_axi_rid == AXI_ID_READ)
  else $error("gve_fetch_axi: read beat with a foreign ID");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> i_axi_rlast == info_pop)
  else $error("gve_fetch_axi: RLAST out of step with the burst length");

  assert property (@(posedge i_clk) !i_rst_n |=> !o_axi_rready)
  else $error("gve_fetch_axi: RREADY high in reset");
`endif

endmodule
