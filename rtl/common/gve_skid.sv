// Two-entry skid buffer

module gve_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic             out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] out_data_nxt;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic [WIDTH-1:0] skid_data_nxt;

  logic             active_r;
  logic             in_fire;
  logic             out_free;

  // Hold off transfers while in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // Handshakes
  assign o_ready  = active_r && !skid_valid_r;
  assign in_fire  = i_valid && o_ready;
  assign out_free = !out_valid_r || i_ready;

  // Next state
  always_comb begin
    out_valid_nxt  = out_valid_r;
    out_data_nxt   = out_data_r;
    skid_valid_nxt = skid_valid_r;
    skid_data_nxt  = skid_data_r;

    if (out_free) begin
      if (skid_valid_r) begin
        out_valid_nxt  = 1'b1;
        out_data_nxt   = skid_data_r;
        skid_valid_nxt = 1'b0;
      end else begin
        out_valid_nxt = in_fire;
        if (in_fire) begin
          out_data_nxt = i_data;
        end
      end
    end else if (in_fire) begin
      skid_valid_nxt = 1'b1;
      skid_data_nxt  = i_data;
    end

    if (i_flush) begin
      out_valid_nxt  = 1'b0;
      skid_valid_nxt = 1'b0;
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  // Data registers
  always_ff @(posedge i_clk) begin
    out_data_r  <= out_data_nxt;
    skid_data_r <= skid_data_nxt;
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

  // Assertions
`ifndef SYNTHESIS
  logic out_stalled;
  logic in_stalled;

  assign out_stalled = o_valid && !i_ready && !i_flush;
  assign in_stalled  = i_valid && !o_ready && !i_flush;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_stalled |=> o_valid && $stable(
      o_data
  ))
  else $error("gve_skid: output changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_stalled |=> i_flush || (i_valid && $stable(
      i_data
  )))
  else $error("gve_skid: producer withdrew or changed a stalled transfer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r)
  else $error("gve_skid: skid entry held without an output entry");
`endif

endmodule
