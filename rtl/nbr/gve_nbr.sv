// Neighbor store

module gve_nbr
  import gve_pkg::*;
  import gve_nbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input gve_job_pkg::job_desc_t i_job_table[gve_job_pkg::QUEUE_DEPTH],
    input logic [gve_job_pkg::QUEUE_DEPTH-1:0] i_job_valid,
    input logic i_job_push,
    // Only the placement fields of the job are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input rdo_job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_job_ready,
    input logic i_recon_valid,
    input row_beat_t i_recon,
    output logic o_recon_ready,
    input logic i_commit_valid,
    input commit_t i_commit,
    output logic o_commit_ready,
    input logic i_query_valid,
    input nbr_query_t i_query,
    output logic o_query_ready,
    output logic o_info_valid,
    output nbr_info_t o_info,
    input logic i_info_ready,
    input logic i_ref_fwd_req_valid,
    input ref_req_t i_ref_fwd_req,
    output logic o_ref_fwd_req_ready,
    output logic o_ref_fwd_valid,
    output ref_beat_t o_ref_fwd,
    input logic i_ref_fwd_ready,
    input logic i_ref_rec_req_valid,
    input ref_req_t i_ref_rec_req,
    output logic o_ref_rec_req_ready,
    output logic o_ref_rec_valid,
    output ref_beat_t o_ref_rec,
    input logic i_ref_rec_ready,
    input logic i_ref_pre_req_valid,
    input ref_req_t i_ref_pre_req,
    output logic o_ref_pre_req_ready,
    output logic o_ref_pre_valid,
    output ref_beat_t o_ref_pre,
    input logic i_ref_pre_ready,
    output logic o_wout_valid,
    output writeout_beat_t o_wout,
    input logic i_wout_ready
);

  localparam int unsigned JOB_FIFO_DEPTH = 8;

  // Job queue of the recon writer
  logic job_valid;
  recon_job_t job_in;
  recon_job_t job_head;
  logic job_pop;
  logic [$clog2(JOB_FIFO_DEPTH+1)-1:0] job_count;

  // Plane port clients
  logic commit_plane_req;
  logic commit_plane_we;
  plane_addr_t commit_plane_addr;
  pix_row_t commit_plane_wdata;
  logic wout_plane_req;
  plane_addr_t wout_plane_addr;
  logic recon_plane_req;
  plane_addr_t recon_plane_addr;
  pix_row_t recon_plane_wdata;
  logic ref_plane_req;
  plane_addr_t ref_plane_addr;
  logic wout_plane_gnt;
  logic recon_plane_gnt;
  logic ref_plane_gnt;
  logic plane_en;
  logic plane_we;
  plane_addr_t plane_addr;
  pix_row_t plane_wdata;
  pix_row_t plane_rdata;
  plane_write_t plane_write;

  // Top line clients
  logic commit_top_req;
  logic commit_top_we;
  top_addr_t commit_top_addr;
  pix_row_t commit_top_wdata;
  logic ref_top_req;
  top_addr_t ref_top_addr;
  logic column_we;
  top_addr_t column_addr;
  pix_row_t column_wdata;
  logic top_en;
  logic top_we;
  top_addr_t top_addr;
  pix_row_t top_wdata;
  pix_row_t top_rdata;

  // Information clients
  logic commit_info_we;
  logic [INFO_ADDR_W-1:0] commit_info_addr;
  cu_info_t commit_info_wdata;
  logic query_info_req;
  logic [INFO_ADDR_W-1:0] query_info_addr;
  logic info_en;
  cu_info_t info_rdata;

  // Commit state
  logic recon_done_valid;
  tag_t recon_done_tag;
  logic [3:0] quad_free_r;
  logic quad_take;
  logic [3:0] quad_release;
  logic wout_idle;
  logic wout_start;
  ctu_tag_t wout_ctu;
  logic load_left;
  logic corner_valid;
  pix_t [2:0] corner_in;
  pix_t [2:0] corner;
  cu_info_t [CTU_BLOCKS*CTU_BLOCKS-1:0] ctu_info;
  cu_info_t [CTU_BLOCKS-1:0] left_info;
  logic final_valid;
  job_idx_t final_job;
  logic [CTU_ADDR_W-1:0] final_addr;
  logic pending_valid;
  commit_t pending;
  logic pending_more;
  commit_seq_t commits_accepted;
  commit_seq_t commits_done;

  // Left column of the CTU
  pix_t [CTU_ROWS_LUMA-1:0] left_luma;
  pix_t [1:0][CTU_ROWS_CHROMA-1:0] left_chroma;

  // Reference ports
  logic [REF_PORTS-1:0] ref_req_valid;
  ref_req_t [REF_PORTS-1:0] ref_req;
  logic [REF_PORTS-1:0] ref_req_ready;
  logic [REF_PORTS-1:0] ref_beat_valid;
  ref_beat_t [REF_PORTS-1:0] ref_beat;
  logic [REF_PORTS-1:0] ref_beat_ready;

  // Registered input stages
  logic recon_valid;
  row_beat_t recon;
  logic recon_ready;
  logic query_valid;
  nbr_query_t query;
  logic query_ready;
  logic [REF_PORTS-1:0] ref_in_valid;
  ref_req_t [REF_PORTS-1:0] ref_in;
  logic [REF_PORTS-1:0] ref_in_ready;

  logic unused_job_valid;

  assign unused_job_valid = ^i_job_valid;

  // Keep the placement of each job and the commits accepted before it
  assign job_in.tag = i_job.tag;
  assign job_in.size = i_job.size;
  assign job_in.zidx = i_job.zidx;
  assign job_in.chroma = i_job.chroma;
  assign job_in.run = i_job.run;
  assign job_in.slot = i_job.slot;
  assign job_in.commits = commits_accepted;

  gve_fifo #(
      .WIDTH($bits(recon_job_t)),
      .DEPTH(JOB_FIFO_DEPTH)
  ) u_job_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_job_push),
      .o_push_ready(o_job_ready),
      .i_push_data (job_in),
      .o_pop_valid (job_valid),
      .i_pop_ready (job_pop),
      .o_pop_data  (job_head),
      .o_count     (job_count)
  );

  // Register the ready of every input that does not end in a queue
  gve_skid #(
      .WIDTH($bits(row_beat_t))
  ) u_recon_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_recon_valid),
      .o_ready(o_recon_ready),
      .i_data (i_recon),
      .o_valid(recon_valid),
      .i_ready(recon_ready),
      .o_data (recon)
  );

  gve_skid #(
      .WIDTH($bits(nbr_query_t))
  ) u_query_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_query_valid),
      .o_ready(o_query_ready),
      .i_data (i_query),
      .o_valid(query_valid),
      .i_ready(query_ready),
      .o_data (query)
  );

  for (genvar port = 0; port < REF_PORTS; port++) begin : g_ref_skid
    gve_skid #(
        .WIDTH($bits(ref_req_t))
    ) u_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(ref_in_valid[port]),
        .o_ready(ref_in_ready[port]),
        .i_data (ref_in[port]),
        .o_valid(ref_req_valid[port]),
        .i_ready(ref_req_ready[port]),
        .o_data (ref_req[port])
    );
  end

  // Recon writer
  gve_nbr_recon u_recon (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_job_valid   (job_valid),
      .i_job         (job_head),
      .o_job_pop     (job_pop),
      .i_commits_done(commits_done),
      .i_recon_valid (recon_valid),
      .i_recon       (recon),
      .o_recon_ready (recon_ready),
      .o_plane_req   (recon_plane_req),
      .o_plane_addr  (recon_plane_addr),
      .o_plane_wdata (recon_plane_wdata),
      .i_plane_gnt   (recon_plane_gnt),
      .i_quad_free   (quad_free_r),
      .o_done_valid  (recon_done_valid),
      .o_done_tag    (recon_done_tag)
  );

  // Commit processor
  gve_nbr_commit u_commit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_commit_valid    (i_commit_valid),
      .i_commit          (i_commit),
      .o_commit_ready    (o_commit_ready),
      .i_job_push        (i_job_push),
      .i_job_tag         (i_job.tag),
      .i_done_valid      (recon_done_valid),
      .i_done_tag        (recon_done_tag),
      .o_plane_req       (commit_plane_req),
      .o_plane_we        (commit_plane_we),
      .o_plane_addr      (commit_plane_addr),
      .o_plane_wdata     (commit_plane_wdata),
      .i_plane_rdata     (plane_rdata),
      .o_top_req         (commit_top_req),
      .o_top_we          (commit_top_we),
      .o_top_addr        (commit_top_addr),
      .o_top_wdata       (commit_top_wdata),
      .i_top_rdata       (top_rdata),
      .o_info_we         (commit_info_we),
      .o_info_addr       (commit_info_addr),
      .o_info_wdata      (commit_info_wdata),
      .i_quad_free       (quad_free_r),
      .o_quad_take       (quad_take),
      .i_wout_idle       (wout_idle),
      .o_wout_start      (wout_start),
      .o_wout_ctu        (wout_ctu),
      .o_load_left       (load_left),
      .o_corner_valid    (corner_valid),
      .o_corner          (corner_in),
      .o_ctu_info        (ctu_info),
      .o_left_info       (left_info),
      .o_final_valid     (final_valid),
      .o_final_job       (final_job),
      .o_final_addr      (final_addr),
      .o_pending_valid   (pending_valid),
      .o_pending         (pending),
      .o_pending_more    (pending_more),
      .o_commits_accepted(commits_accepted),
      .o_commits_done    (commits_done)
  );

  // Quadrants of the plane that the next CTU may write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      quad_free_r <= '1;
    end else if (quad_take) begin
      quad_free_r <= '0;
    end else begin
      quad_free_r <= quad_free_r | quad_release;
    end
  end

  // Recon write-out
  gve_nbr_wout u_wout (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_job_table   (i_job_table),
      .i_start       (wout_start),
      .i_ctu         (wout_ctu),
      .o_idle        (wout_idle),
      .o_quad_release(quad_release),
      .o_plane_req   (wout_plane_req),
      .o_plane_addr  (wout_plane_addr),
      .i_plane_gnt   (wout_plane_gnt),
      .i_plane_rdata (plane_rdata),
      .o_wout_valid  (o_wout_valid),
      .o_wout        (o_wout),
      .i_wout_ready  (i_wout_ready)
  );

  // Plane port: commit first, then write-out, recon and reference reads
  assign wout_plane_gnt  = !commit_plane_req;
  assign recon_plane_gnt = !commit_plane_req && !wout_plane_req;
  assign ref_plane_gnt   = !commit_plane_req && !wout_plane_req && !recon_plane_req;

  always_comb begin
    plane_en = 1'b1;
    plane_we = 1'b0;
    plane_addr = ref_plane_addr;
    plane_wdata = recon_plane_wdata;
    if (commit_plane_req) begin
      plane_we = commit_plane_we;
      plane_addr = commit_plane_addr;
      plane_wdata = commit_plane_wdata;
    end else if (wout_plane_req) begin
      plane_addr = wout_plane_addr;
    end else if (recon_plane_req) begin
      plane_we   = 1'b1;
      plane_addr = recon_plane_addr;
    end else if (!ref_plane_req) begin
      plane_en = 1'b0;
    end
  end

  gve_ram_sp #(
      .WIDTH($bits(pix_row_t)),
      .DEPTH(PLANE_DEPTH),
      .MACRO("fakeram_256x64")
  ) u_plane (
      .i_clk  (i_clk),
      .i_en   (plane_en),
      .i_we   (plane_we),
      .i_addr (plane_addr),
      .i_wdata(plane_wdata),
      .o_rdata(plane_rdata)
  );

  assign plane_write.valid = plane_en && plane_we;
  assign plane_write.addr  = plane_addr;
  assign plane_write.data  = plane_wdata;

  // Top line samples: commit first, then column words, then reference reads
  always_comb begin
    top_en = 1'b1;
    top_we = 1'b0;
    top_addr = ref_top_addr;
    top_wdata = column_wdata;
    if (commit_top_req) begin
      top_we = commit_top_we;
      top_addr = commit_top_addr;
      top_wdata = commit_top_wdata;
    end else if (column_we) begin
      top_we   = 1'b1;
      top_addr = column_addr;
    end else if (!ref_top_req) begin
      top_en = 1'b0;
    end
  end

  gve_ram_sp #(
      .WIDTH($bits(pix_row_t)),
      .DEPTH(TOP_DEPTH),
      .MACRO("fakeram_256x64")
  ) u_top (
      .i_clk  (i_clk),
      .i_en   (top_en),
      .i_we   (top_we),
      .i_addr (top_addr),
      .i_wdata(top_wdata),
      .o_rdata(top_rdata)
  );

  // Top line information: commit first, then queries
  assign info_en = commit_info_we || query_info_req;

  gve_ram_sp #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH),
      .MACRO("fakeram7_64x25")
  ) u_info (
      .i_clk  (i_clk),
      .i_en   (info_en),
      .i_we   (commit_info_we),
      .i_addr (commit_info_we ? commit_info_addr : query_info_addr),
      .i_wdata(commit_info_wdata),
      .o_rdata(info_rdata)
  );

  // Column edges, left column and corners
  gve_nbr_edge u_edge (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_plane_write (plane_write),
      .i_load_left   (load_left),
      .i_corner_valid(corner_valid),
      .i_corner      (corner_in),
      .o_column_we   (column_we),
      .o_column_addr (column_addr),
      .o_column_wdata(column_wdata),
      .o_left_luma   (left_luma),
      .o_left_chroma (left_chroma),
      .o_corner      (corner)
  );

  // Reference fetch
  assign ref_in_valid = {i_ref_pre_req_valid, i_ref_rec_req_valid, i_ref_fwd_req_valid};
  assign ref_in = {i_ref_pre_req, i_ref_rec_req, i_ref_fwd_req};
  assign o_ref_fwd_req_ready = ref_in_ready[REF_PORT_FWD];
  assign o_ref_rec_req_ready = ref_in_ready[REF_PORT_REC];
  assign o_ref_pre_req_ready = ref_in_ready[REF_PORT_PRE];
  assign o_ref_fwd_valid = ref_beat_valid[REF_PORT_FWD];
  assign o_ref_rec_valid = ref_beat_valid[REF_PORT_REC];
  assign o_ref_pre_valid = ref_beat_valid[REF_PORT_PRE];
  assign o_ref_fwd = ref_beat[REF_PORT_FWD];
  assign o_ref_rec = ref_beat[REF_PORT_REC];
  assign o_ref_pre = ref_beat[REF_PORT_PRE];
  assign ref_beat_ready = {i_ref_pre_ready, i_ref_rec_ready, i_ref_fwd_ready};

  gve_nbr_ref u_ref (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_job_table    (i_job_table),
      .i_req_valid    (ref_req_valid),
      .i_req          (ref_req),
      .o_req_ready    (ref_req_ready),
      .o_beat_valid   (ref_beat_valid),
      .o_beat         (ref_beat),
      .i_beat_ready   (ref_beat_ready),
      .i_pending_valid(pending_valid),
      .i_pending      (pending),
      .i_pending_more (pending_more),
      .i_final_valid  (final_valid),
      .i_final_job    (final_job),
      .i_final_addr   (final_addr),
      .o_plane_req    (ref_plane_req),
      .o_plane_addr   (ref_plane_addr),
      .i_plane_gnt    (ref_plane_gnt),
      .i_plane_rdata  (plane_rdata),
      .o_top_req      (ref_top_req),
      .o_top_addr     (ref_top_addr),
      .i_top_gnt      (!commit_top_req && !column_we),
      .i_top_rdata    (top_rdata),
      .i_left_luma    (left_luma),
      .i_left_chroma  (left_chroma),
      .i_corner       (corner)
  );

  // Neighbor information queries
  gve_nbr_query u_query (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_job_table    (i_job_table),
      .i_query_valid  (query_valid),
      .i_query        (query),
      .o_query_ready  (query_ready),
      .o_info_valid   (o_info_valid),
      .o_info         (o_info),
      .i_info_ready   (i_info_ready),
      .i_pending_valid(pending_valid),
      .i_pending      (pending),
      .i_ctu_info     (ctu_info),
      .i_left_info    (left_info),
      .o_info_req     (query_info_req),
      .o_info_addr    (query_info_addr),
      .i_info_gnt     (!commit_info_we),
      .i_info_rdata   (info_rdata)
  );

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(quad_take && (quad_release != '0)))
  else $error("gve_nbr: quadrant taken and released in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      recon_plane_req && recon_plane_gnt && (recon_plane_addr < plane_addr_t'(PLANE_SLOT_BASE))
      |-> quad_free_r[plane_quadrant(
      recon_plane_addr
  )])
  else $error("gve_nbr: recon written into a quadrant not yet written out");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_plane_req && commit_plane_we |-> quad_free_r[plane_quadrant(
      commit_plane_addr
  )])
  else $error("gve_nbr: slot copied into a quadrant not yet written out");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_push |-> o_job_ready)
  else $error("gve_nbr: job pushed while the queue is full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(commit_top_req && column_we))
  else $error("gve_nbr: column word lost to a top line access of a commit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_count <= ($clog2(
      JOB_FIFO_DEPTH + 1
  ))'(JOB_FIFO_DEPTH))
  else $error("gve_nbr: job queue count out of range");
`endif

endmodule
