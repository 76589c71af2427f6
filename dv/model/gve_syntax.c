/* Syntax writer and neighbour state */

#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

static const int group_idx[16] = {0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7};
static const int min_in_group[8] = {0, 1, 2, 3, 4, 6, 8, 12};
static const int chroma4_sig_map[16] = {0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8, 8};

/* Neighbour state */

int gve_pic_state_init(gve_pic_state *state, int width, int height, int first_ctu, int frame_type, int qp) {
  size_t blocks;

  memset(state, 0, sizeof(*state));
  gve_geom_set(&state->geom, width, height, first_ctu);
  state->frame_type = frame_type;
  state->qp = qp;
  state->blocks_w = width >> 3;
  state->blocks_h = height >> 3;
  blocks = (size_t)state->blocks_w * state->blocks_h;
  state->depth = (uint8_t *)calloc(blocks, 1);
  state->inter = (uint8_t *)calloc(blocks, 1);
  state->mode = (uint8_t *)calloc(blocks, 1);
  state->mvx = (int8_t *)calloc(blocks, 1);
  state->mvy = (int8_t *)calloc(blocks, 1);
  if (!state->depth || !state->inter || !state->mode || !state->mvx || !state->mvy) {
    gve_pic_state_free(state);
    return -1;
  }
  return 0;
}

void gve_pic_state_free(gve_pic_state *state) {
  free(state->depth);
  free(state->inter);
  free(state->mode);
  free(state->mvx);
  free(state->mvy);
  state->depth = NULL;
  state->inter = NULL;
  state->mode = NULL;
  state->mvx = NULL;
  state->mvy = NULL;
}

void gve_pic_state_store(gve_pic_state *state, const gve_cu *cu) {
  int blocks = 1 << (cu->log2size - 3);
  for (int by = 0; by < blocks; by++) {
    for (int bx = 0; bx < blocks; bx++) {
      int x = (cu->x0 >> 3) + bx;
      int y = (cu->y0 >> 3) + by;
      int i;
      if (x >= state->blocks_w || y >= state->blocks_h) continue;
      i = y * state->blocks_w + x;
      state->depth[i] = (uint8_t)(GVE_CTU_LOG2 - cu->log2size);
      state->inter[i] = (uint8_t)cu->inter;
      state->mode[i] = (uint8_t)cu->mode;
      state->mvx[i] = (int8_t)cu->mvx;
      state->mvy[i] = (int8_t)cu->mvy;
    }
  }
}

static int block_index(const gve_pic_state *state, int x, int y) { return (y >> 3) * state->blocks_w + (x >> 3); }

int gve_split_ctx(const gve_pic_state *state, int x0, int y0, int depth) {
  int inc = 0;
  if (gve_available(&state->geom, x0 - 1, y0, x0, y0) && state->depth[block_index(state, x0 - 1, y0)] > depth) inc++;
  if (gve_available(&state->geom, x0, y0 - 1, x0, y0) && state->depth[block_index(state, x0, y0 - 1)] > depth) inc++;
  return inc;
}

static int neighbour_mode(const gve_pic_state *state, int xn, int yn, int x0, int y0) {
  int i;
  if (!gve_available(&state->geom, xn, yn, x0, y0)) return GVE_MODE_DC;
  i = block_index(state, xn, yn);
  return state->inter[i] ? (int)GVE_MODE_DC : (int)state->mode[i];
}

void gve_mpm_list(const gve_pic_state *state, int x0, int y0, int *list) {
  int cand_a = neighbour_mode(state, x0 - 1, y0, x0, y0);
  int cand_b = neighbour_mode(state, x0, y0 - 1, x0, y0);

  if (cand_a == cand_b) {
    if (cand_a < 2) {
      list[0] = GVE_MODE_PLANAR;
      list[1] = GVE_MODE_DC;
      list[2] = GVE_MODE_VER;
    } else {
      list[0] = cand_a;
      list[1] = 2 + ((cand_a + 29) % 32);
      list[2] = 2 + ((cand_a - 2 + 1) % 32);
    }
    return;
  }
  list[0] = cand_a;
  list[1] = cand_b;
  if (cand_a != GVE_MODE_PLANAR && cand_b != GVE_MODE_PLANAR) {
    list[2] = GVE_MODE_PLANAR;
  } else if (cand_a != GVE_MODE_DC && cand_b != GVE_MODE_DC) {
    list[2] = GVE_MODE_DC;
  } else {
    list[2] = GVE_MODE_VER;
  }
}

