// Candidate buffer

module gve_fetch_cand_buf
  import gve_pkg::*;
  import gve_fetch_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    // Packets and tables
    input  logic               i_packet_start,
    input  ctu_key_t           i_packet_key,
    output logic               o_table_free,
    output logic               o_table_idx,
    input  logic               i_release,
    input  ctu_key_t           i_release_key,
    output logic               o_release_hit,
    input  logic               i_winner_set,
    input  ctu_key_t           i_winner_key,
    input  logic               i_winner_inter,
    input  logic               i_winner_cand,
    output logic               o_winner_valid,
    output logic               o_winner_inter,
    output logic               o_winner_cand,
    // Stream writes
    input  logic               i_beat_valid,
    input  cand_beat_t         i_beat,
    output logic               o_beat_ready,
    // Frees
    input  logic               i_free_valid,
    input  ctu_key_t           i_free_key,
    input  record_idx_t        i_free_record,
    input  logic        [ 1:0] i_free_cands,
    output logic               o_free_ready,
    // Reads
    input  ctu_key_t           i_lookup_key   [2],
    input  record_idx_t        i_lookup_record[2],
    input  logic        [ 1:0] i_lookup_cand,
    input  logic        [ 1:0] i_lookup_chroma,
    output logic        [ 1:0] o_lookup_found,
    output cand_block_t        o_lookup_head  [2],
    input  cand_block_t        i_next_block   [2],
    output cand_block_t        o_next_block   [2],
    input  logic        [ 1:0] i_read_valid,
    input  cand_block_t        i_read_block   [2],
    input  logic        [ 2:0] i_read_beat    [2],
    output logic        [63:0] o_read_data    [2],
    output logic        [ 1:0] o_phase
);

  localparam int CHAINS = RECORDS * 4;
  localparam int CHAIN_W = 7;

  // Chains of a record: luma of candidate 0 and 1, then chroma of 0 and 1
  function automatic logic [4:0] chain_blocks(record_idx_t record, logic chroma);
    if (record == record_idx_t'(RECORD_32)) begin
      return chroma ? 5'd8 : 5'd16;
    end else if (record == 5'd0 || record == 5'd5 || record == 5'd10 || record == 5'd15) begin
      return chroma ? 5'd2 : 5'd4;
    end else begin
      return 5'd1;
    end
  endfunction

  logic [1:0] phase_r;
  logic [1:0] phase_last_r;

  // Tables
  logic [CAND_TABLES-1:0] table_valid_r;
  ctu_key_t table_key_r[CAND_TABLES];
  logic [CAND_TABLES-1:0] winner_valid_r;
  logic [CAND_TABLES-1:0] winner_inter_r;
  logic [CAND_TABLES-1:0] winner_cand_r;
  logic [CHAINS-1:0] head_valid_r[CAND_TABLES];
  cand_block_t head_r[CAND_TABLES][CHAINS];
  logic alloc_ptr_r;
  logic write_table_r;
  logic [CAND_TABLES-1:0] release_hit;
  logic [CAND_TABLES-1:0] winner_hit;
  logic [CAND_TABLES-1:0] free_hit;
  logic [CAND_TABLES-1:0][RECORDS-1:0][CAND_MAX-1:0] drop_r;

  // Blocks
  logic [CAND_BLOCKS-1:0] free_map_r;
  logic [CAND_BLOCKS-1:0] free_map_nxt;
  logic [CAND_BLOCKS-1:0] owner_r[CAND_TABLES];
  logic [CAND_BLOCKS-1:0] owner_nxt[CAND_TABLES];
  logic [CHAINS-1:0] head_valid_nxt[CAND_TABLES];
  cand_block_t next_r[CAND_BLOCKS];

  // Writer
  logic block_start;
  logic [CAND_BLOCKS-1:0] class_free;
  logic class_any;
  cand_block_t class_block;
  cand_block_t write_block;
  cand_block_t current_block_r;
  logic [3:0] write_position;
  logic write_aligned;
  logic write_fire;
  logic [CHAIN_W-1:0] write_chain;
  logic [1:0] write_bank;
  logic [CAND_WORD_W-1:0] write_word;
  logic write_drop;
  logic drop_fire;
  logic accept_fire;
  logic [4:0] section_blocks_r;
  logic cut_valid_r;
  logic cut_table_r;
  logic [CHAIN_W-1:0] cut_chain_r;
  logic [4:0] cut_blocks_r;
  logic walk_cut;
  logic written_table_r;
  logic write_done_r;
  record_idx_t write_record_r;
  logic [1:0] write_section_r;

  // Free engine
  logic walking_r;
  logic walk_table_r;
  record_idx_t walk_record_r;
  logic [1:0] walk_cands_r;
  logic [1:0] walk_section_r;
  logic chain_active_r;
  cand_block_t walk_block_r;
  logic [4:0] walk_left_r;
  logic [CHAIN_W-1:0] walk_chain;
  logic walk_section_ready;
  logic walk_complete;
  logic walk_step;
  logic walk_abort;

  // Banks
  logic [63:0] bank_rdata[CAND_BANKS];
  logic [CAND_WORD_W-1:0] read_word[2];
  logic [1:0] read_bank[2];

  // Rotate bank ownership: bank (phase + r) belongs to the writer for r = 0
  // and to read port r - 1 otherwise
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      phase_last_r <= '0;
    end else begin
      phase_r <= add_mod3(phase_r, 2'd1);
      phase_last_r <= phase_r;
    end
  end

  assign o_phase = phase_r;

  // Match keys against the tables
  for (genvar table_idx = 0; table_idx < CAND_TABLES; table_idx++) begin : g_match
    assign release_hit[table_idx] = i_release && table_valid_r[table_idx]
        && (table_key_r[table_idx] == i_release_key);
    assign winner_hit[table_idx] = i_winner_set && table_valid_r[table_idx]
        && (table_key_r[table_idx] == i_winner_key);
    assign free_hit[table_idx] = table_valid_r[table_idx] && (table_key_r[table_idx] == i_free_key);
  end

  assign o_release_hit = (release_hit != '0);
  assign o_table_free = !table_valid_r[alloc_ptr_r];
  assign o_table_idx = alloc_ptr_r;
  assign o_winner_valid = winner_valid_r[write_table_r] || !table_valid_r[write_table_r];
  assign o_winner_inter = winner_inter_r[write_table_r] && table_valid_r[write_table_r];
  assign o_winner_cand = winner_cand_r[write_table_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_valid_r <= '0;
      winner_valid_r <= '0;
      alloc_ptr_r <= 1'b0;
      write_table_r <= 1'b0;
    end else if (i_flush) begin
      table_valid_r <= '0;
      winner_valid_r <= '0;
      alloc_ptr_r <= 1'b0;
      write_table_r <= 1'b0;
    end else begin
      for (int table_idx = 0; table_idx < CAND_TABLES; table_idx++) begin
        if (release_hit[table_idx]) begin
          table_valid_r[table_idx] <= 1'b0;
        end
        if (winner_hit[table_idx] && !winner_valid_r[table_idx]) begin
          winner_valid_r[table_idx] <= 1'b1;
        end
      end
      if (i_packet_start) begin
        table_valid_r[alloc_ptr_r] <= 1'b1;
        winner_valid_r[alloc_ptr_r] <= 1'b0;
        alloc_ptr_r <= !alloc_ptr_r;
        write_table_r <= alloc_ptr_r;
      end
    end
  end

  // Mark the candidates of each accepted free, so that their sections still to
  // come are dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
    end else begin
      if (i_free_valid && o_free_ready) begin
        for (int table_idx = 0; table_idx < CAND_TABLES; table_idx++) begin
          if (free_hit[table_idx]) begin
            drop_r[table_idx][i_free_record] <= drop_r[table_idx][i_free_record] | i_free_cands;
          end
        end
      end
      if (i_packet_start) begin
        drop_r[alloc_ptr_r] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_packet_start) begin
      table_key_r[alloc_ptr_r] <= i_packet_key;
    end
    for (int table_idx = 0; table_idx < CAND_TABLES; table_idx++) begin
      if (winner_hit[table_idx] && !winner_valid_r[table_idx]) begin
        winner_inter_r[table_idx] <= i_winner_inter;
        winner_cand_r[table_idx]  <= i_winner_cand;
      end
    end
  end

  // Pick a free block whose first beat falls in the writer's bank this cycle
  always_comb begin
    for (int block = 0; block < CAND_BLOCKS; block++) begin
      class_free[block] = free_map_r[block] && (BLOCK_PHASE[block] == phase_r);
    end
    class_any   = (class_free != '0);
    class_block = '0;
    for (int block = CAND_BLOCKS - 1; block >= 0; block--) begin
      if (class_free[block]) begin
        class_block = cand_block_t'(block);
      end
    end
  end

  // Write stream beats into their chains
  assign block_start = (i_beat.index[2:0] == 3'd0);
  assign write_block = block_start ? class_block : current_block_r;
  assign write_position = {2'b00, BLOCK_PHASE[write_block]} + {1'b0, i_beat.index[2:0]};
  assign write_bank = stripe_bank(write_position);
  assign write_word = BLOCK_WORD[write_block] + CAND_WORD_W'(stripe_row(write_position));
  assign write_aligned = block_start ? class_any : (write_bank == phase_r);
  assign write_drop = !table_valid_r[i_beat.table_idx]
      || drop_r[i_beat.table_idx][i_beat.record][i_beat.cand];
  assign o_beat_ready = write_aligned || write_drop;
  assign write_fire = i_beat_valid && write_aligned && !write_drop;
  assign drop_fire = i_beat_valid && write_drop;
  assign accept_fire = write_fire || drop_fire;
  assign write_chain = {i_beat.record, i_beat.chroma, i_beat.cand};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_table_r <= 1'b0;
      write_record_r  <= '0;
      write_section_r <= '0;
      write_done_r    <= 1'b0;
    end else if (i_flush) begin
      written_table_r <= 1'b0;
      write_record_r  <= '0;
      write_section_r <= '0;
      write_done_r    <= 1'b0;
    end else if (accept_fire) begin
      written_table_r <= i_beat.table_idx;
      write_record_r  <= i_beat.record;
      write_section_r <= {i_beat.chroma, i_beat.cand};
      write_done_r    <= i_beat.section_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_fire) begin
      current_block_r <= write_block;
      if (block_start && i_beat.index != '0) begin
        next_r[current_block_r] <= write_block;
      end
    end
  end

  // Count the blocks of the section being written
  // A free can cut a section that is being written. Its later beats are then
  // dropped, and the blocks it did take are recorded for the free engine.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      section_blocks_r <= '0;
      cut_valid_r <= 1'b0;
    end else if (i_flush) begin
      section_blocks_r <= '0;
      cut_valid_r <= 1'b0;
    end else begin
      if (accept_fire && i_beat.index == '0) begin
        section_blocks_r <= 5'(write_fire);
      end else if (write_fire && block_start) begin
        section_blocks_r <= section_blocks_r + 1'b1;
      end
      if (drop_fire && table_valid_r[i_beat.table_idx] && !release_hit[i_beat.table_idx]
          && i_beat.section_last && i_beat.index != '0 && section_blocks_r != '0) begin
        cut_valid_r <= 1'b1;
      end else if (walk_cut || release_hit[cut_table_r]) begin
        cut_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (drop_fire && i_beat.section_last) begin
      cut_table_r  <= i_beat.table_idx;
      cut_chain_r  <= write_chain;
      cut_blocks_r <= section_blocks_r;
    end
  end

  // A chain is complete once the writer has moved past it or written its
  // last beat
  function automatic logic chain_complete(logic table_idx, record_idx_t record,
                                          logic [1:0] section);
    return (table_idx != written_table_r) || (record < write_record_r)
        || ((record == write_record_r) && ((section < write_section_r)
        || (section == write_section_r && write_done_r)));
  endfunction

  // Release a chain a block per cycle once the writer has passed it
  assign walk_chain = {walk_record_r, walk_section_r};
  assign walk_complete = chain_complete(walk_table_r, walk_record_r, walk_section_r);
  assign walk_section_ready = walk_cands_r[walk_section_r[0]]
      && head_valid_r[walk_table_r][walk_chain];
  assign walk_abort = walking_r && release_hit[walk_table_r];
  assign walk_step = walking_r && chain_active_r && !walk_abort;
  assign walk_cut = walking_r && !chain_active_r && walk_section_ready && walk_complete && cut_valid_r
      && (cut_table_r == walk_table_r) && (cut_chain_r == walk_chain);
  assign o_free_ready = !walking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walking_r <= 1'b0;
      chain_active_r <= 1'b0;
    end else if (i_flush || walk_abort) begin
      walking_r <= 1'b0;
      chain_active_r <= 1'b0;
    end else if (i_free_valid && o_free_ready) begin
      walking_r <= (free_hit != '0);
      chain_active_r <= 1'b0;
    end else if (walking_r && !chain_active_r) begin
      if (!walk_section_ready) begin
        if (walk_section_r == 2'd3) begin
          walking_r <= 1'b0;
        end
      end else if (walk_complete) begin
        chain_active_r <= 1'b1;
      end
    end else if (walk_step && walk_left_r == 5'd1) begin
      chain_active_r <= 1'b0;
      if (walk_section_r == 2'd3) begin
        walking_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_free_valid && o_free_ready) begin
      walk_table_r   <= free_hit[1];
      walk_record_r  <= i_free_record;
      walk_cands_r   <= i_free_cands;
      walk_section_r <= '0;
    end else if (walking_r && !chain_active_r) begin
      walk_block_r <= head_r[walk_table_r][walk_chain];
      walk_left_r  <= walk_cut ? cut_blocks_r : chain_blocks(walk_record_r, walk_section_r[1]);
      if (!walk_section_ready) begin
        walk_section_r <= walk_section_r + 1'b1;
      end
    end else if (walk_step) begin
      walk_block_r <= next_r[walk_block_r];
      walk_left_r  <= walk_left_r - 1'b1;
      if (walk_left_r == 5'd1) begin
        walk_section_r <= walk_section_r + 1'b1;
      end
    end
  end

  // Keep the free map, owners and chain heads
  always_comb begin
    free_map_nxt   = free_map_r;
    owner_nxt      = owner_r;
    head_valid_nxt = head_valid_r;

    if (walk_step) begin
      free_map_nxt[walk_block_r] = 1'b1;
      owner_nxt[walk_table_r][walk_block_r] = 1'b0;
      if (walk_left_r == 5'd1) begin
        head_valid_nxt[walk_table_r][walk_chain] = 1'b0;
      end
    end

    if (write_fire && block_start) begin
      free_map_nxt[write_block] = 1'b0;
      owner_nxt[i_beat.table_idx][write_block] = 1'b1;
      if (i_beat.index == '0) begin
        head_valid_nxt[i_beat.table_idx][write_chain] = 1'b1;
      end
    end

    // A release also returns a block that the writer takes in the same cycle
    for (int table_idx = 0; table_idx < CAND_TABLES; table_idx++) begin
      if (release_hit[table_idx]) begin
        free_map_nxt = free_map_nxt | owner_nxt[table_idx];
        owner_nxt[table_idx] = '0;
        head_valid_nxt[table_idx] = '0;
      end
    end

    if (i_packet_start) begin
      head_valid_nxt[alloc_ptr_r] = '0;
    end

    if (i_flush) begin
      free_map_nxt = '1;
      for (int table_idx = 0; table_idx < CAND_TABLES; table_idx++) begin
        owner_nxt[table_idx] = '0;
        head_valid_nxt[table_idx] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_map_r <= '1;
      for (int table_idx = 0; table_idx < CAND_TABLES; table_idx++) begin
        owner_r[table_idx] <= '0;
        head_valid_r[table_idx] <= '0;
      end
    end else begin
      free_map_r   <= free_map_nxt;
      owner_r      <= owner_nxt;
      head_valid_r <= head_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_fire && block_start && i_beat.index == '0) begin
      head_r[i_beat.table_idx][write_chain] <= write_block;
    end
  end

  // Serve read lookups
  for (genvar port = 0; port < 2; port++) begin : g_port
    logic [1:0] table_match;
    logic table_sel;
    logic [CHAIN_W-1:0] chain;
    logic [3:0] position;

    for (genvar table_idx = 0; table_idx < CAND_TABLES; table_idx++) begin : g_table
      assign table_match[table_idx] = table_valid_r[table_idx]
          && (table_key_r[table_idx] == i_lookup_key[port]);
    end

    assign table_sel = table_match[1];
    assign chain = {i_lookup_record[port], i_lookup_chroma[port], i_lookup_cand[port]};
    assign o_lookup_found[port] = (table_match != '0) && head_valid_r[table_sel][chain]
        && chain_complete(
        table_sel, i_lookup_record[port], {i_lookup_chroma[port], i_lookup_cand[port]}
    );
    assign o_lookup_head[port] = head_r[table_sel][chain];
    assign o_next_block[port] = next_r[i_next_block[port]];

    assign position = {2'b00, BLOCK_PHASE[i_read_block[port]]} + {1'b0, i_read_beat[port]};
    assign read_bank[port] = stripe_bank(position);
    assign read_word[port] = BLOCK_WORD[i_read_block[port]] + CAND_WORD_W'(stripe_row(position));
    assign o_read_data[port] = bank_rdata[add_mod3(phase_last_r, 2'(port+1))];
  end

  // Drive the banks
  for (genvar bank = 0; bank < CAND_BANKS; bank++) begin : g_bank
    logic [1:0] owner;
    logic enable;
    logic write_enable;
    logic [CAND_WORD_W-1:0] addr;

    // Owner r of bank k satisfies (phase + r) mod 3 == k
    assign owner = add_mod3(2'(bank), (phase_r == 2'd0) ? 2'd0 : 2'(3'd3 - {1'b0, phase_r}));

    always_comb begin
      enable = 1'b0;
      write_enable = 1'b0;
      addr = write_word;
      case (owner)
        2'd0: begin
          enable = write_fire;
          write_enable = write_fire;
        end
        2'd1: begin
          enable = i_read_valid[0];
          addr   = read_word[0];
        end
        default: begin
          enable = i_read_valid[1];
          addr   = read_word[1];
        end
      endcase
    end

    gve_ram_sp #(
        .WIDTH(64),
        .DEPTH(CAND_BANK_WORDS),
        .MACRO("fakeram7_128x64")
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (enable),
        .i_we   (write_enable),
        .i_addr (addr),
        .i_wdata(i_beat.data),
        .o_rdata(bank_rdata[bank])
    );
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_fire |-> table_valid_r[i_beat.table_idx])
  else $error("gve_fetch_cand_buf: write to a released table");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_fire && block_start |-> free_map_r[write_block])
  else $error("gve_fetch_cand_buf: block allocated twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_fire |-> write_bank == phase_r)
  else $error("gve_fetch_cand_buf: write outside the writer's bank");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid[0] |-> read_bank[0] == add_mod3(
      phase_r, 2'd1
  ))
  else $error("gve_fetch_cand_buf: read port 0 outside its bank");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid[1] |-> read_bank[1] == add_mod3(
      phase_r, 2'd2
  ))
  else $error("gve_fetch_cand_buf: read port 1 outside its bank");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_fire && table_valid_r[i_beat.table_idx] && !release_hit[i_beat.table_idx]
      && i_beat.section_last && i_beat.index != '0 && section_blocks_r != '0 |-> !cut_valid_r)
  else $error("gve_fetch_cand_buf: second cut section before the first was freed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_step |-> !free_map_r[walk_block_r])
  else $error("gve_fetch_cand_buf: block freed twice");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_packet_start |-> !table_valid_r[alloc_ptr_r])
  else $error("gve_fetch_cand_buf: table allocated while in use");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (owner_r[0] & owner_r[1]) == '0 && (free_map_r & (owner_r[0] | owner_r[1])) == '0)
  else $error("gve_fetch_cand_buf: block both free and owned");
`endif

endmodule
