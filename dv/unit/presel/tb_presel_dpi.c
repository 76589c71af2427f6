/* Pre-selection testbench helpers over the reference model */

#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

/* The simulator may compile this file as C++, and the DPI names must keep C
   linkage either way */
#ifdef __cplusplus
extern "C" {
#endif

static gve_geom geom;
static uint8_t *source;
static uint8_t *recon;
static int width;
static int height;

void tb_presel_picture(int w, int h, int first_ctu) {
  free(source);
  free(recon);
  width = w;
  height = h;
  source = (uint8_t *)calloc((size_t)w * (size_t)h, 1);
  recon = (uint8_t *)calloc((size_t)w * (size_t)h, 1);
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

#ifdef __cplusplus
}
#endif