void gve_mv_pred(const gve_pic_state *state, int x0, int y0, int *mvx, int *mvy) {
  int xs[2] = {x0 - 1, x0};
  int ys[2] = {y0, y0 - 1};
  for (int k = 0; k < 2; k++) {
    int i;
    if (!gve_available(&state->geom, xs[k], ys[k], x0, y0)) continue;
    i = block_index(state, xs[k], ys[k]);
    if (!state->inter[i]) continue;
    *mvx = state->mvx[i];
    *mvy = state->mvy[i];
    return;
  }
  *mvx = 0;
  *mvy = 0;
}

int gve_split_coded(const gve_pic_state *state, int x0, int y0, int log2size) {
  int size = 1 << log2size;
  return log2size > 3 && x0 + size <= state->geom.width && y0 + size <= state->geom.height;
}

/* Binarization */

void gve_write_eg(gve_sink *sink, unsigned value, int k) {
  while (value >= (1u << k)) {
    gve_put_bypass(sink, 1);
    value -= 1u << k;
    k++;
  }
  gve_put_bypass(sink, 0);
  gve_put_bypass_bits(sink, value, k);
}

void gve_write_remainder(gve_sink *sink, unsigned value, int rice) {
  if (value < (3u << rice)) {
    unsigned ones = value >> rice;
    for (unsigned i = 0; i < ones; i++) gve_put_bypass(sink, 1);
    gve_put_bypass(sink, 0);
    gve_put_bypass_bits(sink, value & ((1u << rice) - 1), rice);
    return;
  }
  {
    unsigned rest = value - (3u << rice);
    int k = rice;
    while (rest >= (1u << k)) {
      rest -= 1u << k;
      k++;
    }
    for (int i = 0; i < 3 + k - rice; i++) gve_put_bypass(sink, 1);
    gve_put_bypass(sink, 0);
    gve_put_bypass_bits(sink, rest, k);
  }
}

void gve_write_split(gve_sink *sink, const gve_pic_state *state, int x0, int y0, int depth, int split) {
  gve_put_bin(sink, GVE_CTX_SPLIT + gve_split_ctx(state, x0, y0, depth), split);
}

static void write_mvd(gve_sink *sink, int dx, int dy) {
  int value[2] = {dx, dy};
  int magnitude[2] = {abs(dx), abs(dy)};

  gve_put_bin(sink, GVE_CTX_MVD_GT0, magnitude[0] > 0);
  gve_put_bin(sink, GVE_CTX_MVD_GT0, magnitude[1] > 0);
  if (magnitude[0] > 0) gve_put_bin(sink, GVE_CTX_MVD_GT1, magnitude[0] > 1);
  if (magnitude[1] > 0) gve_put_bin(sink, GVE_CTX_MVD_GT1, magnitude[1] > 1);
  for (int c = 0; c < 2; c++) {
    if (magnitude[c] == 0) continue;
    if (magnitude[c] > 1) gve_write_eg(sink, (unsigned)(magnitude[c] - 2), 1);
    gve_put_bypass(sink, value[c] < 0);
  }
}

void gve_write_pred(gve_sink *sink, const gve_pic_state *state, const gve_cu *cu) {
  if (state->frame_type == GVE_FRAME_P) gve_put_bin(sink, GVE_CTX_INTER, cu->inter);

  if (cu->inter) {
    int px;
    int py;
    gve_mv_pred(state, cu->x0, cu->y0, &px, &py);
    write_mvd(sink, cu->mvx - px, cu->mvy - py);
    return;
  }

  {
    int list[3];
    int index = -1;
    gve_mpm_list(state, cu->x0, cu->y0, list);
    for (int i = 0; i < 3; i++) {
      if (list[i] == cu->mode) index = i;
    }
    gve_put_bin(sink, GVE_CTX_PREV_INTRA, index >= 0);
    if (index >= 0) {
      gve_put_bypass(sink, index > 0);
      if (index > 0) gve_put_bypass(sink, index > 1);
    } else {
      int rem = cu->mode;
      for (int i = 0; i < 3; i++) {
        if (list[i] < cu->mode) rem--;
      }
      gve_put_bypass_bits(sink, (unsigned)rem, 5);
    }
  }
}

void gve_write_luma(gve_sink *sink, const gve_pic_state *state, const gve_cu *cu) {
  (void)state;
  gve_put_bin(sink, GVE_CTX_CBF_LUMA + !cu->inter, cu->cbf[0]);
  if (cu->cbf[0]) gve_write_residual(sink, 0, gve_coded_log2(cu->log2size), cu->level[0]);
}

