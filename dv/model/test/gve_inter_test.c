/* Inter model self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

static int passed;
static int failed;

static void check(int ok, const char *name) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("  FAIL %s\n", name);
  }
}

static uint64_t rng_state;

static void rng_seed(uint64_t seed) { rng_state = seed * 0x9E3779B97F4A7C15ull + 1; }

static uint32_t rng_next(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 11);
}

static int rng_range(int low, int high) { return low + (int)(rng_next() % (uint32_t)(high - low + 1)); }

static int clip(int low, int high, int v) { return v < low ? low : v > high ? high : v; }

/* Textured scene seen through a window that moves by (dx, dy) per frame */
static int scene(int plane, int x, int y) {
  int v = plane ? 90 + plane * 30 + ((x / 5 + y / 7) & 3) * 9 : ((x * 7) ^ (y * 5)) & 255;
  if (!plane && ((x / 12 + y / 9) & 1)) v = (v >> 2) + 160;
  return v;
}

static void make_moving(gve_frame *frame, int frame_index, int dx, int dy, uint64_t seed) {
  rng_seed(seed);
  for (int p = 0; p < 3; p++) {
    int shift = p ? 1 : 0;
    int pw = frame->width >> shift;
    int ph = frame->height >> shift;
    for (int y = 0; y < ph; y++) {
      for (int x = 0; x < pw; x++) {
        int sx = x + ((frame_index * dx) >> shift) + 64;
        int sy = y + ((frame_index * dy) >> shift) + 64;
        frame->plane[p][y * pw + x] = (uint8_t)clip(0, 255, scene(p, sx, sy) + rng_range(-2, 2));
      }
    }
  }
}

/* Inter prediction against the format's formulas, written out separately */
static void test_prediction(void) {
  gve_frame ref;
  int bad = 0;

  printf("inter prediction against the format's formulas\n");
  gve_frame_alloc(&ref, 40, 24);
  rng_seed(11);
  for (int p = 0; p < 3; p++) {
    size_t bytes = p ? 20 * 12 : 40 * 24;
    for (size_t i = 0; i < bytes; i++) ref.plane[p][i] = (uint8_t)rng_range(0, 255);
  }
  for (int trial = 0; trial < 3000; trial++) {
    int log2size = rng_range(3, 5);
    int n = 1 << log2size;
    int x0 = 8 * rng_range(0, 4);
    int y0 = 8 * rng_range(0, 2);
    int mvx = rng_range(-128, 127);
    int mvy = rng_range(-128, 127);
    uint8_t pred[32 * 32];
    if (trial % 3) {
      mvx = rng_range(-40, 40);
      mvy = rng_range(-30, 30);
    }
    gve_inter_predict(&ref, 0, x0, y0, n, mvx, mvy, pred);
    for (int y = 0; y < n; y++) {
      for (int x = 0; x < n; x++) {
        int expected = ref.plane[0][clip(0, 23, y0 + y + mvy) * 40 + clip(0, 39, x0 + x + mvx)];
        bad += pred[y * n + x] != expected;
      }
    }
    for (int cidx = 1; cidx <= 2; cidx++) {
      int fx = mvx & 1;
      int fy = mvy & 1;
      gve_inter_predict(&ref, cidx, x0, y0, n / 2, mvx, mvy, pred);
      for (int y = 0; y < n / 2; y++) {
        for (int x = 0; x < n / 2; x++) {
          /* Floor division of the motion vector, so -3 gives -2 and a half */
          int cx = x0 / 2 + x + (mvx - fx) / 2;
          int cy = y0 / 2 + y + (mvy - fy) / 2;
          int a = ref.plane[cidx][clip(0, 11, cy) * 20 + clip(0, 19, cx)];
          int b = ref.plane[cidx][clip(0, 11, cy) * 20 + clip(0, 19, cx + 1)];
          int c = ref.plane[cidx][clip(0, 11, cy + 1) * 20 + clip(0, 19, cx)];
          int d = ref.plane[cidx][clip(0, 11, cy + 1) * 20 + clip(0, 19, cx + 1)];
          int expected = ((2 - fx) * (2 - fy) * a + fx * (2 - fy) * b + (2 - fx) * fy * c + fx * fy * d + 2) / 4;
          bad += pred[y * (n / 2) + x] != expected;
        }
      }
    }
  }
  printf("  3000 blocks, %d samples differ\n", bad);
  check(bad == 0, "inter prediction equals the format's formulas");
  gve_frame_free(&ref);
}

