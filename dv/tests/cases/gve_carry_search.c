/* Carry chain input search */

#include <limits.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

#define WIDTH 64
#define HEIGHT 64
#define TRIALS 400

/* Default case: a run of 32 or more from 34 zeroed bytes */
static const char *case_name = "carry";
static int zero_bytes = 34;
static int run_min = 32;
static int run_max = INT_MAX;

static const int qps[] = {22, 27, 32, 37};
static const char *mode_names[] = {"restricted", "full"};

typedef struct {
  int qp;
  int run;
  int trial;
  gve_frame source;
} result;

static uint64_t rng_state;

static uint32_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 32);
}

static void seed_random(uint64_t seed) {
  rng_state = 0x9E3779B97F4A7C15ull ^ (seed * 0x2545F4914F6CDD1Dull);
  if (!rng_state) rng_state = 1;
  for (int i = 0; i < 8; i++) next_random();
}

static int clamp_sample(int value) { return value < 0 ? 0 : value > 255 ? 255 : value; }

/* Fill a frame with seeded noise around mid grey */
static void make_noise(gve_frame *frame, int amplitude) {
  for (int p = 0; p < 3; p++) {
    int count = p ? WIDTH * HEIGHT / 4 : WIDTH * HEIGHT;
    for (int i = 0; i < count; i++)
      frame->plane[p][i] = (uint8_t)clamp_sample(128 + (int)(next_random() % (2 * amplitude + 1)) - amplitude);
  }
}

static int encode(const gve_frame *source, gve_frame *recon, int qp, int decision, gve_slice_out *out) {
  gve_job job = {WIDTH, HEIGHT, 0, ((WIDTH + 31) / 32) * ((HEIGHT + 31) / 32), GVE_FRAME_I, qp, 1, 0};
  gve_enc_options options;
  gve_enc_options_default(&options);
  options.decision = decision;
  return gve_encode_slice(&job, source, NULL, recon, &options, out);
}

/* Take a block of each plane from one frame into another */
static void copy_block(gve_frame *to, const gve_frame *from, int bx, int by) {
  for (int p = 0; p < 3; p++) {
    int size = p ? 4 : 8;
    int stride = p ? WIDTH / 2 : WIDTH;
    for (int y = 0; y < size; y++)
      memcpy(to->plane[p] + (by * size + y) * stride + bx * size, from->plane[p] + (by * size + y) * stride + bx * size,
             (size_t)size);
  }
}

static int block_equal(const gve_frame *a, const gve_frame *b, int bx, int by) {
  for (int p = 0; p < 3; p++) {
    int size = p ? 4 : 8;
    int stride = p ? WIDTH / 2 : WIDTH;
    for (int y = 0; y < size; y++)
      if (memcmp(a->plane[p] + (by * size + y) * stride + bx * size, b->plane[p] + (by * size + y) * stride + bx * size,
                 (size_t)size))
        return 0;
  }
  return 1;
}

/* Encoding a decoded picture reproduces the decoded bins wherever the
   quantizer gives back the decoded levels. Returns the longest resolved run of
   the new encoding, or -1. */
static int trial(int qp, int decision, int index, gve_frame *candidate) {
  gve_frame base;
  gve_frame recon;
  gve_frame decoded;
  gve_slice_out out;
  gve_slice_out again;
  uint8_t *edited;
  size_t payload;
  size_t position;
  int run = -1;
  char error[128];

  seed_random((uint64_t)qp * 100003u + (uint64_t)decision * 7919u + (uint64_t)index);
  gve_frame_alloc(&base, WIDTH, HEIGHT);
  gve_frame_alloc(&recon, WIDTH, HEIGHT);
  gve_frame_alloc(&decoded, WIDTH, HEIGHT);
  make_noise(&base, 20 + (int)(next_random() % 80));
  if (encode(&base, &recon, qp, decision, &out)) goto done;
  payload = out.length - GVE_HEADER_BYTES;
  if (payload < 4 * (size_t)zero_bytes) goto done;

  /* Zero a run of bytes. An encoder that writes these bytes holds its low
     register just under the carry into the byte before them, so it keeps them
     pending as 0xFF bytes until a carry turns them into zeros. */
  position = GVE_HEADER_BYTES + payload / 5 + next_random() % (payload / 2);
  edited = (uint8_t *)malloc(out.length);
  memcpy(edited, out.data, out.length);
  memset(edited + position, 0, (size_t)zero_bytes);

  /* Decode what it can; blocks it never reached keep the noise */
  memcpy(decoded.plane[0], base.plane[0], WIDTH * HEIGHT);
  memcpy(decoded.plane[1], base.plane[1], WIDTH * HEIGHT / 4);
  memcpy(decoded.plane[2], base.plane[2], WIDTH * HEIGHT / 4);
  gve_decode_slice(edited, out.length, NULL, &decoded, NULL, error, sizeof(error));
  free(edited);

  /* Blocks coded as before keep their source, the others take the decoded picture */
  memcpy(candidate->plane[0], base.plane[0], WIDTH * HEIGHT);
  memcpy(candidate->plane[1], base.plane[1], WIDTH * HEIGHT / 4);
  memcpy(candidate->plane[2], base.plane[2], WIDTH * HEIGHT / 4);
  for (int by = 0; by < HEIGHT / 8; by++)
    for (int bx = 0; bx < WIDTH / 8; bx++)
      if (!block_equal(&decoded, &recon, bx, by)) copy_block(candidate, &decoded, bx, by);

  /* Encode the candidate and check that the stream still decodes */
  gve_carry_run_clear();
  if (encode(candidate, &recon, qp, decision, &again) == 0) {
    run = gve_carry_run_longest();
    if (gve_decode_slice(again.data, again.length, NULL, &decoded, NULL, error, sizeof(error))) run = -1;
    gve_slice_out_free(&again);
  }

done:
  gve_slice_out_free(&out);
  gve_frame_free(&base);
  gve_frame_free(&recon);
  gve_frame_free(&decoded);
  return run;
}

