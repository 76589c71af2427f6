// Buffers across the top of the address space

localparam longint ADDRESS_SPACE = 64'h1_0000_0000;
localparam string WRAP_PLANES[6] = '{
    "source Y",
    "source Cb",
    "source Cr",
    "recon Y",
    "recon Cb",
    "recon Cr"
};

// One plane placed across 2^32. With on_reference set the plane belongs to the
// I picture that a P picture predicts from, and the block codes both.
typedef struct {
  string clip;
  int width;
  int height;
  frame_type_e frame_type;
  bit on_reference;
  int plane;
  bit [31:0] base;
  int unsigned stride;
  int qp;
} gve_tb_wrap_case_t;

function automatic gve_tb_wrap_case_t wrap_case(
    string clip, int width, int height, frame_type_e frame_type, bit on_reference, int plane,
    bit [31:0] base, int unsigned stride, int qp);
  gve_tb_wrap_case_t wrap;
  wrap.clip = clip;
  wrap.width = width;
  wrap.height = height;
  wrap.frame_type = frame_type;
  wrap.on_reference = on_reference;
  wrap.plane = plane;
  wrap.base = base;
  wrap.stride = stride;
  wrap.qp = qp;
  return wrap;
endfunction

// Hold the words in strings, because a ternary of two literals pads the
// shorter one with null bytes
function automatic string wrap_label(gve_tb_wrap_case_t wrap);
  string frame = (wrap.frame_type == FRAME_P) ? "P" : "I";
  string owner = wrap.on_reference ? "reference " : "";
  return $sformatf(
      "%s %0dx%0d %s, %s%s at 0x%08h stride %0d",
      wrap.clip,
      wrap.width,
      wrap.height,
      frame,
      owner,
      WRAP_PLANES[wrap.plane],
      wrap.base,
      wrap.stride
  );
endfunction