/* Motion search against a plain scan of the window */
static int64_t plain_sad(const gve_frame *src, const gve_frame *ref, int x0, int y0, int n, int mvx, int mvy) {
  int64_t sad = 0;
  for (int y = 0; y < n; y++) {
    for (int x = 0; x < n; x++) {
      int r = ref->plane[0][clip(0, ref->height - 1, y0 + y + mvy) * ref->width + clip(0, ref->width - 1, x0 + x + mvx)];
      sad += abs(src->plane[0][(y0 + y) * src->width + x0 + x] - r);
    }
  }
  return sad;
}

static void test_search(void) {
  gve_frame src;
  gve_frame ref;
  int bad = 0;
  int found = 0;

  printf("motion search\n");
  gve_frame_alloc(&src, 72, 40);
  gve_frame_alloc(&ref, 72, 40);
  make_moving(&ref, 0, 3, -2, 5);
  make_moving(&src, 1, 3, -2, 6);
  for (int log2size = 3; log2size <= 5; log2size++) {
    int n = 1 << log2size;
    for (int y0 = 0; y0 + n <= 40; y0 += n) {
      for (int x0 = 0; x0 + n <= 72; x0 += n) {
        gve_inter_cands cands;
        int64_t sad[2];
        gve_me_search(&src, &ref, x0, y0, log2size, GVE_ME_RANGE, &cands);
        if (cands.count != 2) {
          bad++;
          continue;
        }
        sad[0] = plain_sad(&src, &ref, x0, y0, n, cands.mvx[0], cands.mvy[0]);
        sad[1] = plain_sad(&src, &ref, x0, y0, n, cands.mvx[1], cands.mvy[1]);
        bad += sad[0] > sad[1] || (cands.mvx[0] == cands.mvx[1] && cands.mvy[0] == cands.mvy[1]);
        for (int mvy = -GVE_ME_RANGE; mvy <= GVE_ME_RANGE; mvy++) {
          for (int mvx = -GVE_ME_RANGE; mvx <= GVE_ME_RANGE; mvx++) {
            int64_t s = plain_sad(&src, &ref, x0, y0, n, mvx, mvy);
            int first = mvx == cands.mvx[0] && mvy == cands.mvy[0];
            bad += s < sad[0] || (!first && s < sad[1]);
          }
        }
        found += cands.mvx[0] == 3 && cands.mvy[0] == -2;
      }
    }
  }
  printf("  %d CUs found the true motion (3, -2), %d faults\n", found, bad);
  check(bad == 0, "each candidate has the lowest SAD of the window left to it");
  check(found > 0, "the search finds the true motion");
  gve_frame_free(&src);
  gve_frame_free(&ref);
}

/* Packet layout */

static int layout_beats(int width, int height, int ctu_addr, int count) {
  gve_record_pos records[21];
  int total = 1;
  int records_count = gve_packet_records(width, height, ctu_addr, records);
  static const int per_candidate[3] = {12, 48, 192};
  for (int r = 0; r < records_count; r++) total += 1 + count * per_candidate[records[r].log2size - 3];
  return total;
}

