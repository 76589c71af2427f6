// Neighbor store reference fetch

module gve_nbr_ref
  import gve_pkg::*;
  import gve_nbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input gve_job_pkg::job_desc_t i_job_table[gve_job_pkg::QUEUE_DEPTH],
    input logic [REF_PORTS-1:0] i_req_valid,
    input ref_req_t [REF_PORTS-1:0] i_req,
    output logic [REF_PORTS-1:0] o_req_ready,
    output logic [REF_PORTS-1:0] o_beat_valid,
    output ref_beat_t [REF_PORTS-1:0] o_beat,
    input logic [REF_PORTS-1:0] i_beat_ready,
    input logic i_pending_valid,
    input commit_t i_pending,
    input logic i_pending_more,
    input logic i_final_valid,
    input job_idx_t i_final_job,
    input logic [CTU_ADDR_W-1:0] i_final_addr,
    output logic o_plane_req,
    output plane_addr_t o_plane_addr,
    input logic i_plane_gnt,
    input pix_row_t i_plane_rdata,
    output logic o_top_req,
    output top_addr_t o_top_addr,
    input logic i_top_gnt,
    input pix_row_t i_top_rdata,
    input pix_t [CTU_ROWS_LUMA-1:0] i_left_luma,
    input pix_t [1:0][CTU_ROWS_CHROMA-1:0] i_left_chroma,
    input pix_t [2:0] i_corner
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned BLOCK_W = 4;
  localparam int unsigned PIC_BLOCK_W = PIC_DIM_W - 3;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_STEPS
  } state_e;

  typedef enum logic [1:0] {
    PH_CORNER,
    PH_LEFT,
    PH_ABOVE
  } phase_e;

  typedef enum logic [1:0] {
    RAM_NONE,
    RAM_PLANE,
    RAM_TOP
  } ram_e;

  typedef enum logic [1:0] {
    FILL_CORNER,
    FILL_FULL,
    FILL_LOW,
    FILL_HIGH
  } fill_e;

  typedef logic signed [BLOCK_W-1:0] block_t;

  // Request geometry, fixed while its steps run
  typedef struct packed {
    logic                   chroma;
    logic                   cr;
    logic [1:0]             comp_index;
    block_coord_t           cbx;
    block_coord_t           cby;
    logic [ZIDX_W-1:0]      zidx;
    logic [BEAT_W-1:0]      side_beats;
    logic [CTU_COORD_W-1:0] ctu_x;
    logic [PIC_BLOCK_W-1:0] ctu_bx;
    logic [PIC_BLOCK_W-1:0] ctu_by;
    logic [PIC_BLOCK_W-1:0] width_blocks;
    logic [PIC_BLOCK_W-1:0] height_blocks;
    logic                   left_ok;
    logic                   above_ok;
    logic                   above_left_ok;
    logic                   above_right_ok;
  } geometry_t;

  // Step passed to the assembly stage
  typedef struct packed {
    logic                  valid;
    logic [REF_PORT_W-1:0] port;
    ram_e                  ram;
    fill_e                 fill;
    logic [2:0]            lane;
    pix_row_t              samples;
    logic [LANES-1:0]      avail;
    logic                  complete;
    logic                  last;
  } step_t;

  state_e state_r;
  state_e state_nxt;
  phase_e phase_r;
  phase_e phase_nxt;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] beat_nxt;
  logic half_r;
  logic half_nxt;
  logic [REF_PORT_W-1:0] port_r;
  logic [REF_PORT_W-1:0] port_nxt;
  logic [REF_PORT_W-1:0] priority_r;
  logic [REF_PORT_W-1:0] priority_nxt;
  ref_req_t req_r;
  geometry_t geo_r;
  geometry_t geo_setup;
  step_t step_r;
  step_t step;
  pix_row_t hold_r;
  logic [LANES-1:0] hold_avail_r;
  logic pre_allowed_r;
  logic pre_allowed_nxt;
  logic [LANES/2-1:0][PIX_W-1:0] half_samples;

  logic [REF_PORTS-1:0] eligible;
  logic grant_any;
  logic [REF_PORT_W-1:0] grant_port;
  logic step_needs_ram;
  logic step_go;
  logic step_last;
  ram_e step_ram;
  plane_addr_t step_plane_addr;
  top_addr_t step_top_addr;
  logic [REF_PORTS-1:0] out_push;
  ref_beat_t out_beat;
  logic [REF_PORTS-1:0] out_space;
  logic [OUT_COUNT_W-1:0] out_count[REF_PORTS];
  logic presel_only;

  // Block availability relative to the CTU origin
  // Only the position fields of the geometry are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic block_available(input geometry_t geo, input block_t dx,
                                           input block_t dy);
    /* verilator lint_on UNUSEDSIGNAL */
    logic inside_ok;
    logic order_ok;
    logic [PIC_BLOCK_W-1:0] pic_bx;
    logic [PIC_BLOCK_W-1:0] pic_by;

    // Widen the offsets by concatenation. Slang types a part-select of a signed typedef as signed, so
    // synthesis sign-extends it wherever it is widened, where the language and Verilator zero-extend.
    pic_bx = geo.ctu_bx + {{(PIC_BLOCK_W - BLOCK_W + 1) {1'b0}}, dx[BLOCK_W-2:0]};
    pic_by = geo.ctu_by + {{(PIC_BLOCK_W - BLOCK_W + 1) {1'b0}}, dy[BLOCK_W-2:0]};
    inside_ok = (dx[BLOCK_W-1] || (pic_bx < geo.width_blocks))
        && (dy[BLOCK_W-1] || (pic_by < geo.height_blocks));

    if (dy >= block_t'(CTU_BLOCKS)) begin
      order_ok = 1'b0;
    end else if (dy[BLOCK_W-1]) begin
      if (dx[BLOCK_W-1]) begin
        order_ok = geo.above_left_ok;
      end else if (dx < block_t'(CTU_BLOCKS)) begin
        order_ok = geo.above_ok;
      end else begin
        order_ok = geo.above_right_ok;
      end
    end else if (dx[BLOCK_W-1]) begin
      order_ok = geo.left_ok;
    end else if (dx < block_t'(CTU_BLOCKS)) begin
      order_ok = block_zidx(dx[1:0], dy[1:0]) < geo.zidx;
    end else begin
      order_ok = 1'b0;
    end

    return inside_ok && order_ok;
  endfunction

  // Compute the geometry of the loaded request
  always_comb begin
    // Only the geometry fields of the job entry are read
    /* verilator lint_off UNUSEDSIGNAL */
    gve_job_pkg::job_desc_t job;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CTU_COORD_W-1:0] width_ctus;
    logic [CTU_ADDR_W-1:0] above_addr;
    logic [CTU_ADDR_W-1:0] first;
    logic [CTU_ADDR_W-1:0] addr;

    job = i_job_table[req_r.ctu.job];
    width_ctus = CTU_COORD_W'((job.width + PIC_DIM_W'(CTU_SIZE - 1)) >> CTU_LOG2);
    addr = req_r.ctu.addr;
    first = job.first_ctu;
    above_addr = addr - CTU_ADDR_W'(width_ctus);

    geo_setup.chroma = (req_r.comp != COMP_Y);
    geo_setup.cr = (req_r.comp == COMP_CR);
    geo_setup.comp_index = req_r.comp;
    geo_setup.cbx = zidx_x(req_r.zidx);
    geo_setup.cby = zidx_y(req_r.zidx);
    geo_setup.zidx = req_r.zidx;
    if (req_r.comp == COMP_Y) begin
      geo_setup.side_beats = BEAT_W'(2) << req_r.size;
    end else begin
      geo_setup.side_beats = BEAT_W'(1) << req_r.size;
    end
    geo_setup.ctu_x = req_r.ctu.x;
    geo_setup.ctu_bx = {req_r.ctu.x, 2'b00};
    geo_setup.ctu_by = {req_r.ctu.y, 2'b00};
    geo_setup.width_blocks = job.width[PIC_DIM_W-1:3];
    geo_setup.height_blocks = job.height[PIC_DIM_W-1:3];
    geo_setup.left_ok = (req_r.ctu.x != '0) && (addr - 1'b1 >= first);
    geo_setup.above_ok = (req_r.ctu.y != '0) && (above_addr >= first);
    geo_setup.above_left_ok = (req_r.ctu.x != '0) && (req_r.ctu.y != '0)
        && (above_addr - 1'b1 >= first);
    geo_setup.above_right_ok = (req_r.ctu.y != '0) && (req_r.ctu.x + 1'b1 < width_ctus)
        && (above_addr + 1'b1 >= first);
  end

  // Hold pre-selection until the CTUs above are final. The permission is
  // registered, so it is cleared whenever the head is accepted or absent.
  always_comb begin
    // Only the geometry fields of the job entry and the CTU tag are read
    /* verilator lint_off UNUSEDSIGNAL */
    gve_job_pkg::job_desc_t job;
    ref_req_t head;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CTU_COORD_W-1:0] width_ctus;
    logic [CTU_ADDR_W-1:0] needed;

    head = i_req[REF_PORT_PRE];
    job = i_job_table[head.ctu.job];
    width_ctus = CTU_COORD_W'((job.width + PIC_DIM_W'(CTU_SIZE - 1)) >> CTU_LOG2);
    needed = head.ctu.addr - CTU_ADDR_W'(width_ctus);
    if (head.ctu.x + 1'b1 < width_ctus) begin
      needed = needed + 1'b1;
    end

    pre_allowed_nxt = i_req_valid[REF_PORT_PRE] && ((head.ctu.y == '0) || (needed < job.first_ctu)
        || (i_final_valid && (i_final_job == head.ctu.job) && (i_final_addr >= needed)));
    if (i_flush || (o_req_ready[REF_PORT_PRE] && i_req_valid[REF_PORT_PRE])) begin
      pre_allowed_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_allowed_r <= 1'b0;
    end else begin
      pre_allowed_r <= pre_allowed_nxt;
    end
  end

  // Pick the next request in rotating order
  always_comb begin
    eligible = '0;
    for (int port = 0; port < REF_PORTS; port++) begin
      if (port == REF_PORT_PRE) begin
        eligible[port] = i_req_valid[port] && pre_allowed_r;
      end else begin
        eligible[port] = i_req_valid[port] &&
            !(i_pending_valid && commit_holds(i_pending, i_pending_more, i_req[port].ctu,
                                              i_req[port].zidx, i_req[port].comp != COMP_Y));
      end
    end

    grant_any  = 1'b0;
    grant_port = '0;
    for (int offset = REF_PORTS - 1; offset >= 0; offset--) begin
      int candidate;
      candidate = int'(priority_r) + offset;
      if (candidate >= REF_PORTS) begin
        candidate = candidate - REF_PORTS;
      end
      if (eligible[candidate]) begin
        grant_any  = 1'b1;
        grant_port = REF_PORT_W'(candidate);
      end
    end

    o_req_ready = '0;
    if (state_r == ST_IDLE && grant_any) begin
      o_req_ready[grant_port] = 1'b1;
    end
  end

  assign presel_only = (port_r == REF_PORT_W'(REF_PORT_PRE));

  // Decode the current step
  always_comb begin
    block_t dx;
    block_t dy;
    block_t tile;
    logic [4:0] luma_row;
    logic [3:0] chroma_row;
    logic [TOP_ADDR_W-1:0] chroma_base;

    step = '0;
    step.port = port_r;
    step_ram = RAM_NONE;
    step_plane_addr = '0;
    step_top_addr = '0;
    step_last = 1'b0;
    chroma_base = geo_r.cr ? TOP_ADDR_W'(TOP_CR_BASE) : TOP_ADDR_W'(TOP_CB_BASE);
    dx = '0;
    dy = '0;
    tile = '0;
    luma_row = '0;
    chroma_row = '0;

    case (phase_r)
      PH_CORNER: begin
        dx = block_t'({2'b00, geo_r.cbx}) - 1'b1;
        dy = block_t'({2'b00, geo_r.cby}) - 1'b1;
        step.fill = FILL_CORNER;
        step.complete = 1'b1;
        step.avail[0] = block_available(geo_r, dx, dy);
        luma_row = {geo_r.cby, 3'b000} - 1'b1;
        chroma_row = {geo_r.cby, 2'b00} - 1'b1;
        if (geo_r.cbx == '0 && geo_r.cby == '0) begin
          step.samples[0] = i_corner[geo_r.comp_index];
        end else if (geo_r.cbx == '0) begin
          step.samples[0] = geo_r.chroma ? i_left_chroma[geo_r.cr][chroma_row]
              : i_left_luma[luma_row];
        end else if (geo_r.cby == '0) begin
          step_ram = RAM_TOP;
          if (geo_r.chroma) begin
            step_top_addr = chroma_base + TOP_ADDR_W'({geo_r.ctu_x, 1'b0})
                + (TOP_ADDR_W'(geo_r.cbx - 1'b1) >> 1);
            step.lane = (geo_r.cbx == 2'd2) ? 3'd7 : 3'd3;
          end else begin
            step_top_addr = TOP_ADDR_W'({geo_r.ctu_x, 2'b00}) + TOP_ADDR_W'(geo_r.cbx) - 1'b1;
            step.lane = 3'd7;
          end
        end else begin
          step_ram = RAM_TOP;
          if (geo_r.chroma) begin
            step_top_addr = column_chroma_word(geo_r.cr, geo_r.cbx - 1'b1, chroma_row[3]);
            step.lane = chroma_row[2:0];
          end else begin
            step_top_addr = column_luma_word(geo_r.cbx - 1'b1, luma_row[4:3]);
            step.lane = luma_row[2:0];
          end
        end
      end

      // Left of the CTU from flip-flops, inside it from the column words. A
      // chroma beat that starts halfway down a word is rotated, and its lower
      // half, which lies below the CU in a block not yet coded, is unavailable.
      PH_LEFT: begin
        step.fill = FILL_FULL;
        step.complete = 1'b1;
        dx = block_t'({2'b00, geo_r.cbx}) - 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          if (geo_r.chroma) begin
            chroma_row = {geo_r.cby, 2'b00} + 4'({beat_r, 3'b000}) + 4'(lane);
            dy = block_t'({2'b00, geo_r.cby}) + block_t'({beat_r, 1'b0}) + block_t'(lane / 4);
            step.samples[lane] = i_left_chroma[geo_r.cr][chroma_row];
          end else begin
            luma_row = {geo_r.cby, 3'b000} + 5'({beat_r, 3'b000}) + 5'(lane);
            dy = block_t'({2'b00, geo_r.cby}) + block_t'(beat_r);
            step.samples[lane] = i_left_luma[luma_row];
          end
          step.avail[lane] = block_available(geo_r, dx, dy);
        end
        chroma_row = {geo_r.cby, 2'b00} + 4'({beat_r, 3'b000});
        luma_row   = {geo_r.cby, 3'b000} + 5'({beat_r, 3'b000});
        if (geo_r.cbx != '0) begin
          step_ram = RAM_TOP;
          if (geo_r.chroma) begin
            step_top_addr = column_chroma_word(geo_r.cr, geo_r.cbx - 1'b1, chroma_row[3]);
            step.lane = {chroma_row[2], 2'b00};
          end else begin
            step_top_addr = column_luma_word(geo_r.cbx - 1'b1, luma_row[4:3]);
          end
        end
      end

      default: begin
        dy = block_t'({2'b00, geo_r.cby}) - 1'b1;
        if (geo_r.chroma) begin
          tile = block_t'({2'b00, geo_r.cbx}) + block_t'({beat_r, 1'b0}) + block_t'(half_r);
          step.fill = half_r ? FILL_HIGH : FILL_LOW;
          step.complete = half_r;
          for (int lane = 0; lane < LANES / 2; lane++) begin
            step.avail[lane] = block_available(geo_r, tile, dy);
          end
          if (geo_r.cby == '0) begin
            step_ram = RAM_TOP;
            // Widen the tile by concatenation, as the offsets in block_available
            step_top_addr = chroma_base + TOP_ADDR_W'({geo_r.ctu_x, 1'b0})
                + {{(TOP_ADDR_W - BLOCK_W + 1) {1'b0}}, tile[BLOCK_W-1:1]};
            step.lane = tile[0] ? 3'd4 : 3'd0;
          end else if (tile < block_t'(CTU_BLOCKS)) begin
            step_ram = RAM_PLANE;
            step_plane_addr = chroma_word(geo_r.cr, ({geo_r.cby, 1'b0} - 1'b1), tile[1:0]);
            step.lane = 3'd4;
          end
        end else begin
          dx = block_t'({2'b00, geo_r.cbx}) + block_t'(beat_r);
          step.fill = FILL_FULL;
          step.complete = 1'b1;
          step.avail = {LANES{block_available(geo_r, dx, dy)}};
          if (geo_r.cby == '0) begin
            step_ram = RAM_TOP;
            step_top_addr = TOP_ADDR_W'({geo_r.ctu_x, 2'b00}) + TOP_ADDR_W'(dx);
          end else if (dx < block_t'(CTU_BLOCKS)) begin
            step_ram = RAM_PLANE;
            step_plane_addr = luma_word(({geo_r.cby, 3'b000} - 1'b1), dx[1:0]);
          end
        end
        step_last = (beat_r == geo_r.side_beats - 1'b1) && (!geo_r.chroma || half_r);
      end
    endcase

    step.ram   = step_ram;
    step.last  = step_last;
    step.valid = 1'b1;
  end

  // Issue a step when its output has room and its RAM is granted
  always_comb begin
    for (int port = 0; port < REF_PORTS; port++) begin
      out_space[port] = (out_count[port] <= OUT_COUNT_W'(OUT_DEPTH - 2));
    end
  end

  assign step_needs_ram = (step_ram != RAM_NONE);
  assign o_plane_req = (state_r == ST_STEPS) && out_space[port_r] && (step_ram == RAM_PLANE);
  assign o_top_req = (state_r == ST_STEPS) && out_space[port_r] && (step_ram == RAM_TOP);
  assign o_plane_addr = step_plane_addr;
  assign o_top_addr = step_top_addr;
  assign step_go = (state_r == ST_STEPS) && out_space[port_r]
      && (!step_needs_ram || (o_plane_req && i_plane_gnt) || (o_top_req && i_top_gnt));

  // Walk the corner, the left column and the above row
  always_comb begin
    state_nxt = state_r;
    phase_nxt = phase_r;
    beat_nxt = beat_r;
    half_nxt = half_r;
    port_nxt = port_r;
    priority_nxt = priority_r;

    case (state_r)
      ST_IDLE: begin
        if (grant_any) begin
          state_nxt = ST_SETUP;
          port_nxt = grant_port;
          priority_nxt = (grant_port == REF_PORT_W'(REF_PORTS - 1)) ? '0 : grant_port + 1'b1;
        end
      end

      ST_SETUP: begin
        state_nxt = ST_STEPS;
        phase_nxt = PH_CORNER;
        beat_nxt  = '0;
        half_nxt  = 1'b0;
      end

      default: begin
        if (step_go) begin
          case (phase_r)
            PH_CORNER: begin
              phase_nxt = presel_only ? PH_ABOVE : PH_LEFT;
            end
            PH_LEFT: begin
              if (beat_r == geo_r.side_beats - 1'b1) begin
                phase_nxt = PH_ABOVE;
                beat_nxt  = '0;
              end else begin
                beat_nxt = beat_r + 1'b1;
              end
            end
            default: begin
              if (step_last) begin
                state_nxt = ST_IDLE;
              end else if (geo_r.chroma && !half_r) begin
                half_nxt = 1'b1;
              end else begin
                half_nxt = 1'b0;
                beat_nxt = beat_r + 1'b1;
              end
            end
          endcase
        end
      end
    endcase

    if (i_flush) begin
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      phase_r <= PH_CORNER;
      beat_r <= '0;
      half_r <= 1'b0;
      port_r <= '0;
      priority_r <= '0;
      step_r <= '0;
    end else begin
      state_r <= state_nxt;
      phase_r <= phase_nxt;
      beat_r <= beat_nxt;
      half_r <= half_nxt;
      port_r <= port_nxt;
      priority_r <= priority_nxt;
      step_r <= step_go ? step : '0;
      if (i_flush) begin
        step_r <= '0;
      end
    end
  end

  // Load the request and its geometry
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && grant_any) begin
      req_r <= i_req[grant_port];
    end
    if (state_r == ST_SETUP) begin
      geo_r <= geo_setup;
    end
  end

  // Assemble beats from the RAM word or the flop samples
  always_comb begin
    pix_row_t word;

    word = (step_r.ram == RAM_PLANE) ? i_plane_rdata : i_top_rdata;
    for (int lane = 0; lane < LANES / 2; lane++) begin
      half_samples[lane] = (step_r.ram == RAM_NONE) ? '0 : word[step_r.lane+3'(lane)];
    end

    out_beat = '0;
    out_beat.last = step_r.last;
    out_push = '0;

    case (step_r.fill)
      FILL_CORNER: begin
        out_beat.samples[0] = (step_r.ram == RAM_NONE) ? step_r.samples[0] : word[step_r.lane];
        out_beat.avail[0]   = step_r.avail[0];
      end
      FILL_FULL: begin
        for (int lane = 0; lane < LANES; lane++) begin
          out_beat.samples[lane] = (step_r.ram == RAM_NONE) ? step_r.samples[lane]
              : word[3'(lane)+{step_r.lane[2], 2'b00}];
        end
        out_beat.avail = step_r.avail;
      end
      default: begin
        out_beat.samples = hold_r;
        out_beat.avail   = hold_avail_r;
        for (int lane = 0; lane < LANES / 2; lane++) begin
          out_beat.samples[LANES/2+lane] = half_samples[lane];
          out_beat.avail[LANES/2+lane]   = step_r.avail[lane];
        end
      end
    endcase

    if (step_r.valid && step_r.complete) begin
      out_push[step_r.port] = 1'b1;
    end
  end

  // Keep the low half of a chroma beat
  always_ff @(posedge i_clk) begin
    if (step_r.valid && step_r.fill == FILL_LOW) begin
      hold_r <= '0;
      hold_avail_r <= '0;
      for (int lane = 0; lane < LANES / 2; lane++) begin
        hold_r[lane] <= half_samples[lane];
        hold_avail_r[lane] <= step_r.avail[lane];
      end
    end
  end

  // Output queues, one per core
  for (genvar port = 0; port < REF_PORTS; port++) begin : g_out
    logic unused_ready;

    gve_fifo #(
        .WIDTH($bits(ref_beat_t)),
        .DEPTH(OUT_DEPTH)
    ) u_out_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_push_valid(out_push[port]),
        .o_push_ready(unused_ready),
        .i_push_data (out_beat),
        .o_pop_valid (o_beat_valid[port]),
        .i_pop_ready (i_beat_ready[port]),
        .o_pop_data  (o_beat[port]),
        .o_count     (out_count[port])
    );
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar port = 0; port < REF_PORTS; port++) begin : g_assert
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_push[port] |-> out_count[port] < OUT_COUNT_W'(OUT_DEPTH))
    else $error("gve_nbr_ref: output queue overflow");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[port] && !o_req_ready[port] && !i_flush |=> i_flush || (i_req_valid[port]
        && $stable(
        i_req[port]
    )))
    else $error("gve_nbr_ref: request withdrawn or changed while stalled");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[REF_PORT_PRE] |-> (i_req[REF_PORT_PRE].comp == COMP_Y)
      && (zidx_y(
      i_req[REF_PORT_PRE].zidx
  ) == '0))
  else $error("gve_nbr_ref: pre-selection request below the CTU top row");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_ready))
  else $error("gve_nbr_ref: more than one request accepted");
`endif

endmodule
