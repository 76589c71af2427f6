// Jobs, completion records and the scoreboard

// A source picture in memory with its recon buffer and model state
class gve_tb_picture;
  string clip;
  int frame_index;
  int width;
  int height;
  int frame_type;
  int frame_number;
  bit [31:0] src_base[3];
  int unsigned src_stride[3];
  bit [31:0] rec_base[3];
  int unsigned rec_stride[3];
  gve_tb_frame source;
  gve_tb_frame model_recon;
  gve_tb_frame decoded;
  gve_tb_picture ref_picture;

  function int width_ctu();
    return (width + CTU_SIZE - 1) / CTU_SIZE;
  endfunction

  function int ctu_total();
    return width_ctu() * ((height + CTU_SIZE - 1) / CTU_SIZE);
  endfunction

  function string label();
    return $sformatf("%s frame %0d", clip, frame_index);
  endfunction
endclass

class gve_tb_job;
  gve_tb_picture picture;
  int first_ctu;
  int ctu_count;
  int qp;
  int tag;
  int decision;
  job_status_e expected_status;
  byte unsigned expected[$];
  int unsigned push_cycle;
  gve_tb_cand_packet packets[$];
  gve_tb_cover_slice decisions;

  function string label();
    return $sformatf("tag %0d (%s, QP %0d, CTUs %0d+%0d)", tag, picture.label(), qp, first_ctu,
                     ctu_count);
  endfunction
endclass

typedef struct {
  int tag;
  int status;
  int unsigned length;
  int unsigned offset;
  int unsigned cycle;
} gve_tb_record_t;

