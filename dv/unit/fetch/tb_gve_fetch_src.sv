// Fetch source path testbench

module tb_gve_fetch_src #(
    parameter int SEED  = 1,
    parameter int STALL = 20000
);

  import gve_pkg::*;
  import gve_job_pkg::job_desc_t;
  import gve_job_pkg::FRAME_I;
  import gve_fetch_pkg::*;

  localparam int JOBS = 6;
  localparam int PLANES = 3;

  typedef struct {
    int unsigned addr;
    int          len;
    int unsigned resp;
    longint      ready_cycle;
  } burst_item_t;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design ports
  logic flush = 1'b0;
  logic stop = 1'b0;
  bit force_error = 1'b0;
  job_desc_t job_table[8];
  logic start_valid;
  job_idx_t start_job;
  logic start_ready;
  logic burst_valid;
  burst_t burst;
  logic [28:0] burst_addr;
  logic burst_ready;
  logic fill_done;
  logic fill_slot;
  logic ctu_valid;
  ctu_tag_t ctu;
  logic ctu_ready;
  logic src_release;
  logic [1:0] slot_valid;
  ctu_key_t slot_key[2];
  ctu_tag_t slot_tag[2];
  ctu_key_t release_key;
  logic [1:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic write_valid;
  logic write_slot;
  word_addr_t write_addr;
  src_word_t write_data;
  logic err_valid;
  job_idx_t err_job;
  logic [1:0] err_resp;
  logic [31:0] err_addr;
  logic idle;
  logic [READERS-1:0] read_valid;
  logic [READERS-1:0] read_slot;
  word_addr_t read_addr[READERS];
  logic [READERS-1:0] read_grant;
  src_word_t read_data[SLOTS];

  gve_fetch_walk u_walk (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (flush),
      .i_job_table  (job_table),
      .i_start_valid(start_valid),
      .i_start_job  (start_job),
      .o_start_ready(start_ready),
      .o_burst_valid(burst_valid),
      .o_burst      (burst),
      .o_burst_addr (burst_addr),
      .i_burst_ready(burst_ready),
      .i_fill_done  (fill_done),
      .i_fill_slot  (fill_slot),
      .o_ctu_valid  (ctu_valid),
      .o_ctu        (ctu),
      .i_ctu_ready  (ctu_ready),
      .i_src_release(src_release),
      .o_slot_valid (slot_valid),
      .o_slot_key   (slot_key),
      .o_slot_tag   (slot_tag),
      .o_release_key(release_key)
  );

  gve_fetch_axi u_axi (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (flush),
      .i_stop       (stop),
      .i_burst_valid(burst_valid),
      .i_burst      (burst),
      .i_burst_addr (burst_addr),
      .o_burst_ready(burst_ready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .i_axi_rid    (gve_job_pkg::AXI_ID_READ),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .o_write_valid(write_valid),
      .o_write_slot (write_slot),
      .o_write_addr (write_addr),
      .o_write_data (write_data),
      .o_fill_done  (fill_done),
      .o_fill_slot  (fill_slot),
      .o_err_valid  (err_valid),
      .o_err_job    (err_job),
      .o_err_resp   (err_resp),
      .o_err_addr   (err_addr),
      .o_idle       (idle)
  );

  gve_fetch_src_buf u_src_buf (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_write_valid(write_valid),
      .i_write_slot (write_slot),
      .i_write_addr (write_addr),
      .i_write_data (write_data),
      .i_read_valid (read_valid),
      .i_read_slot  (read_slot),
      .i_read_addr  (read_addr),
      .o_read_grant (read_grant),
      .o_read_data  (read_data)
  );

  // Test state
  int errors;
  int errors_flushed;
  int ctus_checked;
  int words_checked;
  int bursts;
  int split_bursts;
  int rvalid_gaps;
  int errors_sent;
  int outstanding;
  int outstanding_most;
  longint last_progress;
  burst_item_t ar_queue[$];
  ctu_tag_t ctu_expect[$];
  int release_queue[$];
  int unsigned plane_base[JOBS][PLANES];
  int unsigned plane_stride[JOBS][PLANES];

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, message);
  endfunction

  function automatic void progress();
    last_progress = cycle;
  endfunction

  // Memory holds a hash of each byte address
  function automatic logic [7:0] memory_byte(input int unsigned addr);
    int unsigned value;
    value = addr * 32'h9E37_79B1;
    return value[31:24] ^ value[15:8] ^ addr[7:0];
  endfunction

  function automatic logic [63:0] memory_beat(input int unsigned addr);
    logic [63:0] beat;
    for (int lane = 0; lane < 8; lane++) beat[8*lane+:8] = memory_byte(addr + lane);
    return beat;
  endfunction

  // Size of a plane in samples
  function automatic int plane_width(input int job, input int plane);
    return (plane == 0) ? int'(job_table[job].width) : int'(job_table[job].width) / 2;
  endfunction

  function automatic int plane_height(input int job, input int plane);
    return (plane == 0) ? int'(job_table[job].height) : int'(job_table[job].height) / 2;
  endfunction

  // Bytes of a plane row that reads may cover, in whole 8-byte words
  function automatic int row_bytes(input int job, input int plane);
    return (plane_width(job, plane) + 7) / 8 * 8;
  endfunction

  // Job whose plane row holds a read, within the picture, or -1
  function automatic int burst_job(input int unsigned addr, input int len);
    for (int job = 0; job < JOBS; job++) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        int unsigned offset;
        int unsigned row;
        int unsigned column;
        bit fits;
        offset = addr - plane_base[job][plane];
        row = offset / plane_stride[job][plane];
        column = offset % plane_stride[job][plane];
        fits = addr >= plane_base[job][plane];
        fits = fits && row < plane_height(job, plane);
        fits = fits && column + 8 * (len + 1) <= row_bytes(job, plane);
        if (fits) return job;
      end
    end
    return -1;
  endfunction

  function automatic bit burst_inside(input int unsigned addr, input int len);
    return burst_job(addr, len) >= 0;
  endfunction

  // Describe a job and its plane placement
  task automatic set_job(input int job, input int width, input int height, input int first,
                         input int count, input int unsigned base, input int pad);
    int unsigned addr;
    job_table[job] = '0;
    job_table[job].width = gve_job_pkg::PICTURE_WIDTH'(width);
    job_table[job].height = gve_job_pkg::PICTURE_WIDTH'(height);
    job_table[job].first_ctu = gve_job_pkg::CTU_ADDR_WIDTH'(first);
    job_table[job].ctu_count = gve_job_pkg::CTU_COUNT_WIDTH'(count);
    job_table[job].frame_type = FRAME_I;
    addr = base;
    for (int plane = 0; plane < PLANES; plane++) begin
      plane_base[job][plane] = addr;
      plane_stride[job][plane] = row_bytes(job, plane) + pad;
      addr = addr + plane_stride[job][plane] * plane_height(job, plane) + 4096 + 8 * plane;
    end
    job_table[job].src_y_base = plane_base[job][0][31:3];
    job_table[job].src_y_stride = plane_stride[job][0][15:3];
    job_table[job].src_cb_base = plane_base[job][1][31:3];
    job_table[job].src_cb_stride = plane_stride[job][1][15:3];
    job_table[job].src_cr_base = plane_base[job][2][31:3];
    job_table[job].src_cr_stride = plane_stride[job][2][15:3];
  endtask

  // Expected CTUs of a job in order
  task automatic expect_job(input int job);
    int width_ctus;
    width_ctus = (int'(job_table[job].width) + 31) / 32;
    for (int n = 0; n < int'(job_table[job].ctu_count); n++) begin
      ctu_tag_t item;
      int addr;
      addr = int'(job_table[job].first_ctu) + n;
      item.job = job_idx_t'(job);
      item.addr = CTU_ADDR_W'(addr);
      item.x = CTU_COORD_W'(addr % width_ctus);
      item.y = CTU_COORD_W'(addr / width_ctus);
      item.first = (n == 0);
      item.last = (n == int'(job_table[job].ctu_count) - 1);
      ctu_expect.push_back(item);
    end
  endtask

  // Memory model: address channel
  initial begin : ar_channel
    arready = 1'b0;
    outstanding = 0;
    outstanding_most = 0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      arready = ($urandom_range(0, 3) != 0);
      #1;
      if (arvalid && arready) begin
        burst_item_t item;
        int unsigned first_page;
        int unsigned last_page;
        bursts++;
        if (arid != gve_job_pkg::AXI_ID_READ || arsize != 3'd3 || arburst != 2'b01)
          fail($sformatf("AR id %0d size %0d burst %0d", arid, arsize, arburst));
        if (araddr[2:0] != '0 || arlen > 8'd3)
          fail($sformatf("AR address 0x%08h length %0d", araddr, arlen));
        first_page = araddr >> 12;
        last_page  = (araddr + 8 * (int'(arlen) + 1) - 1) >> 12;
        if (first_page != last_page)
          fail($sformatf("AR at 0x%08h crosses a 4 KB boundary", araddr));
        if (((araddr + 8 * (int'(arlen) + 1)) % 4096) == 0 && burst_inside(araddr, int'(arlen) + 1))
          split_bursts++;
        if (!burst_inside(araddr, int'(arlen)))
          fail($sformatf("AR at 0x%08h length %0d outside every picture row", araddr, arlen));
        item.addr = araddr;
        item.len  = int'(arlen);
        item.resp = ($urandom_range(0, 39) == 0) ? 2 + $urandom_range(0, 1) : 0;
        if (force_error) item.resp = 2;
        item.ready_cycle = cycle + longint'($urandom_range(1, 24));
        ar_queue.push_back(item);
        outstanding++;
        if (outstanding > outstanding_most) outstanding_most = outstanding;
        if (outstanding > MAX_READS) fail("more than four reads outstanding");
      end
    end
  end

  // Memory model: data channel, in order with gaps
  initial begin : r_channel
    int beat;
    rvalid = 1'b0;
    rdata  = '0;
    rresp  = '0;
    rlast  = 1'b0;
    beat   = 0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      if (rvalid && rready) begin
        rvalid = 1'b0;
        progress();
        if (rlast) begin
          void'(ar_queue.pop_front());
          outstanding--;
          beat = 0;
        end else begin
          beat++;
        end
      end
      if (!rvalid && ar_queue.size() != 0 && cycle >= ar_queue[0].ready_cycle) begin
        if ($urandom_range(0, 2) == 0) begin
          rvalid_gaps++;
        end else begin
          rvalid = 1'b1;
          rdata  = memory_beat(ar_queue[0].addr + 8 * beat);
          rresp  = (beat == ar_queue[0].len) ? 2'(ar_queue[0].resp) : 2'd0;
          rlast  = (beat == ar_queue[0].len);
        end
      end
      if (!rvalid) rdata = {$urandom, $urandom};
    end
  end

  // Read one word of a slot through reader 0
  task automatic read_word(input int slot, input int addr, output src_word_t data);
    @(negedge clk);
    read_valid[0] = 1'b1;
    read_slot[0]  = 1'(slot);
    read_addr[0]  = word_addr_t'(addr);
    forever begin
      #1;
      if (read_grant[0]) break;
      @(negedge clk);
    end
    @(posedge clk);
    #1;
    read_valid[0] = 1'b0;
    data = read_data[slot];
  endtask

  // Compare a filled slot with memory, every sample inside the picture
  task automatic check_slot(input int slot, input ctu_tag_t tag);
    int job;
    job = int'(tag.job);
    for (int plane = 0; plane < PLANES; plane++) begin
      int side;
      int base_word;
      side = (plane == 0) ? 32 : 16;
      base_word = (plane == 0) ? int'(LUMA_BASE) : (plane == 1) ? int'(CB_BASE) : int'(CR_BASE);
      for (int strip = 0; strip < side / 4; strip++) begin
        for (int column = 0; column < side / 8; column++) begin
          src_word_t data;
          int x0;
          int y0;
          x0 = int'(tag.x) * side + column * 8;
          y0 = int'(tag.y) * side + strip * 4;
          if (x0 >= plane_width(job, plane) || y0 >= plane_height(job, plane)) continue;
          read_word(slot, base_word + strip * (side / 8) + column, data);
          words_checked++;
          for (int row = 0; row < 4; row++) begin
            logic [63:0] expected;
            expected =
                memory_beat(plane_base[job][plane] + (y0 + row) * plane_stride[job][plane] + x0);
            if (data[64*row+:64] != expected) begin
              fail($sformatf(
                   "job %0d CTU %0d plane %0d row %0d column %0d: 0x%016h, expected 0x%016h",
                   job,
                   tag.addr,
                   plane,
                   y0 + row,
                   x0,
                   data[64*row+:64],
                   expected
                   ));
            end
          end
        end
      end
    end
  endtask

  // Decision side: take each CTU in order, check its slot, release it later
  initial begin : decision
    int hold;
    ctu_ready   = 1'b0;
    src_release = 1'b0;
    read_valid  = '0;
    read_slot   = '0;
    for (int reader = 0; reader < READERS; reader++) read_addr[reader] = '0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      ctu_ready = ($urandom_range(0, 2) != 0);
      #1;
      if (ctu_valid && ctu_ready) begin
        ctu_tag_t expected;
        int slot;
        @(posedge clk);
        #1;
        ctu_ready = 1'b0;
        progress();
        expected = ctu_expect.pop_front();
        slot = -1;
        for (int s = 0; s < SLOTS; s++)
        if (slot_valid[s] && slot_key[s].job == expected.job && slot_key[s].addr == expected.addr)
          slot = s;
        if (slot < 0) begin
          fail($sformatf("CTU %0d of job %0d is in no filled slot", expected.addr, expected.job));
        end else begin
          if (slot_tag[slot] != expected)
            fail($sformatf("CTU %p shown, expected %p", slot_tag[slot], expected));
          check_slot(slot, expected);
          ctus_checked++;
        end
        hold = $urandom_range(1, 30);
        while (hold > 0) begin
          @(negedge clk);
          hold--;
        end
        src_release = 1'b1;
        @(negedge clk);
        src_release = 1'b0;
      end
    end
  end

  // The CTU on offer must be the next one expected, and an error response is
  // reported in the cycle after its beat, with the burst's job and address,
  // unless that cycle is a flush cycle
  initial begin : monitor
    bit error_before;
    int job_before;
    logic [1:0] resp_before;
    logic [31:0] addr_before;
    error_before = 0;
    forever begin
      @(negedge clk);
      #2;
      if (rst_n && ctu_valid && ctu_expect.size() != 0 && ctu != ctu_expect[0])
        fail($sformatf("CTU %p offered, expected %p", ctu, ctu_expect[0]));
      if (rst_n && error_before) begin
        if (err_valid == flush || (!flush && (int'(err_job) != job_before
            || err_resp != resp_before || err_addr != addr_before)))
          fail($sformatf(
               "error response on the burst at 0x%08h of job %0d: report %0d, job %0d, response %0d, address 0x%08h",
               addr_before,
               job_before,
               err_valid,
               err_job,
               err_resp,
               err_addr
               ));
      end else if (rst_n && err_valid) begin
        fail($sformatf("read error reported for job %0d without an error response", err_job));
      end
      if (rst_n && error_before && flush) errors_flushed++;
      error_before = rst_n && rvalid && rready && rresp[1];
      if (error_before) begin
        errors_sent++;
        job_before  = burst_job(ar_queue[0].addr, ar_queue[0].len);
        resp_before = rresp;
        addr_before = ar_queue[0].addr;
      end
    end
  end

  // Stop a run that makes no progress
  initial begin : watchdog
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (cycle - last_progress > longint'(STALL)) begin
        $display("FAIL tb_gve_fetch_src: no progress for %0d cycles, %0d CTUs still expected",
                 STALL, ctu_expect.size());
        $finish;
      end
    end
  end

  // Read one burst of a job with an error on its last beat, under a stop, and
  // flush the cycle after that beat or the cycle after that
  task automatic error_then_flush(input int job, input int delay);
    force_error = 1'b1;
    start(job);
    forever begin
      @(negedge clk);
      #3;
      if (arvalid) break;
    end
    stop = 1'b1;
    forever begin
      @(negedge clk);
      #3;
      if (rvalid && rready && rlast) break;
    end
    force_error = 1'b0;
    repeat (delay) @(negedge clk);
    #1;
    flush = 1'b1;
    @(negedge clk);
    #1;
    flush = 1'b0;
    stop  = 1'b0;
    if (ar_queue.size() != 0) fail("a read still outstanding at the flush");
    $display("tb_gve_fetch_src: error on the last read beat, flush %0d cycles after it", delay);
    progress();
  endtask

  // Start jobs one after another
  task automatic start(input int job);
    @(negedge clk);
    start_valid = 1'b1;
    start_job   = job_idx_t'(job);
    forever begin
      #1;
      if (start_ready) break;
      @(negedge clk);
    end
    @(posedge clk);
    #1;
    start_valid = 1'b0;
    progress();
  endtask

  initial begin : script
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors = 0;
    ctus_checked = 0;
    words_checked = 0;
    bursts = 0;
    split_bursts = 0;
    rvalid_gaps = 0;
    errors_sent = 0;
    cycle = 0;
    last_progress = 0;
    rst_n = 1'b0;
    start_valid = 1'b0;
    start_job = '0;
    for (int job = 0; job < 8; job++) job_table[job] = '0;

    // Whole and partial CTUs, slices that start mid-row, and strides that put
    // row segments across 4 KB boundaries
    set_job(0, 64, 64, 0, 4, 32'h0001_0000, 0);
    set_job(1, 88, 56, 2, 4, 32'h0002_0f80, 8);
    set_job(2, 200, 120, 5, 19, 32'h0004_0000, 40);
    set_job(3, 8, 8, 0, 1, 32'h0008_0ff0, 0);
    set_job(4, 40, 72, 1, 5, 32'h0009_0fe0, 16);
    set_job(5, 136, 40, 0, 10, 32'h000a_0000, 128);
    $display("tb_gve_fetch_src: %0d jobs, seed %0d", JOBS, seed);
    for (int job = 0; job < JOBS; job++) expect_job(job);

    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    progress();

    for (int job = 0; job < JOBS; job++) start(job);
    wait (ctu_expect.size() == 0);
    repeat (50) @(posedge clk);

    // A flush in the cycle of the report drops it, and a later one does not
    errors_flushed = 0;
    error_then_flush(0, 1);
    repeat (20) @(posedge clk);
    error_then_flush(0, 2);
    repeat (20) @(posedge clk);
    if (errors_flushed != 1) fail($sformatf("%0d reports met a flush, expected 1", errors_flushed));
    if (ar_queue.size() != 0) fail($sformatf("%0d bursts still outstanding", ar_queue.size()));
    if (split_bursts == 0) fail("no row segment was split at a 4 KB boundary");
    if (rvalid_gaps == 0) fail("the read data never paused");
    if (errors_sent == 0) fail("no error response was sent");

    $display(
        "tb_gve_fetch_src: %0d CTUs and %0d words checked, %0d bursts (%0d end at a 4 KB boundary), at most %0d outstanding, %0d data gaps, %0d error responses",
        ctus_checked, words_checked, bursts, split_bursts, outstanding_most, rvalid_gaps,
        errors_sent);
    if (errors == 0) $display("PASS tb_gve_fetch_src");
    else $display("FAIL tb_gve_fetch_src: %0d errors", errors);
    $finish;
  end

endmodule