static int in_range(int run) { return run >= run_min && run <= run_max; }

/* A run inside the range beats one outside it, and otherwise the longer wins */
static int better(int run, int best) {
  if (in_range(run) != in_range(best)) return in_range(run);
  return run > best;
}

static void search(int decision, result *best) {
  gve_frame candidate;
  gve_frame_alloc(&candidate, WIDTH, HEIGHT);
  gve_frame_alloc(&best->source, WIDTH, HEIGHT);
  best->run = -1;
  for (int t = 0; t < TRIALS && !in_range(best->run); t++) {
    for (size_t q = 0; q < sizeof(qps) / sizeof(qps[0]) && !in_range(best->run); q++) {
      int run = trial(qps[q], decision, t, &candidate);
      if (!better(run, best->run)) continue;
      best->run = run;
      best->qp = qps[q];
      best->trial = t;
      for (int p = 0; p < 3; p++)
        memcpy(best->source.plane[p], candidate.plane[p], (size_t)(p ? WIDTH * HEIGHT / 4 : WIDTH * HEIGHT));
      printf("carry_search: %s decision, trial %d at QP %d: longest carry-resolved 0xFF run %d bytes\n",
             mode_names[decision], t, qps[q], run);
      fflush(stdout);
    }
  }
  gve_frame_free(&candidate);
}

int main(int argc, char **argv) {
  char path[512];
  FILE *frames;
  FILE *params;
  result results[2];
  uint8_t data[WIDTH * HEIGHT * 3 / 2];

  if (argc != 2 && argc != 6) {
    fprintf(stderr, "usage: %s OUTPUT_DIR [NAME ZERO_BYTES RUN_MIN RUN_MAX]\n", argv[0]);
    return 2;
  }

  /* Take another case: its name, the zeroed bytes and the run range wanted */
  if (argc == 6) {
    case_name = argv[2];
    zero_bytes = atoi(argv[3]);
    run_min = atoi(argv[4]);
    run_max = atoi(argv[5]);
    if (zero_bytes < 2 || run_min < 1 || run_max < run_min) {
      fprintf(stderr, "carry_search: bad case %s %s %s %s\n", argv[2], argv[3], argv[4], argv[5]);
      return 2;
    }
  }

  /* Search with each decision mode */
  search(GVE_DECIDE_RESTRICTED, &results[0]);
  search(GVE_DECIDE_FULL, &results[1]);

  /* Write one frame per decision mode and their parameters */
  snprintf(path, sizeof(path), "%s/%s_%dx%d.yuv", argv[1], case_name, WIDTH, HEIGHT);
  frames = fopen(path, "wb");
  snprintf(path, sizeof(path), "%s/%s_%dx%d.txt", argv[1], case_name, WIDTH, HEIGHT);
  params = fopen(path, "w");
  if (!frames || !params) {
    fprintf(stderr, "carry_search: cannot write to %s\n", argv[1]);
    return 1;
  }
  for (int m = 0; m < 2; m++) {
    gve_frame_write(&results[m].source, data);
    fwrite(data, 1, sizeof(data), frames);
    fprintf(params, "%s %d %d\n", mode_names[m], results[m].qp, results[m].run);
    printf("carry_search: %s, %s decision: QP %d, longest run %d bytes (wanted %d to %d)\n", case_name, mode_names[m],
           results[m].qp, results[m].run, run_min, run_max);
    gve_frame_free(&results[m].source);
  }
  fclose(frames);
  fclose(params);
  return 0;
}