static void test_packets(void) {
  static const int sizes[][2] = {{8, 8}, {32, 64}, {64, 96}, {72, 40}, {200, 120}, {256, 144}};
  static gve_packet packet;
  int bad = 0;
  int packets = 0;

  printf("candidate packets\n");
  for (size_t s = 0; s < sizeof(sizes) / sizeof(sizes[0]); s++) {
    int w = sizes[s][0];
    int h = sizes[s][1];
    int ctus = ((w + 31) >> 5) * ((h + 31) >> 5);
    gve_frame src;
    gve_frame ref;
    gve_cand_table table;
    gve_frame_alloc(&src, w, h);
    gve_frame_alloc(&ref, w, h);
    gve_cand_table_init(&table, w, h);
    make_moving(&ref, 0, -5, 1, 30 + s);
    make_moving(&src, 1, -5, 1, 31 + s);
    for (int count = 0; count <= 2; count++) {
      for (int addr = 0; addr < ctus; addr++) {
        gve_me_config config = {GVE_ME_RANGE, count, 0};
        gve_record_pos records[21];
        int records_count = gve_packet_records(w, h, addr, records);
        char error[160];
        int width_ctu = (w + 31) >> 5;
        gve_me_packet(&src, &ref, 77, addr, &config, &packet);
        packets++;
        bad += packet.count != layout_beats(w, h, addr, count);
        for (int i = 0; i < packet.count; i++) {
          bad += packet.beat[i].user != (i == 0);
          bad += packet.beat[i].last != (i == packet.count - 1);
        }
        if (gve_packet_parse(&packet, w, h, 77, addr, &ref, &table, NULL, error, sizeof(error))) {
          printf("  %dx%d CTU %d: %s\n", w, h, addr, error);
          bad++;
        }

        /* Stored candidates equal the search */
        for (int r = 0; r < records_count; r++) {
          int x0 = (addr % width_ctu) * 32 + records[r].x * 8;
          int y0 = (addr / width_ctu) * 32 + records[r].y * 8;
          gve_inter_cands stored;
          gve_inter_cands searched;
          gve_cand_table_lookup(&table, x0, y0, records[r].log2size, &stored);
          gve_me_search(&src, &ref, x0, y0, records[r].log2size, GVE_ME_RANGE, &searched);
          bad += stored.count != count;
          for (int c = 0; c < count; c++)
            bad += stored.mvx[c] != searched.mvx[c] || stored.mvy[c] != searched.mvy[c];
        }
        if (w >= 32 && h >= 32 && addr == 0) bad += records_count != 21;
      }
    }
    gve_frame_free(&src);
    gve_frame_free(&ref);
    gve_cand_table_free(&table);
  }
  printf("  %d packets, %d faults\n", packets, bad);
  check(bad == 0, "packets follow the layout and parse back to the search's candidates");
}

