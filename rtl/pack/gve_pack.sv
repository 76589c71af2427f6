// Packer

module gve_pack
  import gve_pack_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic                            i_run_valid,
    output logic                            o_run_ready,
    input  gve_pkg::byte_run_t              i_run,
    input  logic                            i_wout_valid,
    output logic                            o_wout_ready,
    input  gve_pkg::writeout_beat_t         i_wout,
    input  gve_job_pkg::job_desc_t          i_job_table      [gve_job_pkg::QUEUE_DEPTH],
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
    output logic                     [31:0] o_ring_wrptr,
    input  logic                     [31:0] i_ring_base,
    input  logic                     [31:0] i_ring_size,
    input  logic                     [31:0] i_ring_rdptr,
    input  logic                            i_ring_restart,
    output logic                            o_done_valid,
    output gve_pkg::job_idx_t               o_done_job,
    output gve_job_pkg::job_status_e        o_done_status,
    output logic                     [31:0] o_done_length,
    output logic                     [31:0] o_done_offset,
    input  logic                            i_stop,
    output logic                            o_idle,
    output logic                            o_err_write_valid,
    output gve_pkg::job_idx_t               o_err_write_job,
    output logic                     [ 1:0] o_err_write_resp,
    output logic                     [31:0] o_err_write_addr
);

  logic word_valid;
  logic word_ready;
  stream_word_t word;
  logic stream_data_valid;
  logic stream_data_ready;
  word_t stream_data;
  logic stream_burst_valid;
  logic stream_burst_ready;
  stream_burst_t stream_burst;
  logic slice_valid;
  logic slice_ready;
  slice_info_t slice;
  logic recon_data_valid;
  logic recon_data_ready;
  recon_word_t recon_data;
  logic recon_burst_valid;
  logic recon_burst_ready;
  recon_burst_t recon_burst;

  // Slice header and byte packing
  gve_pack_stream u_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_run_valid (i_run_valid),
      .o_run_ready (o_run_ready),
      .i_run       (i_run),
      .i_job_table (i_job_table),
      .o_word_valid(word_valid),
      .i_word_ready(word_ready),
      .o_word      (word)
  );

  // Bitstream bursts
  gve_pack_bursts u_bursts (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_word_valid  (word_valid),
      .o_word_ready  (word_ready),
      .i_word        (word),
      .i_ring_size   (i_ring_size),
      .i_ring_restart(i_ring_restart),
      .i_ring_wrptr  (o_ring_wrptr),
      .o_data_valid  (stream_data_valid),
      .i_data_ready  (stream_data_ready),
      .o_data        (stream_data),
      .o_burst_valid (stream_burst_valid),
      .i_burst_ready (stream_burst_ready),
      .o_burst       (stream_burst),
      .o_slice_valid (slice_valid),
      .i_slice_ready (slice_ready),
      .o_slice       (slice)
  );

  // Recon bursts
  gve_pack_recon u_recon (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_wout_valid (i_wout_valid),
      .o_wout_ready (o_wout_ready),
      .i_wout       (i_wout),
      .i_job_table  (i_job_table),
      .o_data_valid (recon_data_valid),
      .i_data_ready (recon_data_ready),
      .o_data       (recon_data),
      .o_burst_valid(recon_burst_valid),
      .i_burst_ready(recon_burst_ready),
      .o_burst      (recon_burst)
  );

  // AXI4 write port and completions
  gve_pack_axi u_axi (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_flush             (i_flush),
      .i_stop              (i_stop),
      .i_stream_data_valid (stream_data_valid),
      .o_stream_data_ready (stream_data_ready),
      .i_stream_data       (stream_data),
      .i_stream_burst_valid(stream_burst_valid),
      .o_stream_burst_ready(stream_burst_ready),
      .i_stream_burst      (stream_burst),
      .i_slice_valid       (slice_valid),
      .o_slice_ready       (slice_ready),
      .i_slice             (slice),
      .i_recon_data_valid  (recon_data_valid),
      .o_recon_data_ready  (recon_data_ready),
      .i_recon_data        (recon_data),
      .i_recon_burst_valid (recon_burst_valid),
      .o_recon_burst_ready (recon_burst_ready),
      .i_recon_burst       (recon_burst),
      .i_ring_base         (i_ring_base),
      .i_ring_size         (i_ring_size),
      .i_ring_rdptr        (i_ring_rdptr),
      .i_ring_restart      (i_ring_restart),
      .o_ring_wrptr        (o_ring_wrptr),
      .o_axi_awid          (o_axi_awid),
      .o_axi_awaddr        (o_axi_awaddr),
      .o_axi_awlen         (o_axi_awlen),
      .o_axi_awsize        (o_axi_awsize),
      .o_axi_awburst       (o_axi_awburst),
      .o_axi_awcache       (o_axi_awcache),
      .o_axi_awprot        (o_axi_awprot),
      .o_axi_awvalid       (o_axi_awvalid),
      .i_axi_awready       (i_axi_awready),
      .o_axi_wdata         (o_axi_wdata),
      .o_axi_wstrb         (o_axi_wstrb),
      .o_axi_wlast         (o_axi_wlast),
      .o_axi_wvalid        (o_axi_wvalid),
      .i_axi_wready        (i_axi_wready),
      .i_axi_bid           (i_axi_bid),
      .i_axi_bresp         (i_axi_bresp),
      .i_axi_bvalid        (i_axi_bvalid),
      .o_axi_bready        (o_axi_bready),
      .o_done_valid        (o_done_valid),
      .o_done_job          (o_done_job),
      .o_done_status       (o_done_status),
      .o_done_length       (o_done_length),
      .o_done_offset       (o_done_offset),
      .o_idle              (o_idle),
      .o_err_write_valid   (o_err_write_valid),
      .o_err_write_job     (o_err_write_job),
      .o_err_write_resp    (o_err_write_resp),
      .o_err_write_addr    (o_err_write_addr)
  );

  // Assertions
`ifndef SYNTHESIS
  a_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> !$isunknown(
      {o_done_job, o_done_status, o_done_length, o_done_offset}
  ))
  else $error("gve_pack: completion with unknown fields");

  a_ring_wrptr_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ring_wrptr[2:0] == 3'd0)
  else $error("gve_pack: ring write pointer not 8-byte aligned");

  a_run_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_run_valid && !o_run_ready |=> i_run_valid && $stable(
      i_run
  ))
  else $error("gve_pack: byte run changed while stalled");
`endif

endmodule
