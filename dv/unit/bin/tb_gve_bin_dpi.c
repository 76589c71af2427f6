/* Binarizer testbench stimulus and expected bins */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"
#include "tb_gve_draw.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Field positions of one syntax beat, shared with tb_gve_bin.sv */
enum {
  F_IS_GROUP = 0,
  F_JOB,
  F_ADDR,
  F_CTU_X,
  F_CTU_Y,
  F_FIRST,
  F_LAST,
  F_SIZE,
  F_ZIDX,
  F_SPLIT0_CODED,
  F_SPLIT0,
  F_SPLIT0_INC,
  F_SPLIT1_CODED,
  F_SPLIT1,
  F_SPLIT1_INC,
  F_INTER_SLICE,
  F_INTRA,
  F_MPM_FLAG,
  F_MPM_IDX,
  F_REM_MODE,
  F_MVD_X,
  F_MVD_Y,
  F_CBF_LUMA,
  F_CBF_CB,
  F_CBF_CR,
  F_CTU_END
};

enum {
  G_TAG = 1,
  G_COMP,
  G_CODED_SIZE,
  G_EMPTY,
  G_FIRST,
  G_LAST,
  G_GROUP,
  G_LAST_X,
  G_LAST_Y,
  G_LEVELS
};

#define BEAT_FIELDS 32

/* Residual profiles of a slice */
enum { DENSITY_SPARSE = 0, DENSITY_DENSE = 1, DENSITY_MIXED = 2, DENSITY_LARGE = 3 };

typedef struct {
  int field[BEAT_FIELDS];
} tb_beat;

typedef struct {
  int kind;
  int ctx;
  int value;
  int reset;
  int header;
} tb_bin;

typedef struct {
  int x0;
  int y0;
  int depth;
  int split;
  int inc;
} tb_split;

/* Coverage items */
enum {
  COV_CU_INTRA = 0,
  COV_CU_INTER = COV_CU_INTRA + 3,
  COV_MPM = COV_CU_INTER + 3,
  COV_MPM_LIST = COV_MPM + 12,
  COV_SPLIT = COV_MPM_LIST + 5,
  COV_SPLIT_DEPTH = COV_SPLIT + 6,
  COV_MVD_ZERO = COV_SPLIT_DEPTH + 2,
  COV_MVD_ONE,
  COV_MVD_LARGER,
  COV_MVD_NEGATIVE,
  COV_MVD_PREFIX,
  COV_RESIDUAL = COV_MVD_PREFIX + 7,
  COV_LAST_SUFFIX = COV_RESIDUAL + 10,
  COV_LEVEL_MAX = COV_LAST_SUFFIX + 3,
  COV_TERM,
  COV_SLICE_START = COV_TERM + 2,
  COV_PARTIAL_CTU,
  COV_COUNT
};

