// Fetch source buffer

module gve_fetch_src_buf
  import gve_pkg::*;
  import gve_fetch_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_write_valid,
    input  logic                     i_write_slot,
    input  word_addr_t               i_write_addr,
    input  src_word_t                i_write_data,
    input  logic       [READERS-1:0] i_read_valid,
    input  logic       [READERS-1:0] i_read_slot,
    input  word_addr_t               i_read_addr  [READERS],
    output logic       [READERS-1:0] o_read_grant,
    output src_word_t                o_read_data  [  SLOTS]
);

  // Per-slot arbitration
  // Fetch writes fill a slot that no reader may touch, so the write never
  // meets a read of the same slot. Readers share a slot round robin.
  logic [READERS-1:0] request[SLOTS];
  logic [READERS-1:0] grant[SLOTS];
  logic [1:0] priority_r[SLOTS];
  logic [1:0] priority_nxt[SLOTS];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic enable;
    logic write_enable;
    word_addr_t addr;
    logic read_any;

    // Collect the requests for this slot
    for (genvar reader = 0; reader < READERS; reader++) begin : g_request
      assign request[slot][reader] = i_read_valid[reader] && (i_read_slot[reader] == 1'(slot));
    end

    // Grant one reader starting from the rotating priority
    always_comb begin
      grant[slot] = '0;
      priority_nxt[slot] = priority_r[slot];
      for (int step = 0; step < READERS; step++) begin
        int candidate;
        candidate = int'(priority_r[slot]) + step;
        if (candidate >= READERS) begin
          candidate = candidate - READERS;
        end
        if (grant[slot] == '0 && request[slot][candidate]) begin
          grant[slot][candidate] = 1'b1;
          priority_nxt[slot] = (candidate == READERS - 1) ? 2'd0 : 2'(candidate + 1);
        end
      end
      if (write_enable) begin
        grant[slot] = '0;
        priority_nxt[slot] = priority_r[slot];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        priority_r[slot] <= '0;
      end else begin
        priority_r[slot] <= priority_nxt[slot];
      end
    end

    // Drive the macro
    assign write_enable = i_write_valid && (i_write_slot == 1'(slot));
    assign read_any = (grant[slot] != '0);
    assign enable = write_enable || read_any;

    always_comb begin
      addr = i_write_addr;
      if (!write_enable) begin
        for (int reader = 0; reader < READERS; reader++) begin
          if (grant[slot][reader]) begin
            addr = i_read_addr[reader];
          end
        end
      end
    end

    gve_ram_sp #(
        .WIDTH(WORD_BITS),
        .DEPTH(SLOT_WORDS),
        .MACRO("fakeram7_64x256")
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (enable),
        .i_we   (write_enable),
        .i_addr (addr),
        .i_wdata(i_write_data),
        .o_rdata(o_read_data[slot])
    );
  end

  always_comb begin
    o_read_grant = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_read_grant = o_read_grant | grant[slot];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_write_valid && i_write_slot == 1'(slot) && request[slot] != '0))
    else $error("gve_fetch_src_buf: read of a slot that is being filled");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant[slot]))
    else $error("gve_fetch_src_buf: two readers granted one slot");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_read_grant & ~i_read_valid) == '0)
  else $error("gve_fetch_src_buf: grant without a request");
`endif

endmodule
