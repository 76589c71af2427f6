// Synchronous FIFO

module gve_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic                   i_push_valid,
    output logic                   o_push_ready,
    input  logic [      WIDTH-1:0] i_push_data,
    output logic                   o_pop_valid,
    input  logic                   i_pop_ready,
    output logic [      WIDTH-1:0] o_pop_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam int PTR_WIDTH = $clog2(DEPTH);
  localparam logic [PTR_WIDTH-1:0] LAST_ENTRY = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  if (DEPTH < 2) begin : g_depth_check
    $error("gve_fifo needs DEPTH of at least 2");
  end

  logic [WIDTH-1:0] storage[DEPTH];

  logic [PTR_WIDTH-1:0] write_ptr_r;
  logic [PTR_WIDTH-1:0] write_ptr_nxt;
  logic [PTR_WIDTH-1:0] read_ptr_r;
  logic [PTR_WIDTH-1:0] read_ptr_nxt;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;

  logic active_r;
  logic push_fire;
  logic pop_fire;

  // Hold off pushes while in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // Handshakes
  assign o_push_ready = active_r && (count_r != FULL_COUNT);
  assign o_pop_valid = (count_r != '0);
  assign push_fire = i_push_valid && o_push_ready;
  assign pop_fire = o_pop_valid && i_pop_ready;

  // Pointers and occupancy
  always_comb begin
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt  = read_ptr_r;
    count_nxt     = count_r;

    if (push_fire) begin
      write_ptr_nxt = (write_ptr_r == LAST_ENTRY) ? '0 : write_ptr_r + 1'b1;
    end

    if (pop_fire) begin
      read_ptr_nxt = (read_ptr_r == LAST_ENTRY) ? '0 : read_ptr_r + 1'b1;
    end

    if (push_fire && !pop_fire) begin
      count_nxt = count_r + 1'b1;
    end else if (pop_fire && !push_fire) begin
      count_nxt = count_r - 1'b1;
    end

    if (i_flush) begin
      write_ptr_nxt = '0;
      read_ptr_nxt  = '0;
      count_nxt     = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r  <= read_ptr_nxt;
      count_r     <= count_nxt;
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (push_fire) begin
      storage[write_ptr_r] <= i_push_data;
    end
  end

  assign o_pop_data = storage[read_ptr_r];
  assign o_count = count_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_fire |-> count_r < FULL_COUNT)
  else $error("gve_fifo: push while full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_fire |-> count_r != '0)
  else $error("gve_fifo: pop while empty");

  // Check the occupancy bound only where the count can exceed it
  if (DEPTH + 1 < 2 ** COUNT_WIDTH) begin : g_count_bound
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT)
    else $error("gve_fifo: occupancy above depth");
  end

  logic pop_stalled;
  logic push_stalled;

  assign pop_stalled  = o_pop_valid && !i_pop_ready && !i_flush;
  assign push_stalled = i_push_valid && !o_push_ready && !i_flush;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_stalled |=> o_pop_valid && $stable(
      o_pop_data
  ))
  else $error("gve_fifo: output changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_stalled |=> i_flush || (i_push_valid && $stable(
      i_push_data
  )))
  else $error("gve_fifo: producer withdrew or changed a stalled push");
`endif

endmodule