/* Each malformed cause on a full CTU's packet */
static void test_malformed(void) {
  static gve_packet good;
  static gve_packet packet;
  gve_frame src;
  gve_frame ref;
  gve_me_config config = {GVE_ME_RANGE, 2, 0};
  int record2;
  char error[160];
  int beat;
  int cause;

  printf("malformed packets\n");
  gve_frame_alloc(&src, 64, 64);
  gve_frame_alloc(&ref, 64, 64);
  make_moving(&ref, 0, 2, 2, 40);
  make_moving(&src, 1, 2, 2, 41);
  gve_me_packet(&src, &ref, 9, 1, &config, &good);
  record2 = 1 + gve_record_beats(4, 2) + gve_record_beats(3, 2);

#define EXPECT(code, what)                                                                            \
  do {                                                                                                \
    cause = gve_packet_parse(&packet, 64, 64, 9, 1, &ref, NULL, &beat, error, sizeof(error));        \
    printf("  %-44s cause %d at beat %d%s%s\n", what, cause, beat, cause ? ": " : "", error);         \
    check(cause == (code), what);                                                                     \
  } while (0)

  packet = good;
  EXPECT(GVE_CAND_OK, "good packet");
  packet = good;
  packet.beat[5].user = 1;
  EXPECT(GVE_CAND_TUSER, "tuser on a sample beat");
  packet = good;
  packet.beat[0].data += 1 << 16;
  EXPECT(GVE_CAND_CTU_ADDR, "next CTU's address");
  packet = good;
  packet.beat[record2].data ^= 1;
  EXPECT(GVE_CAND_ORDER, "record header with the wrong X");
  packet = good;
  packet.beat[record2].data ^= 1 << 4;
  EXPECT(GVE_CAND_ORDER, "record header with the wrong SIZE");
  packet = good;
  packet.beat[record2].data |= 3 << 6;
  EXPECT(GVE_CAND_COUNT, "COUNT 3");
  packet = good;
  packet.beat[record2].data = (packet.beat[record2].data & ~(0xFFFull << 16)) | ((uint64_t)(-129 & 0xFFF) << 16);
  EXPECT(GVE_CAND_MV, "MV0_X of -129");
  packet = good;
  packet.beat[record2].data = (packet.beat[record2].data & ~(0xFFFull << 52)) | (128ull << 52);
  EXPECT(GVE_CAND_MV, "MV1_Y of 128");
  packet = good;
  packet.beat[record2].data |= 3 << 6;
  packet.beat[record2].user = 1;
  EXPECT(GVE_CAND_TUSER, "COUNT 3 and tuser on one beat");
  packet = good;
  packet.beat[record2].data ^= 1;
  packet.beat[record2].last = 1;
  EXPECT(GVE_CAND_ORDER, "wrong X and tlast on one beat");
  packet = good;
  packet.beat[40].last = 1;
  EXPECT(GVE_CAND_TLAST_EARLY, "tlast in the middle");
  packet = good;
  packet.count = 300;
  packet.beat[299].last = 1;
  EXPECT(GVE_CAND_TLAST_EARLY, "packet cut short");
  packet = good;
  packet.beat[packet.count - 1].last = 0;
  EXPECT(GVE_CAND_TLAST_LATE, "tlast low on the last beat");
  packet = good;
  packet.beat[100].data ^= 0x10;
  EXPECT(GVE_CAND_PREDICTION, "changed sample");

  /* An ignored candidate may carry any motion vector */
  {
    gve_me_config one = {GVE_ME_RANGE, 1, 0};
    gve_me_packet(&src, &ref, 9, 1, &one, &packet);
    packet.beat[1].data |= 0x800ull << 40;
    EXPECT(GVE_CAND_OK, "MV1_X of -2048 with COUNT 1");
  }
#undef EXPECT
  gve_frame_free(&src);
  gve_frame_free(&ref);
}

/* P frames through packets, encoder and decoder */

typedef struct {
  int64_t sizes[3];
  int64_t inter_sizes[3];
  int64_t cost[3];
  int slices;
  int bad;
} run_totals;

