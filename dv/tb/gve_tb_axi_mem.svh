// AXI4 memory model and its ports

localparam logic [1:0] RESP_OKAY = 2'b00;
localparam logic [1:0] RESP_SLVERR = 2'b10;
localparam logic [1:0] RESP_DECERR = 2'b11;

// A plane or buffer that a port may touch: rows of row_bytes at stride, and
// for a plane the width of a CTU column in bytes, which no burst may straddle
typedef struct {
  string name;
  bit [31:0] base;
  int unsigned stride;
  int unsigned row_bytes;
  int unsigned rows;
  int id;
  int unsigned segment;
} gve_tb_region_t;

// Error injection on bursts that touch [low, high)
typedef struct {
  bit write;
  int port;
  bit [31:0] low;
  bit [31:0] high;
  logic [1:0] resp;
  int remaining;
} gve_tb_error_rule_t;

class gve_tb_axi_mem;
  bit [63:0] words[bit [28:0]];
  gve_tb_error_rule_t rules[$];

  // Unwritten memory reads as a pattern of its address
  function bit [63:0] read_word(bit [31:0] addr);
    bit [28:0] index = addr[31:3];
    if (words.exists(index)) return words[index];
    return {index[15:0], 16'hDEAD, index[15:0], 16'hBEEF};
  endfunction

  function void write_word(bit [31:0] addr, bit [63:0] data, bit [7:0] strb);
    bit [63:0] word = read_word(addr);
    for (int lane = 0; lane < 8; lane++) if (strb[lane]) word[lane*8+:8] = data[lane*8+:8];
    words[addr[31:3]] = word;
  endfunction

  function bit [7:0] read_byte(bit [31:0] addr);
    bit [63:0] word = read_word(addr);
    return word[addr[2:0]*8+:8];
  endfunction

  function void write_byte(bit [31:0] addr, bit [7:0] value);
    write_word(addr, {8{value}}, 8'h1 << addr[2:0]);
  endfunction

  function void fill(bit [31:0] addr, int unsigned length, bit [7:0] value);
    for (int unsigned i = 0; i < length; i++) write_byte(addr + i, value);
  endfunction

  // Load a file or part of it; returns the byte count or -1
  function int load_file(string path, bit [31:0] addr, int unsigned offset = 0, int length = -1);
    int fd;
    int count = 0;
    int value;
    fd = $fopen(path, "rb");
    if (fd == 0) return -1;
    if ($fseek(fd, offset, 0) != 0) begin
      $fclose(fd);
      return -1;
    end
    while (length < 0 || count < length) begin
      value = $fgetc(fd);
      if (value < 0) break;
      write_byte(addr + count, value[7:0]);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  function int dump_file(string path, bit [31:0] addr, int unsigned length);
    int fd;
    fd = $fopen(path, "wb");
    if (fd == 0) return -1;
    for (int unsigned i = 0; i < length; i++) $fwrite(fd, "%c", read_byte(addr + i));
    $fclose(fd);
    return int'(length);
  endfunction

  function void add_error(bit write, int port, bit [31:0] low, bit [31:0] high, logic [1:0] resp,
                          int count = -1);
    gve_tb_error_rule_t rule;
    rule.write = write;
    rule.port = port;
    rule.low = low;
    rule.high = high;
    rule.resp = resp;
    rule.remaining = count;
    rules.push_back(rule);
  endfunction

  // Pick the response of a burst; a rule with a count is used up burst by burst
  function logic [1:0] burst_response(bit write, int port, bit [31:0] addr, int unsigned beats);
    bit [31:0] last = addr + beats * 8 - 1;
    foreach (rules[i]) begin
      if (rules[i].write != write || rules[i].remaining == 0) continue;
      if (rules[i].port >= 0 && rules[i].port != port) continue;
      if (last < rules[i].low || addr >= rules[i].high) continue;
      if (rules[i].remaining > 0) rules[i].remaining--;
      return rules[i].resp;
    end
    return RESP_OKAY;
  endfunction
endclass

typedef struct {
  bit [1:0] id;
  bit [31:0] addr;
  int unsigned len;
  int unsigned beat;
  logic [1:0] resp;
  int unsigned ready_cycle;
  bit [63:0] data[$];
  bit [7:0] strb[$];
} gve_tb_burst_t;

typedef struct {
  bit [1:0]  id;
  bit [31:0] addr;
  bit [7:0]  len;
  bit [2:0]  size;
  bit [1:0]  burst;
  bit [3:0]  cache;
  bit [2:0]  prot;
} gve_tb_addr_beat_t;

class gve_tb_axi_port;
  string name;
  int index;
  virtual gve_tb_axi_if vif;
  gve_tb_axi_mem mem;
  gve_tb_rng rng;

  // Timing profile
  int unsigned read_latency_min = 1;
  int unsigned read_latency_max = 1;
  int unsigned write_latency_min = 1;
  int unsigned write_latency_max = 1;
  int unsigned ar_ready_percent = 100;
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned r_valid_percent = 100;
  int unsigned b_valid_percent = 100;
  int unsigned max_reads = 8;
  int unsigned max_writes = 8;
  bit ready_after_reset = 1;

  // Buffers the block may touch, and the unread part of the ring
  gve_tb_region_t read_regions[$];
  gve_tb_region_t write_regions[$];
  bit ring_valid;
  bit [31:0] ring_base;
  int unsigned ring_size;
  int unsigned protect_begin;
  int unsigned protect_length;

  // Statistics and progress
  int unsigned read_bursts;
  int unsigned write_bursts;
  int unsigned read_beats;
  int unsigned write_beats;
  int unsigned discarded;

  // Recon bursts in the order of their AW handshakes, kept while recon_watch is set
  bit recon_watch;
  int unsigned recon_cycles[$];
  bit [31:0] recon_addrs[$];
  int unsigned errors_sent;

  // First burst given an error response since the last clear
  int unsigned error_bursts;
  bit first_error_write;
  bit [31:0] first_error_addr;
  logic [1:0] first_error_resp;

  // Reset point: after the chosen beat of a burst with more beats, the port
  // offers no R beat and takes no W beat until the test has reset the instance
  local bit reset_point_armed;
  local bit reset_point_write;
  local int reset_point_id;
  local int unsigned reset_point_beat;
  local int unsigned reset_point_skip;
  bit reset_point_reached;
  int unsigned reset_point_beats;
  int unsigned reset_point_cycle;

  // State of the transactions
  local gve_tb_burst_t reads[$];
  local gve_tb_burst_t writes[$];
  local gve_tb_burst_t responses[$];
  local int unsigned last_b_cycle[4];
  local int unsigned reads_open;
  local int unsigned writes_open[4];

  // Values driven for the current cycle
  local bit ar_ready_now;
  local bit aw_ready_now;
  local bit w_ready_now;
  local bit r_valid_now;
  local bit b_valid_now;
  local int b_index_now;

  // Values sampled at the previous edge; nothing is checked before the first reset
  local bit started;
  local bit reset_cycle;
  local bit ar_pending;
  local bit aw_pending;
  local bit w_pending;
  local gve_tb_addr_beat_t ar_held;
  local gve_tb_addr_beat_t aw_held;
  local bit [63:0] w_data_held;
  local bit [7:0] w_strb_held;
  local bit w_last_held;

  function new(string name, int index, virtual gve_tb_axi_if vif, gve_tb_axi_mem mem,
               int unsigned seed);
    this.name = name;
    this.index = index;
    this.vif = vif;
    this.mem = mem;
    rng = new(seed);
  endfunction

  function int unsigned progress();
    return read_beats + write_beats;
  endfunction

  function void clear_errors();
    error_bursts = 0;
    first_error_write = 0;
    first_error_addr = 0;
    first_error_resp = RESP_OKAY;
  endfunction

  function void note_error(bit write, bit [31:0] addr, logic [1:0] resp);
    if (error_bursts == 0) begin
      first_error_write = write;
      first_error_addr  = addr;
      first_error_resp  = resp;
    end
    error_bursts++;
    gve_tb_log::info(
        $sformatf(
        "%s: %s burst at 0x%08h gets response %0d", name, write ? "write" : "read", addr, resp));
  endfunction

  function bit idle();
    return reads.size() == 0 && writes.size() == 0 && responses.size() == 0;
  endfunction

  // True while a write burst has data accepted but not its last beat
  function bit write_burst_open();
    return writes.size() > 0 && writes[0].beat > 0;
  endfunction

  // True while a read burst has beats still owed
  function bit read_burst_open();
    return reads.size() > 0 && reads[0].beat > 0;
  endfunction

  // W beats of accepted AWs not yet taken
  function int unsigned write_beats_owed();
    int unsigned beats = 0;
    foreach (writes[i]) beats += writes[i].len + 1 - writes[i].beat;
    return beats;
  endfunction

  // B responses owed for accepted AWs, whether or not their W beats are all taken
  function int unsigned responses_owed();
    return writes.size() + responses.size();
  endfunction

  // Stop after beat index beat of a read or write burst that has more beats,
  // on write ID id or on any ID when id is negative, passing over the first
  // skip such bursts
  function void arm_reset_point(bit write, int unsigned beat, int id = -1, int unsigned skip = 0);
    reset_point_armed = 1;
    reset_point_write = write;
    reset_point_beat = beat;
    reset_point_id = id;
    reset_point_skip = skip;
    reset_point_reached = 0;
  endfunction

  function void check_reset_point(bit write, gve_tb_burst_t burst, int unsigned cycle);
    if (!reset_point_armed || reset_point_write != write) return;
    if (burst.beat != reset_point_beat || burst.beat >= burst.len) return;
    if (reset_point_id >= 0 && int'(burst.id) != reset_point_id) return;
    if (reset_point_skip > 0) begin
      reset_point_skip--;
      return;
    end
    reset_point_armed   = 0;
    reset_point_reached = 1;
    reset_point_beats   = burst.len + 1;
    reset_point_cycle   = cycle;
    gve_tb_log::info($sformatf(
                     "%s: reset point after %s beat %0d of %0d, burst at 0x%08h ID %0d",
                     name,
                     write ? "W" : "R",
                     burst.beat,
                     burst.len + 1,
                     burst.addr,
                     burst.id
                     ));
  endfunction

  function void add_read_region(string name, bit [31:0] base, int unsigned stride,
                                int unsigned row_bytes, int unsigned rows, int unsigned segment);
    gve_tb_region_t region;
    region.segment = segment;
    region.name = name;
    region.base = base;
    region.stride = stride;
    region.row_bytes = row_bytes;
    region.rows = rows;
    region.id = 0;
    read_regions.push_back(region);
  endfunction

  function void add_write_region(string name, int id, bit [31:0] base, int unsigned stride,
                                 int unsigned row_bytes, int unsigned rows, int unsigned segment);
    gve_tb_region_t region;
    region.segment = segment;
    region.name = name;
    region.base = base;
    region.stride = stride;
    region.row_bytes = row_bytes;
    region.rows = rows;
    region.id = id;
    write_regions.push_back(region);
  endfunction

  function void remove_read_region(bit [31:0] base);
    for (int i = read_regions.size() - 1; i >= 0; i--)
    if (read_regions[i].base == base) read_regions.delete(i);
  endfunction

  function void remove_write_region(bit [31:0] base, int id);
    for (int i = write_regions.size() - 1; i >= 0; i--)
    if (write_regions[i].base == base && write_regions[i].id == id) write_regions.delete(i);
  endfunction

  function void set_ring(bit [31:0] base, int unsigned size);
    ring_valid = 1;
    ring_base = base;
    ring_size = size;
    protect_begin = 0;
    protect_length = 0;
  endfunction

  // Mark ring bytes written by the block and not yet released by the host
  function void protect(int unsigned begin_offset, int unsigned length);
    protect_begin  = begin_offset;
    protect_length = length;
  endfunction

  function bit inside_regions(ref gve_tb_region_t regions[$], input bit [31:0] addr, input int id,
                              input bit check_id);
    foreach (regions[i]) begin
      bit [31:0] offset = addr - regions[i].base;
      if (check_id && regions[i].id != id) continue;
      if (offset >= regions[i].stride * regions[i].rows) continue;
      if (offset % regions[i].stride < regions[i].row_bytes) return 1;
    end
    return 0;
  endfunction

  // Check that a plane burst stays in one CTU row segment of one row
  function void check_segment(string channel, ref gve_tb_region_t regions[$], input bit [31:0] addr,
                              input int unsigned beats, input int id, input bit check_id);
    foreach (regions[i]) begin
      bit [31:0] first = addr - regions[i].base;
      bit [31:0] last = first + beats * 8 - 1;
      int unsigned stride = regions[i].stride;
      int unsigned segment = regions[i].segment;
      if (check_id && regions[i].id != id) continue;
      if (first >= stride * regions[i].rows || segment == 0) continue;
      if (first / stride != last / stride ||
          (first % stride) / segment != (last % stride) / segment)
        gve_tb_log::error($sformatf(
                          "%s: %s burst at 0x%08h of %0d beats leaves its segment in %s",
                          name,
                          channel,
                          addr,
                          beats,
                          regions[i].name
                          ));
      return;
    end
  endfunction

  function void check_address(string channel, gve_tb_addr_beat_t beat, int unsigned max_beats);
    int unsigned beats = beat.len + 1;
    if (beat.size != 3'd3)
      gve_tb_log::error($sformatf("%s: %s size %0d, expected 3", name, channel, beat.size));
    if (beat.burst != 2'b01)
      gve_tb_log::error($sformatf("%s: %s burst type %0d", name, channel, beat.burst));
    if (beat.cache != AXI_CACHE)
      gve_tb_log::error($sformatf("%s: %s cache %b", name, channel, beat.cache));
    if (beat.prot != AXI_PROT)
      gve_tb_log::error($sformatf("%s: %s prot %b", name, channel, beat.prot));
    if (beat.addr[2:0] != 0)
      gve_tb_log::error($sformatf(
                        "%s: %s address 0x%08h not 8-byte aligned", name, channel, beat.addr));
    if (int'(beat.addr[11:0]) + beats * 8 > 4096)
      gve_tb_log::error(
          $sformatf(
          "%s: %s burst at 0x%08h of %0d beats crosses 4 KB", name, channel, beat.addr, beats));
    if (beats > max_beats)
      gve_tb_log::error($sformatf(
                        "%s: %s burst of %0d beats, limit %0d", name, channel, beats, max_beats));
  endfunction

  // Check that the block's outputs hold while a transfer waits
  function void check_stable();
    gve_tb_addr_beat_t ar_now;
    gve_tb_addr_beat_t aw_now;
    ar_now = '{vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache, vif.arprot};
    aw_now = '{vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache, vif.awprot};
    if (ar_pending && (vif.arvalid !== 1'b1 || ar_now != ar_held))
      gve_tb_log::error($sformatf("%s: AR changed or dropped before ARREADY", name));
    if (aw_pending && (vif.awvalid !== 1'b1 || aw_now != aw_held))
      gve_tb_log::error($sformatf("%s: AW changed or dropped before AWREADY", name));
    if (w_pending && (vif.wvalid !== 1'b1 || vif.wdata !== w_data_held || vif.wstrb !== w_strb_held ||
                      vif.wlast !== w_last_held))
      gve_tb_log::error($sformatf("%s: W changed or dropped before WREADY", name));
    ar_pending = (vif.arvalid === 1'b1) && !ar_ready_now;
    aw_pending = (vif.awvalid === 1'b1) && !aw_ready_now;
    w_pending = (vif.wvalid === 1'b1) && !w_ready_now;
    ar_held = ar_now;
    aw_held = aw_now;
    w_data_held = vif.wdata;
    w_strb_held = vif.wstrb;
    w_last_held = vif.wlast;
  endfunction

  function void drive_reset_values();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
    ar_ready_now = 0;
    aw_ready_now = 0;
    w_ready_now  = 0;
    r_valid_now  = 0;
    b_valid_now  = 0;
  endfunction

  // Drop every transaction of the instance, as the interconnect port does on
  // the instance reset
  function void discard();
    discarded += reads.size() + writes.size() + responses.size();
    reads.delete();
    writes.delete();
    responses.delete();
    reads_open = 0;
    foreach (writes_open[i]) writes_open[i] = 0;
    foreach (last_b_cycle[i]) last_b_cycle[i] = 0;
    ar_pending = 0;
    aw_pending = 0;
    w_pending = 0;
    reset_point_reached = 0;
  endfunction

  task run();
    drive_reset_values();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  function void step();
    int unsigned cycle = gve_tb_cycle();
    bit reset_now = (vif.rst_n !== 1'b1);
    if (!started) begin
      if (!reset_now) return;
      started = 1;
      reset_cycle = 1;
      return;
    end

    // Check the cycle that just ended if it was a reset cycle
    if (reset_cycle) begin
      if (vif.arvalid !== 1'b0 || vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0 || vif.rready !== 1'b0 ||
          vif.bready !== 1'b0)
        gve_tb_log::error($sformatf("%s: AXI valid or ready not low in a reset cycle", name));
    end else begin
      check_stable();
      if (vif.rready !== 1'b1 || vif.bready !== 1'b1)
        gve_tb_log::error($sformatf("%s: RREADY or BREADY low outside reset", name));
      accept_ar(cycle);
      accept_r(cycle);
      accept_aw();
      accept_w(cycle);
      accept_b();
    end

    // Enter or stay in reset
    if (reset_now) begin
      if (!reset_cycle)
        gve_tb_log::info($sformatf(
                         "%s: reset, %0d transactions discarded",
                         name,
                         reads.size() + writes.size() + responses.size()
                         ));
      discard();
      drive_reset_values();
      reset_cycle = 1;
      return;
    end
    if (reset_cycle) begin
      reset_cycle = 0;
      ar_pending  = 0;
      aw_pending  = 0;
      w_pending   = 0;
      drive_next(cycle, ready_after_reset);
      return;
    end
    drive_next(cycle, 0);
  endfunction

  function void accept_ar(int unsigned cycle);
    gve_tb_burst_t burst;
    gve_tb_addr_beat_t beat;
    if (!(vif.arvalid === 1'b1 && ar_ready_now)) return;
    beat = '{vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache, vif.arprot};
    check_address("AR", beat, 4);
    if (beat.id != AXI_ID_READ) gve_tb_log::error($sformatf("%s: ARID %0d", name, beat.id));
    if (reads_open >= AXI_MAX_READS)
      gve_tb_log::error($sformatf("%s: over %0d reads open", name, AXI_MAX_READS));
    check_segment("AR", read_regions, beat.addr, beat.len + 1, 0, 0);
    for (int unsigned i = 0; i <= beat.len; i++)
    if (!inside_regions(read_regions, beat.addr + i * 8, 0, 0))
      gve_tb_log::error($sformatf(
                        "%s: read at 0x%08h outside the source planes", name, beat.addr + i * 8));
    burst.id   = beat.id;
    burst.addr = beat.addr;
    burst.len  = beat.len;
    burst.beat = 0;
    burst.resp = mem.burst_response(0, index, beat.addr, beat.len + 1);
    if (burst.resp != RESP_OKAY) note_error(0, beat.addr, burst.resp);
    burst.ready_cycle = cycle + rng.between(read_latency_min, read_latency_max);
    reads.push_back(burst);
    reads_open++;
    read_bursts++;
  endfunction

  function void accept_r(int unsigned cycle);
    if (!(r_valid_now && vif.rready === 1'b1)) return;
    read_beats++;
    check_reset_point(0, reads[0], cycle);
    if (reads[0].beat == reads[0].len) begin
      void'(reads.pop_front());
      reads_open--;
    end else begin
      reads[0].beat++;
    end
  endfunction

  function void accept_aw();
    gve_tb_burst_t burst;
    gve_tb_addr_beat_t beat;
    if (!(vif.awvalid === 1'b1 && aw_ready_now)) return;
    beat = '{vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache, vif.awprot};
    if (beat.id == AXI_ID_BITSTREAM) check_address("AW bitstream", beat, AXI_MAX_BITSTREAM_BEATS);
    else if (beat.id == AXI_ID_RECON) begin
      check_address("AW recon", beat, 4);
      check_segment("AW recon", write_regions, beat.addr, beat.len + 1, beat.id, 1);
      if (recon_watch) begin
        recon_cycles.push_back(gve_tb_cycle());
        recon_addrs.push_back(beat.addr);
      end
    end else gve_tb_log::error($sformatf("%s: AWID %0d", name, beat.id));
    if (writes_open[beat.id] >= AXI_MAX_WRITES_PER_ID)
      gve_tb_log::error($sformatf(
                        "%s: more than %0d write bursts outstanding on ID %0d",
                        name,
                        AXI_MAX_WRITES_PER_ID,
                        beat.id
                        ));
    burst.id   = beat.id;
    burst.addr = beat.addr;
    burst.len  = beat.len;
    burst.beat = 0;
    burst.resp = mem.burst_response(1, index, beat.addr, beat.len + 1);
    if (burst.resp != RESP_OKAY) note_error(1, beat.addr, burst.resp);
    burst.ready_cycle = 0;
    writes.push_back(burst);
    writes_open[beat.id]++;
    write_bursts++;
  endfunction

  function void accept_w(int unsigned cycle);
    bit [31:0] addr;
    bit last;
    bit [7:0] strb;
    if (!(vif.wvalid === 1'b1 && w_ready_now)) return;
    if (writes.size() == 0) begin
      gve_tb_log::error($sformatf("%s: W beat before its AW handshake", name));
      return;
    end
    addr = writes[0].addr + writes[0].beat * 8;
    last = (writes[0].beat == writes[0].len);
    strb = vif.wstrb;
    write_beats++;
    if (vif.wlast !== last)
      gve_tb_log::error($sformatf(
                        "%s: WLAST %0b on beat %0d of a %0d-beat burst",
                        name,
                        vif.wlast,
                        writes[0].beat,
                        writes[0].len + 1
                        ));
    if (!(strb == 8'hFF || (last && writes[0].id == AXI_ID_RECON && strb == 8'h0F)))
      gve_tb_log::error($sformatf(
                        "%s: WSTRB %b on beat %0d of ID %0d at 0x%08h",
                        name,
                        strb,
                        writes[0].beat,
                        writes[0].id,
                        addr
                        ));

    // Check each written byte against its buffer
    for (int lane = 0; lane < 8; lane++) begin
      if (!strb[lane]) continue;
      if (!inside_regions(write_regions, addr + lane, writes[0].id, 1)) begin
        gve_tb_log::error(
            $sformatf(
            "%s: write of ID %0d at 0x%08h outside its buffer", name, writes[0].id, addr + lane));
        break;
      end
      if (writes[0].id == AXI_ID_BITSTREAM && ring_valid && protect_length > 0) begin
        int unsigned ring_offset = addr + lane - ring_base;
        int unsigned distance = (ring_offset >= protect_begin) ? ring_offset - protect_begin :
            ring_offset + ring_size - protect_begin;
        if (ring_offset < ring_size && distance < protect_length) begin
          gve_tb_log::error($sformatf(
                            "%s: bitstream write at ring offset 0x%0h overwrites unread bytes",
                            name,
                            addr + lane - ring_base
                            ));
          break;
        end
      end
    end
    writes[0].data.push_back(vif.wdata);
    writes[0].strb.push_back(strb);
    check_reset_point(1, writes[0], cycle);

    // Store the burst only when complete, so that a reset drops a partial one
    if (last) begin
      gve_tb_burst_t response = writes.pop_front();
      int unsigned   ready = cycle + rng.between(write_latency_min, write_latency_max);
      if (response.resp == RESP_OKAY) begin
        foreach (response.data[i])
        mem.write_word(response.addr + i * 8, response.data[i], response.strb[i]);
      end
      response.data.delete();
      response.strb.delete();
      if (ready < last_b_cycle[response.id]) ready = last_b_cycle[response.id];
      last_b_cycle[response.id] = ready;
      response.ready_cycle = ready;
      responses.push_back(response);
    end else begin
      writes[0].beat++;
    end
  endfunction

  function void accept_b();
    if (!(b_valid_now && vif.bready === 1'b1)) return;
    writes_open[responses[b_index_now].id]--;
    if (responses[b_index_now].resp != RESP_OKAY) errors_sent++;
    responses.delete(b_index_now);
  endfunction

  // Choose the values of the next cycle
  function void drive_next(int unsigned cycle, bit force_ready);
    ar_ready_now = (reads.size() < max_reads) && (force_ready || rng.percent(ar_ready_percent));
    aw_ready_now = (writes.size() < max_writes) && (force_ready || rng.percent(aw_ready_percent));
    // Take W beats only for an accepted AW, as a subordinate may, since the block presents them
    // before their AW is taken
    w_ready_now = !reset_point_reached && (force_ready || rng.percent(w_ready_percent)) &&
        writes.size() != 0;
    vif.arready <= ar_ready_now;
    vif.awready <= aw_ready_now;
    vif.wready  <= w_ready_now;

    // Hold an R beat until it is taken
    if (!(r_valid_now && vif.rready !== 1'b1)) begin
      r_valid_now = reads.size() > 0 && reads[0].ready_cycle <= cycle && !reset_point_reached &&
          rng.percent(r_valid_percent);
      if (r_valid_now) begin
        vif.rid   <= reads[0].id;
        vif.rdata <= mem.read_word(reads[0].addr + reads[0].beat * 8);
        vif.rresp <= reads[0].resp;
        vif.rlast <= (reads[0].beat == reads[0].len);
        if (reads[0].resp != RESP_OKAY) errors_sent++;
      end else begin
        vif.rid   <= 2'($urandom());
        vif.rdata <= {$urandom(), $urandom()};
        vif.rresp <= 2'($urandom());
        vif.rlast <= 1'($urandom());
      end
      vif.rvalid <= r_valid_now;
    end

    // Present the oldest due response, which keeps the order within an ID
    if (!(b_valid_now && vif.bready !== 1'b1)) begin
      b_valid_now = 0;
      if (rng.percent(b_valid_percent)) begin
        foreach (responses[i]) begin
          if (responses[i].ready_cycle <= cycle) begin
            b_valid_now = 1;
            b_index_now = i;
            break;
          end
        end
      end
      if (b_valid_now) begin
        vif.bid   <= responses[b_index_now].id;
        vif.bresp <= responses[b_index_now].resp;
      end else begin
        vif.bid   <= 2'($urandom());
        vif.bresp <= 2'($urandom());
      end
      vif.bvalid <= b_valid_now;
    end
  endfunction
endclass
