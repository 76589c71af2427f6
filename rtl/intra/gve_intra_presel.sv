// Intra pre-selection core

module gve_intra_presel
  import gve_pkg::*;
  import gve_nbr_pkg::*;
  import gve_intra_pkg::*;
  import gve_fetch_pkg::src_pre_req_t;
  import gve_fetch_pkg::FORM_RASTER;
  import gve_fetch_pkg::FORM_SUB;
  import gve_fetch_pkg::FORM_COLUMN;
  import gve_fetch_pkg::FORM_ROW;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    // Only the picture size, first CTU and QP of a job are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  gve_job_pkg::job_desc_t i_job_table    [gve_job_pkg::QUEUE_DEPTH],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_ctu_valid,
    input  ctu_tag_t               i_ctu,
    output logic                   o_ctu_ready,
    output logic                   o_ctu_done,
    output logic                   o_src_req_valid,
    output src_pre_req_t           o_src_req,
    input  logic                   i_src_req_ready,
    input  logic                   i_src_valid,
    input  row_beat_t              i_src,
    output logic                   o_src_ready,
    output logic                   o_ref_req_valid,
    output ref_req_t               o_ref_req,
    input  logic                   i_ref_req_ready,
    input  logic                   i_ref_valid,
    input  ref_beat_t              i_ref,
    output logic                   o_ref_ready,
    output logic                   o_presel_valid,
    output presel_t                o_presel,
    input  logic                   i_presel_ready,
    output logic                   o_result_valid,
    output presel_result_t         o_result
);

  localparam int unsigned ROUTE_DEPTH = 8;
  localparam int unsigned ROUTE_COUNT_W = $clog2(ROUTE_DEPTH + 1);
  localparam int unsigned CU_COUNT = PRESEL_CU_COPY;
  localparam int unsigned REQ_COUNT_W = 3;
  localparam int unsigned PENDING_W = 4;

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_PICK,
    LOAD_FETCH,
    LOAD_SUBSTITUTE,
    LOAD_FILTER,
    LOAD_COPY
  } load_state_e;

  // CTU being pre-selected
  logic ctu_active_r;
  ctu_tag_t ctu_r;
  logic [PIC_DIM_W-1:0] width_r;
  logic [PIC_DIM_W-1:0] height_r;
  logic [LAMBDA_S_W-1:0] lambda_r;
  logic left_ok_r;
  logic [CU_COUNT-1:0] present_r;
  logic [CU_COUNT-1:0] final_r;
  presel_t work_r;
  logic out_valid_r;
  presel_t out_r;
  logic ctu_finish;
  logic ctu_take;

  // Saved column and corner of the previous CTU
  pix_t [CTU_SIZE-1:0] saved_column_r;
  pix_t saved_corner_r;
  pix_t next_corner_r;

  // Loader
  load_state_e load_state_r;
  logic [PRESEL_CU_W-1:0] load_cu_r;
  logic load_slot_r;
  logic [1:0] load_bx_r;
  logic [1:0] load_by_r;
  cu_size_e load_size_r;
  logic [REQ_COUNT_W-1:0] load_left_reqs_r;
  logic [REQ_COUNT_W-1:0] load_row_reqs_r;
  logic [1:0] load_row_first_r;
  logic [REQ_COUNT_W-1:0] load_sent_r;
  logic [REQ_COUNT_W-1:0] load_received_r;
  logic load_nbr_r;
  logic load_nbr_sent_r;
  logic [3:0] load_nbr_beats_r;
  logic load_done;
  logic load_fetch_req;
  src_pre_req_t load_req;
  logic load_fetch_fire;
  logic load_beat;
  logic nbr_beat;
  logic pick_ok;
  logic pick_skip;
  logic pick_slot;
  logic [2:0] pick_log2;
  logic [7:0] pick_left_avail;
  logic [7:0] pick_top_avail;
  logic pick_corner_avail;
  logic [REQ_COUNT_W-1:0] pick_left_reqs;
  logic [REQ_COUNT_W-1:0] pick_row_reqs;
  logic [1:0] pick_row_first;

  // Line writes
  logic [1:0] line_start;
  logic [1:0] line_write;
  logic [1:0] line_substitute;
  logic [1:0] line_filter;
  ref_side_e write_side;
  logic [2:0] write_chunk;
  pix_row_t write_samples;
  logic write_avail_valid;
  logic write_avail;
  logic corner_set;
  pix_t corner_value;

  pix_t [SIDE_MAX-1:0] left0;
  pix_t [SIDE_MAX-1:0] top0;
  pix_t corner0;
  pix_t [SIDE_MAX-1:0] filt_left0;
  pix_t [SIDE_MAX-1:0] filt_top0;
  pix_t filt_corner0;
  pix_t dc0;
  pix_t [15:0] left1;
  pix_t [15:0] top1;
  pix_t corner1;
  pix_t [15:0] filt_left1;
  pix_t [15:0] filt_top1;
  pix_t filt_corner1;
  pix_t dc1;

  // Slots
  logic [1:0] slot_cu_valid_r;
  presel_cu_t [1:0] slot_cu_r;
  logic [1:0] slot_loaded_r;
  logic [1:0] slot_line_busy_r;
  logic [1:0] slot_issued_r;
  logic [1:0][1:0] slot_round_r;
  logic [1:0][3:0] slot_first_r;
  logic [1:0] slot_list_ready_r;
  logic [1:0][PRESEL_LIST-1:0] slot_list_valid_r;
  intra_mode_t [1:0][1:0] slot_pair_r;
  intra_mode_t [1:0][PRESEL_LIST-1:0] slot_list;
  logic [1:0][PENDING_W-1:0] slot_pending_r;
  intra_mode_t [1:0][PRESEL_KEEP-1:0] keep_mode_r;
  presel_cost_t [1:0][PRESEL_KEEP-1:0] keep_cost_r;
  logic [1:0][PRESEL_KEEP-1:0] keep_valid_r;
  intra_mode_t [1:0][PRESEL_KEEP-1:0] keep_mode_next;
  presel_cost_t [1:0][PRESEL_KEEP-1:0] keep_cost_next;
  logic [1:0][PRESEL_KEEP-1:0] keep_valid_next;
  intra_mode_t [1:0] angular_mode_r;
  presel_cost_t [1:0] angular_cost_r;
  logic [1:0] angular_valid_r;
  logic [1:0] issuable;
  logic [1:0] prepare;

  // Issuer
  logic issue_active_r;
  presel_beat_t issue_beat_r;
  logic issue_credit;
  logic issue_need_req;
  logic issue_req_sent_r;
  logic issuer_fire;
  logic select_issuer;
  logic lock_r;
  logic lock_loader_r;
  logic issue_go;
  logic issue_next;
  logic pick_issue;
  logic issue_slot;
  intra_mode_t issue_mode;
  logic issue_round_last;
  logic [PRESEL_LIST-1:0] issue_list_clear;
  src_pre_req_t issue_req;
  logic [1:0] pred_slot_busy;

  // Source routing
  logic route_push;
  logic route_is_ref;
  logic route_valid;
  logic route_head_ref;
  logic route_push_ready;
  logic [ROUTE_COUNT_W-1:0] route_count;
  logic src_to_satd_valid;
  logic src_to_satd_ready;
  logic unused_fields;

  // Prediction and SATD
  logic pred_valid;
  presel_beat_t pred_beat;
  pix_row_t pred_samples;
  logic pred_ready;
  logic result_valid;
  presel_result_t result;

  // Find the CU position from its index
  function automatic logic [1:0] cu_bx(input presel_cu_t cu);
    if (cu < presel_cu_t'(PRESEL_CU_16)) begin
      return zidx_x(cu[3:0]);
    end else if (cu < presel_cu_t'(PRESEL_CU_32)) begin
      return {cu[0], 1'b0};
    end
    return '0;
  endfunction

  function automatic logic [1:0] cu_by(input presel_cu_t cu);
    if (cu < presel_cu_t'(PRESEL_CU_16)) begin
      return zidx_y(cu[3:0]);
    end else if (cu < presel_cu_t'(PRESEL_CU_32)) begin
      return {cu[1], 1'b0};
    end
    return '0;
  endfunction

  function automatic cu_size_e cu_size(input presel_cu_t cu);
    if (cu < presel_cu_t'(PRESEL_CU_16)) begin
      return CU_8;
    end else if (cu < presel_cu_t'(PRESEL_CU_32)) begin
      return CU_16;
    end
    return CU_32;
  endfunction

  function automatic logic better(input presel_cost_t cost_a, input intra_mode_t mode_a,
                                  input presel_cost_t cost_b, input intra_mode_t mode_b);
    return (cost_a < cost_b) || ((cost_a == cost_b) && (mode_a < mode_b));
  endfunction

  // Take the next CTU
  assign ctu_take = !ctu_active_r && i_ctu_valid;
  assign o_ctu_ready = ctu_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ctu_active_r <= 1'b0;
      final_r <= '0;
    end else if (ctu_take) begin
      ctu_active_r <= 1'b1;
      final_r <= '0;
    end else begin
      if (ctu_finish) begin
        ctu_active_r <= 1'b0;
      end
      if (result_valid && result.cu_last) begin
        final_r[result.cu] <= 1'b1;
      end
    end
  end

  // Latch the CTU geometry and mark its coded CUs
  always_ff @(posedge i_clk) begin
    if (ctu_take) begin
      logic [PIC_DIM_W-1:0] width;
      logic [PIC_DIM_W-1:0] height;
      logic [PIC_DIM_W-1:0] x0;
      logic [PIC_DIM_W-1:0] y0;
      width = i_job_table[i_ctu.job].width;
      height = i_job_table[i_ctu.job].height;
      x0 = {i_ctu.x, 5'd0};
      y0 = {i_ctu.y, 5'd0};
      ctu_r <= i_ctu;
      width_r <= width;
      height_r <= height;
      lambda_r <= lambda_s(i_job_table[i_ctu.job].qp);
      left_ok_r <= (i_ctu.x != '0) && (i_ctu.addr - 1'b1 >= i_job_table[i_ctu.job].first_ctu);
      for (int z = 0; z < 16; z++) begin
        present_r[z] <= (x0 + PIC_DIM_W'(zidx_x(4'(z))) * 8 < width) &&
            (y0 + PIC_DIM_W'(zidx_y(4'(z))) * 8 < height);
      end
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        present_r[PRESEL_CU_16+quadrant] <= (x0 + PIC_DIM_W'(quadrant % 2) * 16 + 16 <= width)
            && (y0 + PIC_DIM_W'(quadrant / 2) * 16 + 16 <= height);
      end
      present_r[PRESEL_CU_32] <= (x0 + 32 <= width) && (y0 + 32 <= height);
    end
  end

  // Hand the finished CTU over
  assign ctu_finish = ctu_active_r && (load_state_r == LOAD_IDLE) && (load_cu_r == presel_cu_t'(
      PRESEL_CU_COPY + 1)) && ((final_r & present_r) == present_r) && !out_valid_r;
  assign o_ctu_done = ctu_finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else if (ctu_finish) begin
      out_valid_r <= 1'b1;
    end else if (i_presel_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctu_take) begin
      work_r <= '0;
      work_r.ctu <= i_ctu;
    end else if (result_valid && result.cu_last) begin
      logic [PRESEL_KEEP-1:0][MODE_W-1:0] modes;
      for (int rank = 0; rank < PRESEL_KEEP; rank++) begin
        modes[rank] = keep_mode_next[result.slot][rank];
      end
      if (result.cu < presel_cu_t'(PRESEL_CU_16)) begin
        work_r.modes_8[result.cu[3:0]] <= modes;
      end else if (result.cu < presel_cu_t'(PRESEL_CU_32)) begin
        work_r.modes_16[result.cu[1:0]] <= modes[PRESEL_16-1:0];
      end else begin
        work_r.modes_32 <= modes[PRESEL_32-1:0];
      end
    end
    if (ctu_finish) begin
      out_r <= work_r;
    end
  end

  assign o_presel_valid = out_valid_r;
  assign o_presel = out_r;

  // Pick the next CU to load: an 8x8 CU into either free line, a larger CU
  // into line 0, then the copy of the right column
  always_comb begin
    presel_cu_t cu;
    logic [1:0] bx;
    logic [1:0] by;
    logic [2:0] log2_size;
    int unsigned chunks;
    logic [PIC_DIM_W-1:0] x0;
    logic [PIC_DIM_W-1:0] y0;

    cu = load_cu_r;
    bx = cu_bx(cu);
    by = cu_by(cu);
    log2_size = 3'd3 + 3'(cu_size(cu));
    chunks = 1 << (log2_size - 3'd2);
    x0 = {ctu_r.x, bx, 3'd0};
    y0 = {ctu_r.y, by, 3'd0};

    pick_skip = (cu < presel_cu_t'(PRESEL_CU_COPY)) && !present_r[cu];
    pick_slot = slot_line_busy_r[0];
    pick_ok = 1'b0;
    if (cu == presel_cu_t'(PRESEL_CU_COPY)) begin
      pick_ok = 1'b1;
    end else if (cu < presel_cu_t'(PRESEL_CU_16)) begin
      pick_ok = !slot_line_busy_r[0] || !slot_line_busy_r[1];
    end else begin
      pick_ok   = !slot_line_busy_r[0];
      pick_slot = 1'b0;
    end
    pick_log2 = log2_size;

    // Availability of each 8-sample chunk of the line
    pick_left_avail = '0;
    pick_top_avail = '0;
    for (int chunk = 0; chunk < 8; chunk++) begin
      logic [2:0] row_block;
      logic [2:0] column_block;
      row_block = 3'(by) + 3'(chunk);
      column_block = 3'(bx) + 3'(chunk);
      if (chunk < chunks && row_block < 3'd4 && y0 + PIC_DIM_W'(chunk) * 8 < height_r) begin
        pick_left_avail[chunk] = (bx == '0) ?
            left_ok_r : (zorder(bx - 1'b1, row_block[1:0]) < zorder(bx, by));
      end
      if (chunk < chunks && column_block < 3'd4 && by != '0
          && x0 + PIC_DIM_W'(chunk) * 8 < width_r) begin
        pick_top_avail[chunk] = zorder(column_block[1:0], by - 1'b1) < zorder(bx, by);
      end
    end
    pick_corner_avail = (bx == '0) ? left_ok_r : 1'b1;

    // Column beats inside the CTU, and row words from the corner word on
    pick_left_reqs = '0;
    if (bx != '0) begin
      pick_left_reqs = (REQ_COUNT_W'(chunks) > 3'd4 - 3'(by)) ? 3'd4 - 3'(by)
          : REQ_COUNT_W'(chunks);
    end
    pick_row_first = (bx == '0) ? 2'd0 : bx - 1'b1;
    pick_row_reqs  = '0;
    if (by != '0) begin
      pick_row_reqs = (REQ_COUNT_W'(chunks) + REQ_COUNT_W'(bx != '0)
          > 3'd4 - 3'(pick_row_first)) ? 3'd4 - 3'(pick_row_first)
          : REQ_COUNT_W'(chunks) + REQ_COUNT_W'(bx != '0);
    end
  end

  // Loader requests: left column beats, then row beats, each one source beat
  always_comb begin
    load_req = '0;
    load_req.key.job = ctu_r.job;
    load_req.key.addr = ctu_r.addr;
    if (load_state_r == LOAD_COPY) begin
      load_req.form   = FORM_COLUMN;
      load_req.strip  = {load_sent_r[1:0], 1'b0};
      load_req.column = 2'd3;
    end else if (load_sent_r < load_left_reqs_r) begin
      load_req.form   = FORM_COLUMN;
      load_req.strip  = {load_by_r + load_sent_r[1:0], 1'b0};
      load_req.column = load_bx_r - 1'b1;
    end else begin
      load_req.form   = FORM_ROW;
      load_req.strip  = {load_by_r, 1'b0} - 1'b1;
      load_req.column = load_row_first_r + 2'(load_sent_r - load_left_reqs_r);
    end
  end

  assign load_fetch_req = ((load_state_r == LOAD_FETCH)
      && (load_sent_r < load_left_reqs_r + load_row_reqs_r))
      || ((load_state_r == LOAD_COPY) && (load_sent_r < REQ_COUNT_W'(4)));

  // Neighbour store request for CUs on the top row of the CTU
  assign o_ref_req_valid = (load_state_r == LOAD_FETCH) && load_nbr_r && !load_nbr_sent_r;
  always_comb begin
    o_ref_req = '0;
    o_ref_req.ctu = ctu_r;
    o_ref_req.comp = COMP_Y;
    o_ref_req.size = load_size_r;
    o_ref_req.zidx = zorder(load_bx_r, load_by_r);
  end
  // The line takes one write a cycle, and a source beat goes first
  assign o_ref_ready = (load_state_r == LOAD_FETCH) && load_nbr_sent_r && !load_beat;
  assign nbr_beat = i_ref_valid && o_ref_ready;

  assign load_done = (load_received_r == load_left_reqs_r + load_row_reqs_r)
      && (!load_nbr_r || (load_nbr_sent_r && load_nbr_beats_r == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      load_state_r <= LOAD_IDLE;
      load_cu_r <= '0;
      load_sent_r <= '0;
      load_received_r <= '0;
      load_nbr_sent_r <= 1'b0;
    end else begin
      if (load_fetch_fire) begin
        load_sent_r <= load_sent_r + 1'b1;
      end
      if (load_beat) begin
        load_received_r <= load_received_r + 1'b1;
      end
      if (o_ref_req_valid && i_ref_req_ready) begin
        load_nbr_sent_r <= 1'b1;
      end
      if (nbr_beat) begin
        load_nbr_beats_r <= load_nbr_beats_r - 1'b1;
      end
      case (load_state_r)
        LOAD_IDLE: begin
          if (ctu_take) begin
            load_cu_r <= '0;
            load_state_r <= LOAD_PICK;
          end
        end
        LOAD_PICK: begin
          if (pick_skip) begin
            load_cu_r <= load_cu_r + 1'b1;
          end else if (load_cu_r == presel_cu_t'(PRESEL_CU_COPY)) begin
            load_state_r <= LOAD_COPY;
            load_sent_r <= '0;
            load_received_r <= '0;
          end else if (pick_ok) begin
            load_state_r <= LOAD_FETCH;
            load_slot_r <= pick_slot;
            load_bx_r <= cu_bx(load_cu_r);
            load_by_r <= cu_by(load_cu_r);
            load_size_r <= cu_size(load_cu_r);
            load_sent_r <= '0;
            load_received_r <= '0;
            load_nbr_r <= (cu_by(load_cu_r) == '0);
            load_nbr_sent_r <= 1'b0;
            load_nbr_beats_r <= 4'd1 + (4'd2 << cu_size(load_cu_r));
            load_left_reqs_r <= pick_left_reqs;
            load_row_reqs_r <= pick_row_reqs;
            load_row_first_r <= pick_row_first;
          end
        end
        LOAD_FETCH: begin
          if (load_done) begin
            load_state_r <= LOAD_SUBSTITUTE;
          end
        end
        LOAD_SUBSTITUTE: begin
          load_state_r <= LOAD_FILTER;
        end
        LOAD_FILTER: begin
          load_state_r <= LOAD_PICK;
          load_cu_r <= load_cu_r + 1'b1;
        end
        default: begin
          if (load_received_r == REQ_COUNT_W'(4)) begin
            load_state_r <= LOAD_IDLE;
            load_cu_r <= load_cu_r + 1'b1;
          end
        end
      endcase
    end
  end

  // Start a line: availability, saved column and corner
  always_comb begin
    line_start   = '0;
    corner_set   = 1'b0;
    corner_value = '0;
    if (load_state_r == LOAD_PICK && !pick_skip && pick_ok
        && load_cu_r != presel_cu_t'(PRESEL_CU_COPY)) begin
      line_start[pick_slot] = 1'b1;
      if (cu_bx(load_cu_r) == '0 && cu_by(load_cu_r) != '0) begin
        corner_set   = 1'b1;
        corner_value = saved_column_r[{cu_by(load_cu_r), 3'd0}-1'b1];
      end
    end
  end

  // Write the returning beats into the line
  assign load_beat = i_src_valid && route_valid && route_head_ref;

  always_comb begin
    logic [REQ_COUNT_W-1:0] row_index;
    logic [1:0] word_column;

    line_write = '0;
    write_side = SEL_LEFT;
    write_chunk = '0;
    write_samples = i_src.samples;
    write_avail_valid = 1'b0;
    write_avail = 1'b0;
    row_index = load_received_r - load_left_reqs_r;
    word_column = load_row_first_r + 2'(row_index);

    if (load_beat && load_state_r == LOAD_FETCH) begin
      line_write[load_slot_r] = 1'b1;
      if (load_received_r < load_left_reqs_r) begin
        write_side  = SEL_LEFT;
        write_chunk = load_received_r;
      end else if (load_bx_r != '0 && row_index == '0) begin
        write_side = SEL_CORNER;
        write_samples[0] = i_src.samples[LANES-1];
      end else begin
        write_side  = SEL_TOP;
        write_chunk = 3'(word_column - load_bx_r);
      end
    end else if (nbr_beat) begin
      line_write[load_slot_r] = 1'b1;
      write_avail_valid = 1'b1;
      write_avail = i_ref.avail[0];
      write_samples = i_ref.samples;
      if (load_nbr_beats_r == 4'd1 + (4'd2 << load_size_r)) begin
        write_side = SEL_CORNER;
        if (load_bx_r == '0) begin
          write_samples[0] = saved_corner_r;
        end
      end else begin
        write_side  = SEL_TOP;
        write_chunk = 3'((4'd2 << load_size_r) - load_nbr_beats_r);
      end
    end
  end

  always_comb begin
    line_substitute = '0;
    line_filter = '0;
    line_substitute[load_slot_r] = (load_state_r == LOAD_SUBSTITUTE);
    line_filter[load_slot_r] = (load_state_r == LOAD_FILTER);
  end

  // Keep the corner for the next CTU and copy the right column at the end
  always_ff @(posedge i_clk) begin
    if (nbr_beat && load_cu_r == presel_cu_t'(5) && load_nbr_beats_r == (4'd2 << load_size_r)) begin
      next_corner_r <= i_ref.samples[LANES-1];
    end
    if (load_beat && load_state_r == LOAD_COPY) begin
      for (int lane = 0; lane < LANES; lane++) begin
        saved_column_r[{load_received_r[1:0], 3'(lane)}] <= i_src.samples[lane];
      end
      if (load_received_r == REQ_COUNT_W'(3)) begin
        saved_corner_r <= next_corner_r;
      end
    end
  end

  // Reference lines: line 0 holds any CU, line 1 an 8x8 CU
  gve_intra_presel_line #(
      .SIDE(SIDE_MAX)
  ) u_line0 (
      .i_clk              (i_clk),
      .i_start            (line_start[0]),
      .i_log2_size        (pick_log2),
      .i_left_avail       (pick_left_avail),
      .i_top_avail        (pick_top_avail),
      .i_corner_avail     (pick_corner_avail),
      .i_left_saved       (cu_bx(load_cu_r) == '0),
      .i_saved_column     (saved_column_r),
      .i_saved_block      (cu_by(load_cu_r)),
      .i_corner_set       (corner_set),
      .i_corner_value     (corner_value),
      .i_write_valid      (line_write[0]),
      .i_write_side       (write_side),
      .i_write_chunk      (write_chunk),
      .i_write_samples    (write_samples),
      .i_write_avail_valid(write_avail_valid),
      .i_write_avail      (write_avail),
      .i_substitute       (line_substitute[0]),
      .i_filter           (line_filter[0]),
      .o_left             (left0),
      .o_top              (top0),
      .o_corner           (corner0),
      .o_filt_left        (filt_left0),
      .o_filt_top         (filt_top0),
      .o_filt_corner      (filt_corner0),
      .o_dc               (dc0)
  );

  gve_intra_presel_line #(
      .SIDE(16)
  ) u_line1 (
      .i_clk              (i_clk),
      .i_start            (line_start[1]),
      .i_log2_size        (pick_log2),
      .i_left_avail       (pick_left_avail[1:0]),
      .i_top_avail        (pick_top_avail[1:0]),
      .i_corner_avail     (pick_corner_avail),
      .i_left_saved       (cu_bx(load_cu_r) == '0),
      .i_saved_column     (saved_column_r),
      .i_saved_block      (cu_by(load_cu_r)),
      .i_corner_set       (corner_set),
      .i_corner_value     (corner_value),
      .i_write_valid      (line_write[1]),
      .i_write_side       (write_side),
      .i_write_chunk      (write_chunk),
      .i_write_samples    (write_samples),
      .i_write_avail_valid(write_avail_valid),
      .i_write_avail      (write_avail),
      .i_substitute       (line_substitute[1]),
      .i_filter           (line_filter[1]),
      .o_left             (left1),
      .o_top              (top1),
      .o_corner           (corner1),
      .o_filt_left        (filt_left1),
      .o_filt_top         (filt_top1),
      .o_filt_corner      (filt_corner1),
      .o_dc               (dc1)
  );

  // Ranking: insert a result into its slot's kept list

  always_comb begin
    logic placed;
    keep_mode_next = keep_mode_r;
    keep_cost_next = keep_cost_r;
    keep_valid_next = keep_valid_r;
    placed = 1'b0;
    if (result_valid) begin
      for (int rank = 0; rank < PRESEL_KEEP; rank++) begin
        if (!placed && (!keep_valid_r[result.slot][rank] || better(
                result.cost,
                result.mode,
                keep_cost_r[result.slot][rank],
                keep_mode_r[result.slot][rank]
            ))) begin
          placed = 1'b1;
          keep_mode_next[result.slot][rank] = result.mode;
          keep_cost_next[result.slot][rank] = result.cost;
          keep_valid_next[result.slot][rank] = 1'b1;
          for (int below = rank + 1; below < PRESEL_KEEP; below++) begin
            keep_mode_next[result.slot][below]  = keep_mode_r[result.slot][below-1];
            keep_cost_next[result.slot][below]  = keep_cost_r[result.slot][below-1];
            keep_valid_next[result.slot][below] = keep_valid_r[result.slot][below-1];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      keep_valid_r <= '0;
      angular_valid_r <= '0;
    end else if (result_valid) begin
      if (result.cu_last) begin
        keep_valid_r[result.slot] <= '0;
        angular_valid_r[result.slot] <= 1'b0;
      end else begin
        keep_valid_r[result.slot] <= keep_valid_next[result.slot];
        if (result.mode >= MODE_W'(2) && (!angular_valid_r[result.slot] || better(
                result.cost, result.mode, angular_cost_r[result.slot], angular_mode_r[result.slot]
            ))) begin
          angular_valid_r[result.slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_valid) begin
      keep_mode_r[result.slot] <= keep_mode_next[result.slot];
      keep_cost_r[result.slot] <= keep_cost_next[result.slot];
      if (result.mode >= MODE_W'(2) && (!angular_valid_r[result.slot] || better(
              result.cost, result.mode, angular_cost_r[result.slot], angular_mode_r[result.slot]
          ))) begin
        angular_mode_r[result.slot] <= result.mode;
        angular_cost_r[result.slot] <= result.cost;
      end
    end
  end

  // Slot rounds: eleven 8x8 modes, then two refinement rounds around the best
  // angular mode, or one list for a larger CU once its children are final
  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      logic [PRESEL_CU_W-1:0] cu;
      cu = slot_cu_r[slot];
      issuable[slot] = slot_cu_valid_r[slot] && slot_loaded_r[slot] && !slot_issued_r[slot]
          && slot_list_ready_r[slot];
      prepare[slot] = slot_cu_valid_r[slot] && slot_loaded_r[slot] && !slot_issued_r[slot]
          && !slot_list_ready_r[slot] && (slot_pending_r[slot] == '0);
      if (cu >= presel_cu_t'(PRESEL_CU_32)) begin
        prepare[slot] = prepare[slot] && (final_r[PRESEL_CU_16+:4] == 4'hf);
      end else if (cu >= presel_cu_t'(PRESEL_CU_16)) begin
        prepare[slot] = prepare[slot] && (final_r[5'({cu[1:0], 2'b00})+:4] == 4'hf);
      end
    end
  end

  // Mode list of each slot. A larger CU reads its list from its children's
  // kept modes, which stay unchanged until the CTU is handed over, so only the
  // refinement pair of an 8x8 CU is held in registers.
  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      presel_cu_t cu;
      cu = slot_cu_r[slot];
      slot_list[slot] = '0;
      if (cu < presel_cu_t'(PRESEL_CU_16)) begin
        slot_list[slot][0] = slot_pair_r[slot][0];
        slot_list[slot][1] = slot_pair_r[slot][1];
      end else begin
        slot_list[slot][0] = MODE_W'(MODE_PLANAR);
        slot_list[slot][1] = MODE_W'(MODE_DC);
        for (int child = 0; child < 4; child++) begin
          for (int rank = 0; rank < PRESEL_CHILD; rank++) begin
            if (cu >= presel_cu_t'(PRESEL_CU_32)) begin
              slot_list[slot][2+child*PRESEL_CHILD+rank] = work_r.modes_16[child][rank];
            end else begin
              slot_list[slot][2+child*PRESEL_CHILD+rank] = work_r.modes_8[{
                cu[1:0], 2'(child)
              }][rank];
            end
          end
        end
      end
    end
  end

  // Choose the next mode: stay on the current slot while it can issue
  always_comb begin
    logic slot;
    logic found;
    found = 1'b0;
    slot  = issue_beat_r.slot;
    if (!issuable[slot]) begin
      slot = !slot;
    end
    pick_issue = issuable[slot];
    issue_slot = slot;
    issue_mode = slot_list[slot][0];
    issue_list_clear = '0;
    if (slot_round_r[slot] == 2'd0 && cu_size(slot_cu_r[slot]) == CU_8) begin
      issue_mode = (slot_first_r[slot] == 4'd0) ? MODE_W'(MODE_PLANAR) :
          (slot_first_r[slot] == 4'd1) ? MODE_W'(MODE_DC) :
          6'd2 + {slot_first_r[slot] - 4'd2, 2'b00};
      issue_round_last = (slot_first_r[slot] == 4'(PRESEL_ROUND1 - 1));
    end else begin
      issue_round_last = 1'b1;
      for (int entry = 0; entry < PRESEL_LIST; entry++) begin
        if (slot_list_valid_r[slot][entry]) begin
          if (!found) begin
            found = 1'b1;
            issue_mode = slot_list[slot][entry];
            issue_list_clear[entry] = 1'b1;
          end else begin
            issue_round_last = 1'b0;
          end
        end
      end
    end
  end

  // Issue beats: one 8x8 block after another, each after its source request
  assign issue_next = !issue_active_r || (issue_go && issue_beat_r.mode_last);
  assign issue_need_req = issue_active_r && (issue_beat_r.row == '0) && !issue_req_sent_r;
  assign issue_go = issue_active_r && issue_credit
      && ((issue_beat_r.row != '0) || issue_req_sent_r || issuer_fire);

  always_comb begin
    logic [1:0] bx;
    logic [1:0] by;
    issue_req = '0;
    issue_req.key.job = ctu_r.job;
    issue_req.key.addr = ctu_r.addr;
    bx = cu_bx(issue_beat_r.cu);
    by = cu_by(issue_beat_r.cu);
    case (issue_beat_r.size)
      CU_8: begin
        issue_req.form   = FORM_RASTER;
        issue_req.strip  = {by, 1'b0};
        issue_req.column = bx;
      end
      CU_16: begin
        issue_req.form   = FORM_RASTER;
        issue_req.strip  = {by[1], issue_beat_r.block[1], 1'b0};
        issue_req.column = {bx[1], issue_beat_r.block[0]};
      end
      default: begin
        issue_req.form   = FORM_SUB;
        issue_req.strip  = {issue_beat_r.block[1], 2'b00};
        issue_req.column = {issue_beat_r.block[0], 1'b0};
      end
    endcase
  end

  // Source requests: the issuer first, the loader otherwise. A request that
  // was offered and not taken keeps the port until it is taken.
  assign select_issuer = (lock_r && !lock_loader_r) || (!(lock_r && lock_loader_r)
      && issue_need_req);
  assign o_src_req_valid = route_push_ready && (select_issuer ? issue_need_req : load_fetch_req);
  assign o_src_req = select_issuer ? issue_req : load_req;
  assign route_push = o_src_req_valid && i_src_req_ready;
  assign route_is_ref = !select_issuer;
  assign issuer_fire = route_push && select_issuer;
  assign load_fetch_fire = route_push && !select_issuer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lock_r <= 1'b0;
      lock_loader_r <= 1'b0;
      issue_req_sent_r <= 1'b0;
    end else begin
      lock_r <= o_src_req_valid && !i_src_req_ready;
      lock_loader_r <= !select_issuer;
      if (issue_go) begin
        issue_req_sent_r <= 1'b0;
      end else if (issuer_fire) begin
        issue_req_sent_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      issue_active_r <= 1'b0;
      issue_beat_r   <= '0;
    end else begin
      if (issue_go) begin
        if (issue_beat_r.row == 3'd7) begin
          issue_beat_r.block <= issue_beat_r.block + 1'b1;
        end
        issue_beat_r.row <= issue_beat_r.row + 1'b1;
        issue_beat_r.mode_last <= (issue_beat_r.row == 3'd6)
            && (issue_beat_r.size == CU_8 || issue_beat_r.block == 2'd3);
        if (issue_beat_r.mode_last) begin
          issue_active_r <= 1'b0;
        end
      end
      if (issue_next && pick_issue) begin
        issue_active_r <= 1'b1;
        issue_beat_r.slot <= issue_slot;
        issue_beat_r.mode <= issue_mode;
        issue_beat_r.size <= cu_size(slot_cu_r[issue_slot]);
        issue_beat_r.cu <= slot_cu_r[issue_slot];
        issue_beat_r.block <= '0;
        issue_beat_r.row <= '0;
        issue_beat_r.mode_last <= 1'b0;
        issue_beat_r.cu_last <= issue_round_last && (slot_round_r[issue_slot] == 2'd2);
      end
    end
  end

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      slot_cu_valid_r <= '0;
      slot_loaded_r <= '0;
      slot_line_busy_r <= '0;
      slot_issued_r <= '0;
      slot_list_ready_r <= '0;
      slot_pending_r <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        logic issued;
        logic returned;
        issued   = issue_next && pick_issue && (issue_slot == 1'(slot));
        returned = result_valid && (result.slot == 1'(slot));
        slot_pending_r[slot] <= slot_pending_r[slot] + PENDING_W'(issued) - PENDING_W'(returned);

        if (line_start[slot]) begin
          slot_cu_valid_r[slot] <= 1'b1;
          slot_cu_r[slot] <= load_cu_r;
          slot_loaded_r[slot] <= 1'b0;
          slot_line_busy_r[slot] <= 1'b1;
          slot_issued_r[slot] <= 1'b0;
          slot_list_ready_r[slot] <= 1'b0;
          slot_list_valid_r[slot] <= '0;
          slot_first_r[slot] <= '0;
          slot_round_r[slot] <= (cu_size(load_cu_r) == CU_8) ? 2'd0 : 2'd2;
        end else begin
          if (line_filter[slot]) begin
            slot_loaded_r[slot] <= 1'b1;
            slot_list_ready_r[slot] <= (cu_size(slot_cu_r[slot]) == CU_8);
          end
          if (issued) begin
            if (slot_round_r[slot] == 2'd0) begin
              slot_first_r[slot] <= slot_first_r[slot] + 1'b1;
            end
            slot_list_valid_r[slot] <= slot_list_valid_r[slot] & ~issue_list_clear;
            if (issue_round_last) begin
              slot_list_ready_r[slot] <= 1'b0;
              if (slot_round_r[slot] == 2'd2) begin
                slot_issued_r[slot] <= 1'b1;
              end
            end
          end
          if (slot_issued_r[slot] && !pred_slot_busy[slot]
              && !(issue_active_r && issue_beat_r.slot == 1'(slot))) begin
            slot_line_busy_r[slot] <= 1'b0;
          end
          if (prepare[slot]) begin
            logic [PRESEL_CU_W-1:0] cu;
            logic [PRESEL_LIST-1:0] valid;
            intra_mode_t best;
            cu = slot_cu_r[slot];
            best = angular_mode_r[slot];
            valid = '0;
            slot_list_ready_r[slot] <= 1'b1;
            if (cu < presel_cu_t'(PRESEL_CU_16)) begin
              slot_round_r[slot] <= slot_round_r[slot] + 1'b1;
              if (slot_round_r[slot] == 2'd0) begin
                slot_pair_r[slot][0] <= best - MODE_W'(2);
                slot_pair_r[slot][1] <= best + MODE_W'(2);
                valid[0] = (best >= MODE_W'(4));
                valid[1] = (best <= MODE_W'(32));
              end else begin
                slot_pair_r[slot][0] <= best - MODE_W'(1);
                slot_pair_r[slot][1] <= best + MODE_W'(1);
                valid[0] = (best >= MODE_W'(3));
                valid[1] = (best <= MODE_W'(33));
              end
            end else begin
              for (int entry = 0; entry < PRESEL_LIST; entry++) begin
                valid[entry] = 1'b1;
                for (int earlier = 0; earlier < entry; earlier++) begin
                  if (slot_list[slot][earlier] == slot_list[slot][entry]) begin
                    valid[entry] = 1'b0;
                  end
                end
              end
            end
            slot_list_valid_r[slot] <= valid;
          end
        end
      end
    end
  end

  // Route the source beats: reference beats to the loader, blocks to the SATD
  gve_fifo #(
      .WIDTH(1),
      .DEPTH(ROUTE_DEPTH)
  ) u_route (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(route_push),
      .o_push_ready(route_push_ready),
      .i_push_data (route_is_ref),
      .o_pop_valid (route_valid),
      .i_pop_ready (i_src_valid && o_src_ready && i_src.last),
      .o_pop_data  (route_head_ref),
      .o_count     (route_count)
  );

  assign src_to_satd_valid = i_src_valid && route_valid && !route_head_ref;
  assign o_src_ready = route_valid && (route_head_ref || src_to_satd_ready);

  // Prediction pipe
  gve_intra_presel_pred u_pred (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_issue       (issue_go),
      .i_beat        (issue_beat_r),
      .o_credit      (issue_credit),
      .o_slot_busy   (pred_slot_busy),
      .i_left0       (left0),
      .i_top0        (top0),
      .i_corner0     (corner0),
      .i_filt_left0  (filt_left0),
      .i_filt_top0   (filt_top0),
      .i_filt_corner0(filt_corner0),
      .i_dc0         (dc0),
      .i_left1       (left1),
      .i_top1        (top1),
      .i_corner1     (corner1),
      .i_filt_left1  (filt_left1),
      .i_filt_top1   (filt_top1),
      .i_filt_corner1(filt_corner1),
      .i_dc1         (dc1),
      .o_pred_valid  (pred_valid),
      .o_pred_beat   (pred_beat),
      .o_pred        (pred_samples),
      .i_pred_ready  (pred_ready)
  );

  // SATD and cost
  gve_intra_presel_satd u_satd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_lambda      (lambda_r),
      .i_pred_valid  (pred_valid),
      .i_pred_beat   (pred_beat),
      .i_pred        (pred_samples),
      .o_pred_ready  (pred_ready),
      .i_src_valid   (src_to_satd_valid),
      .i_src         (i_src.samples),
      .o_src_ready   (src_to_satd_ready),
      .o_result_valid(result_valid),
      .o_result      (result)
  );

  assign o_result_valid = result_valid;
  assign o_result = result;
  assign unused_fields = ^{i_src.tag, i_ref.last, route_count};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_src_req_valid && !i_src_req_ready && !i_flush |=> o_src_req_valid && $stable(
      o_src_req
  ))
  else $error("gve_intra_presel: source request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ref_req_valid && !i_ref_req_ready && !i_flush |=> o_ref_req_valid && $stable(
      o_ref_req
  ))
  else $error("gve_intra_presel: reference request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_presel_valid && !i_presel_ready && !i_flush |=> o_presel_valid && $stable(
      o_presel
  ))
  else $error("gve_intra_presel: result withdrawn while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_src_valid && o_src_ready && route_head_ref |-> i_src.last)
  else $error("gve_intra_presel: reference beat is not a single-beat block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_valid |-> slot_pending_r[result.slot] != '0)
  else $error("gve_intra_presel: result without an issued mode");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_src_valid |-> route_valid)
  else $error("gve_intra_presel: source beat without a request");
`endif

endmodule
