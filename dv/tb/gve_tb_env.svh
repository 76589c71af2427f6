// One block instance with its drivers, memory port and host

localparam int RING_FULL_SPEED = 0;
localparam int RING_THROTTLED = 1;
localparam int RING_HOLD = 2;

// Fixed base and stride of one plane
typedef struct {
  bit [31:0]   base;
  int unsigned stride;
} gve_tb_pin_t;

class gve_tb_env;
  string name;
  int index;
  virtual gve_tb_apb_if vif;
  gve_tb_apb_driver apb;
  gve_tb_axi_port port;
  gve_tb_cand_source cand;
  gve_tb_scoreboard scoreboard;
  gve_tb_axi_mem mem;
  gve_tb_rng rng;
  gve_tb_watchdog watchdog;
  string case_dir;

  // Memory plan
  bit [31:0] ring_base;
  int unsigned ring_size;
  bit [31:0] next_free;

  // Planes that the next place_picture puts at a fixed base and stride
  // instead of allocating them, keyed 0 to 2 for the source planes and 3 to 5
  // for the recon planes
  gve_tb_pin_t pinned[int];

  // Host ring model
  int ring_mode = RING_FULL_SPEED;
  int ring_mode_after_hold = RING_FULL_SPEED;
  int unsigned hold_until;
  int unsigned throttle_bytes = 256;
  int unsigned throttle_cycles = 2000;
  int unsigned poll_cycles = 32;
  bit host_enabled;
  bit host_busy;
  int unsigned rptr;
  int unsigned wptr;
  int unsigned last_advance;
  int unsigned max_unread;

  // Jobs
  int unsigned accepted;
  int unsigned records_seen;
  int unsigned next_tag;
  int first_push_cycle = -1;
  int decision = DECISION_FULL;
  int inter_candidates = 2;
  int cand_vary_seed = 0;
  gve_tb_cand_rule cand_rule;
  bit defer_packets;
  longint model_stats[8];

  function new(string name, int index, virtual gve_tb_apb_if apb_vif, virtual gve_tb_axi_if axi_vif,
               virtual gve_tb_cand_if cand_vif, gve_tb_axi_mem mem, int unsigned seed,
               string case_dir);
    this.name = name;
    this.index = index;
    this.vif = apb_vif;
    this.mem = mem;
    this.case_dir = case_dir;
    rng = new(seed);
    apb = new($sformatf("%s.apb", name), apb_vif);
    port = new($sformatf("%s.axi", name), index, axi_vif, mem, seed + 17);
    cand = new($sformatf("%s.cand", name), cand_vif, seed + 31);
    cand_rule = gve_tb_cand_rule::from_plusargs();
    if (cand_rule.around_base)
      gve_tb_log::info($sformatf("%s: P-job candidates %s", name, cand_rule.describe()));
    scoreboard = new($sformatf("%s.scoreboard", name), mem);
    ring_base  = 32'h1000_0000 + index * 32'h0800_0000;
    ring_size  = 32'h0001_0000;
    next_free  = ring_base + 32'h0100_0000;
    vif.rst_n <= 1'b0;
    apb.idle();
  endfunction

  function int unsigned progress();
    return port.progress() + cand.beats_sent + records_seen;
  endfunction

  task start_processes();
    fork
      port.run();
      cand.run();
      cand.monitor();
      run_host();
    join_none
  endtask

  // Hold the instance reset for some cycles. It returns at the edge that ends
  // the reset, so the caller's next access starts in the first cycle after it.
  task reset(int cycles);
    apb.lock.get();
    host_enabled = 0;
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    @(posedge vif.clk);
    rptr = 0;
    wptr = 0;
    accepted = 0;
    records_seen = 0;
    first_push_cycle = -1;
    scoreboard.ctus_done = 0;
    scoreboard.restart(ring_size);
    port.set_ring(ring_base, ring_size);
    apb.lock.put();
  endtask

  // Program the ring and interrupts, then enable the block. The region of the
  // ring before is dropped, so that a moved ring leaves no stale buffer behind.
  task configure(int unsigned size = 32'h0001_0000);
    port.remove_write_region(port.ring_base, AXI_ID_BITSTREAM);
    ring_size = size;
    apb.write(REG_RING_BASE, ring_base);
    apb.write(REG_RING_SIZE, ring_size);
    apb.read_check(REG_RING_WPTR, 0, '1, "RING_WPTR after ring setup");
    apb.write(REG_INT_ENABLE, 32'h3);
    apb.write(REG_CTRL, 32'h1 << CTRL_ENABLE_BIT);
    rptr = 0;
    wptr = 0;
    scoreboard.restart(ring_size);
    port.set_ring(ring_base, ring_size);
    port.add_write_region("ring", AXI_ID_BITSTREAM, ring_base, ring_size, ring_size, 1, 0);
    last_advance = gve_tb_cycle();
    host_enabled = 1;
  endtask

  // Place a clip frame in memory with padded strides and an unaligned base
  function bit [31:0] allocate(int unsigned bytes);
    bit [31:0] base = next_free + 8 * rng.below(64);
    next_free = (base + bytes + 32'hFFF) & ~32'hFFF;
    return base;
  endfunction

  function gve_tb_picture new_picture(string clip, int width, int height, int frame_index,
                                      frame_type_e frame_type, gve_tb_picture ref_picture = null);
    gve_tb_picture picture = new();
    string path = $sformatf("%s/%s_%0dx%0d.yuv", case_dir, clip, width, height);
    picture.clip = $sformatf("%s_%0dx%0d", clip, width, height);
    picture.frame_index = frame_index;
    picture.width = width;
    picture.height = height;
    picture.frame_type = frame_type;
    picture.frame_number = frame_index;
    picture.ref_picture = ref_picture;
    picture.source = new(width, height);
    picture.model_recon = new(width, height);
    picture.decoded = new(width, height);
    picture.model_recon.fill(0);
    picture.decoded.fill(0);
    if (!picture.source.load(path, frame_index)) begin
      gve_tb_log::fatal($sformatf("%s: cannot read frame %0d of %s", name, frame_index, path));
      return picture;
    end
    place_picture(picture);
    return picture;
  endfunction

  // Place a picture's source and recon planes in memory and register their regions
  function void place_picture(gve_tb_picture picture);
    for (int plane = 0; plane < 3; plane++) begin
      int plane_width = picture.source.plane_width(plane);
      int plane_height = picture.source.plane_height(plane);
      int unsigned stride = ((plane_width + 7) & ~7) + 8 * rng.between(0, 3);
      int unsigned segment = (plane == 0) ? CTU_SIZE : CTU_SIZE / 2;
      int unsigned src_stride = pinned.exists(plane) ? pinned[plane].stride : stride;
      int unsigned rec_stride = pinned.exists(plane + 3) ? pinned[plane+3].stride : stride;

      // Source plane with filler in the stride padding
      picture.src_stride[plane] = src_stride;
      if (pinned.exists(plane)) picture.src_base[plane] = pinned[plane].base;
      else picture.src_base[plane] = allocate(src_stride * plane_height);
      for (int y = 0; y < plane_height; y++) begin
        for (int x = 0; x < int'(src_stride); x++) begin
          bit [7:0] value = (x < plane_width) ? 8'(picture.source.get(plane, x, y)) : 8'h3C;
          mem.write_byte(picture.src_base[plane] + y * src_stride + x, value);
        end
      end
      port.add_read_region($sformatf("%s source %0d", picture.clip, plane), picture.src_base[plane],
                           src_stride, src_stride, plane_height, segment);

      // Recon plane filled with a marker so that missing writes show
      picture.rec_stride[plane] = rec_stride;
      if (pinned.exists(plane + 3)) picture.rec_base[plane] = pinned[plane+3].base;
      else picture.rec_base[plane] = allocate(rec_stride * plane_height);
      mem.fill(picture.rec_base[plane], rec_stride * plane_height, 8'hE7);
      port.add_write_region($sformatf("%s recon %0d", picture.clip, plane), AXI_ID_RECON,
                            picture.rec_base[plane], rec_stride, plane_width, plane_height,
                            segment);
    end
  endfunction

  // Drop the regions of a picture whose jobs are done, so that a later
  // picture can take its addresses
  function void release_picture(gve_tb_picture picture);
    for (int plane = 0; plane < 3; plane++) begin
      port.remove_read_region(picture.src_base[plane]);
      port.remove_write_region(picture.rec_base[plane], AXI_ID_RECON);
    end
  endfunction

  function int take_tag();
    for (int i = 0; i < 256; i++) begin
      int tag = (next_tag + i) % 256;
      if (!scoreboard.tag_in_use(tag)) begin
        next_tag = tag + 1;
        return tag;
      end
    end
    return 0;
  endfunction

  // Write the staging registers of a job
  task stage(gve_tb_job job);
    gve_tb_picture picture = job.picture;
    apb.write(REG_JOB_SRC_Y_BASE, picture.src_base[0]);
    apb.write(REG_JOB_SRC_Y_STRIDE, picture.src_stride[0]);
    apb.write(REG_JOB_SRC_CB_BASE, picture.src_base[1]);
    apb.write(REG_JOB_SRC_CB_STRIDE, picture.src_stride[1]);
    apb.write(REG_JOB_SRC_CR_BASE, picture.src_base[2]);
    apb.write(REG_JOB_SRC_CR_STRIDE, picture.src_stride[2]);
    apb.write(REG_JOB_REC_Y_BASE, picture.rec_base[0]);
    apb.write(REG_JOB_REC_Y_STRIDE, picture.rec_stride[0]);
    apb.write(REG_JOB_REC_CB_BASE, picture.rec_base[1]);
    apb.write(REG_JOB_REC_CB_STRIDE, picture.rec_stride[1]);
    apb.write(REG_JOB_REC_CR_BASE, picture.rec_base[2]);
    apb.write(REG_JOB_REC_CR_STRIDE, picture.rec_stride[2]);
    apb.write(
        REG_JOB_PICTURE,
        (picture.height << JOB_PICTURE_HEIGHT_LSB) | (picture.width << JOB_PICTURE_WIDTH_LSB));
    apb.write(REG_JOB_SLICE,
              (job.ctu_count << JOB_SLICE_COUNT_LSB) | (job.first_ctu << JOB_SLICE_FIRST_LSB));
    apb.write(REG_JOB_CODING,
              (job.tag << JOB_CODING_TAG_LSB) | (job.qp << JOB_CODING_QP_LSB) |
              (picture.frame_type << JOB_CODING_FRAME_TYPE_LSB));
    apb.write(REG_JOB_FRAME, picture.frame_number << JOB_FRAME_NUMBER_LSB);
  endtask

  // Build one CTU's candidate packet of a P picture by the current rule
  function gve_tb_cand_packet cand_packet(int tag, int ctu, gve_tb_picture picture);
    if (cand_rule.around_base)
      return cand.make_rule_packet(
          tag, ctu, picture.source, picture.ref_picture.model_recon, inter_candidates, cand_rule
      );
    return cand.make_me_packet(
        tag, ctu, picture.source, picture.ref_picture.model_recon, inter_candidates, cand_vary_seed
    );
  endfunction

  // Encode the job in the model, wait for a free queue entry and push it
  task push(gve_tb_picture picture, int first_ctu, int ctu_count, int qp, output gve_tb_job job);
    int length;
    bit slverr;
    chandle ref_handle;
    gve_tb_cand_packet packets[$];
    job = new();
    job.picture = picture;
    job.first_ctu = first_ctu;
    job.ctu_count = ctu_count;
    job.qp = qp;
    job.decision = decision;
    job.expected_status = JOB_OK;
    while (scoreboard.pending() >= QUEUE_DEPTH) @(posedge vif.clk);
    job.tag = take_tag();

    // Candidate packets of a P job, which also set the model's candidates
    if (picture.frame_type == FRAME_P) begin
      gve_tb_cand_clear();
      for (int ctu = first_ctu; ctu < first_ctu + ctu_count; ctu++)
      packets.push_back(cand_packet(job.tag, ctu, picture));
      job.packets = packets;
    end

    // Reference bytes and recon
    ref_handle = null;
    if (picture.ref_picture != null) ref_handle = picture.ref_picture.model_recon.handle;
    length = gve_tb_encode(
        picture.source.handle,
        ref_handle,
        picture.model_recon.handle,
        first_ctu,
        ctu_count,
        picture.frame_type,
        qp,
        job.tag,
        picture.frame_number,
        job.decision
    );
    if (length < 0) begin
      gve_tb_log::error($sformatf("%s: model cannot encode %s", name, job.label()));
    end else begin
      for (int i = 0; i < length; i++) job.expected.push_back(byte'(gve_tb_encoded_byte(i)));
      job.decisions = gve_tb_cover_slice::take(picture.width, picture.height, first_ctu, ctu_count,
                                               picture.frame_type, qp);
      foreach (model_stats[k]) model_stats[k] += gve_tb_encoded_stat(k);
    end

    stage(job);
    apb.write_status(REG_JOB_PUSH, 32'h1, slverr);
    if (slverr) begin
      logic [31:0] error_status;
      logic [31:0] error_push;
      apb.read(REG_ERR_STATUS, error_status);
      apb.read(REG_ERR_PUSH, error_push);
      gve_tb_log::error($sformatf(
                        "%s: push of %s refused, ERR_STATUS 0x%0h ERR_PUSH 0x%0h",
                        name,
                        job.label(),
                        error_status,
                        error_push
                        ));
      return;
    end
    if (!defer_packets) foreach (packets[i]) cand.send(packets[i]);
    job.push_cycle = gve_tb_cycle();
    if (first_push_cycle < 0) first_push_cycle = job.push_cycle;
    accepted++;
    scoreboard.expect_job(job);
    gve_tb_log::info($sformatf("%s: pushed %s, model %0d bytes", name, job.label(), length));
  endtask

  // Encode a whole picture in the model alone, for a reference that the
  // block never codes, and take its recon as the decoded picture
  function void model_only(gve_tb_picture picture, int qp);
    chandle ref_handle = null;
    gve_tb_cand_clear();
    if (picture.frame_type == FRAME_P) begin
      for (int ctu = 0; ctu < picture.ctu_total(); ctu++) void'(cand_packet(0, ctu, picture));
    end
    if (picture.ref_picture != null) ref_handle = picture.ref_picture.model_recon.handle;
    if (gve_tb_encode(
            picture.source.handle,
            ref_handle,
            picture.model_recon.handle,
            0,
            picture.ctu_total(),
            picture.frame_type,
            qp,
            0,
            picture.frame_number,
            decision
        ) < 0)
      gve_tb_log::error($sformatf("%s: model cannot encode %s", name, picture.label()));
    picture.decoded.copy_from(picture.model_recon);
  endfunction

  // Push every slice of one picture, cut into the given CTU counts
  task push_picture(gve_tb_picture picture, int qp, int slice_counts[$] = {});
    gve_tb_job job;
    int first = 0;
    int total = picture.ctu_total();
    if (slice_counts.size() == 0) slice_counts.push_back(total);
    foreach (slice_counts[i]) begin
      int count = (i == slice_counts.size() - 1) ? total - first : slice_counts[i];
      push(picture, first, count, qp, job);
      first += count;
    end
  endtask

  // Wait until every pushed job has its record checked
  task drain();
    while (scoreboard.pending() > 0 && !gve_tb_log::finished) @(posedge vif.clk);
  endtask

  // Check that the block is idle with no error left
  task check_idle();
    logic [31:0] status;
    logic [31:0] error_status;
    apb.read(REG_STATUS, status);
    apb.read(REG_ERR_STATUS, error_status);
    if (status[STATUS_QUEUE_LEVEL_LSB+:4] != 0 || status[STATUS_CPL_VALID_BIT] || status[STATUS_BUSY_BIT])
      gve_tb_log::error($sformatf("%s: STATUS 0x%08h after the last record", name, status));
    if (error_status != 0)
      gve_tb_log::error($sformatf("%s: ERR_STATUS 0x%08h at the end", name, error_status));
    if (!port.idle())
      gve_tb_log::error($sformatf("%s: AXI transactions still open at the end", name));
  endtask

  // Read every record in the completion FIFO
  task read_records();
    logic [31:0] info;
    logic [31:0] length;
    logic [31:0] offset;
    gve_tb_record_t record;
    apb.write(REG_INT_STATUS, 32'h1 << INT_DONE_BIT);
    forever begin
      apb.read(REG_CPL_INFO, info);
      if (!info[CPL_INFO_VALID_BIT]) break;
      apb.read(REG_CPL_LENGTH, length);
      apb.read(REG_CPL_OFFSET, offset);
      record.tag = info[CPL_INFO_TAG_LSB+:TAG_WIDTH];
      record.status = info[CPL_INFO_STATUS_LSB+:STATUS_WIDTH];
      record.length = length;
      record.offset = offset;
      record.cycle = gve_tb_cycle();
      records_seen++;
      scoreboard.add_record(record);
    end
  endtask

  // Copy new ring bytes and move the read pointer as the ring mode allows
  task service_ring();
    logic [31:0] value;
    int unsigned unread;
    int unsigned advance;
    int unsigned now = gve_tb_cycle();
    apb.read(REG_RING_WPTR, value);
    if (value[2:0] != 0 || value >= ring_size) begin
      gve_tb_log::error($sformatf("%s: RING_WPTR 0x%0h, ring 0x%0h", name, value, ring_size));
      return;
    end

    // Copy the bytes written since the last look
    while (wptr != value) begin
      scoreboard.capture.push_back(mem.read_byte(ring_base + wptr));
      wptr = (wptr + 1) % ring_size;
    end
    unread = (wptr + ring_size - rptr) % ring_size;
    if (unread > max_unread) max_unread = unread;
    if (unread > ring_size - 8)
      gve_tb_log::error($sformatf("%s: %0d bytes unread of %0d", name, unread, ring_size));
    port.protect(rptr, unread);

    // Release space
    if (ring_mode == RING_HOLD && now >= hold_until) begin
      ring_mode = ring_mode_after_hold;
      if (watchdog != null) watchdog.paused = 0;
      gve_tb_log::info($sformatf("%s: host releases the ring, %0d bytes unread", name, unread));
    end
    case (ring_mode)
      RING_HOLD: advance = 0;
      RING_THROTTLED:
      advance = (now - last_advance >= throttle_cycles) ? (unread < throttle_bytes ? unread :
                                                                            throttle_bytes) : 0;
      default: advance = unread;
    endcase
    if (advance > 0) begin
      rptr = (rptr + advance) % ring_size;
      port.protect(rptr, unread - advance);
      apb.write(REG_RING_RPTR, rptr);
      last_advance = now;
    end
  endtask

  // A record left in the FIFO after the host's read loop arrived after DONE
  // was cleared, so DONE must be set again
  task check_done_flag();
    logic [31:0] status;
    logic [31:0] int_status;
    apb.read(REG_STATUS, status);
    apb.read(REG_INT_STATUS, int_status);
    if (status[STATUS_CPL_VALID_BIT] && !int_status[INT_DONE_BIT])
      gve_tb_log::error($sformatf("%s: a record waits with INT_STATUS.DONE clear", name));
  endtask

  task run_host();
    int unsigned polls = 0;
    forever begin
      repeat (poll_cycles) @(posedge vif.clk);
      if (!host_enabled || vif.rst_n !== 1'b1) continue;
      host_busy = 1;
      if (vif.irq_done === 1'b1) read_records();
      else if (++polls % 16 == 0) check_done_flag();
      service_ring();
      scoreboard.check_records();
      host_busy = 0;
    end
  endtask

  // Stop the host ring model after its current pass, so that a test can read
  // records and move the read pointer on its own
  task pause_host();
    host_enabled = 0;
    while (host_busy) @(posedge vif.clk);
  endtask

  task resume_host();
    last_advance = gve_tb_cycle();
    host_enabled = 1;
  endtask

  function int unsigned cycles_per_ctu();
    if (scoreboard.ctus_done == 0 || first_push_cycle < 0) return 0;
    return (scoreboard.last_record_cycle - first_push_cycle) / scoreboard.ctus_done;
  endfunction
endclass
