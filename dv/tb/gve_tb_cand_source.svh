// Candidate stream source

typedef struct {
  bit [63:0] data;
  bit user;
  bit last;
} gve_tb_beat_t;

// One coding unit of a packet with its inter candidates
class gve_tb_cand_record;
  int x;
  int y;
  int size_code;
  int count;
  int mvx[CAND_MAX_COUNT];
  int mvy[CAND_MAX_COUNT];
  byte unsigned luma[CAND_MAX_COUNT][$];
  byte unsigned cb[CAND_MAX_COUNT][$];
  byte unsigned cr[CAND_MAX_COUNT][$];

  function int size();
    return 8 << size_code;
  endfunction
endclass

class gve_tb_cand_packet;
  int tag;
  int ctu_addr;
  gve_tb_beat_t beats[$];
  string label;

  function void add_beat(bit [63:0] data, bit user);
    gve_tb_beat_t beat;
    beat.data = data;
    beat.user = user;
    beat.last = 0;
    beats.push_back(beat);
  endfunction

  function void add_samples(ref byte unsigned samples[$]);
    bit [63:0] word;
    for (int i = 0; i < samples.size(); i += 8) begin
      word = '0;
      for (int lane = 0; lane < 8 && i + lane < samples.size(); lane++)
      word[lane*8+:8] = samples[i+lane];
      add_beat(word, 0);
    end
  endfunction

  // Build the beats from the first-beat fields and the records
  function void build(int tag, int ctu_addr, gve_tb_cand_record records[$]);
    bit [63:0] header;
    this.tag = tag;
    this.ctu_addr = ctu_addr;
    beats.delete();
    header = '0;
    header[CAND_TAG_LSB+:TAG_WIDTH] = tag[TAG_WIDTH-1:0];
    header[CAND_CTU_ADDR_LSB+:CTU_FIELD_WIDTH] = ctu_addr[CTU_FIELD_WIDTH-1:0];
    add_beat(header, 1);
    foreach (records[r]) begin
      gve_tb_cand_record record = records[r];
      header = '0;
      header[CAND_X_LSB+:2] = record.x[1:0];
      header[CAND_Y_LSB+:2] = record.y[1:0];
      header[CAND_SIZE_LSB+:2] = record.size_code[1:0];
      header[CAND_COUNT_LSB+:2] = record.count[1:0];
      header[CAND_MV0_X_LSB+:CAND_MV_WIDTH] = record.mvx[0][CAND_MV_WIDTH-1:0];
      header[CAND_MV0_Y_LSB+:CAND_MV_WIDTH] = record.mvy[0][CAND_MV_WIDTH-1:0];
      header[CAND_MV1_X_LSB+:CAND_MV_WIDTH] = record.mvx[1][CAND_MV_WIDTH-1:0];
      header[CAND_MV1_Y_LSB+:CAND_MV_WIDTH] = record.mvy[1][CAND_MV_WIDTH-1:0];
      add_beat(header, 0);
      for (int c = 0; c < record.count && c < CAND_MAX_COUNT; c++) add_samples(record.luma[c]);
      for (int c = 0; c < record.count && c < CAND_MAX_COUNT; c++) begin
        add_samples(record.cb[c]);
        add_samples(record.cr[c]);
      end
    end
    beats[beats.size()-1].last = 1;
  endfunction

  // Corrupt the packet for the malformed-packet tests
  function void cut_short(int keep_beats);
    while (beats.size() > keep_beats && beats.size() > 1) void'(beats.pop_back());
    foreach (beats[i]) beats[i].last = (i == beats.size() - 1);
  endfunction

  function void set_user(int beat_index);
    if (beat_index < beats.size()) beats[beat_index].user = 1;
  endfunction
endclass

// Records of one CTU in stream order: per quadrant the 16x16 and its four
// 8x8, then the 32x32, each only when wholly inside the picture
function automatic void gve_tb_cu_list(int width, int height, int ctu_addr,
                                       ref gve_tb_cand_record records[$]);
  int width_ctu = (width + CTU_SIZE - 1) / CTU_SIZE;
  int ctu_x = (ctu_addr % width_ctu) * CTU_SIZE;
  int ctu_y = (ctu_addr / width_ctu) * CTU_SIZE;
  records.delete();
  for (int quadrant = 0; quadrant < 4; quadrant++) begin
    int qx = (quadrant % 2) * 2;
    int qy = (quadrant / 2) * 2;
    for (int part = -1; part < 4; part++) begin
      gve_tb_cand_record record;
      int size_code = (part < 0) ? 1 : 0;
      int x = qx + ((part < 0) ? 0 : part % 2);
      int y = qy + ((part < 0) ? 0 : part / 2);
      int span = 8 << size_code;
      if (ctu_x + x * 8 + span > width || ctu_y + y * 8 + span > height) continue;
      record = new();
      record.x = x;
      record.y = y;
      record.size_code = size_code;
      records.push_back(record);
    end
  end
  if (ctu_x + CTU_SIZE <= width && ctu_y + CTU_SIZE <= height) begin
    gve_tb_cand_record record = new();
    record.x = 0;
    record.y = 0;
    record.size_code = 2;
    records.push_back(record);
  end
