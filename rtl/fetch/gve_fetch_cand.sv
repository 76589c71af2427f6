// Candidate stream and buffer

module gve_fetch_cand
  import gve_pkg::*;
  import gve_job_pkg::job_desc_t;
  import gve_job_pkg::cand_cause_e;
  import gve_fetch_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_stop,
    input  logic               i_cand_tvalid,
    output logic               o_cand_tready,
    input  logic        [63:0] i_cand_tdata,
    input  logic               i_cand_tuser,
    input  logic               i_cand_tlast,
    input  job_desc_t          i_job_table       [8],
    input  logic        [ 7:0] i_job_valid,
    input  logic               i_start_fire,
    input  job_idx_t           i_start_job,
    input  logic               i_src_release,
    input  ctu_key_t           i_release_key,
    input  logic               i_job_push,
    input  rdo_job_t           i_job,
    output logic               o_job_ready,
    output logic               o_cand_xfm_valid,
    output row_beat_t          o_cand_xfm,
    input  logic               i_cand_xfm_ready,
    output logic               o_cand_inv_valid,
    output row_beat_t          o_cand_inv,
    input  logic               i_cand_inv_ready,
    output logic               o_err_stream_valid,
    output job_idx_t           o_err_stream_job,
    output cand_cause_e        o_err_stream_cause
);

  localparam int ACTION_DEPTH = 4;
  localparam int SEQ_W = 8;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    ctu_key_t         key;
    record_idx_t      first_record;
    logic [1:0]       first_cands;
    record_idx_t      second_record;
    logic [1:0]       second_cands;
  } free_action_t;

  // Parser to buffer
  logic table_free;
  logic table_idx;
  logic packet_start;
  ctu_key_t packet_key;
  logic winner_valid;
  logic winner_inter;
  logic winner_cand;
  logic beat_valid;
  cand_beat_t beat;
  logic beat_ready;

  // Job observation
  ctu_key_t job_key;
  record_idx_t job_record;
  logic [1:0] job_quadrant;
  logic [1:0] job_others;
  cand_job_t port_job;
  logic [1:0] port_job_ready;
  logic action_ready;
  logic [SEQ_W-1:0] seq_r;
  ctu_key_t quad_key_r;
  logic [1:0] quad_last_r;
  logic quad_valid_r;
  logic quad_advance;
  logic quad_track;
  free_action_t action_in;
  logic action_push;
  logic action_valid;
  free_action_t action;
  logic action_pop;
  logic action_second_r;
  logic [SEQ_W-1:0] retired_r[2];
  logic [SEQ_W-1:0] xfm_lag;
  logic [SEQ_W-1:0] inv_lag;
  logic action_due;
  logic free_valid;
  record_idx_t free_record;
  logic [1:0] free_cands;
  logic free_ready;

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
  logic [2:0] action_count;

  // Parse the stream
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
      .o_packet_start(packet_start),
      .o_packet_key  (packet_key),
      .i_winner_valid(winner_valid),
      .i_winner_inter(winner_inter),
      .i_winner_cand (winner_cand),
      .o_beat_valid  (beat_valid),
      .o_beat        (beat),
      .i_beat_ready  (beat_ready),
      .o_err_valid   (o_err_stream_valid),
      .o_err_job     (o_err_stream_job),
      .o_err_cause   (o_err_stream_cause)
  );

  // Locate the record of each broadcast job
  assign job_key.job  = i_job.ctu.job;
  assign job_key.addr = i_job.ctu.addr;
  assign job_quadrant = i_job.zidx[3:2];
  assign job_others   = i_job.intra ? 2'b11 : (i_job.cand ? 2'b01 : 2'b10);

  always_comb begin
    case (i_job.size)
      CU_32: job_record = record_idx_t'(RECORD_32);
      CU_16: job_record = {1'b0, job_quadrant, 2'b00} + record_idx_t'(job_quadrant);
      default:
      job_record = {1'b0, job_quadrant, 2'b00} + record_idx_t'(job_quadrant) + 5'd1
          + record_idx_t'(i_job.zidx[1:0]);
    endcase
  end

  assign port_job.tag = i_job.tag;
  assign port_job.key = job_key;
  assign port_job.size = i_job.size;
  assign port_job.zidx = i_job.zidx;
  assign port_job.chroma = i_job.chroma;
  assign port_job.intra = i_job.intra;
  assign port_job.cand = i_job.cand;

  assign o_job_ready = port_job_ready[0] && port_job_ready[1] && action_ready;

  // Derive candidate frees from the job order
  // The chroma job of a CU names its luma winner. An 8x8 CU frees all its
  // candidates after it. Larger CUs free their losers there and keep an inter
  // winner until its regeneration, or until a job of a later quadrant shows
  // that the node has been decided. The CTU release frees the rest.
  assign quad_advance = i_job_push && (i_job.size != CU_32) && quad_valid_r
      && (quad_key_r == job_key) && (job_quadrant > quad_last_r);

  always_comb begin
    action_in.seq = seq_r;
    action_in.key = job_key;
    action_in.first_record = job_record;
    action_in.first_cands = '0;
    action_in.second_record = {1'b0, quad_last_r, 2'b00} + record_idx_t'(quad_last_r);
    action_in.second_cands = quad_advance ? 2'b11 : 2'b00;
    if (i_job.chroma) begin
      if (i_job.size == CU_8 || i_job.run == RUN_REGEN) begin
        action_in.first_cands = 2'b11;
      end else begin
        action_in.first_cands = job_others;
      end
    end
  end

  assign quad_track = i_job_push && (i_job.size != CU_32)
      && (!quad_valid_r || quad_key_r != job_key || quad_advance);
  assign action_push = i_job_push && (action_in.first_cands != '0 || action_in.second_cands != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
      quad_valid_r <= 1'b0;
    end else if (i_flush) begin
      seq_r <= '0;
      quad_valid_r <= 1'b0;
    end else if (i_job_push) begin
      seq_r <= seq_r + 1'b1;
      if (i_job.size != CU_32) begin
        quad_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (quad_track) begin
      quad_key_r  <= job_key;
      quad_last_r <= job_quadrant;
    end
  end

  gve_fifo #(
      .WIDTH($bits(free_action_t)),
      .DEPTH(ACTION_DEPTH)
  ) u_actions (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(action_push),
      .o_push_ready(action_ready),
      .i_push_data (action_in),
      .o_pop_valid (action_valid),
      .i_pop_ready (action_pop),
      .o_pop_data  (action),
      .o_count     (action_count)
  );

  // Free once both read ports have retired the job that asked for it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retired_r[0] <= '0;
      retired_r[1] <= '0;
    end else if (i_flush) begin
      retired_r[0] <= '0;
      retired_r[1] <= '0;
    end else begin
      retired_r[0] <= retired_r[0] + SEQ_W'(retire[0]);
      retired_r[1] <= retired_r[1] + SEQ_W'(retire[1]);
    end
  end

  assign xfm_lag = retired_r[0] - action.seq;
  assign inv_lag = retired_r[1] - action.seq;
  assign action_due = action_valid && (xfm_lag != '0) && !xfm_lag[SEQ_W-1] && (inv_lag != '0)
      && !inv_lag[SEQ_W-1];
  assign free_valid = action_due && (action_second_r ? (action.second_cands != '0) :
      (action.first_cands != '0));
  assign free_record = action_second_r ? action.second_record : action.first_record;
  assign free_cands = action_second_r ? action.second_cands : action.first_cands;
  assign action_pop = action_due && action_second_r && (free_ready || action.second_cands == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      action_second_r <= 1'b0;
    end else if (i_flush) begin
      action_second_r <= 1'b0;
    end else if (action_pop) begin
      action_second_r <= 1'b0;
    end else if (action_due && !action_second_r && (free_ready || action.first_cands == '0)) begin
      action_second_r <= 1'b1;
    end
  end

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
      .i_winner_set   (i_job_push && i_job.chroma && i_job.size == CU_32),
      .i_winner_key   (job_key),
      .i_winner_inter (!i_job.intra),
      .i_winner_cand  (i_job.cand),
      .o_winner_valid (winner_valid),
      .o_winner_inter (winner_inter),
      .o_winner_cand  (winner_cand),
      .i_beat_valid   (beat_valid),
      .i_beat         (beat),
      .o_beat_ready   (beat_ready),
      .i_free_valid   (free_valid),
      .i_free_key     (action.key),
      .i_free_record  (free_record),
      .i_free_cands   (free_cands),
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

  assign unused_job = ^{action_count, i_job.ctu.x, i_job.ctu.y, i_job.ctu.first, i_job.ctu.last,
      i_job.mode, i_job.mv, i_job.mvd, i_job.mpm_flag, i_job.mpm_idx, i_job.rem_mode, i_job.slot,
      i_job.bank, i_job.qp, i_job.inter_slice};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) action_push |-> action_ready)
  else $error("gve_fetch_cand: free action queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (seq_r - retired_r[0]) <= SEQ_W'(8) && (seq_r - retired_r[1]) <= SEQ_W'(8))
  else $error("gve_fetch_cand: more jobs outstanding than the read ports hold");
`endif

endmodule
