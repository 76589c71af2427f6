// Fetch source read port

module gve_fetch_src_port
  import gve_pkg::*;
  import gve_fetch_pkg::*;
#(
    parameter int unsigned WORDS = RING_WORDS
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_cmd_valid,
    input  block_cmd_t              i_cmd,
    input  block_form_e             i_cmd_form,
    output logic                    o_cmd_ready,
    input  logic        [SLOTS-1:0] i_slot_valid,
    input  ctu_key_t                i_slot_key  [SLOTS],
    output logic                    o_read_valid,
    output logic                    o_read_slot,
    output word_addr_t              o_read_addr,
    input  logic                    i_read_grant,
    input  src_word_t               i_read_data [SLOTS],
    output logic                    o_beat_valid,
    output row_beat_t               o_beat,
    input  logic                    i_beat_ready
);

  localparam int unsigned RING_PTR_W = $clog2(WORDS);
  // The counts get a spare bit for a ring of 2^n - 1 words, so that the
  // overflow check is not constant
  localparam int unsigned RING_COUNT_W = $clog2(WORDS + 2);
  localparam logic [RING_COUNT_W-1:0] RING_LIMIT = RING_COUNT_W'(WORDS);

  // Keep at least four block descriptors, because a FIFO of three entries
  // cannot hold the count check of gve_fifo
  localparam int unsigned DESC_DEPTH = (WORDS > 4) ? WORDS : 4;

  // Command being issued
  logic cmd_valid_r;
  block_cmd_t cmd_r;
  logic cmd_free;
  logic cmd_take;
  logic cmd_slot_r;
  logic [1:0] slot_match;
  logic [2:0] issue_strip_r;
  logic [1:0] issue_column_r;
  logic issue_last;
  logic issue_step;
  logic [1:0] cmd_width_m1;
  logic desc_push_ready;

  // Word requests and ring
  logic read_valid_r;
  logic read_slot_r;
  word_addr_t read_addr_r;
  logic read_fire;
  logic [RING_COUNT_W-1:0] owned_r;
  logic [RING_COUNT_W-1:0] owned_nxt;
  logic granted_r;
  logic granted_slot_r;
  src_word_t ring_r[WORDS];
  logic [RING_PTR_W-1:0] ring_write_r;
  logic [RING_PTR_W-1:0] ring_read_r;
  logic [RING_COUNT_W-1:0] filled_r;
  logic [RING_COUNT_W-1:0] filled_nxt;

  // Emitter
  logic desc_valid;
  block_cmd_t desc;
  block_form_e desc_form;
  logic [1:0] free_count;
  logic two_words;
  src_word_t word_next;
  pix_row_t row_column;
  pix_row_t row_sub;
  logic desc_pop;
  logic [2:0] emit_strip_r;
  logic [1:0] emit_row_r;
  logic [1:0] emit_column_r;
  logic [1:0] desc_width_m1;
  logic [1:0] word_offset;
  logic word_free;
  logic strip_ready;
  logic emit;
  logic strip_done;
  logic block_done;
  logic beat_valid_r;
  row_beat_t beat_r;
  logic [RING_PTR_W-1:0] word_index;
  src_word_t word;
  pix_row_t row_upper;
  pix_row_t row_lower;
  pix_row_t samples;
  logic [1:0] word_row;
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_count;
  logic unused_desc;

  // Step a ring pointer, wrapping at the ring size
  function automatic logic [RING_PTR_W-1:0] ring_next(logic [RING_PTR_W-1:0] pointer,
                                                      logic [1:0] step);
    logic [RING_PTR_W:0] sum;
    sum = {1'b0, pointer} + (RING_PTR_W + 1)'(step);
    return (sum >= (RING_PTR_W + 1)'(WORDS)) ? RING_PTR_W'(sum - (RING_PTR_W + 1)'(WORDS)) :
        RING_PTR_W'(sum);
  endfunction

  // Take a command once its CTU is in a slot, as the previous one issues its
  // last word
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_match
    assign slot_match[slot] = i_slot_valid[slot] && (i_slot_key[slot] == i_cmd.key);
  end

  assign cmd_free = !cmd_valid_r || (issue_step && issue_last);
  assign o_cmd_ready = cmd_free && (slot_match != '0) && desc_push_ready;
  assign cmd_take = i_cmd_valid && o_cmd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
    end else if (i_flush) begin
      cmd_valid_r <= 1'b0;
    end else if (cmd_take) begin
      cmd_valid_r <= 1'b1;
    end else if (issue_step && issue_last) begin
      cmd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_take) begin
      cmd_r <= i_cmd;
      cmd_slot_r <= slot_match[1];
    end
  end

  // Request the words of each strip in column order
  // A word is owned from its request until the last beat that reads it, and
  // the ring bounds the owned words. A word freed in this cycle already counts
  // as free, so a 32-wide strip can follow the previous one without a gap.
  assign cmd_width_m1 = cmd_r.quarter ? 2'd0 : (2'd1 << cmd_r.width_log2) - 2'd1;
  assign issue_last = (issue_strip_r == cmd_r.strips_minus1) && (issue_column_r == cmd_width_m1);
  assign read_fire = read_valid_r && i_read_grant;
  assign issue_step = cmd_valid_r && (!read_valid_r || read_fire)
      && ((owned_r < RING_LIMIT) || word_free);
  assign word_free = (free_count != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_strip_r  <= '0;
      issue_column_r <= '0;
    end else if (i_flush || cmd_take) begin
      issue_strip_r  <= '0;
      issue_column_r <= '0;
    end else if (issue_step) begin
      if (issue_column_r == cmd_width_m1) begin
        issue_column_r <= '0;
        issue_strip_r  <= issue_strip_r + 1'b1;
      end else begin
        issue_column_r <= issue_column_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else if (i_flush) begin
      read_valid_r <= 1'b0;
    end else if (issue_step) begin
      read_valid_r <= 1'b1;
    end else if (read_fire) begin
      read_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_step) begin
      read_slot_r <= cmd_slot_r;
      read_addr_r <= cmd_r.base + (cmd_r.chroma_pitch ? {2'b00, issue_strip_r, 1'b0} :
          {1'b0, issue_strip_r, 2'b00}) + word_addr_t'(issue_column_r);
    end
  end

  assign o_read_valid = read_valid_r;
  assign o_read_slot  = read_slot_r;
  assign o_read_addr  = read_addr_r;

  // Hand the block to the emitter as it is taken
  gve_fifo #(
      .WIDTH($bits(block_form_e) + $bits(block_cmd_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(cmd_take),
      .o_push_ready(desc_push_ready),
      .i_push_data ({i_cmd_form, i_cmd}),
      .o_pop_valid (desc_valid),
      .i_pop_ready (desc_pop),
      .o_pop_data  ({desc_form, desc}),
      .o_count     (desc_count)
  );

  // Capture words the cycle after their grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r <= 1'b0;
    end else if (i_flush) begin
      granted_r <= 1'b0;
    end else begin
      granted_r <= read_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_fire) begin
      granted_slot_r <= read_slot_r;
    end
    if (granted_r) begin
      ring_r[ring_write_r] <= i_read_data[granted_slot_r];
    end
  end

  // Track owned and filled words
  assign desc_width_m1 = desc.quarter ? 2'd0 : (2'd1 << desc.width_log2) - 2'd1;

  always_comb begin
    owned_nxt  = owned_r;
    filled_nxt = filled_r;
    if (issue_step) begin
      owned_nxt = owned_nxt + 1'b1;
    end
    if (granted_r) begin
      filled_nxt = filled_nxt + 1'b1;
    end
    owned_nxt  = owned_nxt - RING_COUNT_W'(free_count);
    filled_nxt = filled_nxt - RING_COUNT_W'(free_count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
      filled_r <= '0;
      ring_write_r <= '0;
      ring_read_r <= '0;
    end else if (i_flush) begin
      owned_r <= '0;
      filled_r <= '0;
      ring_write_r <= '0;
      ring_read_r <= '0;
    end else begin
      owned_r  <= owned_nxt;
      filled_r <= filled_nxt;
      if (granted_r) begin
        ring_write_r <= ring_next(ring_write_r, 2'd1);
      end
      if (word_free) begin
        ring_read_r <= ring_next(ring_read_r, free_count);
      end
    end
  end

  // Emit the strip in raster order
  // A 4x4 block sends rows 0 and 1, then rows 2 and 3, from one half of its
  // word. The column, row and sub forms read the first one or two words of
  // the ring and send a single beat per word pair or word.
  assign two_words = (desc_form == FORM_SUB) || (desc_form == FORM_COLUMN);
  assign word_offset = (emit_row_r == 2'd3 || desc_form != FORM_RASTER) ? 2'd0 : emit_column_r;
  assign strip_ready = desc_valid
      && (filled_r > RING_COUNT_W'(word_offset) + RING_COUNT_W'(two_words));
  assign emit = strip_ready && (!beat_valid_r || i_beat_ready);

  always_comb begin
    free_count = '0;
    strip_done = 1'b0;
    case (desc_form)
      FORM_ROW: begin
        free_count = 2'(emit);
        strip_done = 1'b1;
      end
      FORM_COLUMN: begin
        free_count = emit ? 2'd2 : 2'd0;
        strip_done = 1'b1;
      end
      FORM_SUB: begin
        free_count = (emit && emit_row_r[0]) ? 2'd2 : 2'd0;
        strip_done = emit_row_r[0];
      end
      default: begin
        free_count = 2'(emit && (desc.quarter ? (emit_row_r == 2'd1) : (emit_row_r == 2'd3)));
        strip_done = desc.quarter ? (emit_row_r == 2'd1) :
            (emit_row_r == 2'd3) && (emit_column_r == desc_width_m1);
      end
    endcase
  end

  assign block_done = strip_done && (desc_form == FORM_ROW || desc_form == FORM_COLUMN
      || emit_strip_r == desc.strips_minus1);
  assign desc_pop = emit && block_done;

  assign word_index = ring_next(ring_read_r, word_offset);
  assign word = ring_r[word_index];
  assign word_next = ring_r[ring_next(ring_read_r, 2'd1)];
  assign word_row = desc.quarter ? {emit_row_r[0], 1'b0} : emit_row_r;
  assign row_lower = word[word_row*LANES*PIX_W+:LANES*PIX_W];
  assign row_upper = word[(32'(word_row)+1)*LANES*PIX_W+:LANES*PIX_W];

  // Gather the column and subsampled beats
  always_comb begin
    for (int lane = 0; lane < LANES / 2; lane++) begin
      row_column[lane] = word[(lane*LANES+LANES-1)*PIX_W+:PIX_W];
      row_column[LANES/2+lane] = word_next[(lane*LANES+LANES-1)*PIX_W+:PIX_W];
      row_sub[lane] = word[(32'(emit_row_r[0])*2*LANES+2*lane)*PIX_W+:PIX_W];
      row_sub[LANES/2+lane] = word_next[(32'(emit_row_r[0])*2*LANES+2*lane)*PIX_W+:PIX_W];
    end
  end

  always_comb begin
    samples = row_lower;
    case (desc_form)
      FORM_ROW: samples = word[3*LANES*PIX_W+:LANES*PIX_W];
      FORM_COLUMN: samples = row_column;
      FORM_SUB: samples = row_sub;
      default: begin
        if (desc.quarter) begin
          if (desc.half) begin
            samples = {row_upper[7:4], row_lower[7:4]};
          end else begin
            samples = {row_upper[3:0], row_lower[3:0]};
          end
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_strip_r  <= '0;
      emit_row_r    <= '0;
      emit_column_r <= '0;
    end else if (i_flush) begin
      emit_strip_r  <= '0;
      emit_row_r    <= '0;
      emit_column_r <= '0;
    end else if (emit) begin
      if (block_done) begin
        emit_strip_r  <= '0;
        emit_row_r    <= '0;
        emit_column_r <= '0;
      end else if (strip_done) begin
        emit_strip_r  <= emit_strip_r + 1'b1;
        emit_row_r    <= '0;
        emit_column_r <= '0;
      end else if (desc_form == FORM_SUB) begin
        emit_row_r <= 2'd1;
      end else if (!desc.quarter && emit_column_r != desc_width_m1) begin
        emit_column_r <= emit_column_r + 1'b1;
      end else begin
        emit_column_r <= '0;
        emit_row_r    <= emit_row_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else if (i_flush) begin
      beat_valid_r <= 1'b0;
    end else if (emit) begin
      beat_valid_r <= 1'b1;
    end else if (i_beat_ready) begin
      beat_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      beat_r.tag <= desc.tag;
      beat_r.samples <= samples;
      beat_r.last <= block_done;
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat = beat_r;
  assign unused_desc = ^{desc.key, desc.base, desc.chroma_pitch, desc_count, cmd_r.tag, cmd_r.half};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready && !i_flush |=> o_beat_valid && $stable(
      o_beat
  ))
  else $error("gve_fetch_src_port: beat changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_read_valid && !i_read_grant && !i_flush |=> o_read_valid && $stable(
      o_read_addr
  ) && $stable(
      o_read_slot
  ))
  else $error("gve_fetch_src_port: word request changed before its grant");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) owned_r <= RING_LIMIT)
  else $error("gve_fetch_src_port: prefetch ring overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) filled_r <= owned_r)
  else $error("gve_fetch_src_port: more words filled than requested");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_match))
  else $error("gve_fetch_src_port: CTU held in both slots");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_valid_r |-> i_slot_valid[cmd_slot_r] && i_slot_key[cmd_slot_r] == cmd_r.key)
  else $error("gve_fetch_src_port: slot released while its CTU is read");
`endif

endmodule
