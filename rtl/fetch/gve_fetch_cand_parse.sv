// Candidate stream parser

module gve_fetch_cand_parse
  import gve_pkg::*;
  import gve_job_pkg::*;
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
    input  job_desc_t          i_job_table   [8],
    input  logic        [ 7:0] i_job_valid,
    input  logic               i_start_fire,
    input  job_idx_t           i_start_job,
    input  logic               i_table_free,
    input  logic               i_table_idx,
    input  logic               i_late_release,
    input  job_idx_t           i_late_job,
    output logic               o_packet_start,
    output ctu_key_t           o_packet_key,
    input  logic               i_winner_valid,
    input  logic               i_winner_inter,
    input  logic               i_winner_cand,
    output logic               o_cu_valid,
    output cu_cand_t           o_cu,
    input  logic               i_cu_ready,
    output logic               o_beat_valid,
    output cand_beat_t         o_beat,
    input  logic               i_beat_ready,
    output logic               o_err_valid,
    output job_idx_t           o_err_job,
    output cand_cause_e        o_err_cause
);

  localparam int BEAT_DEPTH = 4;
  localparam int CU_DEPTH = 2;
  localparam int PJOB_DEPTH = 8;
  localparam int CELL_W = 8;
  localparam int LATE_W = CTU_COUNT_WIDTH + JOB_IDX_W;

  typedef enum logic [1:0] {
    MODE_LOOK,
    MODE_PACKET,
    MODE_HOLD,
    MODE_ERROR
  } mode_e;

  typedef enum logic [2:0] {
    DECIDE_NONE,
    DECIDE_DROP,
    DECIDE_DISCARD,
    DECIDE_START,
    DECIDE_BAD
  } decide_e;

  typedef enum logic [1:0] {
    PART_HEADER,
    PART_LUMA,
    PART_CHROMA
  } part_e;

  typedef enum logic [2:0] {
    HEAD_EMPTY,
    HEAD_LOAD,
    HEAD_DIVIDE,
    HEAD_FINISH,
    HEAD_READY
  } head_state_e;

  mode_e mode_r;
  mode_e mode_nxt;
  logic ready_r;
  logic ready_nxt;
  logic active_r;
  logic fire;
  decide_e decide;
  decide_e decide_r;

  // Jobs that expect packets
  logic [7:0] started_r;
  logic [7:0] tag_match;
  job_idx_t match_job;
  logic pjob_push;
  logic pjob_valid;
  job_idx_t pjob;
  logic pjob_pop;
  logic [3:0] pjob_count;
  logic pjob_ready;
  head_state_e head_state_r;
  logic head_valid;
  job_idx_t head_job_r;
  logic [2:0] head_step_r;
  logic [CTU_ADDR_W-1:0] head_addr_r;
  logic [11:0] head_left_r;
  logic [CTU_ADDR_W-1:0] head_rem_r;
  logic [CTU_COORD_W-1:0] head_y_r;
  logic [CTU_COORD_W-1:0] head_wc_r;
  logic [CELL_W-1:0] head_width8_r;
  logic [CELL_W-1:0] head_height8_r;
  logic [CELL_W-1:0] head_wrem8_r;
  logic [CELL_W-1:0] head_hrem8_r;
  logic [CTU_ADDR_W:0] head_trial;
  job_desc_t head_desc;
  logic head_advance;
  logic head_drop;

  // CTUs of P jobs released before their packet started
  logic [LATE_W-1:0] late_count_r;
  logic [LATE_W-1:0] late_count_nxt;
  logic late_now;
  logic head_late;

  // Packet state
  job_idx_t packet_job_r;
  logic [CTU_ADDR_W-1:0] packet_addr_r;
  logic packet_table_r;
  logic packet_drop_r;
  logic [RECORDS-1:0] record_mask_r;
  logic [RECORDS-1:0] record_mask;
  record_pos_t position_table[RECORDS];
  logic [2:0] ctu_w8;
  logic [2:0] ctu_h8;
  record_idx_t record_r;
  record_idx_t record_nxt;
  logic [RECORDS-1:0] later_records;
  logic record_more;
  part_e part_r;
  logic cand_r;
  logic [6:0] index_r;
  logic [1:0] count_r;
  cu_size_e size_r;
  logic [6:0] luma_last;
  logic [6:0] chroma_last;
  logic record_end;
  logic packet_end;
  logic hold_next;
  logic store_beat;

  // Checks
  record_pos_t expected;
  logic [1:0] header_count;
  logic mv_bad;
  cand_cause_e cause;
  logic beat_push;
  cand_beat_t push_beat;
  logic beat_ready;
  logic [2:0] beat_count;
  logic beat_space;
  logic cu_push;
  cu_cand_t cu_in;
  mv_t [CAND_MAX-1:0] header_mv;
  mv_t [CAND_MAX-1:0] mv_r;
  logic [1:0] cu_count;
  logic cu_space;
  logic cu_ready;
  logic err_now;
  logic err_valid_r;
  job_idx_t err_job_r;
  cand_cause_e err_cause_r;
  logic unused_bits;

  // Hold off the stream in reset and during an abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // Gate the registered ready with the stop of gve_regs, itself a register
  // TREADY must be low from the first cycle in which STATUS.ABORTING is 1, so
  // this one gate between two registers stays in front of the port.
  assign o_cand_tready = ready_r && !i_stop;
  assign fire = i_cand_tvalid && o_cand_tready;

  // Remember which jobs have started
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= '0;
    end else if (i_flush) begin
      started_r <= '0;
    end else begin
      started_r <= started_r & i_job_valid;
      if (i_start_fire) begin
        started_r[i_start_job] <= 1'b1;
      end
    end
  end

  // Queue started P jobs in start order
  assign pjob_push = i_start_fire && (i_job_table[i_start_job].frame_type == FRAME_P);

  gve_fifo #(
      .WIDTH(JOB_IDX_W),
      .DEPTH(PJOB_DEPTH)
  ) u_pjobs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(pjob_push),
      .o_push_ready(pjob_ready),
      .i_push_data (i_start_job),
      .o_pop_valid (pjob_valid),
      .i_pop_ready (pjob_pop),
      .o_pop_data  (pjob),
      .o_count     (pjob_count)
  );

  // Locate the first CTU of the oldest P job by shift-subtract division
  assign pjob_pop   = pjob_valid && (head_state_r == HEAD_EMPTY);
  assign head_valid = (head_state_r == HEAD_READY);
  assign head_desc  = i_job_table[head_job_r];
  assign head_trial = (CTU_ADDR_W + 1)'(head_wc_r) << head_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_state_r <= HEAD_EMPTY;
    end else if (i_flush) begin
      head_state_r <= HEAD_EMPTY;
    end else begin
      case (head_state_r)
        HEAD_EMPTY: if (pjob_pop) head_state_r <= HEAD_LOAD;
        HEAD_LOAD: head_state_r <= HEAD_DIVIDE;
        HEAD_DIVIDE: if (head_step_r == '0) head_state_r <= HEAD_FINISH;
        HEAD_FINISH: head_state_r <= HEAD_READY;
        HEAD_READY:
        if (head_drop || (head_advance && head_left_r == 12'd1)) head_state_r <= HEAD_EMPTY;
        default: head_state_r <= HEAD_EMPTY;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (head_state_r)
      HEAD_EMPTY: begin
        head_job_r <= pjob;
      end
      HEAD_LOAD: begin
        head_addr_r <= head_desc.first_ctu;
        head_left_r <= head_desc.ctu_count;
        head_rem_r <= head_desc.first_ctu;
        head_y_r <= '0;
        head_wc_r <= CTU_COORD_W'((head_desc.width + 11'd31) >> 5);
        head_width8_r <= head_desc.width[10:3];
        head_height8_r <= head_desc.height[10:3];
        head_step_r <= 3'd5;
      end
      HEAD_DIVIDE: begin
        if ({1'b0, head_rem_r} >= head_trial) begin
          head_rem_r <= head_rem_r - CTU_ADDR_W'(head_trial);
          head_y_r[head_step_r] <= 1'b1;
        end
        head_step_r <= head_step_r - 1'b1;
      end
      HEAD_FINISH: begin
        head_wrem8_r <= head_width8_r - {head_rem_r[5:0], 2'b00};
        head_hrem8_r <= head_height8_r - {head_y_r, 2'b00};
      end
      default: begin
        if (head_advance) begin
          head_addr_r <= head_addr_r + 1'b1;
          head_left_r <= head_left_r - 1'b1;
          if (head_wrem8_r <= 8'd4) begin
            head_wrem8_r <= head_width8_r;
            head_hrem8_r <= head_hrem8_r - 8'd4;
          end else begin
            head_wrem8_r <= head_wrem8_r - 8'd4;
          end
        end
      end
    endcase
  end

  // Count CTUs of P jobs whose source slot is released before their packet
  // starts. Releases and packets both follow fetch order, so while the count
  // is not zero the packet at the head belongs to a released CTU. Such a
  // packet is checked but takes no table and offers no entries, because
  // nothing will read its data.
  assign late_now  = i_late_release && (i_job_table[i_late_job].frame_type == FRAME_P);
  assign head_late = (late_count_r != '0) || late_now;

  // Drop the head when its job has ended, which a decision that takes no
  // entries allows before the job's packets arrive. Every CTU left at the
  // head was released, so the count loses them too.
  assign head_drop = (head_state_r == HEAD_READY) && !started_r[head_job_r] && !head_advance;

  always_comb begin
    late_count_nxt = late_count_r + LATE_W'(late_now);
    if (head_advance && head_late) begin
      late_count_nxt = late_count_nxt - 1'b1;
    end
    if (head_drop) begin
      late_count_nxt = late_count_nxt - LATE_W'(head_left_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_count_r <= '0;
    end else if (i_flush) begin
      late_count_r <= '0;
    end else begin
      late_count_r <= late_count_nxt;
    end
  end

  // Match a first beat against the allocated jobs
  always_comb begin
    match_job = '0;
    for (int entry = 0; entry < 8; entry++) begin
      tag_match[entry] = i_job_valid[entry] &&
          (i_job_table[entry].tag == i_cand_tdata[CAND_TAG_LSB+:TAG_WIDTH]);
      if (tag_match[entry]) begin
        match_job = job_idx_t'(entry);
      end
    end
  end

  always_comb begin
    decide = DECIDE_NONE;
    if (!i_cand_tuser) begin
      decide = DECIDE_DROP;
    end else if (tag_match == '0 || i_job_table[match_job].frame_type != FRAME_P) begin
      decide = DECIDE_DISCARD;
    end else if (!started_r[match_job]) begin
      decide = DECIDE_NONE;
    end else if (!head_valid && (head_state_r != HEAD_EMPTY || pjob_valid)) begin
      decide = DECIDE_NONE;
    end else if (!head_valid || head_job_r != match_job
        || i_cand_tdata[CAND_CTU_ADDR_LSB+:CTU_FIELD_WIDTH] != CTU_FIELD_WIDTH'(head_addr_r)) begin
      decide = DECIDE_BAD;
    end else if (i_table_free && beat_count == '0) begin
      decide = DECIDE_START;
    end
  end

  // Records inside the picture for the CTU at the head
  assign ctu_w8 = (head_wrem8_r >= 8'd4) ? 3'd4 : head_wrem8_r[2:0];
  assign ctu_h8 = (head_hrem8_r >= 8'd4) ? 3'd4 : head_hrem8_r[2:0];

  for (genvar record = 0; record < RECORDS; record++) begin : g_record
    localparam record_pos_t POSITION = record_position(record);
    localparam int EXTENT = 1 << POSITION.size;
    assign record_mask[record] = (3'(POSITION.x) + 3'(EXTENT) <= ctu_w8)
        && (3'(POSITION.y) + 3'(EXTENT) <= ctu_h8);
    assign position_table[record] = POSITION;
  end

  // Walk the records of the packet
  assign header_count = i_cand_tdata[CAND_COUNT_LSB+:2];
  assign luma_last = (size_r == CU_8) ? 7'd7 : (size_r == CU_16) ? 7'd31 : 7'd127;
  assign chroma_last = (size_r == CU_8) ? 7'd3 : (size_r == CU_16) ? 7'd15 : 7'd63;
  assign later_records = record_mask_r & ~((RECORDS'(2) << record_r) - RECORDS'(1));
  assign record_more = (later_records != '0);

  always_comb begin
    record_nxt = record_r;
    for (int record = RECORDS - 1; record >= 0; record--) begin
      if (later_records[record]) begin
        record_nxt = record_idx_t'(record);
      end
    end
  end

  always_comb begin
    record_end = 1'b0;
    case (part_r)
      PART_HEADER: record_end = (header_count == 2'd0);
      PART_LUMA:   record_end = 1'b0;
      default:     record_end = (index_r == chroma_last) && (cand_r == count_r[1]);
    endcase
  end

  assign packet_end = record_end && !record_more;

  // The first 32x32 chroma beat waits until decision names the luma winner
  assign hold_next = (part_r == PART_LUMA) && (size_r == CU_32) && (index_r == luma_last)
      && (cand_r == count_r[1]) && !packet_drop_r;
  assign store_beat = (part_r == PART_LUMA) || ((part_r == PART_CHROMA) && ((size_r != CU_32)
      || (i_winner_inter && i_winner_cand == cand_r)));

  // Keep the lowest cause that a beat shows
  assign expected = position_table[record_r];

  // A component is in range when its top bits only extend the sign of an
  // 8-bit value
  always_comb begin
    mv_bad = 1'b0;
    for (int field = 0; field < 2 * CAND_MAX; field++) begin
      logic [CAND_MV_WIDTH-MV_W:0] sign_bits;
      sign_bits = i_cand_tdata[CAND_MV0_X_LSB+field*CAND_MV_WIDTH+MV_W-1+:CAND_MV_WIDTH-MV_W+1];
      if (header_count > 2'(field / 2) && sign_bits != '0 && sign_bits != '1) begin
        mv_bad = 1'b1;
      end
    end
  end

  always_comb begin
    cause = CAUSE_NONE;
    if (i_cand_tlast && !packet_end) begin
      cause = CAUSE_TLAST_EARLY;
    end
    if (!i_cand_tlast && packet_end) begin
      cause = CAUSE_TLAST_LATE;
    end
    if (part_r == PART_HEADER) begin
      if (mv_bad) begin
        cause = CAUSE_MV;
      end
      if (header_count == 2'd3) begin
        cause = CAUSE_COUNT;
      end
      if (i_cand_tdata[CAND_X_LSB+:2] != expected.x || i_cand_tdata[CAND_Y_LSB+:2] != expected.y
          || i_cand_tdata[CAND_SIZE_LSB+:2] != expected.size) begin
        cause = CAUSE_ORDER;
      end
    end
    if (i_cand_tuser) begin
      cause = CAUSE_TUSER;
    end
  end

  // Step the parser on each accepted beat
  assign head_advance = fire && (mode_r == MODE_LOOK) && (decide_r == DECIDE_START);
  assign beat_push = fire && (mode_r == MODE_PACKET) && (cause == CAUSE_NONE) && store_beat
      && !packet_drop_r;
  assign beat_space = (beat_count + 3'(beat_push)) < 3'(BEAT_DEPTH) && cu_space;

  always_comb begin
    mode_nxt  = mode_r;
    ready_nxt = 1'b0;
    case (mode_r)
      MODE_LOOK: begin
        if (fire) begin
          if (decide_r == DECIDE_BAD || (decide_r == DECIDE_START && i_cand_tlast)) begin
            mode_nxt = MODE_ERROR;
          end else if (decide_r == DECIDE_START) begin
            mode_nxt  = MODE_PACKET;
            ready_nxt = beat_space;
          end
        end else if (!ready_r && i_cand_tvalid && active_r && !i_stop) begin
          ready_nxt = (decide != DECIDE_NONE);
        end else begin
          ready_nxt = ready_r;
        end
      end
      MODE_PACKET: begin
        ready_nxt = beat_space;
        if (fire) begin
          if (cause != CAUSE_NONE) begin
            mode_nxt  = MODE_ERROR;
            ready_nxt = 1'b0;
          end else if (packet_end) begin
            mode_nxt  = MODE_LOOK;
            ready_nxt = 1'b0;
          end else if (hold_next) begin
            mode_nxt  = MODE_HOLD;
            ready_nxt = 1'b0;
          end
        end
      end
      MODE_HOLD: begin
        if (i_winner_valid) begin
          mode_nxt  = MODE_PACKET;
          ready_nxt = beat_space;
        end
      end
      default: mode_nxt = MODE_ERROR;
    endcase
    if (i_flush) begin
      mode_nxt  = MODE_LOOK;
      ready_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r   <= MODE_LOOK;
      ready_r  <= 1'b0;
      decide_r <= DECIDE_NONE;
    end else begin
      mode_r  <= mode_nxt;
      ready_r <= ready_nxt;
      if (mode_r == MODE_LOOK && !ready_r) begin
        decide_r <= decide;
      end
    end
  end

  // Track the position inside the packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_r <= '0;
      part_r   <= PART_HEADER;
      count_r  <= '0;
      cand_r   <= 1'b0;
      index_r  <= '0;
    end else if (head_advance) begin
      packet_job_r <= head_job_r;
      packet_addr_r <= head_addr_r;
      packet_table_r <= i_table_idx;
      packet_drop_r <= head_late;
      record_mask_r <= record_mask;
      record_r <= '0;
      part_r <= PART_HEADER;
      for (int record = RECORDS - 1; record >= 0; record--) begin
        if (record_mask[record]) begin
          record_r <= record_idx_t'(record);
        end
      end
    end else if (fire && mode_r == MODE_PACKET) begin
      case (part_r)
        PART_HEADER: begin
          count_r <= header_count;
          mv_r    <= header_mv;
          size_r  <= cu_size_e'(i_cand_tdata[CAND_SIZE_LSB+:2]);
          cand_r  <= 1'b0;
          index_r <= '0;
          if (header_count == 2'd0) begin
            record_r <= record_nxt;
          end else begin
            part_r <= PART_LUMA;
          end
        end
        PART_LUMA: begin
          index_r <= index_r + 1'b1;
          if (index_r == luma_last) begin
            index_r <= '0;
            if (cand_r == count_r[1]) begin
              cand_r <= 1'b0;
              part_r <= PART_CHROMA;
            end else begin
              cand_r <= 1'b1;
            end
          end
        end
        default: begin
          index_r <= index_r + 1'b1;
          if (index_r == chroma_last) begin
            index_r <= '0;
            if (cand_r == count_r[1]) begin
              part_r   <= PART_HEADER;
              record_r <= record_nxt;
            end else begin
              cand_r <= 1'b1;
            end
          end
        end
      endcase
    end
  end

  // Offer each record's candidates to decision once its luma is in
  // A record without candidates goes at its header. The 32x32 record thus
  // reaches decision before its chroma hold.
  always_comb begin
    for (int candidate = 0; candidate < CAND_MAX; candidate++) begin
      header_mv[candidate].x = i_cand_tdata[CAND_MV0_X_LSB+2*candidate*CAND_MV_WIDTH+:MV_W];
      header_mv[candidate].y = i_cand_tdata[CAND_MV0_Y_LSB+2*candidate*CAND_MV_WIDTH+:MV_W];
      if (header_count <= 2'(candidate)) begin
        header_mv[candidate] = '0;
      end
    end
  end

  assign cu_push = fire && (mode_r == MODE_PACKET) && (cause == CAUSE_NONE) && !packet_drop_r
      && (((part_r == PART_HEADER) && (header_count == 2'd0))
      || ((part_r == PART_LUMA) && (index_r == luma_last) && (cand_r == count_r[1])));
  assign cu_space = ({1'b0, cu_count} + 3'(cu_push)) < 3'(CU_DEPTH);

  always_comb begin
    cu_in.job = packet_job_r;
    cu_in.addr = packet_addr_r;
    cu_in.size = expected.size;
    cu_in.zidx = {expected.y[1], expected.x[1], expected.y[0], expected.x[0]};
    cu_in.count = (part_r == PART_HEADER) ? 2'd0 : count_r;
    cu_in.mv = (part_r == PART_HEADER) ? '0 : mv_r;
    cu_in.ctu_last = !record_more;
  end

  gve_fifo #(
      .WIDTH($bits(cu_cand_t)),
      .DEPTH(CU_DEPTH)
  ) u_cus (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(cu_push),
      .o_push_ready(cu_ready),
      .i_push_data (cu_in),
      .o_pop_valid (o_cu_valid),
      .i_pop_ready (i_cu_ready),
      .o_pop_data  (o_cu),
      .o_count     (cu_count)
  );

  assign o_packet_start = head_advance && !head_late;
  assign o_packet_key.job = head_job_r;
  assign o_packet_key.addr = head_addr_r;

  // Queue stored beats for the buffer
  assign push_beat.table_idx = packet_table_r;
  assign push_beat.record = record_r;
  assign push_beat.cand = cand_r;
  assign push_beat.chroma = (part_r == PART_CHROMA);
  assign push_beat.index = index_r;
  assign push_beat.section_last = (part_r == PART_CHROMA) ? (index_r == chroma_last) :
      (index_r == luma_last);
  assign push_beat.data = i_cand_tdata;

  gve_fifo #(
      .WIDTH($bits(cand_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(beat_push),
      .o_push_ready(beat_ready),
      .i_push_data (push_beat),
      .o_pop_valid (o_beat_valid),
      .i_pop_ready (i_beat_ready),
      .o_pop_data  (o_beat),
      .o_count     (beat_count)
  );

  // Report a malformed packet in the cycle after its failing beat
  // The parser refuses every beat after the failing one, so no beat is taken
  // before the abort stops the stream.
  assign err_now = fire && !i_flush && ((mode_r == MODE_LOOK && decide_r == DECIDE_BAD)
      || (mode_r == MODE_LOOK && decide_r == DECIDE_START && i_cand_tlast)
      || (mode_r == MODE_PACKET && cause != CAUSE_NONE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= err_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_now) begin
      if (mode_r == MODE_LOOK) begin
        err_job_r   <= match_job;
        err_cause_r <= (decide_r == DECIDE_BAD) ? CAUSE_CTU_ADDR : CAUSE_TLAST_EARLY;
      end else begin
        err_job_r   <= packet_job_r;
        err_cause_r <= cause;
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err_job = err_job_r;
  assign o_err_cause = err_cause_r;

  assign unused_bits = ^{pjob_count, beat_ready, cu_ready, i_cand_tdata[15:8], head_desc.src_y_base,
      head_desc.src_y_stride, head_desc.src_cb_base, head_desc.src_cb_stride, head_desc.src_cr_base,
      head_desc.src_cr_stride, head_desc.rec_y_base, head_desc.rec_y_stride, head_desc.rec_cb_base,
      head_desc.rec_cb_stride, head_desc.rec_cr_base, head_desc.rec_cr_stride, head_desc.frame_type,
      head_desc.qp, head_desc.tag, head_desc.frame_number};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pjob_push |-> pjob_ready)
  else $error("gve_fetch_cand_parse: started P jobs overflow their queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_push |-> beat_count < 3'(BEAT_DEPTH))
  else $error("gve_fetch_cand_parse: beat queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) cu_push |-> cu_count < 2'(CU_DEPTH))
  else $error("gve_fetch_cand_parse: candidate queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tag_match))
  else $error("gve_fetch_cand_parse: two allocated jobs share a tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_r |-> !o_cand_tready)
  else $error("gve_fetch_cand_parse: TREADY high in reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_valid_r |-> !fire)
  else $error("gve_fetch_cand_parse: beat taken after a malformed one");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_drop |-> late_count_r + LATE_W'(late_now) >= LATE_W'(head_left_r))
  else $error("gve_fetch_cand_parse: job ended with CTUs that were never released");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_now |-> late_count_r != '1)
  else $error("gve_fetch_cand_parse: count of released CTUs overflows");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_packet_start |-> i_table_free)
  else $error("gve_fetch_cand_parse: packet started without a free table");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r == MODE_PACKET && part_r == PART_LUMA |-> count_r != 2'd0)
  else $error("gve_fetch_cand_parse: samples of a record without candidates");
`endif

endmodule
