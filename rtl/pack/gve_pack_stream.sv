// Packer slice header and byte packing

module gve_pack_stream
  import gve_pack_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic                   i_run_valid,
    output logic                   o_run_ready,
    input  gve_pkg::byte_run_t     i_run,
    input  gve_job_pkg::job_desc_t i_job_table [gve_job_pkg::QUEUE_DEPTH],
    output logic                   o_word_valid,
    input  logic                   i_word_ready,
    output stream_word_t           o_word
);

  localparam int RUN_COUNT_WIDTH = gve_pkg::RUN_CNT_W;
  localparam int PICTURE_SHIFT = 3;

  typedef enum logic [1:0] {
    PHASE_HEADER_FIRST  = 2'd0,
    PHASE_HEADER_SECOND = 2'd1,
    PHASE_PAYLOAD       = 2'd2
  } phase_e;

  phase_e phase_r;
  phase_e phase_nxt;
  logic current_valid_r;
  logic current_valid_nxt;
  logic [BYTE_WIDTH-1:0] current_value_r;
  logic [RUN_COUNT_WIDTH-1:0] current_remaining_r;
  logic [RUN_COUNT_WIDTH-1:0] current_remaining_nxt;
  logic current_end_r;
  gve_pkg::job_idx_t current_job_r;
  word_t gather_r;
  word_t gather_nxt;
  logic [BYTE_INDEX_WIDTH-1:0] fill_r;
  logic [BYTE_INDEX_WIDTH-1:0] fill_nxt;
  length_t length_r;
  length_t length_nxt;
  logic out_valid_r;
  logic out_valid_nxt;
  stream_word_t out_word_r;
  stream_word_t out_word_nxt;

  logic out_free;
  logic step;
  logic load;
  logic [BYTE_COUNT_WIDTH-1:0] space;
  logic [BYTE_COUNT_WIDTH-1:0] take;
  logic [BYTE_COUNT_WIDTH-1:0] filled;
  logic remaining_high;
  logic covers_space;
  logic finishing;
  logic slice_done;
  word_t merged;
  word_t header_first;
  word_t header_second;

  // Header fields of the current job
  always_comb begin
    header_first = {
      HEADER_FIELD_WIDTH'(i_job_table[current_job_r].width >> PICTURE_SHIFT),
      i_job_table[current_job_r].tag,
      BYTE_WIDTH'(i_job_table[current_job_r].qp),
      BYTE_WIDTH'(i_job_table[current_job_r].frame_type),
      FORMAT_VERSION,
      HEADER_MAGIC_SECOND,
      HEADER_MAGIC_FIRST
    };
    header_second = {
      i_job_table[current_job_r].frame_number,
      HEADER_FIELD_WIDTH'(i_job_table[current_job_r].ctu_count),
      HEADER_FIELD_WIDTH'(i_job_table[current_job_r].first_ctu),
      HEADER_FIELD_WIDTH'(i_job_table[current_job_r].height >> PICTURE_SHIFT)
    };
  end

  // Size the bytes taken from the current run
  assign out_free = !out_valid_r || i_word_ready;
  assign step = current_valid_r && out_free;
  assign space = BYTE_COUNT_WIDTH'(WORD_BYTES) - BYTE_COUNT_WIDTH'(fill_r);
  assign remaining_high = (current_remaining_r[RUN_COUNT_WIDTH-1:BYTE_COUNT_WIDTH] != '0);
  assign covers_space = remaining_high || (current_remaining_r[BYTE_COUNT_WIDTH-1:0] >= space);
  assign take = covers_space ? space : current_remaining_r[BYTE_COUNT_WIDTH-1:0];
  assign finishing = !remaining_high && (current_remaining_r[BYTE_COUNT_WIDTH-1:0] <= space);
  assign filled = BYTE_COUNT_WIDTH'(fill_r) + take;
  assign slice_done = (phase_r == PHASE_PAYLOAD) && step && finishing && current_end_r;

  // Place the run value in the free lanes
  always_comb begin
    merged = gather_r;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      if ((BYTE_COUNT_WIDTH'(lane) >= BYTE_COUNT_WIDTH'(fill_r))
          && (BYTE_COUNT_WIDTH'(lane) < filled)) begin
        merged[lane*BYTE_WIDTH+:BYTE_WIDTH] = current_value_r;
      end
    end
  end

  // Header, payload and padding
  always_comb begin
    phase_nxt = phase_r;
    gather_nxt = gather_r;
    fill_nxt = fill_r;
    length_nxt = length_r;
    current_remaining_nxt = current_remaining_r;
    current_valid_nxt = current_valid_r;
    out_valid_nxt = out_valid_r && !i_word_ready;
    out_word_nxt = out_word_r;
    load = 1'b0;

    if (step) begin
      out_word_nxt = '0;
      out_word_nxt.job = current_job_r;
      case (phase_r)
        PHASE_HEADER_FIRST: begin
          out_valid_nxt = 1'b1;
          out_word_nxt.data = header_first;
          out_word_nxt.first = 1'b1;
          length_nxt = length_t'(HEADER_BYTES);
          phase_nxt = PHASE_HEADER_SECOND;
        end
        PHASE_HEADER_SECOND: begin
          out_valid_nxt = 1'b1;
          out_word_nxt.data = header_second;
          phase_nxt = PHASE_PAYLOAD;
        end
        default: begin
          length_nxt = length_r + length_t'(take);
          current_remaining_nxt = current_remaining_r - RUN_COUNT_WIDTH'(take);
          if (filled == BYTE_COUNT_WIDTH'(WORD_BYTES) || slice_done) begin
            out_valid_nxt = 1'b1;
            out_word_nxt.data = merged;
            out_word_nxt.last = slice_done;
            out_word_nxt.length = length_nxt;
            gather_nxt = '0;
            fill_nxt = '0;
          end else begin
            gather_nxt = merged;
            fill_nxt   = BYTE_INDEX_WIDTH'(filled);
          end
          if (finishing) begin
            current_valid_nxt = 1'b0;
          end
          if (slice_done) begin
            phase_nxt = PHASE_HEADER_FIRST;
          end
        end
      endcase
    end

    // Load the next run as the current one runs out
    if (i_run_valid && o_run_ready) begin
      load = 1'b1;
      current_valid_nxt = 1'b1;
      current_remaining_nxt = i_run.count;
    end

    if (i_flush) begin
      phase_nxt = PHASE_HEADER_FIRST;
      current_valid_nxt = 1'b0;
      gather_nxt = '0;
      fill_nxt = '0;
      out_valid_nxt = 1'b0;
    end
  end

  assign o_run_ready = !current_valid_r || (step && (phase_r == PHASE_PAYLOAD) && finishing);

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_HEADER_FIRST;
      current_valid_r <= 1'b0;
      current_remaining_r <= '0;
      gather_r <= '0;
      fill_r <= '0;
      length_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      phase_r <= phase_nxt;
      current_valid_r <= current_valid_nxt;
      current_remaining_r <= current_remaining_nxt;
      gather_r <= gather_nxt;
      fill_r <= fill_nxt;
      length_r <= length_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  // Data registers
  always_ff @(posedge i_clk) begin
    out_word_r <= out_word_nxt;
    if (load) begin
      current_value_r <= i_run.value;
      current_end_r   <= i_run.slice_end;
      current_job_r   <= i_run.job;
    end
  end

  assign o_word_valid = out_valid_r;
  assign o_word = out_word_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_valid |-> i_run.count != '0)
  else $error("gve_pack_stream: run with a zero count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run_valid && !o_run_ready && !i_flush |=> i_run_valid && $stable(
      i_run
  ))
  else $error("gve_pack_stream: run withdrawn or changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_valid && !i_word_ready && !i_flush |=> o_word_valid && $stable(
      o_word
  ))
  else $error("gve_pack_stream: word changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r != PHASE_PAYLOAD |-> fill_r == '0 && gather_r == '0)
  else $error("gve_pack_stream: slice header not word aligned");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      current_valid_r |-> current_remaining_r != '0)
  else $error("gve_pack_stream: empty current run");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) step && (phase_r == PHASE_PAYLOAD)
      |-> take != '0 && filled <= BYTE_COUNT_WIDTH'(WORD_BYTES))
  else $error("gve_pack_stream: byte count out of range");
`endif

endmodule