// Check that the table entry is a legal plane that really crosses 2^32
function automatic bit wrap_crosses(gve_tb_wrap_case_t wrap);
  int plane_width = (wrap.plane % 3 == 0) ? wrap.width : wrap.width / 2;
  int plane_height = (wrap.plane % 3 == 0) ? wrap.height : wrap.height / 2;
  longint first_end = longint'(wrap.base) + longint'(wrap.stride);
  longint last_start = longint'(wrap.base) + longint'(wrap.stride) * (longint'(plane_height) - 1);
  if (wrap.base[2:0] != 0 || wrap.stride % 8 != 0 || wrap.stride < plane_width) return 0;
  return first_end <= ADDRESS_SPACE && last_start >= ADDRESS_SPACE;
endfunction

// Code one case with every other plane allocated low in memory, then drop
// its buffers, so that the next case can take the same addresses
task automatic run_wrap_case(gve_tb_env env, gve_tb_wrap_case_t wrap);
  gve_tb_picture reference;
  gve_tb_picture picture;
  if (!wrap_crosses(wrap)) begin
    gve_tb_log::error($sformatf("wrap case %s does not cross 2^32", wrap_label(wrap)));
    return;
  end
  gve_tb_log::info($sformatf("wrap case: %s", wrap_label(wrap)));

  // Reference, pinned or not
  if (wrap.frame_type == FRAME_P) begin
    if (wrap.on_reference) begin
      env.pinned[wrap.plane] = '{wrap.base, wrap.stride};
    end
    reference = env.new_picture(wrap.clip, wrap.width, wrap.height, 0, FRAME_I);
    env.pinned.delete();
  end

  // Coded picture
  if (!wrap.on_reference) begin
    env.pinned[wrap.plane] = '{wrap.base, wrap.stride};
  end
  picture = env.new_picture(
      wrap.clip,
      wrap.width,
      wrap.height,
      (wrap.frame_type == FRAME_P) ? 1 : 0,
      wrap.frame_type,
      reference
  );
  env.pinned.delete();

  // Jobs
  if (reference != null) begin
    if (wrap.on_reference) env.push_picture(reference, wrap.qp);
    else env.model_only(reference, wrap.qp);
  end
  env.push_picture(picture, wrap.qp);
  env.drain();
  if (reference != null) env.release_picture(reference);
  env.release_picture(picture);
endtask

// Each plane in turn across 2^32 in I and P pictures, then the ring across
// 2^32 and ending at 2^32, under random memory and stream timing
task automatic test_plane_wrap();
  gve_tb_env env = envs[0];
  gve_tb_wrap_case_t cases[$];
  int unsigned ring_bases[2] = '{32'hFFFF_F000, 32'hFFFF_F000};
  int unsigned ring_sizes[2] = '{32'h2000, 32'h1000};

  // Row 25 starts 48 bytes below 2^32, so the second CTU's segment is split there
  cases.push_back(wrap_case("testsrc2", 64, 64, FRAME_I, 0, 0, 32'hFFFF_DE38, 344, 27));
  // Row 6 with its overread word ends exactly at 2^32
  cases.push_back(wrap_case("noise", 40, 24, FRAME_I, 0, 1, 32'hFFFF_FF58, 24, 32));
  // Row 5 has its first segment below 2^32 and its second at 0
  cases.push_back(wrap_case("gradient", 64, 64, FRAME_I, 0, 2, 32'hFFFF_FF00, 48, 22));
  // Row 19 ends exactly at 2^32
  cases.push_back(wrap_case("scroll", 64, 64, FRAME_I, 0, 3, 32'hFFFF_FB00, 64, 32));
  // Row 9 starts 24 bytes below 2^32, with a 4-byte segment at the right edge
  cases.push_back(wrap_case("noise", 72, 40, FRAME_I, 0, 4, 32'hFFFF_FDF0, 56, 27));
  // Row 10 starts 8 bytes below 2^32, inside the first quadrant's part
  cases.push_back(wrap_case("testsrc2", 32, 64, FRAME_I, 0, 3, 32'hFFFF_FE68, 40, 22));
  // The first CTU row below 2^32 and the second from 0
  cases.push_back(wrap_case("gradient", 64, 64, FRAME_I, 0, 5, 32'hFFFF_FE00, 32, 37));
  // The block codes the reference, whose recon crosses at row 16
  cases.push_back(wrap_case("scroll", 72, 40, FRAME_P, 1, 3, 32'hFFFF_FAD8, 80, 27));
  // Row 20 of the P picture's source ends exactly at 2^32
  cases.push_back(wrap_case("testsrc2", 64, 64, FRAME_P, 0, 0, 32'hFFFF_FA18, 72, 32));
  // Row 8 of the P picture's recon starts 8 bytes below 2^32
  cases.push_back(wrap_case("scroll", 64, 64, FRAME_P, 0, 5, 32'hFFFF_FEB8, 40, 27));
  // Row 12 of the P picture's source starts 24 bytes below 2^32
  cases.push_back(wrap_case("testsrc2", 72, 40, FRAME_P, 0, 1, 32'hFFFF_FDA8, 48, 22));

  set_profile(env.port, "random");
  env.configure(32'h0001_0000);
  gve_tb_log::info($sformatf("%s: stream timing %s", env.name, env.cand.choose_timing()));

  // Planes
  foreach (cases[i]) run_wrap_case(env, cases[i]);
  gve_tb_log::info($sformatf(
                   "%0d plane cases, %0d slices matched of %0d checked",
                   cases.size(),
                   env.scoreboard.slices_matched,
                   env.scoreboard.records_checked
                   ));

  // Ring across 2^32, then a ring whose end is 2^32. Push until a slice runs
  // across the ring offset that lies at 2^32.
  foreach (ring_bases[r]) begin
    int unsigned crossing = 32'(ADDRESS_SPACE - longint'(ring_bases[r]));
    int unsigned total = 0;
    int pushed = 0;
    bit crossed = 0;
    env.ring_base = ring_bases[r];
    env.configure(ring_sizes[r]);
    gve_tb_log::info($sformatf("ring at 0x%08h, %0d bytes", env.ring_base, env.ring_size));
    while (!crossed && pushed < 12) begin
      gve_tb_picture picture = env.new_picture("noise", 64, 64, pushed % 3, FRAME_I);
      gve_tb_job job;
      int unsigned start = total % ring_sizes[r];
      env.push(picture, 0, picture.ctu_total(), 27 + 5 * (pushed % 2), job);
      crossed = start < crossing && start + job.expected.size() > crossing;
      total += (job.expected.size() + 7) & ~32'h7;
      pushed++;
    end
    env.drain();
    gve_tb_log::info($sformatf(
                     "ring at 0x%08h: %0d slices, %0d bytes through a ring of %0d",
                     env.ring_base,
                     pushed,
                     total,
                     env.ring_size
                     ));
    if (!crossed)
      gve_tb_log::error($sformatf("no slice ran across 2^32 in the ring at 0x%08h", env.ring_base));
  end
  env.check_idle();
  gve_tb_log::info($sformatf(
                   "top_plane_wrap: %0d slices matched of %0d checked",
                   env.scoreboard.slices_matched,
                   env.scoreboard.records_checked
                   ));
endtask
