// Job issue and slot allocation

module gve_dec_issue
  import gve_pkg::*;
  import gve_rate_pkg::*;
  import gve_dec_pkg::*;
#(
    parameter int unsigned RESULT_DEPTH = 16
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  ctu_tag_t                    i_ctu,
    input  qp_t                         i_qp,
    input  logic                        i_inter_slice,
    // Bank operations, ahead of every job
    input  logic                        i_op_valid,
    input  bank_op_t                    i_op,
    output logic                        o_op_take,
    // Job requests, the lowest index first
    input  logic         [REQUESTS-1:0] i_req_valid,
    input  job_request_t                i_req           [REQUESTS],
    output logic         [REQUESTS-1:0] o_req_take,
    output tag_t                        o_take_tag,
    output logic         [  SLOT_W-1:0] o_take_slot,
    // Slots: the luma half goes to a luma candidate, the chroma half to the
    // chroma job of the CU that won with the slot's luma
    input  logic         [   SLOTS-1:0] i_slot_release,
    input  logic         [   SLOTS-1:0] i_chroma_release,
    output logic         [   SLOTS-1:0] o_slot_busy,
    output logic         [   SLOTS-1:0] o_luma_busy,
    // RDO job broadcast with its gate
    output logic                        o_job_push,
    output rdo_job_t                    o_job,
    input  logic                        i_job_ready,
    output logic                        o_bank_valid,
    output bank_op_t                    o_bank_op,
    input  logic                        i_bank_ready,
    // Issued jobs to the level slots
    output logic                        o_info_valid,
    input  logic                        i_info_ready,
    output job_info_t                   o_info,
    output tag_t                        o_info_tag,
    output logic                        o_clear_valid,
    output logic                        o_clear_chroma,
    output logic         [  SLOT_W-1:0] o_clear_slot,
    // Result kinds in issue order
    output logic                        o_result_valid,
    input  logic                        i_result_pop,
    output result_tag_t                 o_result
);

  // Slot allocation, round robin so that a slot just released is reused last
  logic [SLOTS-1:0] busy_r;
  logic [SLOTS-1:0] chroma_busy_r;
  logic [SLOT_W-1:0] alloc_ptr_r;
  logic [SLOT_W-1:0] free_slot;
  logic slot_free;

  // The slot after s, wrapping at SLOTS, which need not be a power of two
  function automatic logic [SLOT_W-1:0] slot_after(input logic [SLOT_W-1:0] s);
    return (s == SLOT_W'(SLOTS - 1)) ? '0 : s + 1'b1;
  endfunction

  always_comb begin
    logic [SLOT_W-1:0] candidate;
    free_slot = '0;
    slot_free = 1'b0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      candidate = (32'(alloc_ptr_r) + i >= SLOTS) ?
          SLOT_W'(32'(alloc_ptr_r) + i - SLOTS) : SLOT_W'(32'(alloc_ptr_r) + i);
      if (!busy_r[candidate]) begin
        free_slot = candidate;
        slot_free = 1'b1;
      end
    end
  end

  // Pushes are registered and at most every other cycle, so the readies seen
  // at the choice still hold when the push lands.
  logic job_push_r;
  rdo_job_t job_r;
  logic bank_push_r;
  bank_op_t bank_op_r;
  logic info_push_r;
  tag_t tag_r;
  logic push_room;
  logic result_ready;
  logic job_room;

  assign push_room = !job_push_r && !bank_push_r && !info_push_r;
  assign job_room  = push_room && i_job_ready && i_bank_ready && i_info_ready && result_ready;
  assign o_op_take = i_op_valid && push_room && i_bank_ready;

  // Pick the first request that can go
  logic [REQUESTS-1:0] eligible;
  logic take;
  logic [$clog2(REQUESTS)-1:0] pick;
  job_request_t request;
  logic needs_slot;
  logic chroma_store;

  always_comb begin
    for (int r = 0; r < REQUESTS; r++) begin
      eligible[r] = i_req_valid[r] &&
          (slot_free || !(i_req[r].run == RUN_STORE && !i_req[r].chroma)) &&
          !(i_req[r].run == RUN_STORE && i_req[r].chroma && chroma_busy_r[i_req[r].slot]);
    end
    pick = '0;
    for (int r = REQUESTS - 1; r >= 0; r--) begin
      if (eligible[r]) pick = $clog2(REQUESTS)'(r);
    end
    take = job_room && !i_op_valid && (eligible != '0);
    request = i_req[pick];
    needs_slot = (request.run == RUN_STORE) && !request.chroma;
    chroma_store = (request.run == RUN_STORE) && request.chroma;
    o_req_take = '0;
    if (take) o_req_take[pick] = 1'b1;
  end

  assign o_take_tag  = tag_r;
  assign o_take_slot = needs_slot ? free_slot : request.slot;

  // Job descriptor
  rdo_job_t job_nxt;

  always_comb begin
    job_nxt = '0;
    job_nxt.tag = tag_r;
    job_nxt.ctu = i_ctu;
    job_nxt.size = request.size;
    job_nxt.zidx = request.zidx;
    job_nxt.chroma = request.chroma;
    job_nxt.intra = !request.inter;
    job_nxt.mode = request.mode;
    job_nxt.cand = request.cand;
    job_nxt.mv = request.mv;
    job_nxt.mvd = request.mvd;
    job_nxt.mvp_late = request.mvp_late;
    job_nxt.mpm_flag = request.mpm.flag;
    job_nxt.mpm_idx = request.mpm.index;
    job_nxt.rem_mode = request.mpm.remainder;
    job_nxt.run = request.run;
    job_nxt.slot = o_take_slot;
    job_nxt.bank = request.bank;
    job_nxt.qp = i_qp;
    job_nxt.inter_slice = i_inter_slice;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      job_push_r <= 1'b0;
      job_r <= '0;
      bank_push_r <= 1'b0;
      bank_op_r <= '0;
      info_push_r <= 1'b0;
      tag_r <= '0;
      busy_r <= '0;
      chroma_busy_r <= '0;
      alloc_ptr_r <= '0;
    end else begin
      job_push_r  <= take;
      bank_push_r <= take || o_op_take;
      info_push_r <= take;
      if (take) begin
        job_r <= job_nxt;
        tag_r <= tag_r + 1'b1;
        bank_op_r <= '{
            kind: BANK_GATE,
            luma: !request.chroma,
            chroma: request.chroma,
            seq: request.seq,
            split_coded: request.split_coded,
            split_inc: request.split_inc
        };
      end else if (o_op_take) begin
        bank_op_r <= i_op;
      end
      busy_r <= busy_r & ~i_slot_release;
      if (take && needs_slot) begin
        busy_r[free_slot] <= 1'b1;
        alloc_ptr_r <= slot_after(free_slot);
      end
      chroma_busy_r <= chroma_busy_r & ~i_chroma_release;
      if (take && chroma_store) chroma_busy_r[request.slot] <= 1'b1;
    end
  end

  assign o_job_push = job_push_r;
  assign o_job = job_r;
  assign o_bank_valid = bank_push_r;
  assign o_bank_op = bank_op_r;
  assign o_info_valid = info_push_r;
  assign o_info = '{run: job_r.run, slot: job_r.slot, chroma: job_r.chroma};
  assign o_info_tag = job_r.tag;
  assign o_clear_valid = take && (needs_slot || chroma_store);
  assign o_clear_chroma = chroma_store;
  assign o_clear_slot = o_take_slot;
  assign o_slot_busy = busy_r | chroma_busy_r;
  assign o_luma_busy = busy_r;

  // Result kinds
  result_tag_t result_in;
  logic [$clog2(RESULT_DEPTH+1)-1:0] result_count;

  assign result_in = '{
          kind: request.kind,
          inter: request.inter,
          index: request.index,
          first: request.first,
          last: request.last,
          ahead: request.ahead
      };

  gve_fifo #(
      .WIDTH($bits(result_tag_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_result_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(take),
      .o_push_ready(result_ready),
      .i_push_data (result_in),
      .o_pop_valid (o_result_valid),
      .i_pop_ready (i_result_pop),
      .o_pop_data  (o_result),
      .o_count     (result_count)
  );

  logic unused_count;
  assign unused_count = ^result_count;

  // Assertions
`ifndef SYNTHESIS
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_job_push |-> i_job_ready && i_bank_ready)
  else $error("job pushed while a consumer was full");

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      take && needs_slot |-> !busy_r[free_slot])
  else $error("store job issued into a busy slot");

  a_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_slot_release & ~busy_r) == '0)
  else $error("slot released while free");

  a_chroma_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      take && chroma_store |-> !chroma_busy_r[request.slot])
  else $error("chroma job issued into a busy chroma half");

  a_chroma_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_chroma_release & ~chroma_busy_r) == '0)
  else $error("chroma half released while free");
`endif

endmodule