static int encode_frames(int w, int h, int qp, int decision, int slice_ctus, const gve_me_config *config, int dx,
                         int dy, uint64_t seed, run_totals *totals) {
  static gve_packet packet;
  int ctus = ((w + 31) >> 5) * ((h + 31) >> 5);
  gve_frame src;
  gve_frame ref;
  gve_frame recon;
  gve_frame dec_ref;
  gve_frame dec_recon;
  gve_cand_table table;
  gve_enc_options opt;
  int ok = 1;

  gve_frame_alloc(&src, w, h);
  gve_frame_alloc(&ref, w, h);
  gve_frame_alloc(&recon, w, h);
  gve_frame_alloc(&dec_ref, w, h);
  gve_frame_alloc(&dec_recon, w, h);
  gve_cand_table_init(&table, w, h);
  gve_enc_options_default(&opt);
  opt.decision = decision;
  opt.cands = gve_cand_table_lookup;
  opt.cands_user = &table;

  for (int f = 0; f < 3 && ok; f++) {
    int type = f ? GVE_FRAME_P : GVE_FRAME_I;
    make_moving(&src, f, dx, dy, seed + (uint64_t)f);
    gve_frame_fill(&recon, 0);
    gve_frame_fill(&dec_recon, 99);
    for (int first = 0; first < ctus && ok; first += slice_ctus) {
      gve_job job = {w, h, first, first + slice_ctus <= ctus ? slice_ctus : ctus - first, type, qp, 40 + f, f};
      gve_slice_out out;
      gve_slice_info info;
      char error[200];

      /* Candidates only through the packets */
      gve_cand_table_clear(&table);
      for (int addr = first; type == GVE_FRAME_P && addr < first + job.ctu_count; addr++) {
        if (gve_me_packet(&src, &ref, job.tag, addr, config, &packet) ||
            gve_packet_parse(&packet, w, h, job.tag, addr, &ref, &table, NULL, error, sizeof(error))) {
          printf("    packet of CTU %d: %s\n", addr, error);
          ok = 0;
        }
      }
      if (!ok || gve_encode_slice(&job, &src, type == GVE_FRAME_P ? &ref : NULL, &recon, &opt, &out)) {
        ok = 0;
        break;
      }
      ok &= out.cost_violations == 0 && out.bank_mismatches == 0 && out.range_min >= 256 && out.range_max <= 510;
      if (gve_decode_slice(out.data, out.padded, type == GVE_FRAME_P ? &dec_ref : NULL, &dec_recon, &info, error,
                           sizeof(error))) {
        printf("    decoder: %s\n", error);
        ok = 0;
      } else {
        ok &= info.length == out.length;
      }
      if (type == GVE_FRAME_P) {
        for (int i = 0; i < 3; i++) {
          totals->sizes[i] += out.cu_sizes[i];
          totals->inter_sizes[i] += out.inter_sizes[i];
        }
        totals->cost[decision] += gve_slice_cost(qp, out.ssd, out.length);
        totals->slices++;
      }
      gve_slice_out_free(&out);
    }
    if (ok && !gve_frame_equal(&recon, &dec_recon, NULL, NULL, NULL)) {
      printf("    frame %d: decoder recon differs from the encoder's\n", f);
      ok = 0;
    }
    for (int p = 0; p < 3; p++) {
      size_t bytes = (size_t)w * h / (p ? 4 : 1);
      memcpy(ref.plane[p], recon.plane[p], bytes);
      memcpy(dec_ref.plane[p], dec_recon.plane[p], bytes);
    }
  }
  if (!ok) totals->bad++;
  gve_frame_free(&src);
  gve_frame_free(&ref);
  gve_frame_free(&recon);
  gve_frame_free(&dec_ref);
  gve_frame_free(&dec_recon);
  gve_cand_table_free(&table);
  return ok;
}

