/* Pre-selection testbench helpers over the reference model */

#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

/* The model keeps its pre-selection search static, so its source is included
   here to reach it. The build leaves gve_decide.c out of the model files. */
#include "gve_decide.c"

/* The simulator may compile this file as C++, and the DPI names must keep C
   linkage either way */
#ifdef __cplusplus
extern "C" {
#endif

static gve_geom geom;
static gve_frame source_frame;
static gve_frame recon_frame;
static uint8_t *source;
static uint8_t *recon;
static int width;
static int height;
static int first;

void tb_presel_picture(int w, int h, int first_ctu) {
  if (source) {
    gve_frame_free(&source_frame);
    gve_frame_free(&recon_frame);
  }
  width = w;
  height = h;
  first = first_ctu;
  gve_frame_alloc(&source_frame, w, h);
  gve_frame_alloc(&recon_frame, w, h);
  source = source_frame.plane[0];
  recon = recon_frame.plane[0];
  gve_geom_set(&geom, w, h, first_ctu);
}

void tb_presel_set(int plane, int x, int y, int value) {
  uint8_t *target = plane ? recon : source;
  target[y * width + x] = (uint8_t)value;
}

/* Predict a luma block as pre-selection does: source samples from the CTU row
   down, reconstruction above it */
void tb_presel_predict(int x0, int y0, int n, int mode, int ctu_y, int *pred) {
  gve_ref_source refs;
  uint8_t line[GVE_REF_MAX];
  uint8_t block[32 * 32];

  refs.upper = recon;
  refs.lower = source;
  refs.stride = width;
  refs.split_y = ctu_y;
  gve_intra_refs(&geom, &refs, 0, x0, y0, n, line);
  gve_intra_predict(line, n, mode, 1, block);
  for (int i = 0; i < n * n; i++) pred[i] = block[i];
}

/* Reference line in visiting order, before smoothing */
void tb_presel_line(int x0, int y0, int n, int ctu_y, int *out) {
  gve_ref_source refs;
  uint8_t line[GVE_REF_MAX];

  refs.upper = recon;
  refs.lower = source;
  refs.stride = width;
  refs.split_y = ctu_y;
  gve_intra_refs(&geom, &refs, 0, x0, y0, n, line);
  for (int i = 0; i < 4 * n + 1; i++) out[i] = line[i];
}

int tb_presel_satd8(const int *diff) { return gve_satd8(diff, 8); }

int tb_presel_lambda_s(int qp) { return gve_lambda_s(qp); }

/* Kept modes of every CU of a CTU from the model's own search, three per CU
   in the order 8x8 in z-order, 16x16, 32x32, and -1 where a CU has none */
void tb_presel_model(int cx, int cy, int qp, int *modes) {
  static gve_encoder encoder;
  presel_list list8[16];
  presel_list list16[4];
  presel_list list32;
  int x0 = cx * 32;
  int y0 = cy * 32;

  memset(&encoder, 0, sizeof(encoder));
  gve_variant_default(&encoder.opt.variant);
  encoder.job.width = width;
  encoder.job.height = height;
  encoder.job.first_ctu = first;
  encoder.job.qp = qp;
  /* Both slice types pre-select alike, and the I-slice rule keeps all three modes */
  encoder.job.frame_type = GVE_FRAME_I;
  encoder.src = &source_frame;
  encoder.recon = &recon_frame;
  encoder.state.geom = geom;
  encoder.ctu_x = x0;
  encoder.ctu_y = y0;
  for (int i = 0; i < 21 * 3; i++) modes[i] = -1;

  for (int z = 0; z < 16; z++) {
    int bx;
    int by;
    zorder_position(z, &bx, &by);
    list8[z].count = 0;
    list8[z].angular = -1;
    if (!inside(&encoder, x0 + bx * 8, y0 + by * 8)) continue;
    presel_8(&encoder, x0 + bx * 8, y0 + by * 8, &list8[z]);
    for (int k = 0; k < list8[z].count; k++) modes[z * 3 + k] = list8[z].mode[k];
  }
  for (int q = 0; q < 4; q++) {
    int x1 = x0 + (q & 1) * 16;
    int y1 = y0 + (q >> 1) * 16;
    list16[q].count = 0;
    list16[q].angular = -1;
    if (!(inside(&encoder, x1, y1) && gve_split_coded(&encoder.state, x1, y1, 4))) continue;
    presel_large(&encoder, x1, y1, 4, &list8[q * 4], &list16[q]);
    for (int k = 0; k < list16[q].count; k++) modes[(16 + q) * 3 + k] = list16[q].mode[k];
  }
  if (gve_split_coded(&encoder.state, x0, y0, 5)) {
    presel_large(&encoder, x0, y0, 5, list16, &list32);
    for (int k = 0; k < list32.count; k++) modes[20 * 3 + k] = list32.mode[k];
  }
}

#ifdef __cplusplus
}
#endif