static const char *const cov_names[COV_COUNT] = {
    "intra CU 8x8",
    "intra CU 16x16",
    "intra CU 32x32",
    "inter CU 8x8",
    "inter CU 16x16",
    "inter CU 32x32",
    "8x8 mpm_idx 0",
    "8x8 mpm_idx 1",
    "8x8 mpm_idx 2",
    "8x8 rem_intra_luma_pred_mode",
    "16x16 mpm_idx 0",
    "16x16 mpm_idx 1",
    "16x16 mpm_idx 2",
    "16x16 rem_intra_luma_pred_mode",
    "32x32 mpm_idx 0",
    "32x32 mpm_idx 1",
    "32x32 mpm_idx 2",
    "32x32 rem_intra_luma_pred_mode",
    "MPM list, equal candidates below 2",
    "MPM list, equal angular candidates",
    "MPM list, third mode planar",
    "MPM list, third mode DC",
    "MPM list, third mode 26",
    "split_cu_flag 0, increment 0",
    "split_cu_flag 1, increment 0",
    "split_cu_flag 0, increment 1",
    "split_cu_flag 1, increment 1",
    "split_cu_flag 0, increment 2",
    "split_cu_flag 1, increment 2",
    "split_cu_flag at depth 0",
    "split_cu_flag at depth 1",
    "MVD component zero",
    "MVD component magnitude one",
    "MVD component magnitude two or more",
    "MVD component negative",
    "MVD Exp-Golomb prefix of 0 ones",
    "MVD Exp-Golomb prefix of 1 one",
    "MVD Exp-Golomb prefix of 2 ones",
    "MVD Exp-Golomb prefix of 3 ones",
    "MVD Exp-Golomb prefix of 4 ones",
    "MVD Exp-Golomb prefix of 5 ones",
    "MVD Exp-Golomb prefix of 6 ones",
    "sparse luma 8x8",
    "dense luma 8x8",
    "sparse luma 16x16 coded",
    "dense luma 16x16 coded",
    "sparse chroma 4x4",
    "dense chroma 4x4",
    "sparse chroma 8x8",
    "dense chroma 8x8",
    "sparse chroma 16x16",
    "dense chroma 16x16",
    "last position suffix, 8x8 block",
    "last position suffix, 16x16 block",
    "last position at the far corner",
    "level magnitude 2047",
    "end_of_slice_flag 0",
    "end_of_slice_flag 1",
    "slice start with context reset",
    "partial CTU"};

typedef struct {
  gve_pic_state state;
  int frame_type;
  int job;
  int addr;
  int ctu_x;
  int ctu_y;
  int first;
  int last;
  int density;
  int inter_percent;
  int split_percent[3];
  tb_split pending[2];
  int pending_count;
  int last_header;
  int cu_count;
} tb_slice;

static tb_beat *beats;
static int beat_count;
static int beat_cap;
static tb_bin *bins;
static int bin_count;
static int bin_cap;
static int current_header;
static int reset_pending;
static long coverage[COV_COUNT];
static long ctx_hits[GVE_NUM_CTX][2];

static tb_beat *new_beat(void) {
  if (beat_count == beat_cap) {
    beat_cap = beat_cap ? 2 * beat_cap : 4096;
    beats = (tb_beat *)realloc(beats, sizeof(tb_beat) * (size_t)beat_cap);
    if (!beats) abort();
  }
  memset(&beats[beat_count], 0, sizeof(tb_beat));
  return &beats[beat_count++];
}

/* Record each bin of the model's binarization with the header it belongs to */
static void trace_bin(void *user, int kind, int ctx, int bin) {
  (void)user;
  if (bin_count == bin_cap) {
    bin_cap = bin_cap ? 2 * bin_cap : 65536;
    bins = (tb_bin *)realloc(bins, sizeof(tb_bin) * (size_t)bin_cap);
    if (!bins) abort();
  }
  bins[bin_count].kind = kind;
  bins[bin_count].ctx = ctx;
  bins[bin_count].value = bin;
  bins[bin_count].reset = reset_pending;
  bins[bin_count].header = current_header;
  bin_count++;
  reset_pending = 0;
  if (kind == GVE_BIN_CONTEXT) ctx_hits[ctx][bin]++;
  if (kind == GVE_BIN_TERM) coverage[COV_TERM + bin]++;
}

/* Classify the MPM list case from the neighbours, for coverage only */
static void cover_mpm_list(const gve_pic_state *state, int x0, int y0) {
  int xs[2] = {x0 - 1, x0};
  int ys[2] = {y0, y0 - 1};
  int cand[2];
  for (int k = 0; k < 2; k++) {
    int i = (ys[k] >> 3) * state->blocks_w + (xs[k] >> 3);
    cand[k] = GVE_MODE_DC;
    if (gve_available(&state->geom, xs[k], ys[k], x0, y0) && !state->inter[i]) cand[k] = state->mode[i];
  }
  if (cand[0] == cand[1]) {
    coverage[COV_MPM_LIST + (cand[0] < 2 ? 0 : 1)]++;
  } else if (cand[0] != 0 && cand[1] != 0) {
    coverage[COV_MPM_LIST + 2]++;
  } else if (cand[0] != 1 && cand[1] != 1) {
    coverage[COV_MPM_LIST + 3]++;
  } else {
    coverage[COV_MPM_LIST + 4]++;
  }
}

