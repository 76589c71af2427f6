// Context banks

module gve_rate_banks
  import gve_pkg::*;
  import gve_rate_pkg::*;
#(
    parameter int unsigned LUMA_BINS   = 2,
    parameter int unsigned CHROMA_BINS = 1
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_flush,
    // Replay updates of the working bank, in slot order per half
    input  logic       [   LUMA_BINS-1:0]             i_luma_update_valid,
    input  ctx_bin_t   [   LUMA_BINS-1:0]             i_luma_update,
    input  logic       [ CHROMA_BINS-1:0]             i_chroma_update_valid,
    input  ctx_bin_t   [ CHROMA_BINS-1:0]             i_chroma_update,
    // Bank operations per half
    input  logic                                      i_luma_op_valid,
    input  bank_kind_e                                i_luma_op,
    input  logic                                      i_chroma_op_valid,
    input  bank_kind_e                                i_chroma_op,
    // Frozen copy for the cost engine
    input  logic                                      i_freeze,
    input  bank_e                                     i_freeze_bank,
    input  logic                                      i_freeze_chroma,
    output logic       [NUM_CTX_LUMA-1:0][PROB_W-1:0] o_frozen
);

  ctx_state_t work_r[NUM_CTX];
  ctx_state_t quad_r[NUM_CTX];
  ctx_state_t ctu_r[NUM_CTX];
  logic [NUM_CTX_LUMA-1:0][PROB_W-1:0] frozen_r;

  // Next state of every context
  ctx_state_t work_nxt[NUM_CTX];
  ctx_state_t quad_nxt[NUM_CTX];
  ctx_state_t ctu_nxt[NUM_CTX];

  // Replay bins of both halves, luma slots first
  localparam int unsigned BINS = LUMA_BINS + CHROMA_BINS;

  logic       [BINS-1:0] update_valid;
  ctx_bin_t   [BINS-1:0] update;
  ctx_state_t            adapted      [BINS];

  assign update_valid = {i_chroma_update_valid, i_luma_update_valid};
  assign update       = {i_chroma_update, i_luma_update};

  // Adapt the contexts that the replay bins of this cycle name
  // A later slot on the same context takes the earlier slot's result, as the
  // coder's forwarding does, so two dependent updates share the cycle. A slot
  // reads and forwards only within its own half, so the two halves build the
  // same logic as two separate blocks would.
  // Waive the order warning: slot s reads only the results of the slots
  // before it, which the loop has already assigned.
  /* verilator lint_off ALWCOMBORDER */
  always_comb begin
    ctx_state_t current;
    for (int s = 0; s < BINS; s++) begin
      current = '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if ((c < NUM_CTX_LUMA) == (s < LUMA_BINS) && update[s].ctx == ctx_idx_t'(c)) begin
          current = work_r[c];
        end
      end
      for (int e = 0; e < s; e++) begin
        if ((e < LUMA_BINS) == (s < LUMA_BINS) && update_valid[e]
            && update[e].ctx == update[s].ctx) begin
          current = adapted[e];
        end
      end
      adapted[s] = ctx_update(current, update[s].value);
    end
  end

  /* verilator lint_on ALWCOMBORDER */

  always_comb begin
    logic luma_half;
    logic op_valid;
    bank_kind_e op;
    for (int c = 0; c < NUM_CTX; c++) begin
      luma_half = (c < NUM_CTX_LUMA);
      op_valid = luma_half ? i_luma_op_valid : i_chroma_op_valid;
      op = luma_half ? i_luma_op : i_chroma_op;
      work_nxt[c] = work_r[c];
      quad_nxt[c] = quad_r[c];
      ctu_nxt[c] = ctu_r[c];

      if (op_valid) begin
        case (op)
          BANK_SNAP_QUAD: quad_nxt[c] = work_r[c];
          BANK_SNAP_CTU: ctu_nxt[c] = work_r[c];
          BANK_RESTORE_QUAD: work_nxt[c] = quad_r[c];
          BANK_RESTORE_CTU: work_nxt[c] = ctu_r[c];
          BANK_RESET: begin
            work_nxt[c] = ctx_initial(ctx_idx_t'(c));
            quad_nxt[c] = ctx_initial(ctx_idx_t'(c));
            ctu_nxt[c]  = ctx_initial(ctx_idx_t'(c));
          end
          default: ;
        endcase
      end else begin
        for (int s = 0; s < BINS; s++) begin
          if ((s < LUMA_BINS) == luma_half && update_valid[s] && update[s].ctx == ctx_idx_t'(c)) begin
            work_nxt[c] = adapted[s];
          end
        end
      end
    end
  end

  // Bank state is control state: every context is reset to its initial value
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        work_r[c] <= ctx_initial(ctx_idx_t'(c));
        quad_r[c] <= ctx_initial(ctx_idx_t'(c));
        ctu_r[c]  <= ctx_initial(ctx_idx_t'(c));
      end
    end else begin
      work_r <= work_nxt;
      quad_r <= quad_nxt;
      ctu_r  <= ctu_nxt;
    end
  end

  // Freeze the probabilities of one half of one bank
  // A job reads only its own half, so the chroma half is frozen into the low
  // entries and the lookup muxes stay as narrow as the luma half.
  logic [NUM_CTX_LUMA-1:0][PROB_W-1:0] frozen_nxt;

  always_comb begin
    ctx_idx_t source;
    source = '0;
    for (int c = 0; c < NUM_CTX_LUMA; c++) begin
      if (i_freeze_chroma && c < NUM_CTX_CHROMA) source = ctx_idx_t'(c + NUM_CTX_LUMA);
      else source = ctx_idx_t'(c);
      case (i_freeze_bank)
        BANK_QUAD: frozen_nxt[c] = quad_r[source].prob;
        BANK_CTU:  frozen_nxt[c] = ctu_r[source].prob;
        default:   frozen_nxt[c] = work_r[source].prob;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_freeze) frozen_r <= frozen_nxt;
  end

  assign o_frozen = frozen_r;

  // Assertions
`ifndef SYNTHESIS
  logic update_outside;

  always_comb begin
    update_outside = 1'b0;
    for (int s = 0; s < LUMA_BINS; s++) begin
      if (i_luma_update_valid[s] && i_luma_update[s].ctx >= ctx_idx_t'(NUM_CTX_LUMA)) begin
        update_outside = 1'b1;
      end
    end
    for (int s = 0; s < CHROMA_BINS; s++) begin
      if (i_chroma_update_valid[s] && (i_chroma_update[s].ctx < ctx_idx_t'(NUM_CTX_LUMA) ||
                                       i_chroma_update[s].ctx >= ctx_idx_t'(NUM_CTX))) begin
        update_outside = 1'b1;
      end
    end
  end

  a_update_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !update_outside)
  else $error("replay updated a context outside its lane's half");

  a_op_not_with_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(i_luma_op_valid && |i_luma_update_valid) && !(i_chroma_op_valid && |i_chroma_update_valid))
  else $error("bank operation and replay update in one cycle");
`endif

endmodule
