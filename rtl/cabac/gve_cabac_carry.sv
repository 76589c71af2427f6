// Arithmetic coder carry resolution

module gve_cabac_carry
  import gve_pkg::*;
  import gve_cabac_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  logic        i_advance,
    input  logic        i_valid,
    input  lead_op_t    i_op,
    output logic        o_group_valid,
    output byte_group_t o_group
);

  localparam logic [7:0] BYTE_ONES = 8'hFF;
  localparam logic [LEAD_W-1:0] LEAD_ONES = LEAD_W'(8'hFF);
  localparam logic [RUN_CNT_W-1:0] RUN_LIMIT = '1;

  // numBufferedBytes is held as a flag (above zero) and a count of pending
  // 0xFF bytes behind the buffered byte (numBufferedBytes - 1).
  logic                        held_r;
  logic        [          7:0] buffered_r;
  logic        [RUN_CNT_W-1:0] pending_r;

  logic                        held_now;
  logic        [          7:0] buffered_now;
  logic        [RUN_CNT_W-1:0] pending_now;
  logic                        lead_ones;
  logic                        lead_carry;
  logic                        release_write;
  logic                        held_written;
  logic        [          7:0] buffered_written;
  logic        [RUN_CNT_W-1:0] pending_written;
  logic        [          7:0] flush_byte;
  logic        [          7:0] flush_run_value;
  byte_group_t                 group;
  logic                        coded;

  // Select the slice start state
  assign held_now = i_op.start ? 1'b0 : held_r;
  assign buffered_now = i_op.start ? BYTE_ONES : buffered_r;
  assign pending_now = i_op.start ? '0 : pending_r;

  // Apply writeOut
  assign lead_ones = i_op.lead == LEAD_ONES;
  assign lead_carry = i_op.lead[LEAD_W-1];
  assign release_write = i_op.write_out && !lead_ones && held_now;

  always_comb begin
    held_written = held_now;
    buffered_written = buffered_now;
    pending_written = pending_now;
    if (i_op.write_out) begin
      held_written = 1'b1;
      if (lead_ones && held_now) begin
        pending_written = pending_now + 1'b1;
      end else begin
        buffered_written = i_op.lead[7:0];
        pending_written  = '0;
      end
    end
  end

  // Apply the flush carry
  assign flush_byte = buffered_written + {7'd0, i_op.carry};
  assign flush_run_value = i_op.carry ? 8'h00 : BYTE_ONES;

  // Group the released bytes in stream order
  always_comb begin
    group = '0;
    group.job = i_op.job;
    if (release_write) begin
      group.first_valid = 1'b1;
      group.first = buffered_now + {7'd0, lead_carry};
      group.run_valid = pending_now != '0;
      group.run_value = lead_carry ? 8'h00 : BYTE_ONES;
      group.run_count = pending_now;
      group.second_valid = i_op.flush;
      group.second = flush_byte;
    end else begin
      group.first_valid = i_op.flush && held_written;
      group.first = flush_byte;
      group.run_valid = i_op.flush && (pending_written != '0);
      group.run_value = flush_run_value;
      group.run_count = pending_written;
    end
    group.tail_valid = i_op.flush;
    group.tail_two = i_op.tail_two;
    group.tail = i_op.tail;
  end

  assign coded = i_advance && i_valid;

  // Carry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_r     <= 1'b0;
      buffered_r <= BYTE_ONES;
      pending_r  <= '0;
    end else if (coded) begin
      held_r     <= held_written;
      buffered_r <= buffered_written;
      pending_r  <= pending_written;
    end
  end

  assign o_group_valid = coded && (release_write || i_op.flush);
  assign o_group = group;

  // Assertions
`ifndef SYNTHESIS
  a_run_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      coded && i_op.write_out && lead_ones && held_now |-> pending_now != RUN_LIMIT)
  else $error("gve_cabac_carry: pending 0xFF count overflowed");

  a_carry_needs_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      coded && i_op.write_out && lead_carry |-> held_now)
  else $error("gve_cabac_carry: carry with no buffered byte");

  a_flush_carry_needs_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      coded && i_op.flush && i_op.carry |-> held_written)
  else $error("gve_cabac_carry: flush carry with no buffered byte");
`endif

endmodule