/* Draw the levels of one block in raster order; returns 1 when any is nonzero */
static int draw_levels(int density, int chroma, int coded_log2, int *level) {
  int size = 1 << coded_log2;
  int total = size * size;
  const int *scan = gve_scan(coded_log2);
  int style;
  int nonzero = 0;

  memset(level, 0, sizeof(int) * (size_t)total);
  switch (density) {
    case DENSITY_SPARSE:
      style = percent(25) ? 0 : percent(15) ? 3 : percent(25) ? 5 : 1;
      break;
    case DENSITY_DENSE:
      style = percent(5) ? 0 : percent(80) ? 2 : 4;
      break;
    case DENSITY_LARGE:
      style = percent(10) ? 0 : 4;
      break;
    default:
      style = draw(6);
      break;
  }
  if (chroma && style != 0 && percent(20)) style = 0;

  switch (style) {
    case 1: {
      /* A few small levels anywhere */
      int count = 1 + draw(4);
      for (int i = 0; i < count; i++) {
        int magnitude = percent(70) ? 1 : percent(70) ? 2 + draw(2) : 4 + draw(40);
        level[scan[draw(total)]] = magnitude;
      }
      break;
    }
    case 2: {
      /* Every position up to a random last, with a spread of magnitudes */
      int last = total / 4 + draw(total - total / 4);
      for (int s = 0; s <= last; s++) {
        int magnitude;
        if (s != last && percent(15)) continue;
        if (percent(45)) magnitude = 1;
        else if (percent(40)) magnitude = 2;
        else if (percent(60)) magnitude = 3 + draw(8);
        else if (percent(75)) magnitude = 11 + draw(190);
        else magnitude = 201 + draw(GVE_LEVEL_MAX - 200);
        level[scan[s]] = magnitude;
      }
      break;
    }
    case 3: {
      /* One level, often at the far corner of the block */
      int s = percent(40) ? total - 1 : draw(total);
      level[scan[s]] = 1 + draw(percent(80) ? 3 : 300);
      break;
    }
    case 4: {
      /* Every position, large levels, many of them at the limit */
      for (int s = 0; s < total; s++) level[scan[s]] = percent(30) ? GVE_LEVEL_MAX : 1 + draw(GVE_LEVEL_MAX);
      break;
    }
    case 5: {
      /* Small levels in the first group only, so c1 climbs to 3 there */
      int count = 3 + draw(8);
      for (int i = 0; i < count; i++) level[scan[draw(16)]] = percent(80) ? 1 : 2;
      break;
    }
    default:
      break;
  }

  for (int i = 0; i < total; i++) {
    if (level[i] == 0) continue;
    nonzero++;
    if (level[i] == GVE_LEVEL_MAX) coverage[COV_LEVEL_MAX]++;
    if (percent(50)) level[i] = -level[i];
  }
  return nonzero;
}

