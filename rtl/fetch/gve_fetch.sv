// Fetch unit

module gve_fetch
  import gve_pkg::*;
  import gve_job_pkg::job_desc_t;
  import gve_job_pkg::cand_cause_e;
  import gve_fetch_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_flush,
    // AXI read
    output logic         [ 1:0] o_axi_arid,
    output logic         [31:0] o_axi_araddr,
    output logic         [ 7:0] o_axi_arlen,
    output logic         [ 2:0] o_axi_arsize,
    output logic         [ 1:0] o_axi_arburst,
    output logic         [ 3:0] o_axi_arcache,
    output logic         [ 2:0] o_axi_arprot,
    output logic                o_axi_arvalid,
    input  logic                i_axi_arready,
    input  logic         [ 1:0] i_axi_rid,
    input  logic         [63:0] i_axi_rdata,
    input  logic         [ 1:0] i_axi_rresp,
    input  logic                i_axi_rlast,
    input  logic                i_axi_rvalid,
    output logic                o_axi_rready,
    // Candidate stream
    input  logic                i_cand_tvalid,
    output logic                o_cand_tready,
    input  logic         [63:0] i_cand_tdata,
    input  logic                i_cand_tuser,
    input  logic                i_cand_tlast,
    // Jobs
    input  job_desc_t           i_job_table        [8],
    input  logic         [ 7:0] i_job_valid,
    input  logic                i_start_valid,
    input  job_idx_t            i_start_job,
    output logic                o_start_ready,
    // CTUs to decision
    output logic                o_ctu_valid,
    output ctu_tag_t            o_ctu,
    input  logic                i_ctu_ready,
    input  logic                i_src_release,
    // CTUs to pre-selection
    output logic                o_pre_ctu_valid,
    output ctu_tag_t            o_pre_ctu,
    input  logic                i_pre_ctu_ready,
    input  logic                i_pre_done,
    // RDO job broadcast
    input  logic                i_job_push,
    input  rdo_job_t            i_job,
    output logic                o_job_ready,
    // Source read ports
    output logic                o_src_xfm_valid,
    output row_beat_t           o_src_xfm,
    input  logic                i_src_xfm_ready,
    output logic                o_src_inv_valid,
    output row_beat_t           o_src_inv,
    input  logic                i_src_inv_ready,
    // Candidate read ports
    output logic                o_cand_xfm_valid,
    output row_beat_t           o_cand_xfm,
    input  logic                i_cand_xfm_ready,
    output logic                o_cand_inv_valid,
    output row_beat_t           o_cand_inv,
    input  logic                i_cand_inv_ready,
    // Inter candidates to decision, frees and 32x32 winner from decision
    output logic                o_cu_cand_valid,
    output cu_cand_t            o_cu_cand,
    input  logic                i_cu_cand_ready,
    input  logic                i_cand_free_valid,
    input  cand_free_t          i_cand_free,
    output logic                o_cand_free_ready,
    input  logic                i_cand_winner_valid,
    input  cand_winner_t        i_cand_winner,
    // Pre-selection source port
    output logic                o_src_pre_valid,
    output row_beat_t           o_src_pre,
    input  logic                i_src_pre_ready,
    input  logic                i_src_pre_req_valid,
    input  src_pre_req_t        i_src_pre_req,
    output logic                o_src_pre_req_ready,
    // Abort and errors
    input  logic                i_stop,
    output logic                o_idle,
    output logic                o_err_read_valid,
    output job_idx_t            o_err_read_job,
    output logic         [ 1:0] o_err_read_resp,
    output logic         [31:0] o_err_read_addr,
    output logic                o_err_stream_valid,
    output job_idx_t            o_err_stream_job,
    output cand_cause_e         o_err_stream_cause
);

  // Walker to AXI
  logic burst_valid;
  burst_t burst;
  logic [28:0] burst_addr;
  logic burst_ready;
  logic fill_done;
  logic fill_slot;
  logic [SLOTS-1:0] slot_valid;
  ctu_key_t slot_key[SLOTS];
  ctu_tag_t slot_tag[SLOTS];
  logic walk_ctu_valid;
  logic walk_ctu_ready;
  ctu_key_t release_key;
  logic start_fire;

  // Source buffer traffic
  logic write_valid;
  logic write_slot;
  word_addr_t write_addr;
  src_word_t write_data;
  logic [READERS-1:0] read_valid;
  logic [READERS-1:0] read_slot;
  word_addr_t read_addr[READERS];
  logic [READERS-1:0] read_grant;
  src_word_t read_data[SLOTS];

  // Read port commands
  logic [READERS-1:0] cmd_valid;
  block_cmd_t cmd[READERS];
  logic [READERS-1:0] cmd_ready;
  block_form_e [READERS-1:0] cmd_form;
  logic [1:0] src_job_ready;
  logic cand_job_ready;
  logic pre_valid_r;
  src_pre_req_t pre_req_r;

  // Pre-selection slot tracking
  logic pre_take_ptr_r;
  logic pre_done_ptr_r;
  logic show_ptr_r;
  logic release_ptr_r;
  logic [SLOTS-1:0] pre_taken_r;
  logic [SLOTS-1:0] pre_done_r;

  assign start_fire = i_start_valid && o_start_ready;

  // CTU walk and AXI reads
  gve_fetch_walk u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_job_table  (i_job_table),
      .i_start_valid(i_start_valid),
      .i_start_job  (i_start_job),
      .o_start_ready(o_start_ready),
      .o_burst_valid(burst_valid),
      .o_burst      (burst),
      .o_burst_addr (burst_addr),
      .i_burst_ready(burst_ready),
      .i_fill_done  (fill_done),
      .i_fill_slot  (fill_slot),
      .o_ctu_valid  (walk_ctu_valid),
      .o_ctu        (o_ctu),
      .i_ctu_ready  (walk_ctu_ready),
      .i_src_release(i_src_release),
      .o_slot_valid (slot_valid),
      .o_slot_key   (slot_key),
      .o_slot_tag   (slot_tag),
      .o_release_key(release_key)
  );

  gve_fetch_axi u_axi (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_stop       (i_stop),
      .i_burst_valid(burst_valid),
      .i_burst      (burst),
      .i_burst_addr (burst_addr),
      .o_burst_ready(burst_ready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .o_write_valid(write_valid),
      .o_write_slot (write_slot),
      .o_write_addr (write_addr),
      .o_write_data (write_data),
      .o_fill_done  (fill_done),
      .o_fill_slot  (fill_slot),
      .o_err_valid  (o_err_read_valid),
      .o_err_job    (o_err_read_job),
      .o_err_resp   (o_err_read_resp),
      .o_err_addr   (o_err_read_addr),
      .o_idle       (o_idle)
  );

  // Source buffer
  gve_fetch_src_buf u_src_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write_valid(write_valid),
      .i_write_slot (write_slot),
      .i_write_addr (write_addr),
      .i_write_data (write_data),
      .i_read_valid (read_valid),
      .i_read_slot  (read_slot),
      .i_read_addr  (read_addr),
      .o_read_grant (read_grant),
      .o_read_data  (read_data)
  );

  // Job queues of the transform and inverse ports
  gve_fetch_src_jobs u_xfm_jobs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_job_push (i_job_push),
      .i_job      (i_job),
      .o_job_ready(src_job_ready[0]),
      .o_cmd_valid(cmd_valid[READER_XFM]),
      .o_cmd      (cmd[READER_XFM]),
      .i_cmd_ready(cmd_ready[READER_XFM])
  );

  gve_fetch_src_jobs u_inv_jobs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_job_push (i_job_push),
      .i_job      (i_job),
      .o_job_ready(src_job_ready[1]),
      .o_cmd_valid(cmd_valid[READER_INV]),
      .o_cmd      (cmd[READER_INV]),
      .i_cmd_ready(cmd_ready[READER_INV])
  );

  assign o_job_ready = src_job_ready[0] && src_job_ready[1] && cand_job_ready;

  // Offer each filled slot to pre-selection in fetch order
  // A CTU goes to decision only after its pre-selection is done, so decision
  // never makes a CTU final while pre-selection still reads its source slot
  // or the top-line samples above it.
  assign o_pre_ctu_valid = slot_valid[pre_take_ptr_r] && !pre_taken_r[pre_take_ptr_r];
  assign o_pre_ctu = slot_tag[pre_take_ptr_r];
  assign o_ctu_valid = walk_ctu_valid && pre_done_r[show_ptr_r];
  assign walk_ctu_ready = i_ctu_ready && pre_done_r[show_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pre_take_ptr_r <= 1'b0;
      pre_done_ptr_r <= 1'b0;
      show_ptr_r <= 1'b0;
      release_ptr_r <= 1'b0;
      pre_taken_r <= '0;
      pre_done_r <= '0;
    end else begin
      if (o_pre_ctu_valid && i_pre_ctu_ready) begin
        pre_taken_r[pre_take_ptr_r] <= 1'b1;
        pre_take_ptr_r <= !pre_take_ptr_r;
      end
      if (i_pre_done) begin
        pre_done_r[pre_done_ptr_r] <= 1'b1;
        pre_done_ptr_r <= !pre_done_ptr_r;
      end
      if (o_ctu_valid && i_ctu_ready) begin
        show_ptr_r <= !show_ptr_r;
      end
      if (i_src_release) begin
        pre_taken_r[release_ptr_r] <= 1'b0;
        pre_done_r[release_ptr_r] <= 1'b0;
        release_ptr_r <= !release_ptr_r;
      end
    end
  end

  // Turn each pre-selection request into a block command
  assign o_src_pre_req_ready = !pre_valid_r || cmd_ready[READER_PRE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_valid_r <= 1'b0;
    end else if (i_flush) begin
      pre_valid_r <= 1'b0;
    end else if (i_src_pre_req_valid && o_src_pre_req_ready) begin
      pre_valid_r <= 1'b1;
    end else if (cmd_ready[READER_PRE]) begin
      pre_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_src_pre_req_valid && o_src_pre_req_ready) begin
      pre_req_r <= i_src_pre_req;
    end
  end

  always_comb begin
    cmd[READER_PRE] = '0;
    cmd[READER_PRE].key = pre_req_r.key;
    cmd[READER_PRE].base = LUMA_BASE + word_addr_t'({pre_req_r.strip, pre_req_r.column});
    case (pre_req_r.form)
      FORM_SUB: begin
        cmd[READER_PRE].width_log2 = 2'd1;
        cmd[READER_PRE].strips_minus1 = 3'd3;
      end
      FORM_ROW: begin
        cmd[READER_PRE].strips_minus1 = 3'd0;
      end
      default: begin
        cmd[READER_PRE].strips_minus1 = 3'd1;
      end
    endcase
  end

  assign cmd_valid[READER_PRE] = pre_valid_r;
  assign cmd_form[READER_PRE]  = pre_req_r.form;
  assign cmd_form[READER_XFM]  = FORM_RASTER;
  assign cmd_form[READER_INV]  = FORM_RASTER;

  // Source read ports
  gve_fetch_src_port u_xfm_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_cmd_valid (cmd_valid[READER_XFM]),
      .i_cmd       (cmd[READER_XFM]),
      .i_cmd_form  (cmd_form[READER_XFM]),
      .o_cmd_ready (cmd_ready[READER_XFM]),
      .i_slot_valid(slot_valid),
      .i_slot_key  (slot_key),
      .o_read_valid(read_valid[READER_XFM]),
      .o_read_slot (read_slot[READER_XFM]),
      .o_read_addr (read_addr[READER_XFM]),
      .i_read_grant(read_grant[READER_XFM]),
      .i_read_data (read_data),
      .o_beat_valid(o_src_xfm_valid),
      .o_beat      (o_src_xfm),
      .i_beat_ready(i_src_xfm_ready)
  );

  gve_fetch_src_port u_inv_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_cmd_valid (cmd_valid[READER_INV]),
      .i_cmd       (cmd[READER_INV]),
      .i_cmd_form  (cmd_form[READER_INV]),
      .o_cmd_ready (cmd_ready[READER_INV]),
      .i_slot_valid(slot_valid),
      .i_slot_key  (slot_key),
      .o_read_valid(read_valid[READER_INV]),
      .o_read_slot (read_slot[READER_INV]),
      .o_read_addr (read_addr[READER_INV]),
      .i_read_grant(read_grant[READER_INV]),
      .i_read_data (read_data),
      .o_beat_valid(o_src_inv_valid),
      .o_beat      (o_src_inv),
      .i_beat_ready(i_src_inv_ready)
  );

  gve_fetch_src_port #(
      .WORDS(PRE_RING_WORDS)
  ) u_pre_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_cmd_valid (cmd_valid[READER_PRE]),
      .i_cmd       (cmd[READER_PRE]),
      .i_cmd_form  (cmd_form[READER_PRE]),
      .o_cmd_ready (cmd_ready[READER_PRE]),
      .i_slot_valid(slot_valid),
      .i_slot_key  (slot_key),
      .o_read_valid(read_valid[READER_PRE]),
      .o_read_slot (read_slot[READER_PRE]),
      .o_read_addr (read_addr[READER_PRE]),
      .i_read_grant(read_grant[READER_PRE]),
      .i_read_data (read_data),
      .o_beat_valid(o_src_pre_valid),
      .o_beat      (o_src_pre),
      .i_beat_ready(i_src_pre_ready)
  );

  // Candidate stream, buffer and read ports
  gve_fetch_cand u_cand (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (i_flush),
      .i_stop             (i_stop),
      .i_cand_tvalid      (i_cand_tvalid),
      .o_cand_tready      (o_cand_tready),
      .i_cand_tdata       (i_cand_tdata),
      .i_cand_tuser       (i_cand_tuser),
      .i_cand_tlast       (i_cand_tlast),
      .i_job_table        (i_job_table),
      .i_job_valid        (i_job_valid),
      .i_start_fire       (start_fire),
      .i_start_job        (i_start_job),
      .i_src_release      (i_src_release),
      .i_release_key      (release_key),
      .i_job_push         (i_job_push),
      .i_job              (i_job),
      .o_job_ready        (cand_job_ready),
      .o_cand_xfm_valid   (o_cand_xfm_valid),
      .o_cand_xfm         (o_cand_xfm),
      .i_cand_xfm_ready   (i_cand_xfm_ready),
      .o_cand_inv_valid   (o_cand_inv_valid),
      .o_cand_inv         (o_cand_inv),
      .i_cand_inv_ready   (i_cand_inv_ready),
      .o_cu_cand_valid    (o_cu_cand_valid),
      .o_cu_cand          (o_cu_cand),
      .i_cu_cand_ready    (i_cu_cand_ready),
      .i_cand_free_valid  (i_cand_free_valid),
      .i_cand_free        (i_cand_free),
      .o_cand_free_ready  (o_cand_free_ready),
      .i_cand_winner_valid(i_cand_winner_valid),
      .i_cand_winner      (i_cand_winner),
      .o_err_stream_valid (o_err_stream_valid),
      .o_err_stream_job   (o_err_stream_job),
      .o_err_stream_cause (o_err_stream_cause)
  );

  // Assertions
