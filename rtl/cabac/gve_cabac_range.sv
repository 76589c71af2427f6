// Arithmetic coder range stage

module gve_cabac_range
  import gve_pkg::*;
  import gve_cabac_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_advance,
    input  logic                         i_valid,
    input  coded_bin_t                   i_bin,
    input  logic                         i_mps,
    input  logic       [LPS_SCALE_W-1:0] i_lps_scale,
    output logic                         o_valid,
    output low_op_t                      o_op
);

  localparam range_t RANGE_START = range_t'(RANGE_INIT);
  localparam range_t RANGE_FLOOR = range_t'(RANGE_MIN);
  localparam range_t RANGE_CEILING = range_t'(RANGE_INIT);
  localparam range_t TERM_LPS = range_t'(2);
  localparam range_t LPS_OFFSET = range_t'(4);
  localparam bits_left_t BITS_START = bits_left_t'(BITS_LEFT_INIT);
  localparam bits_left_t BITS_WRITE = bits_left_t'(BITS_LEFT_WRITE);
  localparam bits_left_t BITS_BIAS = bits_left_t'(LOW_ALIGN_BIAS);
  localparam bits_left_t BYTE_BITS = bits_left_t'(8);
  localparam bits_left_t TAIL_BITS_TOP = bits_left_t'(24);
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned PRODUCT_W = LPS_SCALE_W + 4;

  range_t                        range_r;
  bits_left_t                    bits_left_r;
  logic                          valid_r;
  low_op_t                       op_r;

  range_t                        range_now;
  bits_left_t                    bits_now;
  logic       [   PRODUCT_W-1:0] lps_product;
  range_t                        range_lps;
  range_t                        range_mps;
  logic                          is_lps;
  range_t                        range_ctx;
  logic       [     SHIFT_W-1:0] shift_ctx;
  range_t                        range_term;
  logic       [BYPASS_LANES-1:0] bypass_value;
  logic       [    ADDEND_W-1:0] bypass_addend;

  range_t                        range_coded;
  logic       [     SHIFT_W-1:0] shift;
  logic       [    ADDEND_W-1:0] addend;
  logic       [     ALIGN_W-1:0] align;
  bits_left_t                    bits_shifted;
  logic                          write_out;
  bits_left_t                    bits_coded;
  logic                          flush;
  bits_left_t                    tail_bits;
  low_op_t                       op_nxt;
  logic                          coded;

  function automatic logic [SHIFT_W-1:0] renorm_shift(input range_t value);
    logic [SHIFT_W-1:0] amount;
    amount = '0;
    for (int i = 0; i < RANGE_W; i++) begin
      if (value[i]) begin
        amount = SHIFT_W'(RANGE_W - 1 - i);
      end
    end
    return amount;
  endfunction

  // Select the slice start state
  assign range_now = i_bin.start ? RANGE_START : range_r;
  assign bits_now = i_bin.start ? BITS_START : bits_left_r;

  // Split the range for a context bin
  assign lps_product = i_lps_scale * range_now[RANGE_W-1-:4];
  assign range_lps = range_t'(lps_product >> 3) + LPS_OFFSET;
  assign range_mps = range_now - range_lps;
  assign is_lps = i_bin.value != i_mps;
  assign range_ctx = is_lps ? range_lps : range_mps;
  assign shift_ctx = renorm_shift(range_ctx);

  // Terminating bin and bypass group
  assign range_term = range_now - TERM_LPS;
  assign bypass_value = i_bin.bypass >> (3'(BYPASS_LANES) - i_bin.bypass_count);
  assign bypass_addend = bypass_value * range_now;

  // Code one beat
  always_comb begin
    range_coded = range_now;
    shift = '0;
    addend = '0;
    align = bits_now - BITS_BIAS;
    flush = 1'b0;
    case (i_bin.kind)
      BIN_CTX: begin
        range_coded = range_ctx << shift_ctx;
        shift = shift_ctx;
        addend = is_lps ? ADDEND_W'(range_mps) : '0;
      end
      BIN_BYPASS: begin
        shift  = i_bin.bypass_count;
        addend = bypass_addend;
        align  = bits_now - bits_left_t'(i_bin.bypass_count) - BITS_BIAS;
      end
      BIN_TERM: begin
        if (i_bin.value) begin
          range_coded = TERM_LPS << (RANGE_W - 2);
          shift = SHIFT_W'(RANGE_W - 2);
          addend = ADDEND_W'(range_term);
          flush = 1'b1;
        end else if (!range_term[RANGE_W-1]) begin
          range_coded = range_term << 1;
          shift = SHIFT_W'(1);
        end else begin
          range_coded = range_term;
        end
      end
      default: begin
      end
    endcase
  end

  // Write out a byte once fewer than 12 bits are left
  assign bits_shifted = bits_now - bits_left_t'(shift);
  assign write_out = bits_shifted < BITS_WRITE;
  assign bits_coded = write_out ? bits_shifted + BYTE_BITS : bits_shifted;

  // Mask the flush tail down to its 24 - bitsLeft bits and place the stop bit
  assign tail_bits = TAIL_BITS_TOP - bits_coded;

  always_comb begin
    op_nxt.start = i_bin.start;
    op_nxt.addend = addend;
    op_nxt.align = align;
    op_nxt.write_out = write_out;
    op_nxt.flush = flush;
    op_nxt.tail_mask = ~({TAIL_W{1'b1}} >> tail_bits);
    op_nxt.tail_stop = TAIL_W'(1 << (TAIL_W - 1)) >> tail_bits;
    op_nxt.tail_two = tail_bits >= bits_left_t'(8);
    op_nxt.job = i_bin.job;
  end

  assign coded = i_advance && i_valid;

  // Coder state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      range_r     <= RANGE_START;
      bits_left_r <= BITS_START;
    end else if (coded) begin
      range_r     <= range_coded;
      bits_left_r <= bits_coded;
    end
  end

  // Stage register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= 1'b0;
    end else if (i_advance) begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (coded) begin
      op_r <= op_nxt;
    end
  end

  assign o_valid = valid_r;
  assign o_op = op_r;

  // Assertions
`ifndef SYNTHESIS
  a_range_coded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      coded |-> range_coded >= RANGE_FLOOR && range_coded <= RANGE_CEILING)
  else $error("gve_cabac_range: range %0d out of bounds after a bin", range_coded);

  a_range_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      range_r >= RANGE_FLOOR && range_r <= RANGE_CEILING)
  else $error("gve_cabac_range: range register %0d out of bounds", range_r);

  a_bits_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bits_left_r >= BITS_WRITE && bits_left_r <= BITS_START)
  else $error("gve_cabac_range: bitsLeft %0d out of bounds", bits_left_r);

  a_bypass_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      coded && i_bin.kind == BIN_BYPASS |->
      i_bin.bypass_count >= 3'd1 && i_bin.bypass_count <= 3'(BYPASS_LANES))
  else $error("gve_cabac_range: bypass beat with count %0d", i_bin.bypass_count);

  a_bin_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      coded |-> i_bin.kind inside {BIN_CTX, BIN_BYPASS, BIN_TERM})
  else $error("gve_cabac_range: unknown bin kind");
`endif

endmodule
