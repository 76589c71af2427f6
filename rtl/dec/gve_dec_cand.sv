// Inter candidates of the CTU in decision

module gve_dec_cand
  import gve_pkg::*;
  import gve_dec_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    // CTU in decision
    input  ctu_tag_t                  i_ctu,
    input  logic                      i_start,
    input  logic                      i_active,
    // Entries from fetch, one per record
    input  logic                      i_cu_cand_valid,
    output logic                      o_cu_cand_ready,
    input  cu_cand_t                  i_cu_cand,
    // Entries of the 8x8 CU, the quadrant's 16x16 CU and the 32x32 CU
    input  logic         [ZIDX_W-1:0] i_cu_zidx,
    input  logic         [ZIDX_W-1:0] i_next_zidx,
    input  logic         [       1:0] i_quad,
    output cand_set_t                 o_cu,
    output cand_set_t                 o_next,
    output cand_set_t                 o_quad,
    output cand_set_t                 o_ctu,
    // Frees: losers at a decision, a winner after its last chroma job, a
    // winner whose node is split
    input  logic                      i_lose_valid,
    input  free_req_t                 i_lose,
    output logic                      o_lose_room,
    input  logic                      i_win_valid,
    input  free_req_t                 i_win,
    output logic                      o_win_room,
    input  logic                      i_node_valid,
    input  free_req_t                 i_node,
    output logic                      o_node_room,
    // Every candidate of the undecided 8x8 CUs of a stopped quadrant
    input  logic                      i_cancel_valid,
    input  logic         [       1:0] i_cancel_quad,
    input  logic         [       3:0] i_cancel_cus,
    output logic                      o_free_idle,
    output logic                      o_cand_free_valid,
    output cand_free_t                o_cand_free,
    input  logic                      i_cand_free_ready,
    // Luma winner of the 32x32 CU
    input  logic                      i_winner_valid,
    input  logic                      i_winner_inter,
    input  logic                      i_winner_cand,
    output logic                      o_cand_winner_valid,
    output cand_winner_t              o_cand_winner
);

  localparam int unsigned ENTRIES = 21;
  localparam int unsigned ENTRY_W = 5;
  localparam int unsigned ENTRY_16 = 16;
  localparam int unsigned ENTRY_32 = 20;

  // A count of 3 marks an entry that has not arrived yet
  localparam logic [1:0] COUNT_NONE = 2'd3;

  function automatic logic [ENTRY_W-1:0] entry_of(input cu_size_e size,
                                                  input logic [ZIDX_W-1:0] zidx);
    case (size)
      CU_8: return ENTRY_W'(zidx);
      CU_16: return ENTRY_W'(ENTRY_16) + ENTRY_W'(zidx[3:2]);
      default: return ENTRY_W'(ENTRY_32);
    endcase
  endfunction

  // Entry table
  logic [ENTRIES-1:0][1:0] count_r;
  mv_t [ENTRIES-1:0][CAND_MAX-1:0] mv_r;
  logic entry_take;
  logic [ENTRY_W-1:0] entry_index;

  assign o_cu_cand_ready = i_active && (i_cu_cand.job == i_ctu.job) &&
      (i_cu_cand.addr == i_ctu.addr);
  assign entry_take = i_cu_cand_valid && o_cu_cand_ready;
  assign entry_index = entry_of(i_cu_cand.size, i_cu_cand.zidx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      count_r <= {ENTRIES{COUNT_NONE}};
    end else if (i_start) begin
      count_r <= {ENTRIES{COUNT_NONE}};
    end else if (entry_take) begin
      count_r[entry_index] <= i_cu_cand.count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (entry_take) mv_r[entry_index] <= i_cu_cand.mv;
  end

  // Lookups
  function automatic cand_set_t set_of(input logic [ENTRY_W-1:0] index);
    return '{known: count_r[index] != COUNT_NONE, count: count_r[index], mv: mv_r[index]};
  endfunction

  assign o_cu   = set_of(ENTRY_W'(i_cu_zidx));
  assign o_next = set_of(ENTRY_W'(i_next_zidx));
  assign o_quad = set_of(ENTRY_W'(ENTRY_16) + ENTRY_W'(i_quad));
  assign o_ctu  = set_of(ENTRY_W'(ENTRY_32));

  // Frees wait in one register per source and leave one at a time
  logic lose_valid_r;
  free_req_t lose_r;
  logic win_valid_r;
  free_req_t win_r;
  logic node_valid_r;
  free_req_t node_r;
  logic free_valid_r;
  free_req_t free_r;
  logic free_load;
  logic [3:0] cancel_r;
  logic [1:0] cancel_quad_r;
  logic [1:0] cancel_next;
  logic [3:0] cancel_rest;

  assign free_load = !free_valid_r || i_cand_free_ready;

  // Cancelled CUs leave one at a time, the lowest first
  always_comb begin
    cancel_next = '0;
    for (int i = 3; i >= 0; i--) begin
      if (cancel_r[i]) cancel_next = 2'(i);
    end
    cancel_rest = cancel_r;
    cancel_rest[cancel_next] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lose_valid_r <= 1'b0;
      win_valid_r  <= 1'b0;
      node_valid_r <= 1'b0;
      free_valid_r <= 1'b0;
      cancel_r     <= '0;
    end else begin
      if (free_load) begin
        free_valid_r <= lose_valid_r || win_valid_r || node_valid_r || (cancel_r != '0);
        if (lose_valid_r) lose_valid_r <= 1'b0;
        else if (win_valid_r) win_valid_r <= 1'b0;
        else if (node_valid_r) node_valid_r <= 1'b0;
        else cancel_r <= cancel_rest;
      end
      if (i_lose_valid) lose_valid_r <= 1'b1;
      if (i_win_valid) win_valid_r <= 1'b1;
      if (i_node_valid) node_valid_r <= 1'b1;
      if (i_cancel_valid) cancel_r <= i_cancel_cus;
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_load) begin
      if (lose_valid_r) free_r <= lose_r;
      else if (win_valid_r) free_r <= win_r;
      else if (node_valid_r) free_r <= node_r;
      else free_r <= '{size: CU_8, zidx: {cancel_quad_r, cancel_next}, cands: '1};
    end
    if (i_lose_valid) lose_r <= i_lose;
    if (i_win_valid) win_r <= i_win;
    if (i_node_valid) node_r <= i_node;
    if (i_cancel_valid) cancel_quad_r <= i_cancel_quad;
  end

  assign o_lose_room = !lose_valid_r;
  assign o_win_room = !win_valid_r;
  assign o_node_room = !node_valid_r;
  assign o_free_idle = !lose_valid_r && !win_valid_r && !node_valid_r && !free_valid_r &&
      (cancel_r == '0);

  assign o_cand_free_valid = free_valid_r;
  assign o_cand_free = '{
          job: i_ctu.job,
          addr: i_ctu.addr,
          size: free_r.size,
          zidx: free_r.zidx,
          cands: free_r.cands
      };

  // Winner naming, one cycle after the 32x32 luma decision
  logic winner_valid_r;
  logic winner_inter_r;
  logic winner_cand_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      winner_valid_r <= 1'b0;
    end else begin
      winner_valid_r <= i_winner_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_winner_valid) begin
      winner_inter_r <= i_winner_inter;
      winner_cand_r  <= i_winner_cand && i_winner_inter;
    end
  end

  assign o_cand_winner_valid = winner_valid_r;
  assign o_cand_winner = '{
          job: i_ctu.job,
          addr: i_ctu.addr,
          inter: winner_inter_r,
          cand: winner_cand_r
      };

  // Entries are looked up by position, and only the job and address of the CTU are compared
  logic unused_fields;
  assign unused_fields = ^{i_ctu.x, i_ctu.y, i_ctu.first, i_ctu.last, i_cu_cand.ctu_last};

  // Assertions
`ifndef SYNTHESIS
  a_entry_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      entry_take |-> count_r[entry_index] == COUNT_NONE)
  else $error("second candidate entry for one CU");

  a_entry_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      entry_take |-> i_cu_cand.count <= 2'(CAND_MAX))
  else $error("candidate entry with more than two candidates");

  a_lose_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_lose_valid |-> !lose_valid_r && i_lose.cands != '0)
  else $error("loser free without room");

  a_win_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_win_valid |-> !win_valid_r && i_win.cands != '0)
  else $error("winner free without room");

  a_node_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_node_valid |-> !node_valid_r && i_node.cands != '0)
  else $error("node free without room");

  a_cancel_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_cancel_valid |-> cancel_r == '0 && i_cancel_cus != '0)
  else $error("cancel of a stopped quadrant while another one is in progress");

  a_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_cand_free_valid && !i_cand_free_ready |=> o_cand_free_valid && $stable(
      o_cand_free
  ))
  else $error("free request changed while stalled");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> o_free_idle)
  else $error("CTU started with frees of the previous one waiting");
`endif

endmodule
