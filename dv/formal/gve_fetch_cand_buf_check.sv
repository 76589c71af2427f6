// Block ownership checker of the candidate buffer

module gve_fetch_cand_buf_check
  import gve_fetch_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_flush,
    input logic                          i_allocate,
    input logic                          i_allocate_table,
    input logic        [            6:0] i_allocate_chain,
    input cand_block_t                   i_allocate_block,
    input logic                          i_free,
    input logic                          i_free_table,
    input logic        [            6:0] i_free_chain,
    input cand_block_t                   i_free_block,
    input logic                          i_free_last,
    input logic        [            1:0] i_release,
    input logic        [CAND_BLOCKS-1:0] i_free_map
);

  localparam int CHAIN_W = 7;

  // Shadow owner of each block: its table and chain
  logic [CAND_BLOCKS-1:0] owned_r;
  logic [CAND_BLOCKS-1:0] owner_table_r;
  logic [CHAIN_W-1:0] owner_chain_r[CAND_BLOCKS];
  logic allocate_taken;
  logic free_foreign;
  logic chain_left;

  // Follow every allocation, free, release and flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      owned_r <= '0;
    end else begin
      for (int block = 0; block < CAND_BLOCKS; block++) begin
        if (owned_r[block] && i_release[owner_table_r[block]]) begin
          owned_r[block] <= 1'b0;
        end
      end
      if (i_free) begin
        owned_r[i_free_block] <= 1'b0;
      end
      // A release returns a block that its table takes in the same cycle
      if (i_allocate && !i_release[i_allocate_table]) begin
        owned_r[i_allocate_block] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_allocate) begin
      owner_table_r[i_allocate_block] <= i_allocate_table;
      owner_chain_r[i_allocate_block] <= i_allocate_chain;
    end
  end

  assign allocate_taken = i_allocate && owned_r[i_allocate_block]
      && !i_release[owner_table_r[i_allocate_block]];
  assign free_foreign = i_free && !(owned_r[i_free_block]
      && owner_table_r[i_free_block] == i_free_table && owner_chain_r[i_free_block] == i_free_chain);

  // Look for a block that its chain still holds after the chain's last free
  always_comb begin
    chain_left = 1'b0;
    for (int block = 0; block < CAND_BLOCKS; block++) begin
      if (owned_r[block] && block != int'(i_free_block) && owner_table_r[block] == i_free_table
          && owner_chain_r[block] == i_free_chain) begin
        chain_left = 1'b1;
      end
    end
  end

  // Proof form
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assert (!allocate_taken);
      assert (!free_foreign);
      assert (!(i_free && i_free_last) || !chain_left);
      assert (i_free_map == ~owned_r);
    end
  end

  // Show the step at which the harness first allocates a block
  always_comb begin
    if (i_rst_n) begin
      cover (i_allocate);
    end
  end
`elsif SYNTHESIS
`else
  a_allocate_free_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_allocate |-> !allocate_taken)
  else
    $error(
        "gve_fetch_cand_buf_check: block %0d allocated while its chain holds it", i_allocate_block
    );

  a_free_own_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> !free_foreign)
  else
    $error(
        "gve_fetch_cand_buf_check: block %0d freed by a chain that does not hold it", i_free_block
    );

  a_chain_emptied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free && i_free_last |-> !chain_left)
  else
    $error(
        "gve_fetch_cand_buf_check: chain %0d of table %0d keeps a block after its free",
        i_free_chain,
        i_free_table
    );

  a_free_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_map == ~owned_r)
  else $error("gve_fetch_cand_buf_check: free map disagrees with the blocks held by chains");
`endif

endmodule