void gve_write_chroma(gve_sink *sink, const gve_cu *cu) {
  int coded_log2 = cu->log2size - 1;
  gve_put_bin(sink, GVE_CTX_CBF_CHROMA + !cu->inter, cu->cbf[1]);
  gve_put_bin(sink, GVE_CTX_CBF_CHROMA + !cu->inter, cu->cbf[2]);
  if (cu->cbf[1]) gve_write_residual(sink, 1, coded_log2, cu->level[1]);
  if (cu->cbf[2]) gve_write_residual(sink, 1, coded_log2, cu->level[2]);
}

void gve_write_cu(gve_sink *sink, const gve_pic_state *state, const gve_cu *cu) {
  gve_write_pred(sink, state, cu);
  gve_write_luma(sink, state, cu);
  gve_write_chroma(sink, cu);
}

/* Residual coding */

static void last_ctx_params(int chroma, int size, int *offset, int *shift) {
  if (chroma) {
    *offset = 0;
    *shift = size == 4 ? 0 : size == 8 ? 1 : 2;
  } else {
    *offset = size == 16 ? 3 : 0;
    *shift = size == 4 ? 0 : 1;
  }
}

static void write_last_prefix(gve_sink *sink, int base, int offset, int shift, int size, int v) {
  int prefix = group_idx[v];
  int cmax = group_idx[size - 1];
  for (int i = 0; i < prefix; i++) gve_put_bin(sink, base + offset + (i >> shift), 1);
  if (prefix < cmax) gve_put_bin(sink, base + offset + (prefix >> shift), 0);
}

static void write_last_suffix(gve_sink *sink, int v) {
  int prefix = group_idx[v];
  if (prefix > 3) gve_put_bypass_bits(sink, (unsigned)(v - min_in_group[prefix]), (prefix >> 1) - 1);
}

int gve_sig_ctx(int chroma, int size, int group, int prev_csbf, int xc, int yc) {
  int xp = xc & 3;
  int yp = yc & 3;
  int pattern;

  if (chroma && size == 4) return chroma4_sig_map[(yc << 2) + xc];
  if (xc == 0 && yc == 0) return 0;
  switch (prev_csbf) {
    case 0:
      pattern = xp + yp == 0 ? 2 : xp + yp < 3 ? 1 : 0;
      break;
    case 1:
      pattern = yp == 0 ? 2 : yp == 1 ? 1 : 0;
      break;
    case 2:
      pattern = xp == 0 ? 2 : xp == 1 ? 1 : 0;
      break;
    default:
      pattern = 2;
      break;
  }
  if (!chroma) return (size == 8 ? 1 : 7) + pattern + (group > 0 ? 3 : 0);
  return (size == 8 ? 9 : 12) + pattern;
}

