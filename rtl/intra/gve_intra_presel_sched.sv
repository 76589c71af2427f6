// Pre-selection mode scheduler

module gve_intra_presel_sched
  import gve_pkg::*;
  import gve_intra_pkg::*;
  import gve_intra_presel_pkg::*;
  import gve_fetch_pkg::ctu_key_t;
  import gve_fetch_pkg::src_pre_req_t;
  import gve_fetch_pkg::FORM_RASTER;
  import gve_fetch_pkg::FORM_SUB;
(
    input  logic                                                              i_clk,
    input  logic                                                              i_rst_n,
    input  logic                                                              i_flush,
    input  ctu_key_t                                                          i_key,
    input  logic           [PRESEL_CU_COPY-1:0]                               i_final,
    input  logic           [              15:0][PRESEL_CHILD-1:0][MODE_W-1:0] i_modes_8,
    input  logic           [               3:0][PRESEL_CHILD-1:0][MODE_W-1:0] i_modes_16,
    input  logic           [               1:0]                               i_line_start,
    input  logic           [               1:0]                               i_line_dc,
    input  presel_cu_t                                                        i_load_cu,
    output logic           [               1:0]                               o_line_busy,
    input  logic                                                              i_result_valid,
    input  presel_result_t                                                    i_result,
    output intra_mode_t    [               1:0][ PRESEL_KEEP-1:0]             o_keep_mode,
    output logic                                                              o_issue_need_req,
    output src_pre_req_t                                                      o_issue_req,
    input  logic                                                              i_issuer_fire,
    input  logic                                                              i_credit,
    input  logic           [               1:0]                               i_pred_slot_busy,
    output logic                                                              o_issue_go,
    output presel_beat_t                                                      o_issue_beat
);

  localparam int unsigned PENDING_W = 4;
  localparam int unsigned EARLY = 3;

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
  logic issue_need_req;
  logic issue_req_sent_r;
  logic issue_go;
  logic issue_next;
  logic pick_issue;
  logic issue_slot;
  intra_mode_t issue_mode;
  logic issue_round_last;
  logic [PRESEL_LIST-1:0] issue_list_clear;
  src_pre_req_t issue_req;
  logic unused_cu;

  assign o_line_busy = slot_line_busy_r;
  assign o_keep_mode = keep_mode_next;
  assign o_issue_need_req = issue_need_req;
  assign o_issue_req = issue_req;
  assign o_issue_go = issue_go;
  assign o_issue_beat = issue_beat_r;

  // Ranking: insert a result into its slot's kept list

  always_comb begin
    logic placed;
    keep_mode_next = keep_mode_r;
    keep_cost_next = keep_cost_r;
    keep_valid_next = keep_valid_r;
    placed = 1'b0;
    if (i_result_valid) begin
      for (int rank = 0; rank < PRESEL_KEEP; rank++) begin
        if (!placed && (!keep_valid_r[i_result.slot][rank] || better(
                i_result.cost,
                i_result.mode,
                keep_cost_r[i_result.slot][rank],
                keep_mode_r[i_result.slot][rank]
            ))) begin
          placed = 1'b1;
          keep_mode_next[i_result.slot][rank] = i_result.mode;
          keep_cost_next[i_result.slot][rank] = i_result.cost;
          keep_valid_next[i_result.slot][rank] = 1'b1;
          for (int below = rank + 1; below < PRESEL_KEEP; below++) begin
            keep_mode_next[i_result.slot][below]  = keep_mode_r[i_result.slot][below-1];
            keep_cost_next[i_result.slot][below]  = keep_cost_r[i_result.slot][below-1];
            keep_valid_next[i_result.slot][below] = keep_valid_r[i_result.slot][below-1];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      keep_valid_r <= '0;
      angular_valid_r <= '0;
    end else if (i_result_valid) begin
      if (i_result.cu_last) begin
        keep_valid_r[i_result.slot] <= '0;
        angular_valid_r[i_result.slot] <= 1'b0;
      end else begin
        keep_valid_r[i_result.slot] <= keep_valid_next[i_result.slot];
        if (i_result.mode >= MODE_W'(2) && (!angular_valid_r[i_result.slot] || better(
                i_result.cost,
                i_result.mode,
                angular_cost_r[i_result.slot],
                angular_mode_r[i_result.slot]
            ))) begin
          angular_valid_r[i_result.slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_result_valid) begin
      keep_mode_r[i_result.slot] <= keep_mode_next[i_result.slot];
      keep_cost_r[i_result.slot] <= keep_cost_next[i_result.slot];
      if (i_result.mode >= MODE_W'(2) && (!angular_valid_r[i_result.slot] || better(
              i_result.cost,
              i_result.mode,
              angular_cost_r[i_result.slot],
              angular_mode_r[i_result.slot]
          ))) begin
        angular_mode_r[i_result.slot] <= i_result.mode;
        angular_cost_r[i_result.slot] <= i_result.cost;
      end
    end
  end

  // Slot rounds: eleven 8x8 modes, then two refinement rounds around the best
  // angular mode. A larger CU issues planar, DC and mode 10 as soon as its
  // line is loaded and the rest of its list once its children are final.
  // Mode 26 always waits for the second round, which therefore holds the last
  // mode of the CU.
  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      logic [PRESEL_CU_W-1:0] cu;
      logic children_final;
      cu = slot_cu_r[slot];
      issuable[slot] = slot_cu_valid_r[slot] && slot_loaded_r[slot] && !slot_issued_r[slot]
          && slot_list_ready_r[slot];
      prepare[slot] = slot_cu_valid_r[slot] && slot_loaded_r[slot] && !slot_issued_r[slot]
          && !slot_list_ready_r[slot];
      children_final = (i_final[5'({cu[1:0], 2'b00})+:4] == 4'hf);
      if (cu >= presel_cu_t'(PRESEL_CU_32)) begin
        children_final = (i_final[PRESEL_CU_16+:4] == 4'hf);
      end
      if (cu < presel_cu_t'(PRESEL_CU_16)) begin
        prepare[slot] = prepare[slot] && (slot_pending_r[slot] == '0);
      end else begin
        prepare[slot] = prepare[slot] && ((slot_round_r[slot] == 2'd0) || children_final);
      end
    end
  end

  // Mode list of each slot. A larger CU reads its list from its children's
  // kept modes, which stay unchanged until the CTU is handed over, so only the
  // refinement pair of an 8x8 CU is held in registers.
  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      presel_cu_t cu;
      logic [3:0] child_cu;
      cu = slot_cu_r[slot];
      child_cu = '0;
      slot_list[slot] = '0;
      if (cu < presel_cu_t'(PRESEL_CU_16)) begin
        slot_list[slot][0] = slot_pair_r[slot][0];
        slot_list[slot][1] = slot_pair_r[slot][1];
      end else begin
        slot_list[slot][0] = MODE_W'(MODE_PLANAR);
        slot_list[slot][1] = MODE_W'(MODE_DC);
        slot_list[slot][2] = MODE_W'(MODE_HOR);
        slot_list[slot][3] = MODE_W'(MODE_VER);
        for (int child = 0; child < 4; child++) begin
          for (int rank = 0; rank < PRESEL_CHILD; rank++) begin
            if (cu >= presel_cu_t'(PRESEL_CU_32)) begin
              slot_list[slot][PRESEL_FIXED+child*PRESEL_CHILD+rank] = i_modes_16[child][rank];
            end else begin
              child_cu = {cu[1:0], 2'(child)};
              slot_list[slot][PRESEL_FIXED+child*PRESEL_CHILD+rank] = i_modes_8[child_cu][rank];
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
  assign issue_go = issue_active_r && i_credit
      && ((issue_beat_r.row != '0) || issue_req_sent_r || i_issuer_fire);

  always_comb begin
    logic [1:0] bx;
    logic [1:0] by;
    issue_req = '0;
    issue_req.key = i_key;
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

  // Hold the request of the first row until the beat goes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      issue_req_sent_r <= 1'b0;
    end else if (issue_go) begin
      issue_req_sent_r <= 1'b0;
    end else if (i_issuer_fire) begin
      issue_req_sent_r <= 1'b1;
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
        returned = i_result_valid && (i_result.slot == 1'(slot));
        slot_pending_r[slot] <= slot_pending_r[slot] + PENDING_W'(issued) - PENDING_W'(returned);

        if (i_line_start[slot]) begin
          slot_cu_valid_r[slot] <= 1'b1;
          slot_cu_r[slot] <= i_load_cu;
          slot_loaded_r[slot] <= 1'b0;
          slot_line_busy_r[slot] <= 1'b1;
          slot_issued_r[slot] <= 1'b0;
          slot_list_ready_r[slot] <= 1'b0;
          slot_list_valid_r[slot] <= '0;
          slot_first_r[slot] <= '0;
          slot_round_r[slot] <= 2'd0;
        end else begin
          if (i_line_dc[slot]) begin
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
          if (slot_issued_r[slot] && !i_pred_slot_busy[slot]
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
            slot_round_r[slot] <= slot_round_r[slot] + 1'b1;
            if (cu < presel_cu_t'(PRESEL_CU_16)) begin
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
            end else if (slot_round_r[slot] == 2'd0) begin
              valid[EARLY-1:0] = '1;
            end else begin
              for (int entry = EARLY; entry < PRESEL_LIST; entry++) begin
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

  assign unused_cu = ^i_result.cu;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> slot_pending_r[i_result.slot] != '0)
  else $error("gve_intra_presel_sched: i_result without an issued mode");
`endif

endmodule