`ifndef SYNTHESIS
  logic [28:0] burst_plane_base;
  logic [12:0] burst_plane_stride;
  logic [10:0] burst_plane_rows;
  logic [28:0] burst_word_offset;
  logic [31:0] burst_first_offset;
  logic [31:0] burst_last_offset;
  logic [31:0] burst_plane_words;

  // Locate the plane of the issued burst
  always_comb begin
    case (burst.plane)
      PLANE_CB: begin
        burst_plane_base   = i_job_table[burst.job].src_cb_base;
        burst_plane_stride = i_job_table[burst.job].src_cb_stride;
        burst_plane_rows   = i_job_table[burst.job].height >> 1;
      end
      PLANE_CR: begin
        burst_plane_base   = i_job_table[burst.job].src_cr_base;
        burst_plane_stride = i_job_table[burst.job].src_cr_stride;
        burst_plane_rows   = i_job_table[burst.job].height >> 1;
      end
      default: begin
        burst_plane_base   = i_job_table[burst.job].src_y_base;
        burst_plane_stride = i_job_table[burst.job].src_y_stride;
        burst_plane_rows   = i_job_table[burst.job].height;
      end
    endcase
  end

  // Check the first and last beat. The offset wraps modulo the 29-bit word
  // address as the plane does, and an address below the plane base wraps to a
  // large offset, so it fails as well.
  assign burst_word_offset  = burst_addr - burst_plane_base;
  assign burst_first_offset = 32'(burst_word_offset);
  assign burst_last_offset  = burst_first_offset + 32'(burst.len);
  assign burst_plane_words  = 32'(burst_plane_rows) * 32'(burst_plane_stride);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_valid && burst_ready && !i_flush |->
      burst_first_offset < burst_plane_words && burst_last_offset < burst_plane_words)
  else $error("gve_fetch: source read outside the picture rows of job %0d", burst.job);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_push |-> o_job_ready)
  else $error("gve_fetch: job pushed while a descriptor queue is full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pre_done |-> pre_taken_r[pre_done_ptr_r] && !pre_done_r[pre_done_ptr_r])
  else $error("gve_fetch: pre-selection done without a CTU taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_src_release |-> pre_done_r[release_ptr_r])
  else $error("gve_fetch: slot released before its pre-selection is done");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pre_ctu_valid && !i_pre_ctu_ready && !i_flush |=> o_pre_ctu_valid && $stable(
      o_pre_ctu
  ))
  else $error("gve_fetch: pre-selection CTU withdrawn");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_src_pre_req_valid && !o_src_pre_req_ready && !i_flush |=> i_src_pre_req_valid
      && $stable(
      i_src_pre_req
  ))
  else $error("gve_fetch: pre-selection request withdrawn");
`endif

endmodule
