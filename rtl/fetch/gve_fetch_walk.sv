// Fetch CTU walker

module gve_fetch_walk
  import gve_pkg::*;
  import gve_job_pkg::job_desc_t;
  import gve_fetch_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  job_desc_t        i_job_table  [8],
    input  logic             i_start_valid,
    input  job_idx_t         i_start_job,
    output logic             o_start_ready,
    output logic             o_burst_valid,
    output burst_t           o_burst,
    output logic      [28:0] o_burst_addr,
    input  logic             i_burst_ready,
    input  logic             i_fill_done,
    input  logic             i_fill_slot,
    output logic             o_ctu_valid,
    output ctu_tag_t         o_ctu,
    input  logic             i_ctu_ready,
    input  logic             i_src_release,
    output logic      [ 1:0] o_slot_valid,
    output ctu_key_t         o_slot_key   [2],
    output ctu_tag_t         o_slot_tag   [2],
    output ctu_key_t         o_release_key
);

  localparam int ADDR_W = 29;
  localparam int STRIDE_W = 13;
  localparam int DIV_STEPS = 6;
  localparam int CELL_W = 8;

  typedef enum logic [1:0] {
    SETUP_IDLE,
    SETUP_LOAD,
    SETUP_DIVIDE,
    SETUP_DONE
  } setup_state_e;

  // Job setup
  logic active_r;
  setup_state_e setup_state_r;
  setup_state_e setup_state_nxt;
  job_idx_t setup_job_r;
  logic [2:0] setup_step_r;
  logic [2:0] setup_step_nxt;
  logic [CTU_ADDR_W-1:0] setup_rem_r;
  logic [CTU_ADDR_W-1:0] setup_rem_nxt;
  logic [CTU_COORD_W-1:0] setup_quot_r;
  logic [CTU_COORD_W-1:0] setup_quot_nxt;
  logic [CTU_COORD_W-1:0] setup_wc;
  logic [CELL_W-1:0] setup_width8;
  logic [CELL_W-1:0] setup_height8;
  logic [ADDR_W-1:0] setup_base_r[3];
  logic [ADDR_W-1:0] setup_base_nxt[3];
  logic [STRIDE_W-1:0] setup_stride[3];
  job_desc_t setup_desc;
  logic [CTU_ADDR_W:0] setup_trial;
  logic setup_take;
  logic walk_take;

  // Walk state
  logic walk_active_r;
  job_idx_t walk_job_r;
  logic [CTU_ADDR_W-1:0] walk_addr_r;
  logic [CTU_COORD_W-1:0] walk_x_r;
  logic [CTU_COORD_W-1:0] walk_y_r;
  logic [CTU_COORD_W-1:0] walk_wc_r;
  logic [11:0] walk_left_r;
  logic walk_first_r;
  logic [CELL_W-1:0] walk_width8_r;
  logic [CELL_W-1:0] walk_wrem8_r;
  logic [CELL_W-1:0] walk_hrem8_r;
  logic [ADDR_W-1:0] walk_rowbase_r[3];
  logic [CELL_W-1:0] walk_xoff_r;
  logic [STRIDE_W-1:0] walk_stride_r[3];
  logic ctu_start;
  logic row_end;

  // CTU read state
  logic ctu_busy_r;
  logic ctu_slot_r;
  job_idx_t ctu_job_r;
  plane_e plane_r;
  logic [4:0] row_r;
  logic part_r;
  logic [ADDR_W-1:0] row_addr_r;
  logic [ADDR_W-1:0] plane_start_r[3];
  logic [STRIDE_W-1:0] ctu_stride_r[3];
  logic [2:0] cols_y_r;
  logic [1:0] cols_c_r;
  logic [4:0] rows_y_m1_r;
  logic [2:0] beats;
  logic [2:0] to_boundary;
  logic split;
  logic [4:0] rows_m1;
  logic plane_last_row;
  logic burst_fire;
  logic burst_final;

  // Slots
  logic [1:0] slot_busy_r;
  logic [1:0] slot_full_r;
  logic [1:0] slot_shown_r;
  ctu_tag_t slot_tag_r[2];
  logic fill_ptr_r;
  logic show_ptr_r;
  logic release_ptr_r;
  logic ctu_valid_r;
  logic ctu_fire;
  logic unused_desc;

  // Take a job and locate its first CTU
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign o_start_ready = active_r && (setup_state_r == SETUP_IDLE);
  assign setup_take = i_start_valid && o_start_ready;
  assign walk_take = !walk_active_r && (setup_state_r == SETUP_DONE);
  // Read the job's fields from its queue entry, which stays put while the job is in flight
  assign setup_desc = i_job_table[setup_job_r];
  assign setup_wc = CTU_COORD_W'((setup_desc.width + 11'd31) >> 5);
  assign setup_width8 = setup_desc.width[10:3];
  assign setup_height8 = setup_desc.height[10:3];
  assign setup_stride[PLANE_Y] = setup_desc.src_y_stride;
  assign setup_stride[PLANE_CB] = setup_desc.src_cb_stride;
  assign setup_stride[PLANE_CR] = setup_desc.src_cr_stride;
  assign setup_trial = (CTU_ADDR_W + 1)'(setup_wc) << setup_step_r;

  always_comb begin
    setup_state_nxt = setup_state_r;
    setup_step_nxt  = setup_step_r;
    setup_rem_nxt   = setup_rem_r;
    setup_quot_nxt  = setup_quot_r;
    setup_base_nxt  = setup_base_r;

    case (setup_state_r)
      SETUP_IDLE: begin
        if (setup_take) begin
          setup_state_nxt = SETUP_LOAD;
        end
      end
      SETUP_LOAD: begin
        setup_state_nxt = SETUP_DIVIDE;
        setup_step_nxt = 3'(DIV_STEPS - 1);
        setup_rem_nxt = setup_desc.first_ctu;
        setup_quot_nxt = '0;
        setup_base_nxt[PLANE_Y] = setup_desc.src_y_base;
        setup_base_nxt[PLANE_CB] = setup_desc.src_cb_base;
        setup_base_nxt[PLANE_CR] = setup_desc.src_cr_base;
      end
      SETUP_DIVIDE: begin
        // Shift-subtract division of the first CTU address by the width in
        // CTUs, one quotient bit per cycle, adding the CTU row offsets as the
        // quotient bits appear
        if ({1'b0, setup_rem_r} >= setup_trial) begin
          setup_rem_nxt = setup_rem_r - CTU_ADDR_W'(setup_trial);
          setup_quot_nxt[setup_step_r] = 1'b1;
          setup_base_nxt[PLANE_Y] = setup_base_r[PLANE_Y] +
              (ADDR_W'(setup_stride[PLANE_Y]) << (5 + setup_step_r));
          setup_base_nxt[PLANE_CB] = setup_base_r[PLANE_CB] +
              (ADDR_W'(setup_stride[PLANE_CB]) << (4 + setup_step_r));
          setup_base_nxt[PLANE_CR] = setup_base_r[PLANE_CR] +
              (ADDR_W'(setup_stride[PLANE_CR]) << (4 + setup_step_r));
        end
        if (setup_step_r == '0) begin
          setup_state_nxt = SETUP_DONE;
        end else begin
          setup_step_nxt = setup_step_r - 1'b1;
        end
      end
      SETUP_DONE: begin
        if (walk_take) begin
          setup_state_nxt = SETUP_IDLE;
        end
      end
      default: setup_state_nxt = SETUP_IDLE;
    endcase

    if (i_flush) begin
      setup_state_nxt = SETUP_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_state_r <= SETUP_IDLE;
    end else begin
      setup_state_r <= setup_state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup_take) begin
      setup_job_r <= i_start_job;
    end
    setup_step_r <= setup_step_nxt;
    setup_rem_r  <= setup_rem_nxt;
    setup_quot_r <= setup_quot_nxt;
    setup_base_r <= setup_base_nxt;
  end

  // Walk the CTUs of the job in raster order
  assign ctu_start = walk_active_r && !ctu_busy_r && !slot_busy_r[fill_ptr_r];
  assign row_end   = (walk_x_r == walk_wc_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_active_r <= 1'b0;
    end else if (i_flush) begin
      walk_active_r <= 1'b0;
    end else if (walk_take) begin
      walk_active_r <= 1'b1;
    end else if (ctu_start && walk_left_r == 12'd1) begin
      walk_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_left_r <= '0;
      walk_x_r <= '0;
      walk_y_r <= '0;
    end else if (walk_take) begin
      walk_job_r <= setup_job_r;
      walk_addr_r <= setup_desc.first_ctu;
      walk_x_r <= CTU_COORD_W'(setup_rem_r);
      walk_y_r <= setup_quot_r;
      walk_wc_r <= setup_wc;
      walk_left_r <= setup_desc.ctu_count;
      walk_first_r <= 1'b1;
      walk_width8_r <= setup_width8;
      walk_wrem8_r <= setup_width8 - {setup_rem_r[5:0], 2'b00};
      walk_hrem8_r <= setup_height8 - {setup_quot_r, 2'b00};
      walk_rowbase_r <= setup_base_r;
      walk_xoff_r <= {setup_rem_r[5:0], 2'b00};
      walk_stride_r <= setup_stride;
    end else if (ctu_start) begin
      walk_addr_r  <= walk_addr_r + 1'b1;
      walk_left_r  <= walk_left_r - 1'b1;
      walk_first_r <= 1'b0;
      if (row_end) begin
        walk_x_r <= '0;
        walk_y_r <= walk_y_r + 1'b1;
        walk_wrem8_r <= walk_width8_r;
        walk_hrem8_r <= walk_hrem8_r - 8'd4;
        walk_xoff_r <= '0;
        walk_rowbase_r[PLANE_Y] <= walk_rowbase_r[PLANE_Y] +
            ADDR_W'({walk_stride_r[PLANE_Y], 5'b00000});
        walk_rowbase_r[PLANE_CB] <= walk_rowbase_r[PLANE_CB] +
            ADDR_W'({walk_stride_r[PLANE_CB], 4'b0000});
        walk_rowbase_r[PLANE_CR] <= walk_rowbase_r[PLANE_CR] +
            ADDR_W'({walk_stride_r[PLANE_CR], 4'b0000});
      end else begin
        walk_x_r <= walk_x_r + 1'b1;
        walk_wrem8_r <= walk_wrem8_r - 8'd4;
        walk_xoff_r <= walk_xoff_r + 8'd4;
      end
    end
  end

  // Burst of the current row segment
  // A segment is at most 4 words, so it crosses a 4 KB boundary only when it
  // starts in the last 4 words before one.
  assign beats = (plane_r == PLANE_Y) ? cols_y_r : {1'b0, cols_c_r};
  assign to_boundary = 3'd4 - {1'b0, row_addr_r[1:0]};
  assign split = (row_addr_r[8:2] == 7'h7F) && (beats > to_boundary);
  assign rows_m1 = (plane_r == PLANE_Y) ? rows_y_m1_r : {1'b0, rows_y_m1_r[4:1]};
  assign plane_last_row = (row_r == rows_m1);
  assign burst_final = (plane_r == PLANE_CR) && plane_last_row && (!split || part_r);

  always_comb begin
    o_burst.job = ctu_job_r;
    o_burst.slot = ctu_slot_r;
    o_burst.plane = plane_r;
    o_burst.row = row_r;
    o_burst.ctu_last = burst_final;
    if (split && !part_r) begin
      o_burst_addr = row_addr_r;
      o_burst.col  = 2'd0;
      o_burst.len  = 2'(to_boundary - 3'd1);
    end else if (split) begin
      o_burst_addr = {row_addr_r[28:9] + 1'b1, 9'd0};
      o_burst.col  = 2'(to_boundary);
      o_burst.len  = 2'(beats - to_boundary - 3'd1);
    end else begin
      o_burst_addr = row_addr_r;
      o_burst.col  = 2'd0;
      o_burst.len  = 2'(beats - 3'd1);
    end
  end

  assign o_burst_valid = ctu_busy_r;
  assign burst_fire = o_burst_valid && i_burst_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctu_busy_r <= 1'b0;
      fill_ptr_r <= 1'b0;
    end else if (i_flush) begin
      ctu_busy_r <= 1'b0;
      fill_ptr_r <= 1'b0;
    end else if (ctu_start) begin
      ctu_busy_r <= 1'b1;
    end else if (burst_fire && burst_final) begin
      ctu_busy_r <= 1'b0;
      fill_ptr_r <= !fill_ptr_r;
    end
  end

  // Step through rows and planes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plane_r <= PLANE_Y;
      row_r   <= '0;
      part_r  <= 1'b0;
    end else if (ctu_start) begin
      ctu_slot_r <= fill_ptr_r;
      ctu_job_r <= walk_job_r;
      plane_r <= PLANE_Y;
      row_r <= '0;
      part_r <= 1'b0;
      row_addr_r <= walk_rowbase_r[PLANE_Y] + ADDR_W'(walk_xoff_r);
      plane_start_r[PLANE_CB] <= walk_rowbase_r[PLANE_CB] + ADDR_W'(walk_xoff_r[7:1]);
      plane_start_r[PLANE_CR] <= walk_rowbase_r[PLANE_CR] + ADDR_W'(walk_xoff_r[7:1]);
      ctu_stride_r <= walk_stride_r;
      cols_y_r <= (walk_wrem8_r >= 8'd4) ? 3'd4 : walk_wrem8_r[2:0];
      cols_c_r <= (walk_wrem8_r >= 8'd3) ? 2'd2 : 2'd1;
      rows_y_m1_r <= (walk_hrem8_r >= 8'd4) ? 5'd31 : {walk_hrem8_r[1:0] - 2'd1, 3'b111};
    end else if (burst_fire) begin
      if (split && !part_r) begin
        part_r <= 1'b1;
      end else begin
        part_r <= 1'b0;
        if (plane_last_row) begin
          row_r <= '0;
          if (plane_r == PLANE_Y) begin
            plane_r <= PLANE_CB;
            row_addr_r <= plane_start_r[PLANE_CB];
          end else begin
            plane_r <= PLANE_CR;
            row_addr_r <= plane_start_r[PLANE_CR];
          end
        end else begin
          row_r <= row_r + 1'b1;
          row_addr_r <= row_addr_r + ADDR_W'(ctu_stride_r[plane_r]);
        end
      end
    end
  end

  // Track slots from allocation to release
  assign ctu_fire = ctu_valid_r && i_ctu_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
      slot_full_r <= '0;
      slot_shown_r <= '0;
      show_ptr_r <= 1'b0;
      release_ptr_r <= 1'b0;
      ctu_valid_r <= 1'b0;
    end else if (i_flush) begin
      slot_busy_r <= '0;
      slot_full_r <= '0;
      slot_shown_r <= '0;
      show_ptr_r <= 1'b0;
      release_ptr_r <= 1'b0;
      ctu_valid_r <= 1'b0;
    end else begin
      if (ctu_start) begin
        slot_busy_r[fill_ptr_r] <= 1'b1;
      end
      if (i_fill_done) begin
        slot_full_r[i_fill_slot] <= 1'b1;
      end
      if (ctu_fire) begin
        ctu_valid_r <= 1'b0;
        slot_shown_r[show_ptr_r] <= 1'b1;
        show_ptr_r <= !show_ptr_r;
      end else if (!ctu_valid_r && slot_full_r[show_ptr_r] && !slot_shown_r[show_ptr_r]) begin
        ctu_valid_r <= 1'b1;
      end
      if (i_src_release) begin
        slot_busy_r[release_ptr_r] <= 1'b0;
        slot_full_r[release_ptr_r] <= 1'b0;
        slot_shown_r[release_ptr_r] <= 1'b0;
        release_ptr_r <= !release_ptr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctu_start) begin
      slot_tag_r[fill_ptr_r].job <= walk_job_r;
      slot_tag_r[fill_ptr_r].addr <= walk_addr_r;
      slot_tag_r[fill_ptr_r].x <= walk_x_r;
      slot_tag_r[fill_ptr_r].y <= walk_y_r;
      slot_tag_r[fill_ptr_r].first <= walk_first_r;
      slot_tag_r[fill_ptr_r].last <= (walk_left_r == 12'd1);
    end
  end

  assign o_ctu_valid = ctu_valid_r;
  assign o_ctu = slot_tag_r[show_ptr_r];
  assign o_slot_valid = slot_full_r;
  assign unused_desc = ^{setup_desc.rec_y_base, setup_desc.rec_y_stride, setup_desc.rec_cb_base,
      setup_desc.rec_cb_stride, setup_desc.rec_cr_base, setup_desc.rec_cr_stride,
      setup_desc.frame_type, setup_desc.qp, setup_desc.tag, setup_desc.frame_number};
  assign o_release_key.job = slot_tag_r[release_ptr_r].job;
  assign o_release_key.addr = slot_tag_r[release_ptr_r].addr;

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_key
    assign o_slot_key[slot].job = slot_tag_r[slot].job;
    assign o_slot_key[slot].addr = slot_tag_r[slot].addr;
    assign o_slot_tag[slot] = slot_tag_r[slot];
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctu_valid && !i_ctu_ready && !i_flush |=> o_ctu_valid && $stable(
      o_ctu
  ))
  else $error("gve_fetch_walk: CTU changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid && !i_burst_ready && !i_flush |=> o_burst_valid && $stable(
      o_burst
  ) && $stable(
      o_burst_addr
  ))
  else $error("gve_fetch_walk: burst changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_src_release |-> slot_shown_r[release_ptr_r])
  else $error("gve_fetch_walk: release without a CTU in decision");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_done |-> slot_busy_r[i_fill_slot] && !slot_full_r[i_fill_slot])
  else $error("gve_fetch_walk: fill of a slot that is not being filled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid |-> o_burst_addr[8:0] + 9'(o_burst.len) >= o_burst_addr[8:0])
  else $error("gve_fetch_walk: burst crosses a 4 KB boundary");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_take |-> setup_desc.ctu_count != '0)
  else $error("gve_fetch_walk: job without CTUs");
`endif

endmodule