void gve_write_residual(gve_sink *sink, int chroma, int coded_log2, const int *level) {
  int size = 1 << coded_log2;
  int total = size * size;
  int groups_w = size >> 2;
  const int *scan = gve_scan(coded_log2);
  int base_last_x = chroma ? GVE_CTX_LAST_X_CHROMA : GVE_CTX_LAST_X_LUMA;
  int base_last_y = chroma ? GVE_CTX_LAST_Y_CHROMA : GVE_CTX_LAST_Y_LUMA;
  int base_csbf = chroma ? GVE_CTX_CSBF_CHROMA : GVE_CTX_CSBF_LUMA;
  int base_sig = chroma ? GVE_CTX_SIG_CHROMA : GVE_CTX_SIG_LUMA;
  int base_gt1 = chroma ? GVE_CTX_GT1_CHROMA : GVE_CTX_GT1_LUMA;
  int base_gt2 = chroma ? GVE_CTX_GT2_CHROMA : GVE_CTX_GT2_LUMA;
  int csbf[16] = {0};
  int last = -1;
  int offset;
  int shift;
  int last_x;
  int last_y;
  int last_group;
  int c1 = 1;

  for (int s = total - 1; s >= 0; s--) {
    if (level[scan[s]] != 0) {
      last = s;
      break;
    }
  }
  if (last < 0) return;

  /* Code the last position */
  last_x = scan[last] % size;
  last_y = scan[last] / size;
  last_ctx_params(chroma, size, &offset, &shift);
  write_last_prefix(sink, base_last_x, offset, shift, size, last_x);
  write_last_prefix(sink, base_last_y, offset, shift, size, last_y);
  write_last_suffix(sink, last_x);
  write_last_suffix(sink, last_y);

  last_group = last >> 4;
  for (int g = last_group; g >= 0; g--) {
    int gx = (scan[g * 16] % size) >> 2;
    int gy = (scan[g * 16] / size) >> 2;
    int right = gx + 1 < groups_w ? csbf[gy * groups_w + gx + 1] : 0;
    int below = gy + 1 < groups_w ? csbf[(gy + 1) * groups_w + gx] : 0;
    int prev_csbf = right + 2 * below;
    int infer_dc;
    int coded;
    int count = 0;
    int magnitude[16];
    int negative[16];
    int first_gt2 = -1;
    int ctx_set;
    int rice = 0;
    int start = g == last_group ? (last & 15) - 1 : 15;

    /* Code the group flag */
    if (g > 0 && g < last_group) {
      int has = 0;
      for (int n = 0; n < 16; n++) has |= level[scan[g * 16 + n]] != 0;
      gve_put_bin(sink, base_csbf + ((right | below) ? 1 : 0), has);
      coded = has;
      infer_dc = has;
    } else {
      coded = 1;
      infer_dc = 0;
    }
    csbf[gy * groups_w + gx] = coded;

    /* Code the significance flags */
    if (g == last_group) {
      int v = level[scan[last]];
      magnitude[count] = abs(v);
      negative[count] = v < 0;
      count++;
    }
    for (int n = start; n >= 0; n--) {
      int pos = scan[g * 16 + n];
      int v = level[pos];
      int sig = v != 0;
      if (coded && (n > 0 || !infer_dc)) {
        int inc = gve_sig_ctx(chroma, size, g, prev_csbf, pos % size, pos / size);
        gve_put_bin(sink, base_sig + inc, sig);
        if (sig) infer_dc = 0;
      }
      if (sig) {
        magnitude[count] = abs(v);
        negative[count] = v < 0;
        count++;
      }
    }
    if (count == 0) continue;

    /* Code the greater-than flags */
    ctx_set = (!chroma && g > 0) ? 2 : 0;
    if (c1 == 0) ctx_set++;
    c1 = 1;
    for (int k = 0; k < count && k < 8; k++) {
      int gt1 = magnitude[k] > 1;
      gve_put_bin(sink, base_gt1 + 4 * ctx_set + c1, gt1);
      if (gt1) {
        c1 = 0;
        if (first_gt2 < 0) first_gt2 = k;
      } else if (c1 > 0 && c1 < 3) {
        c1++;
      }
    }
    if (first_gt2 >= 0) gve_put_bin(sink, base_gt2 + ctx_set, magnitude[first_gt2] > 2);

    /* Code signs and remainders */
    for (int k = 0; k < count; k++) gve_put_bypass(sink, negative[k]);
    for (int k = 0; k < count; k++) {
      int base_level = k >= 8 ? 1 : k == first_gt2 ? 3 : 2;
      if (magnitude[k] < base_level) continue;
      gve_write_remainder(sink, (unsigned)(magnitude[k] - base_level), rice);
      if (magnitude[k] > (3 << rice) && rice < 4) rice++;
    }
  }
}

/* Residual parsing */

static int parse_last_prefix(gve_cabac_dec *dec, int base, int offset, int shift, int size) {
  int cmax = group_idx[size - 1];
  int prefix = 0;
  while (prefix < cmax && gve_dec_bin(dec, base + offset + (prefix >> shift))) prefix++;
  return prefix;
}

static int parse_last_suffix(gve_cabac_dec *dec, int prefix) {
  if (prefix <= 3) return prefix;
  return min_in_group[prefix] + gve_dec_bypass_bits(dec, (prefix >> 1) - 1);
}

static int parse_remainder(gve_cabac_dec *dec, int rice) {
  int prefix = 0;
  while (prefix < 32 && gve_dec_bypass(dec)) prefix++;
  if (prefix < 3) return (prefix << rice) + gve_dec_bypass_bits(dec, rice);
  {
    int k = prefix - 3 + rice;
    int rest = gve_dec_bypass_bits(dec, k);
    return rest + (3 << rice) + (1 << k) - (1 << rice);
  }
}

