// Arithmetic coder output runs

module gve_cabac_out
  import gve_pkg::*;
  import gve_cabac_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  logic        i_group_valid,
    output logic        o_group_ready,
    input  byte_group_t i_group,
    output logic        o_run_valid,
    input  logic        i_run_ready,
    output byte_run_t   o_run
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [RUN_CNT_W-1:0] SINGLE = 1;

  typedef enum logic [2:0] {
    SLOT_FIRST  = 3'd0,
    SLOT_RUN    = 3'd1,
    SLOT_SECOND = 3'd2,
    SLOT_TAIL0  = 3'd3,
    SLOT_TAIL1  = 3'd4
  } slot_e;

  logic                          head_valid;
  logic                          head_pop;
  byte_group_t                   head;
  logic        [    COUNT_W-1:0] fill_count;

  logic        [GROUP_SLOTS-1:0] sent_r;
  logic        [GROUP_SLOTS-1:0] sent_nxt;
  logic                          run_valid_r;
  logic                          slice_open_r;
  byte_run_t                     run_r;

  logic        [GROUP_SLOTS-1:0] slots;
  logic        [GROUP_SLOTS-1:0] remaining;
  logic        [GROUP_SLOTS-1:0] pick;
  logic                          pick_last;
  logic                          out_free;
  logic                          emit;
  byte_run_t                     beat;

  gve_fifo #(
      .WIDTH($bits(byte_group_t)),
      .DEPTH(DEPTH)
  ) u_groups (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_group_valid),
      .o_push_ready(o_group_ready),
      .i_push_data (i_group),
      .o_pop_valid (head_valid),
      .i_pop_ready (head_pop),
      .o_pop_data  (head),
      .o_count     (fill_count)
  );

  // List the beats of the head group
  assign slots[SLOT_FIRST] = head.first_valid;
  assign slots[SLOT_RUN] = head.run_valid;
  assign slots[SLOT_SECOND] = head.second_valid;
  assign slots[SLOT_TAIL0] = head.tail_valid;
  assign slots[SLOT_TAIL1] = head.tail_valid && head.tail_two;

  // Pick the earliest beat not yet sent
  assign remaining = slots & ~sent_r;
  assign pick = remaining & (~remaining + 1'b1);
  assign pick_last = (remaining & ~pick) == '0;

  always_comb begin
    beat = '0;
    beat.job = head.job;
    beat.slice_start = !slice_open_r;
    beat.count = SINGLE;
    case (1'b1)
      pick[SLOT_FIRST]:  beat.value = head.first;
      pick[SLOT_RUN]: begin
        beat.value = head.run_value;
        beat.count = head.run_count;
      end
      pick[SLOT_SECOND]: beat.value = head.second;
      pick[SLOT_TAIL0]: begin
        beat.value = head.tail[TAIL_W-1-:8];
        beat.slice_end = !head.tail_two;
      end
      pick[SLOT_TAIL1]: begin
        beat.value = head.tail[7:0];
        beat.slice_end = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // Send one beat per cycle
  assign out_free = !run_valid_r || i_run_ready;
  assign emit = out_free && head_valid;
  assign head_pop = emit && pick_last;

  always_comb begin
    sent_nxt = sent_r;
    if (emit) begin
      sent_nxt = pick_last ? '0 : sent_r | pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sent_r       <= '0;
      run_valid_r  <= 1'b0;
      slice_open_r <= 1'b0;
    end else begin
      sent_r <= sent_nxt;
      if (emit) slice_open_r <= !beat.slice_end;
      if (out_free) begin
        run_valid_r <= head_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      run_r <= beat;
    end
  end

  assign o_run_valid = run_valid_r;
  assign o_run = run_r;

  // Assertions
`ifndef SYNTHESIS
  a_group_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> remaining != '0)
  else $error("gve_cabac_out: group with no beat left");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_group_valid |-> o_group_ready)
  else $error("gve_cabac_out: group pushed into a full FIFO");

  a_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_count <= COUNT_W'(DEPTH))
  else $error("gve_cabac_out: FIFO occupancy above depth");

  a_run_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_run_valid |-> o_run.count != '0)
  else $error("gve_cabac_out: beat with a zero count");

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run_valid && !i_run_ready && !i_flush |=> o_run_valid && $stable(
      o_run
  ))
  else $error("gve_cabac_out: beat changed while stalled");
`endif

endmodule