/* Append the level groups of one coded block, last group first */
static void add_groups(tb_slice *slice, int comp, int coded_log2, const int *level) {
  int size = 1 << coded_log2;
  int total = size * size;
  const int *scan = gve_scan(coded_log2);
  int last = -1;
  int last_x;
  int last_y;
  int nonzero = 0;
  int item;

  for (int s = 0; s < total; s++) {
    if (level[scan[s]] != 0) {
      last = s;
      nonzero++;
    }
  }
  last_x = scan[last] % size;
  last_y = scan[last] / size;

  /* Cover density per component and size */
  item = comp == 0 ? (coded_log2 == 3 ? 0 : 1) : coded_log2;
  if (nonzero <= 4) coverage[COV_RESIDUAL + 2 * item]++;
  if (nonzero >= total / 2) coverage[COV_RESIDUAL + 2 * item + 1]++;
  if (coded_log2 == 3 && (last_x >= 4 || last_y >= 4)) coverage[COV_LAST_SUFFIX]++;
  if (coded_log2 == 4 && (last_x >= 4 || last_y >= 4)) coverage[COV_LAST_SUFFIX + 1]++;
  if (last == total - 1) coverage[COV_LAST_SUFFIX + 2]++;

  for (int g = last >> 4; g >= 0; g--) {
    tb_beat *beat = new_beat();
    beat->field[F_IS_GROUP] = 1;
    beat->field[G_TAG] = slice->cu_count & 63;
    beat->field[G_COMP] = comp;
    beat->field[G_CODED_SIZE] = coded_log2 - 2;
    beat->field[G_FIRST] = g == (last >> 4);
    beat->field[G_LAST] = g == 0;
    beat->field[G_GROUP] = g;
    beat->field[G_LAST_X] = last_x;
    beat->field[G_LAST_Y] = last_y;
    for (int n = 0; n < 16; n++) beat->field[G_LEVELS + n] = level[scan[16 * g + n]];
  }
}

static int clip_mv(int v) { return v < GVE_MV_MIN ? GVE_MV_MIN : v > GVE_MV_MAX ? GVE_MV_MAX : v; }

/* Draw one motion vector component around its predictor */
static int draw_mv(int predictor) {
  int delta;
  switch (draw(7)) {
    case 0:
      delta = 0;
      break;
    case 1:
      delta = percent(50) ? 1 : -1;
      break;
    case 2:
      delta = percent(50) ? 2 : -2;
      break;
    case 3:
      delta = (3 + draw(12)) * (percent(50) ? 1 : -1);
      break;
    case 4:
      delta = (15 + draw(60)) * (percent(50) ? 1 : -1);
      break;
    case 5:
      return percent(50) ? GVE_MV_MAX : GVE_MV_MIN;
    default:
      delta = draw(511) - 255;
      break;
  }
  return clip_mv(predictor + delta);
}

static void cover_mvd(int mvd) {
  int magnitude = abs(mvd);
  if (magnitude == 0) {
    coverage[COV_MVD_ZERO]++;
    return;
  }
  if (magnitude == 1) coverage[COV_MVD_ONE]++;
  if (mvd < 0) coverage[COV_MVD_NEGATIVE]++;
  if (magnitude >= 2) {
    unsigned value = (unsigned)(magnitude - 2);
    int k = 1;
    int ones = 0;
    coverage[COV_MVD_LARGER]++;
    while (value >= (1u << k)) {
      value -= 1u << k;
      k++;
      ones++;
    }
    if (ones < 7) coverage[COV_MVD_PREFIX + ones]++;
  }
}