endfunction

class gve_tb_cand_source;
  string name;
  virtual gve_tb_cand_if vif;
  mailbox #(gve_tb_cand_packet) packets;
  gve_tb_rng rng;
  int unsigned gap_percent = 0;
  int unsigned gap_max = 4;
  int unsigned beats_sent;
  int unsigned packets_sent;
  bit busy;

  function new(string name, virtual gve_tb_cand_if vif, int unsigned seed);
    this.name = name;
    this.vif = vif;
    packets = new();
    rng = new(seed);
  endfunction

  function void idle();
    vif.tvalid <= 1'b0;
    vif.tdata  <= {$urandom(), $urandom()};
    vif.tuser  <= 1'b0;
    vif.tlast  <= 1'b0;
  endfunction

  function void send(gve_tb_cand_packet packet);
    void'(packets.try_put(packet));
  endfunction

  function bit empty();
    return packets.num() == 0 && !busy;
  endfunction

  // Offer one beat in the current cycle and wait for its transfer
  task send_beat(gve_tb_beat_t beat);
    vif.tvalid <= 1'b1;
    vif.tdata  <= beat.data;
    vif.tuser  <= beat.user;
    vif.tlast  <= beat.last;
    do @(posedge vif.clk); while (vif.tready !== 1'b1);
    beats_sent++;
  endtask

  task run();
    gve_tb_cand_packet packet;
    idle();
    forever begin
      packets.get(packet);
      busy = 1;
      foreach (packet.beats[i]) begin
        if (rng.percent(gap_percent)) begin
          idle();
          repeat (rng.between(1, gap_max)) @(posedge vif.clk);
        end
        send_beat(packet.beats[i]);
      end
      idle();
      packets_sent++;
      busy = 0;
    end
  endtask

  // Build the packet of one CTU of a P job, predicting each candidate from the
  // reference frame with motion vectors drawn from the generator
  function gve_tb_cand_packet make_packet(int tag, int ctu_addr, gve_tb_frame ref_frame,
                                          int candidates);
    gve_tb_cand_packet packet = new();
    gve_tb_cand_record records[$];
    int width_ctu = (ref_frame.width + CTU_SIZE - 1) / CTU_SIZE;
    int ctu_x = (ctu_addr % width_ctu) * CTU_SIZE;
    int ctu_y = (ctu_addr / width_ctu) * CTU_SIZE;
    gve_tb_cu_list(ref_frame.width, ref_frame.height, ctu_addr, records);
    foreach (records[r]) begin
      gve_tb_cand_record record = records[r];
      int x0 = ctu_x + record.x * 8;
      int y0 = ctu_y + record.y * 8;
      int size = record.size();
      record.count = candidates;
      for (int c = 0; c < CAND_MAX_COUNT; c++) begin
        record.mvx[c] = (c < candidates) ? int'(rng.below(33)) - 16 : 0;
        record.mvy[c] = (c < candidates) ? int'(rng.below(17)) - 8 : 0;
      end
      for (int c = 0; c < candidates; c++) begin
        gve_tb_inter_block(ref_frame.handle, 0, x0, y0, size, record.mvx[c], record.mvy[c]);
        for (int i = 0; i < size * size; i++)
        record.luma[c].push_back(byte'(gve_tb_inter_sample(i)));
        gve_tb_inter_block(ref_frame.handle, 1, x0, y0, size / 2, record.mvx[c], record.mvy[c]);
        for (int i = 0; i < size * size / 4; i++)
        record.cb[c].push_back(byte'(gve_tb_inter_sample(i)));
        gve_tb_inter_block(ref_frame.handle, 2, x0, y0, size / 2, record.mvx[c], record.mvy[c]);
        for (int i = 0; i < size * size / 4; i++)
        record.cr[c].push_back(byte'(gve_tb_inter_sample(i)));
      end
      gve_tb_cand_set(x0, y0, 3 + record.size_code, record.count, record.mvx[0], record.mvy[0],
                      record.mvx[1], record.mvy[1]);
    end
    packet.build(tag, ctu_addr, records);
    packet.label = $sformatf("tag %0d CTU %0d", tag, ctu_addr);

    // Check the beat count against the record sizes of the packet layout
    begin
      int expected = 1;
      foreach (records[r]) expected += 1 + candidates * (12 << (2 * records[r].size_code));
      if (packet.beats.size() != expected)
        gve_tb_log::error($sformatf(
                          "%s: packet %s has %0d beats, expected %0d",
                          name,
                          packet.label,
                          packet.beats.size(),
                          expected
                          ));
    end
    return packet;
  endfunction
endclass
