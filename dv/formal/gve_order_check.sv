// Order checker for valid/ready buffers

module gve_order_check #(
    parameter int WIDTH = 8,
    parameter int CAPACITY = 2,
    parameter bit HAS_COUNT = 1'b0,
    localparam int COUNT_WIDTH = $clog2(CAPACITY + 1)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_flush,
    input logic                   i_push_valid,
    input logic                   i_push_ready,
    input logic [      WIDTH-1:0] i_push_data,
    input logic                   i_pop_valid,
    input logic                   i_pop_ready,
    input logic [      WIDTH-1:0] i_pop_data,
    input logic [COUNT_WIDTH-1:0] i_count
);

  localparam int MODEL_WIDTH = COUNT_WIDTH + 1;
  localparam logic [MODEL_WIDTH-1:0] FULL = MODEL_WIDTH'(CAPACITY);

  logic                   push_fire;
  logic                   pop_fire;
  logic                   arm;
  logic                   tracking_r;
  logic [MODEL_WIDTH-1:0] ahead_r;
  logic [MODEL_WIDTH-1:0] ahead_nxt;
  logic [      WIDTH-1:0] tracked_data_r;
  logic [MODEL_WIDTH-1:0] held_r;
  logic [MODEL_WIDTH-1:0] held_nxt;
  logic                   tracked_pop;

  assign push_fire = i_push_valid && i_push_ready;
  assign pop_fire  = i_pop_valid && i_pop_ready;

  // Choose the tracked item
  gve_check_pick #(
      .WIDTH(WIDTH),
      .SEED (16'hace1)
  ) u_pick (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_offer   (push_fire),
      .i_data    (i_push_data),
      .i_update  (1'b0),
      .i_drop    (tracked_pop),
      .o_arm     (arm),
      .o_tracking(tracking_r),
      .o_data    (tracked_data_r)
  );

  assign tracked_pop = pop_fire && tracking_r && (ahead_r == '0);

  // Count the items held and those ahead of the tracked one
  always_comb begin
    held_nxt = held_r;
    if (push_fire && !pop_fire) begin
      held_nxt = held_r + 1'b1;
    end else if (pop_fire && !push_fire) begin
      held_nxt = held_r - 1'b1;
    end

    ahead_nxt = ahead_r;
    if (tracking_r && pop_fire && !tracked_pop) begin
      ahead_nxt = ahead_r - 1'b1;
    end
    if (arm) begin
      ahead_nxt = pop_fire ? held_r - 1'b1 : held_r;
    end

    if (i_flush) begin
      held_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      ahead_r <= '0;
    end else begin
      held_r  <= held_nxt;
      ahead_r <= ahead_nxt;
    end
  end

  // Proof form over the registered history
`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      assert (!tracked_pop || i_pop_data == tracked_data_r);
      assert (!(tracking_r && ahead_r == '0) || i_pop_valid);
      assert (!tracking_r || ahead_r < held_r);
      assert (held_r <= FULL);
      assert (i_pop_valid == (held_r != '0));
      assert (!HAS_COUNT || {1'b0, i_count} == held_r);
    end
  end
`elsif SYNTHESIS
`else
  // Concurrent form for simulation
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_pop |-> i_pop_data == tracked_data_r)
  else $error("gve_order_check: item popped out of order or changed");

  a_tracked_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r && ahead_r == '0 |-> i_pop_valid)
  else $error("gve_order_check: item at the head is not offered");

  a_tracked_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> ahead_r < held_r)
  else $error("gve_order_check: tracked item lost");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_fire && !pop_fire |-> held_r < FULL)
  else $error("gve_order_check: push accepted while full");

  a_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid == (held_r != '0))
  else $error("gve_order_check: output valid disagrees with the items held");

  if (HAS_COUNT) begin : g_count
    a_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) {1'b0, i_count} == held_r)
    else $error("gve_order_check: count %0d, %0d items held", i_count, held_r);
  end
`endif

endmodule