/* One coding unit: its header, its level groups, and the model's bins */
static void add_cu(tb_slice *slice, int x0, int y0, int log2size) {
  gve_cu cu;
  gve_sink sink;
  tb_beat *header;
  int index;
  int size_code = log2size - 3;

  memset(&cu, 0, sizeof(cu));
  cu.x0 = x0;
  cu.y0 = y0;
  cu.log2size = log2size;
  cu.inter = slice->frame_type == GVE_FRAME_P && percent(slice->inter_percent);

  index = beat_count;
  header = new_beat();
  header->field[F_JOB] = slice->job;
  header->field[F_ADDR] = slice->addr;
  header->field[F_CTU_X] = slice->ctu_x;
  header->field[F_CTU_Y] = slice->ctu_y;
  header->field[F_FIRST] = slice->first;
  header->field[F_LAST] = slice->last;
  header->field[F_SIZE] = size_code;
  header->field[F_ZIDX] = gve_zorder(x0, y0);
  for (int i = 0; i < slice->pending_count; i++) {
    const tb_split *flag = &slice->pending[i];
    int base = flag->depth == 0 ? F_SPLIT0_CODED : F_SPLIT1_CODED;
    header->field[base] = 1;
    header->field[base + 1] = flag->split;
    header->field[base + 2] = flag->inc;
    coverage[COV_SPLIT + 2 * flag->inc + flag->split]++;
    coverage[COV_SPLIT_DEPTH + flag->depth]++;
  }
  header->field[F_INTER_SLICE] = slice->frame_type == GVE_FRAME_P;
  header->field[F_INTRA] = !cu.inter;

  if (cu.inter) {
    int px;
    int py;
    gve_mv_pred(&slice->state, x0, y0, &px, &py);
    cu.mvx = draw_mv(px);
    cu.mvy = draw_mv(py);
    cu.mode = GVE_MODE_DC;
    header->field[F_MVD_X] = cu.mvx - px;
    header->field[F_MVD_Y] = cu.mvy - py;
    cover_mvd(cu.mvx - px);
    cover_mvd(cu.mvy - py);
    coverage[COV_CU_INTER + size_code]++;
  } else {
    int list[3];
    int choice = draw(4);
    gve_mpm_list(&slice->state, x0, y0, list);
    cover_mpm_list(&slice->state, x0, y0);
    if (choice < 3) {
      cu.mode = list[choice];
      header->field[F_MPM_FLAG] = 1;
      header->field[F_MPM_IDX] = choice;
    } else {
      int sorted[3] = {list[0], list[1], list[2]};
      int rem = draw(32);
      for (int i = 0; i < 2; i++) {
        for (int j = 0; j < 2 - i; j++) {
          if (sorted[j] > sorted[j + 1]) {
            int t = sorted[j];
            sorted[j] = sorted[j + 1];
            sorted[j + 1] = t;
          }
        }
      }
      cu.mode = rem;
      for (int i = 0; i < 3; i++) {
        if (cu.mode >= sorted[i]) cu.mode++;
      }
      header->field[F_REM_MODE] = rem;
    }
    coverage[COV_MPM + 4 * size_code + choice]++;
    coverage[COV_CU_INTRA + size_code]++;
  }

  /* Levels of luma, Cb and Cr */
  cu.cbf[0] = draw_levels(slice->density, 0, gve_coded_log2(log2size), cu.level[0]) > 0;
  cu.cbf[1] = draw_levels(slice->density, 1, log2size - 1, cu.level[1]) > 0;
  cu.cbf[2] = draw_levels(slice->density, 1, log2size - 1, cu.level[2]) > 0;
  header->field[F_CBF_LUMA] = cu.cbf[0];
  header->field[F_CBF_CB] = cu.cbf[1];
  header->field[F_CBF_CR] = cu.cbf[2];
  if (cu.cbf[0]) add_groups(slice, 0, gve_coded_log2(log2size), cu.level[0]);
  if (cu.cbf[1]) add_groups(slice, 1, log2size - 1, cu.level[1]);
  if (cu.cbf[2]) add_groups(slice, 2, log2size - 1, cu.level[2]);

  /* Expected bins from the model, with the split flags that precede the CU */
  current_header = index;
  gve_sink_trace(&sink, trace_bin, NULL);
  for (int i = 0; i < slice->pending_count; i++) {
    const tb_split *flag = &slice->pending[i];
    gve_write_split(&sink, &slice->state, flag->x0, flag->y0, flag->depth, flag->split);
  }
  gve_write_cu(&sink, &slice->state, &cu);
  gve_pic_state_store(&slice->state, &cu);

  slice->pending_count = 0;
  slice->last_header = index;
  slice->cu_count++;
}

static void add_node(tb_slice *slice, int x0, int y0, int log2size) {
  const gve_geom *geom = &slice->state.geom;
  int depth = GVE_CTU_LOG2 - log2size;
  int half = 1 << (log2size - 1);
  int split;

  if (gve_split_coded(&slice->state, x0, y0, log2size)) {
    tb_split *flag = &slice->pending[slice->pending_count++];
    split = percent(slice->split_percent[depth]);
    flag->x0 = x0;
    flag->y0 = y0;
    flag->depth = depth;
    flag->split = split;
    flag->inc = gve_split_ctx(&slice->state, x0, y0, depth);
  } else {
    split = log2size > 3;
    if (split && log2size == GVE_CTU_LOG2) coverage[COV_PARTIAL_CTU]++;
  }

  if (!split) {
    add_cu(slice, x0, y0, log2size);
    return;
  }
  for (int q = 0; q < 4; q++) {
    int x1 = x0 + (q & 1) * half;
    int y1 = y0 + (q >> 1) * half;
    if (x1 < geom->width && y1 < geom->height) add_node(slice, x1, y1, log2size - 1);
  }
}

