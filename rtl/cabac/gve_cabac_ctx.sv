// Arithmetic coder context stage

module gve_cabac_ctx
  import gve_pkg::*;
  import gve_cabac_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_advance,
    input  logic                         i_load,
    input  bin_t                         i_bin,
    output logic                         o_valid,
    output coded_bin_t                   o_bin,
    output logic                         o_mps,
    output logic       [LPS_SCALE_W-1:0] o_lps_scale
);

  localparam logic [PROB_CNT_W-1:0] COUNT_MAX = '1;
  localparam int unsigned FAST_SHIFT = 4;
  localparam int unsigned SLOW_SHIFT = 7;
  localparam logic [PROB_W:0] PROB_ONE = (PROB_W + 1)'(1 << PROB_W);

  ctx_state_t                   store_r       [NUM_CTX];

  logic                         valid_r;
  ctx_idx_t                     ctx_r;
  coded_bin_t                   bin_r;
  ctx_state_t                   state_r;
  logic                         mps_r;
  logic       [LPS_SCALE_W-1:0] lps_scale_r;

  ctx_state_t                   state_updated;
  logic                         write_back;
  logic                         reset_all;
  ctx_state_t                   stored_state;
  ctx_state_t                   read_state;
  logic                         read_mps;
  logic       [     PROB_W-1:0] read_lps_prob;

  function automatic ctx_state_t init_state(input ctx_idx_t index);
    ctx_state_t state;
    state = '0;
    if (index < ctx_idx_t'(NUM_CTX)) begin
      state.prob = {CTX_INIT[index], 7'd0};
    end
    return state;
  endfunction

  // Adapt the held context with its bin
  always_comb begin
    logic [PROB_W-1:0] up_step;
    logic [PROB_W-1:0] down_step;
    logic [PROB_W-1:0] complement;
    complement = PROB_W'(PROB_ONE - {1'b0, state_r.prob});
    if (state_r.count == COUNT_MAX) begin
      up_step   = complement >> SLOW_SHIFT;
      down_step = state_r.prob >> SLOW_SHIFT;
    end else begin
      up_step   = complement >> FAST_SHIFT;
      down_step = state_r.prob >> FAST_SHIFT;
    end
    if (bin_r.value) begin
      state_updated.prob = state_r.prob + up_step;
    end else begin
      state_updated.prob = state_r.prob - down_step;
    end
    state_updated.count = (state_r.count == COUNT_MAX) ? COUNT_MAX : state_r.count + 1'b1;
  end

  assign write_back = i_advance && valid_r && (bin_r.kind == BIN_CTX);
  assign reset_all  = i_load && i_bin.ctx_reset;

  // Read the store for the incoming bin
  always_comb begin
    stored_state = '0;
    for (int i = 0; i < NUM_CTX; i++) begin
      if (i_bin.ctx == ctx_idx_t'(i)) begin
        stored_state = store_r[i];
      end
    end
  end

  // Forward the context written back in the same cycle
  always_comb begin
    if (i_bin.ctx_reset) begin
      read_state = init_state(i_bin.ctx);
    end else if (write_back && (ctx_r == i_bin.ctx)) begin
      read_state = state_updated;
    end else begin
      read_state = stored_state;
    end
    read_mps = read_state.prob[PROB_W-1];
    read_lps_prob = read_mps ? PROB_W'(PROB_ONE - {1'b0, read_state.prob}) : read_state.prob;
  end

  // Context store
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_CTX; i++) begin
      if (!i_rst_n || reset_all) begin
        store_r[i] <= '{prob: {CTX_INIT[i], 7'd0}, count: '0};
      end else if (write_back && (ctx_r == ctx_idx_t'(i))) begin
        store_r[i] <= state_updated;
      end
    end
  end

  // Stage register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= 1'b0;
    end else if (i_advance) begin
      valid_r <= i_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      ctx_r              <= i_bin.ctx;
      bin_r.kind         <= i_bin.kind;
      bin_r.value        <= i_bin.value;
      bin_r.bypass       <= i_bin.bypass;
      bin_r.bypass_count <= i_bin.bypass_count;
      bin_r.start        <= i_bin.ctx_reset;
      bin_r.job          <= i_bin.ctu.job;
      state_r            <= read_state;
      mps_r              <= read_mps;
      lps_scale_r        <= LPS_SCALE_W'(read_lps_prob >> (PROB_W - LPS_SCALE_W));
    end
  end

  assign o_valid     = valid_r;
  assign o_bin       = bin_r;
  assign o_mps       = mps_r;
  assign o_lps_scale = lps_scale_r;

  // Assertions
`ifndef SYNTHESIS
  a_load_needs_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> i_advance)
  else $error("gve_cabac_ctx: bin loaded while the pipeline holds");

  a_ctx_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load && i_bin.kind == BIN_CTX |-> i_bin.ctx < ctx_idx_t'(NUM_CTX))
  else $error("gve_cabac_ctx: context index %0d out of range", i_bin.ctx);

  a_prob_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && bin_r.kind == BIN_CTX |-> state_r.prob != '0)
  else $error("gve_cabac_ctx: probability left its range");
`endif

endmodule
