// Candidate stream and buffer

module gve_fetch_cand
  import gve_pkg::*;
  import gve_job_pkg::job_desc_t;
  import gve_job_pkg::cand_cause_e;
  import gve_fetch_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_flush,
    input  logic                i_stop,
    input  logic                i_cand_tvalid,
    output logic                o_cand_tready,
    input  logic         [63:0] i_cand_tdata,
    input  logic                i_cand_tuser,
    input  logic                i_cand_tlast,
    input  job_desc_t           i_job_table        [8],
    input  logic         [ 7:0] i_job_valid,
    input  logic                i_start_fire,
    input  job_idx_t            i_start_job,
    input  logic                i_src_release,
    input  ctu_key_t            i_release_key,
    input  logic                i_job_push,
    input  rdo_job_t            i_job,
    output logic                o_job_ready,
    output logic                o_cand_xfm_valid,
    output row_beat_t           o_cand_xfm,
    input  logic                i_cand_xfm_ready,
    output logic                o_cand_inv_valid,
    output row_beat_t           o_cand_inv,
    input  logic                i_cand_inv_ready,
    output logic                o_cu_cand_valid,
    output cu_cand_t            o_cu_cand,
    input  logic                i_cu_cand_ready,
    input  logic                i_cand_free_valid,
    input  cand_free_t          i_cand_free,
    output logic                o_cand_free_ready,
    input  logic                i_cand_winner_valid,
    input  cand_winner_t        i_cand_winner,
    output logic                o_err_stream_valid,
    output job_idx_t            o_err_stream_job,
    output cand_cause_e         o_err_stream_cause
);

  localparam int FREE_DEPTH = 4;
  localparam int SEQ_W = 8;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    ctu_key_t         key;
    record_idx_t      record;
    logic [1:0]       cands;
  } free_entry_t;

  // Parser to buffer
  logic table_free;
  logic table_idx;
  logic release_hit;
  logic late_release;
  logic packet_start;
  ctu_key_t packet_key;
  logic winner_valid;
  logic winner_inter;
  logic winner_cand;
  logic beat_valid;
  cand_beat_t beat;
  logic beat_ready;

  // Jobs and frees
  ctu_key_t job_key;
  cand_job_t port_job;
  logic [1:0] port_job_ready;
  logic [SEQ_W-1:0] seq_r;
  logic [SEQ_W-1:0] retired_r[2];
  logic [SEQ_W-1:0] xfm_lag;
  logic [SEQ_W-1:0] inv_lag;
  logic [1:0] free_quadrant;
  free_entry_t free_in;
  logic free_entry_valid;
  free_entry_t free_entry;
  logic free_pop;
  logic [2:0] free_count;
  logic free_due_r;
  logic free_due;
  logic free_ready;
  ctu_key_t winner_key;

  // Buffer to read ports
  logic [1:0] retire;
  ctu_key_t lookup_key[2];
  record_idx_t lookup_record[2];
  logic [1:0] lookup_cand;
  logic [1:0] lookup_chroma;
  logic [1:0] lookup_found;
  cand_block_t lookup_head[2];
  cand_block_t next_query[2];
  cand_block_t next_block[2];
  logic [1:0] read_valid;
  cand_block_t read_block[2];
  logic [2:0] read_beat[2];
  logic [63:0] read_data[2];
  logic [1:0] phase;
  logic unused_job;

  // Parse the stream
  assign late_release = i_src_release && !release_hit;

  gve_fetch_cand_parse u_parse (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_stop        (i_stop),
      .i_cand_tvalid (i_cand_tvalid),
      .o_cand_tready (o_cand_tready),
      .i_cand_tdata  (i_cand_tdata),
      .i_cand_tuser  (i_cand_tuser),
      .i_cand_tlast  (i_cand_tlast),
      .i_job_table   (i_job_table),
      .i_job_valid   (i_job_valid),
      .i_start_fire  (i_start_fire),
      .i_start_job   (i_start_job),
      .i_table_free  (table_free),
      .i_table_idx   (table_idx),
      .i_late_release(late_release),
      .i_late_job    (i_release_key.job),
      .o_packet_start(packet_start),
      .o_packet_key  (packet_key),
      .i_winner_valid(winner_valid),
      .i_winner_inter(winner_inter),
      .i_winner_cand (winner_cand),
      .o_cu_valid    (o_cu_cand_valid),
      .o_cu          (o_cu_cand),
      .i_cu_ready    (i_cu_cand_ready),
      .o_beat_valid  (beat_valid),
      .o_beat        (beat),
      .i_beat_ready  (beat_ready),
      .o_err_valid   (o_err_stream_valid),
      .o_err_job     (o_err_stream_job),
      .o_err_cause   (o_err_stream_cause)
  );

  // Pass each broadcast job to the read ports
  assign job_key.job = i_job.ctu.job;
  assign job_key.addr = i_job.ctu.addr;
  assign port_job.tag = i_job.tag;
  assign port_job.key = job_key;
  assign port_job.size = i_job.size;
  assign port_job.zidx = i_job.zidx;
  assign port_job.chroma = i_job.chroma;
  assign port_job.intra = i_job.intra;
  assign port_job.cand = i_job.cand;

  assign o_job_ready = port_job_ready[0] && port_job_ready[1];

  // Number the jobs and count their retirement at each read port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
      retired_r[0] <= '0;
      retired_r[1] <= '0;
    end else if (i_flush) begin
      seq_r <= '0;
      retired_r[0] <= '0;
      retired_r[1] <= '0;
    end else begin
      seq_r <= seq_r + SEQ_W'(i_job_push);
      retired_r[0] <= retired_r[0] + SEQ_W'(retire[0]);
      retired_r[1] <= retired_r[1] + SEQ_W'(retire[1]);
    end
  end

  // Queue each free behind the jobs pushed up to its cycle
  // A free is applied once both read ports have retired those jobs, so the
  // chroma job of an 8x8 winner can be pushed just before the winner's free.
  assign free_quadrant = i_cand_free.zidx[3:2];
  assign free_in.seq = seq_r + SEQ_W'(i_job_push);
  assign free_in.key.job = i_cand_free.job;
  assign free_in.key.addr = i_cand_free.addr;
  assign free_in.cands = i_cand_free.cands;

  always_comb begin
    case (i_cand_free.size)
      CU_32: free_in.record = record_idx_t'(RECORD_32);
      CU_16: free_in.record = {1'b0, free_quadrant, 2'b00} + record_idx_t'(free_quadrant);
      default:
      free_in.record = {1'b0, free_quadrant, 2'b00} + record_idx_t'(free_quadrant) + 5'd1
          + record_idx_t'(i_cand_free.zidx[1:0]);
    endcase
  end

  gve_fifo #(
      .WIDTH($bits(free_entry_t)),
      .DEPTH(FREE_DEPTH)
  ) u_frees (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_cand_free_valid),
      .o_push_ready(o_cand_free_ready),
      .i_push_data (free_in),
      .o_pop_valid (free_entry_valid),
      .i_pop_ready (free_pop),
      .o_pop_data  (free_entry),
      .o_count     (free_count)
  );

  // Latch that the head is due, so later retirements cannot wrap the count
  assign xfm_lag  = retired_r[0] - free_entry.seq;
  assign inv_lag  = retired_r[1] - free_entry.seq;
  assign free_due = free_entry_valid && (free_due_r || (!xfm_lag[SEQ_W-1] && !inv_lag[SEQ_W-1]));
  assign free_pop = free_due && free_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_due_r <= 1'b0;
    end else if (i_flush || free_pop) begin
      free_due_r <= 1'b0;
    end else if (free_due) begin
      free_due_r <= 1'b1;
    end
  end

  assign winner_key.job  = i_cand_winner.job;
  assign winner_key.addr = i_cand_winner.addr;

  // Candidate buffer
  gve_fetch_cand_buf u_buf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_packet_start (packet_start),
      .i_packet_key   (packet_key),
      .o_table_free   (table_free),
      .o_table_idx    (table_idx),
      .i_release      (i_src_release),
      .i_release_key  (i_release_key),
      .o_release_hit  (release_hit),
      .i_winner_set   (i_cand_winner_valid),
      .i_winner_key   (winner_key),
      .i_winner_inter (i_cand_winner.inter),
      .i_winner_cand  (i_cand_winner.cand),
      .o_winner_valid (winner_valid),
      .o_winner_inter (winner_inter),
      .o_winner_cand  (winner_cand),
      .i_beat_valid   (beat_valid),
      .i_beat         (beat),
      .o_beat_ready   (beat_ready),
      .i_free_valid   (free_due),
      .i_free_key     (free_entry.key),
      .i_free_record  (free_entry.record),
      .i_free_cands   (free_entry.cands),
      .o_free_ready   (free_ready),
      .i_lookup_key   (lookup_key),
      .i_lookup_record(lookup_record),
      .i_lookup_cand  (lookup_cand),
      .i_lookup_chroma(lookup_chroma),
      .o_lookup_found (lookup_found),
      .o_lookup_head  (lookup_head),
      .i_next_block   (next_query),
      .o_next_block   (next_block),
      .i_read_valid   (read_valid),
      .i_read_block   (read_block),
      .i_read_beat    (read_beat),
      .o_read_data    (read_data),
      .o_phase        (phase)
  );

  // Read ports of the transform and inverse paths
  gve_fetch_cand_port #(
      .PORT(0)
  ) u_xfm_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_job_push     (i_job_push),
      .i_job          (port_job),
      .o_job_ready    (port_job_ready[0]),
      .o_retire       (retire[0]),
      .o_lookup_key   (lookup_key[0]),
      .o_lookup_record(lookup_record[0]),
      .o_lookup_cand  (lookup_cand[0]),
      .o_lookup_chroma(lookup_chroma[0]),
      .i_lookup_found (lookup_found[0]),
      .i_lookup_head  (lookup_head[0]),
      .o_next_block   (next_query[0]),
      .i_next_block   (next_block[0]),
      .i_phase        (phase),
      .o_read_valid   (read_valid[0]),
      .o_read_block   (read_block[0]),
      .o_read_beat    (read_beat[0]),
      .i_read_data    (read_data[0]),
      .o_beat_valid   (o_cand_xfm_valid),
      .o_beat         (o_cand_xfm),
      .i_beat_ready   (i_cand_xfm_ready)
  );

  gve_fetch_cand_port #(
      .PORT(1)
  ) u_inv_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_job_push     (i_job_push),
      .i_job          (port_job),
      .o_job_ready    (port_job_ready[1]),
      .o_retire       (retire[1]),
      .o_lookup_key   (lookup_key[1]),
      .o_lookup_record(lookup_record[1]),
      .o_lookup_cand  (lookup_cand[1]),
      .o_lookup_chroma(lookup_chroma[1]),
      .i_lookup_found (lookup_found[1]),
      .i_lookup_head  (lookup_head[1]),
      .o_next_block   (next_query[1]),
      .i_next_block   (next_block[1]),
      .i_phase        (phase),
      .o_read_valid   (read_valid[1]),
      .o_read_block   (read_block[1]),
      .o_read_beat    (read_beat[1]),
      .i_read_data    (read_data[1]),
      .o_beat_valid   (o_cand_inv_valid),
      .o_beat         (o_cand_inv),
      .i_beat_ready   (i_cand_inv_ready)
  );

  assign unused_job = ^{free_count, i_job.ctu.x, i_job.ctu.y, i_job.ctu.first, i_job.ctu.last,
      i_job.mode, i_job.mv, i_job.mvd, i_job.mvp_late, i_job.run, i_job.mpm_flag, i_job.mpm_idx, i_job.rem_mode, i_job.slot,
      i_job.bank, i_job.qp, i_job.inter_slice};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (seq_r - retired_r[0]) <= SEQ_W'(8) && (seq_r - retired_r[1]) <= SEQ_W'(8))
  else $error("gve_fetch_cand: more jobs outstanding than the read ports hold");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cand_free_valid && !o_cand_free_ready && !i_flush |=> i_cand_free_valid && $stable(
      i_cand_free
  ))
  else $error("gve_fetch_cand: free request withdrawn");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cand_free_valid |-> i_cand_free.cands != '0)
  else $error("gve_fetch_cand: free request names no candidate");
`endif

endmodule
