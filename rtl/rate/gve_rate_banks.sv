// Context banks

module gve_rate_banks
  import gve_pkg::*;
  import gve_rate_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_flush,
    // Replay updates of the working bank, one bin per half per cycle
    input  logic                                      i_luma_update_valid,
    input  ctx_bin_t                                  i_luma_update,
    input  logic                                      i_chroma_update_valid,
    input  ctx_bin_t                                  i_chroma_update,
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

  always_comb begin
    logic luma_half;
    logic op_valid;
    bank_kind_e op;
    logic update_hit;
    ctx_bin_t update;
    for (int c = 0; c < NUM_CTX; c++) begin
      luma_half = (c < NUM_CTX_LUMA);
      op_valid = luma_half ? i_luma_op_valid : i_chroma_op_valid;
      op = luma_half ? i_luma_op : i_chroma_op;
      update = luma_half ? i_luma_update : i_chroma_update;
      update_hit = (luma_half ? i_luma_update_valid : i_chroma_update_valid) &&
          (update.ctx == ctx_idx_t'(c));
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
      end else if (update_hit) begin
        work_nxt[c] = ctx_update(work_r[c], update.value);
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
  a_luma_update_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_luma_update_valid |-> i_luma_update.ctx < ctx_idx_t'(NUM_CTX_LUMA))
  else $error("luma replay updated a chroma context");

  a_chroma_update_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_chroma_update_valid |-> i_chroma_update.ctx >= ctx_idx_t'(NUM_CTX_LUMA) &&
      i_chroma_update.ctx < ctx_idx_t'(NUM_CTX))
  else $error("chroma replay updated a context outside its half");

  a_op_not_with_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(i_luma_op_valid && i_luma_update_valid) && !(i_chroma_op_valid && i_chroma_update_valid))
  else $error("bank operation and replay update in one cycle");
`endif

endmodule