int gve_parse_residual(gve_cabac_dec *dec, int chroma, int coded_log2, int *level) {
  int size = 1 << coded_log2;
  int groups_w = size >> 2;
  const int *scan = gve_scan(coded_log2);
  int base_last_x = chroma ? GVE_CTX_LAST_X_CHROMA : GVE_CTX_LAST_X_LUMA;
  int base_last_y = chroma ? GVE_CTX_LAST_Y_CHROMA : GVE_CTX_LAST_Y_LUMA;
  int base_csbf = chroma ? GVE_CTX_CSBF_CHROMA : GVE_CTX_CSBF_LUMA;
  int base_sig = chroma ? GVE_CTX_SIG_CHROMA : GVE_CTX_SIG_LUMA;
  int base_gt1 = chroma ? GVE_CTX_GT1_CHROMA : GVE_CTX_GT1_LUMA;
  int base_gt2 = chroma ? GVE_CTX_GT2_CHROMA : GVE_CTX_GT2_LUMA;
  int csbf[16] = {0};
  int offset;
  int shift;
  int prefix_x;
  int prefix_y;
  int last_x;
  int last_y;
  int last = -1;
  int last_group;
  int c1 = 1;

  memset(level, 0, sizeof(int) * size * size);

  /* Parse the last position */
  last_ctx_params(chroma, size, &offset, &shift);
  prefix_x = parse_last_prefix(dec, base_last_x, offset, shift, size);
  prefix_y = parse_last_prefix(dec, base_last_y, offset, shift, size);
  last_x = parse_last_suffix(dec, prefix_x);
  last_y = parse_last_suffix(dec, prefix_y);
  for (int s = 0; s < size * size; s++) {
    if (scan[s] == last_y * size + last_x) last = s;
  }
  if (last < 0) return -1;

  last_group = last >> 4;
  for (int g = last_group; g >= 0; g--) {
    int gx = (scan[g * 16] % size) >> 2;
    int gy = (scan[g * 16] / size) >> 2;
    int right = gx + 1 < groups_w ? csbf[gy * groups_w + gx + 1] : 0;
    int below = gy + 1 < groups_w ? csbf[(gy + 1) * groups_w + gx] : 0;
    int prev_csbf = right + 2 * below;
    int infer_dc;
    int coded;
    int count = 0;
    int position[16];
    int magnitude[16];
    int first_gt2 = -1;
    int ctx_set;
    int rice = 0;
    int start = g == last_group ? (last & 15) - 1 : 15;

    /* Parse the group flag */
    if (g > 0 && g < last_group) {
      coded = gve_dec_bin(dec, base_csbf + ((right | below) ? 1 : 0));
      infer_dc = coded;
    } else {
      coded = 1;
      infer_dc = 0;
    }
    csbf[gy * groups_w + gx] = coded;

    /* Parse the significance flags */
    if (g == last_group) position[count++] = scan[last];
    for (int n = start; n >= 0; n--) {
      int pos = scan[g * 16 + n];
      int sig = 0;
      if (coded && (n > 0 || !infer_dc)) {
        int inc = gve_sig_ctx(chroma, size, g, prev_csbf, pos % size, pos / size);
        sig = gve_dec_bin(dec, base_sig + inc);
        if (sig) infer_dc = 0;
      } else if (n == 0 && infer_dc) {
        sig = 1;
      }
      if (sig) position[count++] = pos;
    }
    if (count == 0) continue;

    /* Parse the greater-than flags */
    ctx_set = (!chroma && g > 0) ? 2 : 0;
    if (c1 == 0) ctx_set++;
    c1 = 1;
    for (int k = 0; k < count; k++) magnitude[k] = 1;
    for (int k = 0; k < count && k < 8; k++) {
      int gt1 = gve_dec_bin(dec, base_gt1 + 4 * ctx_set + c1);
      if (gt1) {
        magnitude[k] = 2;
        c1 = 0;
        if (first_gt2 < 0) first_gt2 = k;
      } else if (c1 > 0 && c1 < 3) {
        c1++;
      }
    }
    if (first_gt2 >= 0) magnitude[first_gt2] += gve_dec_bin(dec, base_gt2 + ctx_set);

    /* Parse signs and remainders */
    {
      int negative[16];
      for (int k = 0; k < count; k++) negative[k] = gve_dec_bypass(dec);
      for (int k = 0; k < count; k++) {
        int base_level = k >= 8 ? 1 : k == first_gt2 ? 3 : 2;
        if (magnitude[k] < base_level) continue;
        magnitude[k] = base_level + parse_remainder(dec, rice);
        if (magnitude[k] > (3 << rice) && rice < 4) rice++;
      }
      for (int k = 0; k < count; k++) level[position[k]] = negative[k] ? -magnitude[k] : magnitude[k];
    }
  }
  return 0;
}
