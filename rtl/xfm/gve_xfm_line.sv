// Line assembler and butterfly fold

module gve_xfm_line
  import gve_pkg::*;
  import gve_xfm_pkg::*;
#(
    parameter  int IN_W   = 9,
    localparam int OUT_W  = IN_W + 1,
    localparam int EVEN_W = IN_W + 2
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_flush,
    input  logic                               i_beat_valid,
    output logic                               o_beat_ready,
    input  logic       [LANES-1:0][  IN_W-1:0] i_beat,
    input  beat_meta_t                         i_beat_meta,
    output logic                               o_line_valid,
    input  logic                               i_line_ready,
    output logic       [ HALF-1:0][EVEN_W-1:0] o_even,
    output logic       [ HALF-1:0][ OUT_W-1:0] o_odd,
    output line_meta_t                         o_line_meta
);

  localparam int HOLD_BEATS = 3;
  localparam int LINE_MAX = HOLD_BEATS * LANES + LANES;

  logic       [HOLD_BEATS-1:0][ LANES-1:0][IN_W-1:0] hold_r;

  logic                                              line_valid_r;
  logic                                              line_valid_nxt;
  logic       [      HALF-1:0][EVEN_W-1:0]           even_r;
  logic       [      HALF-1:0][ OUT_W-1:0]           odd_r;
  line_meta_t                                        meta_r;

  logic       [  LINE_MAX-1:0][  IN_W-1:0]           sample;
  logic       [      HALF-1:0][ OUT_W-1:0]           sum;
  logic       [      HALF-1:0][EVEN_W-1:0]           even;
  logic       [      HALF-1:0][ OUT_W-1:0]           odd;
  logic                                              line_free;
  logic                                              hold_fire;
  logic                                              line_fire;

  // Take leading beats at once and the last one into a free line
  assign line_free    = !line_valid_r || i_line_ready;
  assign o_beat_ready = !i_beat_meta.last_beat || line_free;
  assign hold_fire    = i_beat_valid && !i_beat_meta.last_beat;
  assign line_fire    = i_beat_valid && i_beat_meta.last_beat && line_free;

  // Hold the leading beats of a line
  always_ff @(posedge i_clk) begin
    if (hold_fire) begin
      hold_r[i_beat_meta.beat] <= i_beat;
    end
  end

  // Gather the whole line
  always_comb begin
    sample = '0;
    case (i_beat_meta.line.block.size)
      TB_32: begin
        sample[0+:LANES]  = hold_r[0];
        sample[8+:LANES]  = hold_r[1];
        sample[16+:LANES] = hold_r[2];
        sample[24+:LANES] = i_beat;
      end
      TB_16: begin
        sample[0+:LANES] = hold_r[0];
        sample[8+:LANES] = i_beat;
      end
      default: begin
        sample[0+:LANES] = i_beat;
      end
    endcase
  end

  // Fold the line into sums and differences of mirrored samples
  always_comb begin
    sum = '0;
    odd = '0;
    case (i_beat_meta.line.block.size)
      TB_32: begin
        for (int n = 0; n < 16; n++) begin
          sum[n] = OUT_W'($signed(sample[n])) + OUT_W'($signed(sample[31-n]));
          odd[n] = OUT_W'($signed(sample[n])) - OUT_W'($signed(sample[31-n]));
        end
      end
      TB_16: begin
        for (int n = 0; n < 8; n++) begin
          sum[n] = OUT_W'($signed(sample[n])) + OUT_W'($signed(sample[15-n]));
          odd[n] = OUT_W'($signed(sample[n])) - OUT_W'($signed(sample[15-n]));
        end
      end
      TB_8: begin
        for (int n = 0; n < 4; n++) begin
          sum[n] = OUT_W'($signed(sample[n])) + OUT_W'($signed(sample[7-n]));
          odd[n] = OUT_W'($signed(sample[n])) - OUT_W'($signed(sample[7-n]));
        end
      end
      default: begin
        // Two 4-point lines: lanes 0 to 3 fold into entries 0 and 1, lanes 4 to 7 into 8 and 9
        for (int n = 0; n < 2; n++) begin
          sum[n]   = OUT_W'($signed(sample[n])) + OUT_W'($signed(sample[3-n]));
          odd[n]   = OUT_W'($signed(sample[n])) - OUT_W'($signed(sample[3-n]));
          sum[8+n] = OUT_W'($signed(sample[4+n])) + OUT_W'($signed(sample[7-n]));
          odd[8+n] = OUT_W'($signed(sample[4+n])) - OUT_W'($signed(sample[7-n]));
        end
      end
    endcase
  end

  // Fold the sums again for the even outputs. The rows of output 4j are
  // symmetric and those of output 4j + 2 antisymmetric, so the symmetric part
  // goes to entries 0 to 7 and the antisymmetric part to 8 to 15, and an even
  // output needs half as many products.
  always_comb begin
    even = '0;
    case (i_beat_meta.line.block.size)
      TB_32: begin
        for (int n = 0; n < 8; n++) begin
          even[n]   = EVEN_W'($signed(sum[n])) + EVEN_W'($signed(sum[15-n]));
          even[8+n] = EVEN_W'($signed(sum[n])) - EVEN_W'($signed(sum[15-n]));
        end
      end
      TB_16: begin
        for (int n = 0; n < 4; n++) begin
          even[n]   = EVEN_W'($signed(sum[n])) + EVEN_W'($signed(sum[7-n]));
          even[8+n] = EVEN_W'($signed(sum[n])) - EVEN_W'($signed(sum[7-n]));
        end
      end
      TB_8: begin
        for (int n = 0; n < 2; n++) begin
          even[n]   = EVEN_W'($signed(sum[n])) + EVEN_W'($signed(sum[3-n]));
          even[8+n] = EVEN_W'($signed(sum[n])) - EVEN_W'($signed(sum[3-n]));
        end
      end
      default: begin
        // The second 4-point line goes to entries 4 and 12
        even[0]  = EVEN_W'($signed(sum[0])) + EVEN_W'($signed(sum[1]));
        even[8]  = EVEN_W'($signed(sum[0])) - EVEN_W'($signed(sum[1]));
        even[4]  = EVEN_W'($signed(sum[8])) + EVEN_W'($signed(sum[9]));
        even[12] = EVEN_W'($signed(sum[8])) - EVEN_W'($signed(sum[9]));
      end
    endcase
  end

  // Load the line register
  always_comb begin
    line_valid_nxt = line_valid_r && !i_line_ready;
    if (line_fire) begin
      line_valid_nxt = 1'b1;
    end
    if (i_flush) begin
      line_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
    end else begin
      line_valid_r <= line_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_fire) begin
      even_r <= even;
      odd_r  <= odd;
      meta_r <= i_beat_meta.line;
    end
  end

  assign o_line_valid = line_valid_r;
  assign o_even       = even_r;
  assign o_odd        = odd_r;
  assign o_line_meta  = meta_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line_valid && !i_line_ready && !i_flush |=> o_line_valid && $stable(
      o_even
  ) && $stable(
      o_odd
  ) && $stable(
      o_line_meta
  ))
  else $error("gve_xfm_line: line changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && !o_beat_ready && !i_flush |=> i_beat_valid && $stable(
      i_beat
  ) && $stable(
      i_beat_meta
  ))
  else $error("gve_xfm_line: beat changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> i_beat_meta.beat <= last_beat_of(
      i_beat_meta.line.block.size
  ))
  else $error("gve_xfm_line: beat index beyond the line");
`endif

endmodule