static void test_p_frames(void) {
  static const int sizes[][2] = {{8, 8}, {32, 64}, {64, 96}, {72, 40}, {200, 120}, {256, 144}};
  static const int qps[] = {22, 32, 37};
  static const char *names[] = {"restricted", "full", "exhaustive"};
  run_totals totals;
  char name[160];

  printf("P frames: packets, encoder, decoder\n");
  memset(&totals, 0, sizeof(totals));
  for (size_t s = 0; s < sizeof(sizes) / sizeof(sizes[0]); s++) {
    for (size_t q = 0; q < sizeof(qps) / sizeof(qps[0]); q++) {
      for (int decision = GVE_DECIDE_FULL; decision <= GVE_DECIDE_EXHAUSTIVE; decision++) {
        gve_me_config config = {GVE_ME_RANGE, 2, q == 1 ? 1234u : 0u};
        int slice_ctus = q == 2 ? 3 : 1 << 20;
        if (decision == GVE_DECIDE_EXHAUSTIVE && sizes[s][0] * sizes[s][1] > 72 * 40) continue;
        snprintf(name, sizeof(name), "%dx%d QP %d %s%s", sizes[s][0], sizes[s][1], qps[q], names[decision],
                 config.vary_seed ? ", 0 to 2 candidates" : "");
        check(encode_frames(sizes[s][0], sizes[s][1], qps[q], decision, slice_ctus, &config, 3, -2, 500 + s, &totals),
              name);
      }
    }
    printf("  %dx%d done\n", sizes[s][0], sizes[s][1]);
  }
  printf("  P slices: %d; CUs 8/16/32: %lld/%lld/%lld, inter %lld/%lld/%lld\n", totals.slices,
         (long long)totals.sizes[0], (long long)totals.sizes[1], (long long)totals.sizes[2],
         (long long)totals.inter_sizes[0], (long long)totals.inter_sizes[1], (long long)totals.inter_sizes[2]);
  check(totals.inter_sizes[0] > 0 && totals.inter_sizes[1] > 0 && totals.inter_sizes[2] > 0,
        "inter CUs win at 8x8, 16x16 and 32x32");

  /* A P slice with no candidate is coded all intra */
  {
    gve_me_config none = {GVE_ME_RANGE, 0, 0};
    run_totals empty;
    memset(&empty, 0, sizeof(empty));
    check(encode_frames(72, 40, 27, GVE_DECIDE_FULL, 2, &none, 1, 1, 77, &empty) &&
              empty.inter_sizes[0] + empty.inter_sizes[1] + empty.inter_sizes[2] == 0,
          "P slices without candidates code no inter CU");
  }

  /* The exhaustive search with the same candidates is not worse in sum */
  {
    run_totals compare;
    gve_me_config config = {GVE_ME_RANGE, 2, 0};
    memset(&compare, 0, sizeof(compare));
    for (int qp = 22; qp <= 37; qp += 5) {
      encode_frames(64, 64, qp, GVE_DECIDE_FULL, 1 << 20, &config, 2, 1, 900, &compare);
      encode_frames(64, 64, qp, GVE_DECIDE_EXHAUSTIVE, 1 << 20, &config, 2, 1, 900, &compare);
    }
    printf("  64x64 P frames at QP 22 to 37: exhaustive J %.4f of the full decision's\n",
           (double)compare.cost[GVE_DECIDE_EXHAUSTIVE] / (double)compare.cost[GVE_DECIDE_FULL]);
    check(compare.bad == 0 && compare.cost[GVE_DECIDE_EXHAUSTIVE] <= compare.cost[GVE_DECIDE_FULL],
          "exhaustive P-frame J summed over QPs not above the full decision's");
  }

  /* A P slice needs its reference */
  {
    gve_frame src;
    gve_frame recon;
    gve_job job = {72, 40, 0, 6, GVE_FRAME_P, 27, 1, 1};
    gve_enc_options opt;
    gve_slice_out out;
    gve_slice_info info;
    char error[160];
    gve_frame_alloc(&src, 72, 40);
    gve_frame_alloc(&recon, 72, 40);
    make_moving(&src, 0, 0, 0, 3);
    gve_enc_options_default(&opt);
    opt.decision = GVE_DECIDE_FULL;
    check(gve_encode_slice(&job, &src, NULL, &recon, &opt, &out) != 0, "encoder refuses a P slice without reference");
    job.frame_type = GVE_FRAME_I;
    gve_encode_slice(&job, &src, NULL, &recon, &opt, &out);
    out.data[3] = GVE_FRAME_P;
    check(gve_decode_slice(out.data, out.padded, NULL, &recon, &info, error, sizeof(error)) != 0,
          "decoder refuses a P slice without reference");
    gve_slice_out_free(&out);
    gve_frame_free(&src);
    gve_frame_free(&recon);
  }
}

int main(void) {
  gve_init();
  test_prediction();
  test_search();
  test_packets();
  test_malformed();
  test_p_frames();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
