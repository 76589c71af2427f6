// Pre-selection reference loader

module gve_intra_presel_load
  import gve_pkg::*;
  import gve_nbr_pkg::*;
  import gve_intra_pkg::*;
  import gve_intra_presel_pkg::*;
  import gve_fetch_pkg::src_pre_req_t;
  import gve_fetch_pkg::FORM_COLUMN;
  import gve_fetch_pkg::FORM_ROW;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_flush,
    input  logic                              i_ctu_take,
    input  ctu_tag_t                          i_ctu,
    input  logic         [     PIC_DIM_W-1:0] i_width,
    input  logic         [     PIC_DIM_W-1:0] i_height,
    input  logic                              i_left_ok,
    input  logic         [PRESEL_CU_COPY-1:0] i_present,
    input  logic         [               1:0] i_line_busy,
    output logic                              o_done,
    output logic                              o_fetch_req,
    output src_pre_req_t                      o_fetch,
    input  logic                              i_fetch_fire,
    input  logic                              i_beat,
    input  pix_row_t                          i_samples,
    output logic                              o_ref_req_valid,
    output ref_req_t                          o_ref_req,
    input  logic                              i_ref_req_ready,
    input  logic                              i_ref_valid,
    input  ref_beat_t                         i_ref,
    output logic                              o_ref_ready,
    output logic         [               1:0] o_line_start,
    output logic         [               1:0] o_line_dc,
    output presel_cu_t                        o_cu,
    output pix_t         [      SIDE_MAX-1:0] o_left0,
    output pix_t         [      SIDE_MAX-1:0] o_top0,
    output pix_t                              o_corner0,
    output pix_t                              o_dc0,
    output pix_t         [              15:0] o_left1,
    output pix_t         [              15:0] o_top1,
    output pix_t                              o_corner1,
    output pix_t                              o_dc1
);

  localparam int unsigned REQ_COUNT_W = 3;

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_PICK,
    LOAD_FETCH,
    LOAD_SUBSTITUTE,
    LOAD_DC,
    LOAD_COPY
  } load_state_e;

  // Saved column and corner of the previous CTU
  pix_t [CTU_SIZE-1:0] saved_column_r;
  pix_t saved_corner_r;
  pix_t next_corner_r;

  // Loader
  load_state_e load_state_r;
  presel_cu_t load_small_r;
  presel_cu_t load_large_r;
  presel_cu_t load_cu_r;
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
  logic load_beat;
  logic nbr_beat;
  logic small_left;
  logic large_due;
  logic pick_large;
  logic pick_small;
  presel_cu_t pick_cu;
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
  logic [1:0] line_dc;
  ref_side_e write_side;
  logic [2:0] write_chunk;
  pix_row_t write_samples;
  logic write_avail_valid;
  logic write_avail;
  logic corner_set;
  pix_t corner_value;
  logic unused_last;

  // Hand the CTU back once every CU and the right column are loaded
  assign o_done = (load_state_r == LOAD_IDLE) && (load_large_r == presel_cu_t'(PRESEL_CU_COPY + 1));
  assign o_line_start = line_start;
  assign o_line_dc = line_dc;
  assign o_cu = (load_state_r == LOAD_PICK) ? pick_cu : load_cu_r;
  assign load_beat = i_beat;

  // Choose the next CU. The 8x8 CUs go in z-order into either free line. A
  // larger CU becomes due once the 8x8 CUs of the quadrant after its own are
  // under way, takes line 0 as soon as it is free, and meanwhile leaves line 1
  // to the next 8x8 CUs. Its line load and its first modes then overlap 8x8
  // work. The copy of the right column follows the 32x32 CU.
  always_comb begin
    small_left = (load_small_r < presel_cu_t'(PRESEL_CU_16));
    case (load_large_r)
      presel_cu_t'(PRESEL_CU_16):     large_due = (load_small_r >= presel_cu_t'(8));
      presel_cu_t'(PRESEL_CU_16 + 1): large_due = (load_small_r >= presel_cu_t'(12));
      presel_cu_t'(PRESEL_CU_16 + 2): large_due = (load_small_r >= presel_cu_t'(14));
      default:                        large_due = !small_left;
    endcase
    pick_large = large_due && ((load_large_r >= presel_cu_t'(PRESEL_CU_COPY))
        || !i_present[load_large_r] || !i_line_busy[0]);
    pick_small = !pick_large && small_left;
    pick_cu = pick_large ? load_large_r : load_small_r;
  end

  // Pick the line and the reference requests of the chosen CU
  always_comb begin
    presel_cu_t cu;
    logic [1:0] bx;
    logic [1:0] by;
    logic [2:0] log2_size;
    int unsigned chunks;
    logic [PIC_DIM_W-1:0] x0;
    logic [PIC_DIM_W-1:0] y0;

    cu = pick_cu;
    bx = cu_bx(cu);
    by = cu_by(cu);
    log2_size = 3'd3 + 3'(cu_size(cu));
    chunks = 1 << (log2_size - 3'd2);
    x0 = {i_ctu.x, bx, 3'd0};
    y0 = {i_ctu.y, by, 3'd0};

    pick_skip = (pick_large || pick_small) && (cu < presel_cu_t'(PRESEL_CU_COPY)) && !i_present[cu];
    pick_ok = pick_large || (pick_small && (large_due ? !i_line_busy[1] : (i_line_busy != 2'b11)));
    pick_slot = !pick_large && (large_due || i_line_busy[0]);
    pick_log2 = log2_size;

    // Availability of each 8-sample chunk of the line
    pick_left_avail = '0;
    pick_top_avail = '0;
    for (int chunk = 0; chunk < 8; chunk++) begin
      logic [2:0] row_block;
      logic [2:0] column_block;
      row_block = 3'(by) + 3'(chunk);
      column_block = 3'(bx) + 3'(chunk);
      if (chunk < chunks && row_block < 3'd4 && y0 + PIC_DIM_W'(chunk) * 8 < i_height) begin
        pick_left_avail[chunk] = (bx == '0) ?
            i_left_ok : (zorder(bx - 1'b1, row_block[1:0]) < zorder(bx, by));
      end
      if (chunk < chunks && column_block < 3'd4 && by != '0
          && x0 + PIC_DIM_W'(chunk) * 8 < i_width) begin
        pick_top_avail[chunk] = zorder(column_block[1:0], by - 1'b1) < zorder(bx, by);
      end
    end
    pick_corner_avail = (bx == '0) ? i_left_ok : 1'b1;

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
    o_fetch = '0;
    o_fetch.key.job = i_ctu.job;
    o_fetch.key.addr = i_ctu.addr;
    if (load_state_r == LOAD_COPY) begin
      o_fetch.form   = FORM_COLUMN;
      o_fetch.strip  = {load_sent_r[1:0], 1'b0};
      o_fetch.column = 2'd3;
    end else if (load_sent_r < load_left_reqs_r) begin
      o_fetch.form   = FORM_COLUMN;
      o_fetch.strip  = {load_by_r + load_sent_r[1:0], 1'b0};
      o_fetch.column = load_bx_r - 1'b1;
    end else begin
      o_fetch.form   = FORM_ROW;
      o_fetch.strip  = {load_by_r, 1'b0} - 1'b1;
      o_fetch.column = load_row_first_r + 2'(load_sent_r - load_left_reqs_r);
    end
  end

  assign o_fetch_req = ((load_state_r == LOAD_FETCH)
      && (load_sent_r < load_left_reqs_r + load_row_reqs_r))
      || ((load_state_r == LOAD_COPY) && (load_sent_r < REQ_COUNT_W'(4)));

  // Neighbour store request for CUs on the top row of the CTU
  assign o_ref_req_valid = (load_state_r == LOAD_FETCH) && load_nbr_r && !load_nbr_sent_r;
  always_comb begin
    o_ref_req = '0;
    o_ref_req.ctu = i_ctu;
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
      load_small_r <= '0;
      load_large_r <= '0;
      load_sent_r <= '0;
      load_received_r <= '0;
      load_nbr_sent_r <= 1'b0;
    end else begin
      if (i_fetch_fire) begin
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
          if (i_ctu_take) begin
            load_small_r <= '0;
            load_large_r <= presel_cu_t'(PRESEL_CU_16);
            load_state_r <= LOAD_PICK;
          end
        end
        LOAD_PICK: begin
          if (pick_skip || (pick_ok && pick_cu != presel_cu_t'(PRESEL_CU_COPY))) begin
            if (pick_large) begin
              load_large_r <= load_large_r + 1'b1;
            end else begin
              load_small_r <= load_small_r + 1'b1;
            end
          end
          if (pick_skip) begin
            load_state_r <= LOAD_PICK;
          end else if (pick_large && pick_cu == presel_cu_t'(PRESEL_CU_COPY)) begin
            load_state_r <= LOAD_COPY;
            load_sent_r <= '0;
            load_received_r <= '0;
          end else if (pick_ok) begin
            load_state_r <= LOAD_FETCH;
            load_cu_r <= pick_cu;
            load_slot_r <= pick_slot;
            load_bx_r <= cu_bx(pick_cu);
            load_by_r <= cu_by(pick_cu);
            load_size_r <= cu_size(pick_cu);
            load_sent_r <= '0;
            load_received_r <= '0;
            load_nbr_r <= (cu_by(pick_cu) == '0);
            load_nbr_sent_r <= 1'b0;
            load_nbr_beats_r <= 4'd1 + (4'd2 << cu_size(pick_cu));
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
          load_state_r <= LOAD_DC;
        end
        LOAD_DC: begin
          load_state_r <= LOAD_PICK;
        end
        default: begin
          if (load_received_r == REQ_COUNT_W'(4)) begin
            load_state_r <= LOAD_IDLE;
            load_large_r <= load_large_r + 1'b1;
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
        && pick_cu != presel_cu_t'(PRESEL_CU_COPY)) begin
      line_start[pick_slot] = 1'b1;
      if (cu_bx(pick_cu) == '0 && cu_by(pick_cu) != '0) begin
        corner_set   = 1'b1;
        corner_value = saved_column_r[{cu_by(pick_cu), 3'd0}-1'b1];
      end
    end
  end

  // Write the returning beats into the line
  always_comb begin
    logic [REQ_COUNT_W-1:0] row_index;
    logic [1:0] word_column;

    line_write = '0;
    write_side = SEL_LEFT;
    write_chunk = '0;
    write_samples = i_samples;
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
        write_samples[0] = i_samples[LANES-1];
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
    line_dc = '0;
    line_substitute[load_slot_r] = (load_state_r == LOAD_SUBSTITUTE);
    line_dc[load_slot_r] = (load_state_r == LOAD_DC);
  end

  // Keep the corner for the next CTU and copy the right column at the end
  always_ff @(posedge i_clk) begin
    if (nbr_beat && load_cu_r == presel_cu_t'(5) && load_nbr_beats_r == (4'd2 << load_size_r)) begin
      next_corner_r <= i_ref.samples[LANES-1];
    end
    if (load_beat && load_state_r == LOAD_COPY) begin
      for (int lane = 0; lane < LANES; lane++) begin
        saved_column_r[{load_received_r[1:0], 3'(lane)}] <= i_samples[lane];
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
      .i_rst_n            (i_rst_n),
      .i_start            (line_start[0]),
      .i_log2_size        (pick_log2),
      .i_left_avail       (pick_left_avail),
      .i_top_avail        (pick_top_avail),
      .i_corner_avail     (pick_corner_avail),
      .i_left_saved       (cu_bx(pick_cu) == '0),
      .i_saved_column     (saved_column_r),
      .i_saved_block      (cu_by(pick_cu)),
      .i_corner_set       (corner_set),
      .i_corner_value     (corner_value),
      .i_write_valid      (line_write[0]),
      .i_write_side       (write_side),
      .i_write_chunk      (write_chunk),
      .i_write_samples    (write_samples),
      .i_write_avail_valid(write_avail_valid),
      .i_write_avail      (write_avail),
      .i_substitute       (line_substitute[0]),
      .i_take_dc          (line_dc[0]),
      .o_left             (o_left0),
      .o_top              (o_top0),
      .o_corner           (o_corner0),
      .o_dc               (o_dc0)
  );

  gve_intra_presel_line #(
      .SIDE(16)
  ) u_line1 (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (line_start[1]),
      .i_log2_size        (pick_log2),
      .i_left_avail       (pick_left_avail[1:0]),
      .i_top_avail        (pick_top_avail[1:0]),
      .i_corner_avail     (pick_corner_avail),
      .i_left_saved       (cu_bx(pick_cu) == '0),
      .i_saved_column     (saved_column_r),
      .i_saved_block      (cu_by(pick_cu)),
      .i_corner_set       (corner_set),
      .i_corner_value     (corner_value),
      .i_write_valid      (line_write[1]),
      .i_write_side       (write_side),
      .i_write_chunk      (write_chunk),
      .i_write_samples    (write_samples),
      .i_write_avail_valid(write_avail_valid),
      .i_write_avail      (write_avail),
      .i_substitute       (line_substitute[1]),
      .i_take_dc          (line_dc[1]),
      .o_left             (o_left1),
      .o_top              (o_top1),
      .o_corner           (o_corner1),
      .o_dc               (o_dc1)
  );

  assign unused_last = i_ref.last;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ref_req_valid && !i_ref_req_ready && !i_flush |=> o_ref_req_valid && $stable(
      o_ref_req
  ))
  else $error("gve_intra_presel_load: reference request changed while stalled");
`endif

endmodule