class gve_tb_scoreboard;
  string name;
  gve_tb_axi_mem mem;
  gve_tb_job expected_jobs[$];
  gve_tb_record_t records[$];

  // Bitstream bytes copied from the ring, indexed from capture_start
  byte unsigned capture[$];
  longint unsigned capture_start;
  longint unsigned next_slice;
  int unsigned ring_size;

  int unsigned records_checked;
  int unsigned slices_matched;
  int unsigned ctus_done;
  int unsigned last_record_cycle;

  function new(string name, gve_tb_axi_mem mem);
    this.name = name;
    this.mem  = mem;
  endfunction

  // Forget everything after a reset of the instance: jobs are lost and the ring restarts at 0
  function void restart(int unsigned ring_size);
    if (expected_jobs.size() > 0)
      gve_tb_log::info($sformatf(
                       "%s: %0d allocated jobs dropped by reset", name, expected_jobs.size()));
    expected_jobs.delete();
    records.delete();
    capture.delete();
    capture_start = 0;
    next_slice = 0;
    this.ring_size = ring_size;
  endfunction

  function longint unsigned captured_end();
    return capture_start + capture.size();
  endfunction

  // Skip the bytes of unfinished slices, which the host drops after an abort
  function void drop_unfinished();
    next_slice = captured_end();
  endfunction

  function void expect_job(gve_tb_job job);
    expected_jobs.push_back(job);
  endfunction

  function int unsigned pending();
    return expected_jobs.size();
  endfunction

  function bit tag_in_use(int tag);
    foreach (expected_jobs[i]) if (expected_jobs[i].tag == tag) return 1;
    return 0;
  endfunction

  function void add_record(gve_tb_record_t record);
    records.push_back(record);
  endfunction

  // Check every record whose slice has been copied from the ring
  function void check_records();
    while (records.size() > 0) begin
      gve_tb_record_t record = records[0];
      gve_tb_job job;
      if (record.status == JOB_OK && captured_end() < next_slice + ((record.length + 7) & ~32'h7))
        return;
      void'(records.pop_front());
      records_checked++;
      if (expected_jobs.size() == 0) begin
        gve_tb_log::error($sformatf("%s: record of tag %0d, no job", name, record.tag));
        continue;
      end
      job = expected_jobs.pop_front();
      check_record(job, record);
    end
  endfunction

  function void check_record(gve_tb_job job, gve_tb_record_t record);
    int unsigned padded;
    int mismatches;
    chandle ref_handle;
    if (record.tag != job.tag) begin
      gve_tb_log::error($sformatf("%s: tag %0d, expected %s", name, record.tag, job.label()));
      return;
    end
    if (record.status != job.expected_status) begin
      gve_tb_log::error($sformatf(
                        "%s: %s completed with status %0d, expected %0d",
                        name,
                        job.label(),
                        record.status,
                        job.expected_status
                        ));
      return;
    end
    if (record.status != JOB_OK) begin
      if (record.length != 0 || record.offset != 0)
        gve_tb_log::error($sformatf(
                          "%s: %s status %0d with length %0d offset %0d, expected zeros",
                          name,
                          job.label(),
                          record.status,
                          record.length,
                          record.offset
                          ));
      gve_tb_log::info($sformatf("%s: %s ended with status %0d", name, job.label(), record.status));
      return;
    end

    // Length and position in the ring
    if (record.length != job.expected.size())
      gve_tb_log::error(
          $sformatf(
          "%s: %s length %0d, model %0d", name, job.label(), record.length, job.expected.size()));
    if (record.offset != next_slice % ring_size)
      gve_tb_log::error($sformatf(
                        "%s: %s offset 0x%0h, expected 0x%0h",
                        name,
                        job.label(),
                        record.offset,
                        next_slice % ring_size
                        ));

    // Bytes and padding
    mismatches = 0;
    padded = (record.length + 7) & ~32'h7;
    for (int unsigned i = 0; i < padded; i++) begin
      int expected_byte = (i < job.expected.size()) ? job.expected[i] : 0;
      int actual = capture[next_slice-capture_start+i];
      if (i >= record.length) expected_byte = 0;
      if (actual != expected_byte) begin
        if (mismatches == 0)
          gve_tb_log::error(
              $sformatf(
              "%s: %s byte %0d is 0x%02h, model 0x%02h", name, job.label(), i, actual, expected_byte
              ));
        mismatches++;
      end
    end
    if (mismatches == 0 && record.length == job.expected.size()) begin
      slices_matched++;
      if (job.decisions != null) gve_tb_cover_slice::matched.push_back(job.decisions);
    end

    // Decode the block's own bytes and compare with its recon
    gve_tb_decode_clear();
    for (int unsigned i = 0; i < record.length; i++)
    gve_tb_decode_push(capture[next_slice-capture_start+i]);
    ref_handle = null;
    if (job.picture.ref_picture != null) ref_handle = job.picture.ref_picture.decoded.handle;
    if (gve_tb_decode(ref_handle, job.picture.decoded.handle) != 0) begin
      gve_tb_log::error($sformatf(
                        "%s: %s does not decode: %s", name, job.label(), gve_tb_decode_error()));
    end else begin
      compare_recon(job);
    end

    next_slice += padded;
    ctus_done += job.ctu_count;
    last_record_cycle = record.cycle;
    gve_tb_log::info($sformatf(
                     "%s: %s done, %0d bytes at 0x%0h, %0d byte mismatches",
                     name,
                     job.label(),
                     record.length,
                     record.offset,
                     mismatches
                     ));
  endfunction

  // Compare the recon in memory with the decoder and with the model encoder
  function void compare_recon(gve_tb_job job);
    gve_tb_picture picture = job.picture;
    int decoder_mismatches = 0;
    int model_mismatches = 0;
    for (int ctu = job.first_ctu; ctu < job.first_ctu + job.ctu_count; ctu++) begin
      int ctu_x = (ctu % picture.width_ctu()) * CTU_SIZE;
      int ctu_y = (ctu / picture.width_ctu()) * CTU_SIZE;
      for (int plane = 0; plane < 3; plane++) begin
        int shift = (plane == 0) ? 0 : 1;
        int x0 = ctu_x >> shift;
        int y0 = ctu_y >> shift;
        int span = CTU_SIZE >> shift;
        for (int y = y0; y < y0 + span && y < picture.source.plane_height(plane); y++) begin
          for (int x = x0; x < x0 + span && x < picture.source.plane_width(plane); x++) begin
            int actual = mem.read_byte(picture.rec_base[plane] + y * picture.rec_stride[plane] + x);
            int decoded = picture.decoded.get(plane, x, y);
            int model = picture.model_recon.get(plane, x, y);
            if (actual != decoded) begin
              if (decoder_mismatches == 0)
                gve_tb_log::error($sformatf(
                                  "%s: %s recon plane %0d (%0d,%0d) is %0d, decoder %0d",
                                  name,
                                  job.label(),
                                  plane,
                                  x,
                                  y,
                                  actual,
                                  decoded
                                  ));
              decoder_mismatches++;
            end
            if (actual != model) begin
              if (model_mismatches == 0)
                gve_tb_log::error($sformatf(
                                  "%s: %s recon plane %0d (%0d,%0d) is %0d, model encoder %0d",
                                  name,
                                  job.label(),
                                  plane,
                                  x,
                                  y,
                                  actual,
                                  model
                                  ));
              model_mismatches++;
            end
          end
        end
      end
    end
    if (decoder_mismatches > 0 || model_mismatches > 0)
      gve_tb_log::info($sformatf(
                       "%s: %s recon mismatches: %0d against the decoder, %0d against the model",
                       name,
                       job.label(),
                       decoder_mismatches,
                       model_mismatches
                       ));
  endfunction
endclass