/* Make one slice of random CUs, mostly unsplit when large_cus is set. Returns the number of syntax beats. */
int tb_bin_slice(int seed, int width, int height, int first_ctu, int ctu_count, int frame_type, int job,
                 int density, int large_cus) {
  tb_slice slice;
  gve_sink sink;

  seed_draws(seed);
  beat_count = 0;
  bin_count = 0;
  memset(&slice, 0, sizeof(slice));
  if (gve_pic_state_init(&slice.state, width, height, first_ctu, frame_type, 30)) return -1;
  slice.frame_type = frame_type;
  slice.job = job;
  slice.density = density;
  slice.inter_percent = 30 + draw(50);
  slice.split_percent[0] = large_cus ? 10 : 50 + draw(40);
  slice.split_percent[1] = large_cus ? 25 : 30 + draw(60);
  gve_sink_trace(&sink, trace_bin, NULL);

  for (int i = 0; i < ctu_count; i++) {
    int addr = first_ctu + i;
    slice.addr = addr;
    slice.ctu_x = addr % slice.state.geom.width_ctu;
    slice.ctu_y = addr / slice.state.geom.width_ctu;
    slice.first = i == 0;
    slice.last = i == ctu_count - 1;
    reset_pending = slice.first;
    if (slice.first) coverage[COV_SLICE_START]++;
    add_node(&slice, slice.ctu_x << GVE_CTU_LOG2, slice.ctu_y << GVE_CTU_LOG2, GVE_CTU_LOG2);

    /* The CTU's last record carries the end of the CTU */
    beats[slice.last_header].field[F_CTU_END] = 1;
    current_header = slice.last_header;
    gve_put_term(&sink, slice.last);
  }
  gve_pic_state_free(&slice.state);
  return beat_count;
}

int tb_bin_beat_count(void) { return beat_count; }

int tb_bin_bin_count(void) { return bin_count; }

void tb_bin_beat(int index, int *field) { memcpy(field, beats[index].field, sizeof(int) * BEAT_FIELDS); }

/* Kind, context, value, context reset and header beat of one expected bin */
void tb_bin_expect(int index, int *field) {
  field[0] = bins[index].kind;
  field[1] = bins[index].ctx;
  field[2] = bins[index].value;
  field[3] = bins[index].reset;
  field[4] = bins[index].header;
}

/* Print the coverage and return the number of items that were never hit */
int tb_bin_coverage(void) {
  int missing = 0;
  int ctx_missing = 0;
  for (int i = 0; i < COV_COUNT; i++) {
    printf("tb_gve_bin: cover %-40s %ld\n", cov_names[i], coverage[i]);
    if (coverage[i] == 0) missing++;
  }
  for (int c = 0; c < GVE_NUM_CTX; c++) {
    if (ctx_hits[c][0] + ctx_hits[c][1] == 0) {
      printf("tb_gve_bin: context %d never coded\n", c);
      ctx_missing++;
    } else if (ctx_hits[c][0] == 0 || ctx_hits[c][1] == 0) {
      printf("tb_gve_bin: context %d coded only with value %d\n", c, ctx_hits[c][1] ? 1 : 0);
    }
  }
  printf("tb_gve_bin: %d of %d contexts coded\n", GVE_NUM_CTX - ctx_missing, GVE_NUM_CTX);
  fflush(stdout);
  return missing + ctx_missing;
}

#ifdef __cplusplus
}
#endif
