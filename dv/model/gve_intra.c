/* Availability and prediction */

#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

static const int angle_table[33] = {32,  26,  21,  17,  13,  9,   5,   2,   0,  -2, -5,
                                    -9,  -13, -17, -21, -26, -32, -26, -21, -17, -13, -9,
                                    -5,  -2,  0,   2,   5,   9,   13,  17,  21,  26,  32};

static const int inverse_angle_table[15] = {-4096, -1638, -910, -630, -482, -390, -315, -256,
                                            -315,  -390,  -482, -630, -910, -1638, -4096};

void gve_geom_set(gve_geom *geom, int width, int height, int first_ctu) {
  geom->width = width;
  geom->height = height;
  geom->width_ctu = (width + 31) >> 5;
  geom->height_ctu = (height + 31) >> 5;
  geom->first_ctu = first_ctu;
}

int gve_zorder(int x, int y) {
  int bx = (x & 31) >> 3;
  int by = (y & 31) >> 3;
  return ((by >> 1) << 3) | ((bx >> 1) << 2) | ((by & 1) << 1) | (bx & 1);
}

int gve_available(const gve_geom *geom, int xn, int yn, int x0, int y0) {
  int ctu_n;
  int ctu_c;

  if (xn < 0 || yn < 0 || xn >= geom->width || yn >= geom->height) return 0;
  ctu_n = (yn >> 5) * geom->width_ctu + (xn >> 5);
  if (ctu_n < geom->first_ctu) return 0;
  ctu_c = (y0 >> 5) * geom->width_ctu + (x0 >> 5);
  if (ctu_n != ctu_c) return ctu_n < ctu_c;
  return gve_zorder(xn, yn) < gve_zorder(x0, y0);
}

static int fetch(const gve_ref_source *source, int x, int y) {
  const uint8_t *plane = y < source->split_y ? source->upper : source->lower;
  return plane[y * source->stride + x];
}

void gve_intra_refs(const gve_geom *geom, const gve_ref_source *source, int chroma, int x0, int y0, int n,
                    uint8_t *line) {
  int total = 4 * n + 1;
  int scale = chroma ? 2 : 1;
  int avail[GVE_REF_MAX];
  int any = 0;
  int first = -1;

  /* Gather in visiting order */
  for (int i = 0; i < total; i++) {
    int x;
    int y;
    if (i < 2 * n) {
      x = -1;
      y = 2 * n - 1 - i;
    } else if (i == 2 * n) {
      x = -1;
      y = -1;
    } else {
      x = i - 2 * n - 1;
      y = -1;
    }
    avail[i] = gve_available(geom, (x0 + x) * scale, (y0 + y) * scale, x0 * scale, y0 * scale);
    line[i] = avail[i] ? (uint8_t)fetch(source, x0 + x, y0 + y) : 0;
    if (avail[i] && first < 0) first = i;
    any |= avail[i];
  }

  /* Substitute the missing samples */
  if (!any) {
    memset(line, 128, (size_t)total);
    return;
  }
  if (!avail[0]) line[0] = line[first];
  for (int i = 1; i < total; i++) {
    if (!avail[i]) line[i] = line[i - 1];
  }
}

void gve_intra_predict(const uint8_t *line, int n, int mode, int luma, uint8_t *pred) {
  int total = 4 * n + 1;
  int log2n = n == 4 ? 2 : n == 8 ? 3 : n == 16 ? 4 : 5;
  uint8_t filtered[GVE_REF_MAX];
  const uint8_t *r = line;

  /* Smooth the references */
  if (luma && mode != GVE_MODE_DC) {
    int dist_ver = abs(mode - GVE_MODE_VER);
    int dist_hor = abs(mode - GVE_MODE_HOR);
    int dist = dist_ver < dist_hor ? dist_ver : dist_hor;
    int threshold = n == 8 ? 7 : n == 16 ? 1 : n == 32 ? 0 : 99;
    if (dist > threshold) {
      filtered[0] = line[0];
      filtered[total - 1] = line[total - 1];
      for (int i = 1; i < total - 1; i++) filtered[i] = (uint8_t)((line[i - 1] + 2 * line[i] + line[i + 1] + 2) >> 2);
      r = filtered;
    }
  }

#define LEFT(y) r[2 * n - 1 - (y)]
#define TOP(x) r[2 * n + 1 + (x)]

  if (mode == GVE_MODE_PLANAR) {
    for (int y = 0; y < n; y++) {
      for (int x = 0; x < n; x++) {
        int v = (n - 1 - x) * LEFT(y) + (x + 1) * TOP(n) + (n - 1 - y) * TOP(x) + (y + 1) * LEFT(n) + n;
        pred[y * n + x] = (uint8_t)(v >> (log2n + 1));
      }
    }
    return;
  }

  if (mode == GVE_MODE_DC) {
    int sum = n;
    for (int i = 0; i < n; i++) sum += TOP(i) + LEFT(i);
    memset(pred, sum >> (log2n + 1), (size_t)n * n);
    return;
  }

  {
    int angle = angle_table[mode - 2];
    int vertical = mode >= 18;
    int refbuf[3 * 32 + 4];
    int *ref = refbuf + 32;
    int lowest = (n * angle) >> 5;

    /* Build the main reference line */
    memset(refbuf, 0, sizeof(refbuf));
    for (int i = 0; i <= n; i++) ref[i] = vertical ? TOP(i - 1) : LEFT(i - 1);
    if (angle < 0 && lowest < -1) {
      int inverse = inverse_angle_table[mode - 11];
      for (int i = lowest; i <= -1; i++) {
        int j = -1 + ((i * inverse + 128) >> 8);
        ref[i] = vertical ? LEFT(j) : TOP(j);
      }
    } else {
      for (int i = n + 1; i <= 2 * n; i++) ref[i] = vertical ? TOP(i - 1) : LEFT(i - 1);
    }

    /* Interpolate along the angle */
    for (int y = 0; y < n; y++) {
      for (int x = 0; x < n; x++) {
        int along = vertical ? y : x;
        int across = vertical ? x : y;
        int idx = ((along + 1) * angle) >> 5;
        int fact = ((along + 1) * angle) & 31;
        int v = ((32 - fact) * ref[across + idx + 1] + fact * ref[across + idx + 2] + 16) >> 5;
        pred[y * n + x] = (uint8_t)v;
      }
    }
  }

#undef LEFT
#undef TOP
}

static int clip_coord(int v, int high) { return v < 0 ? 0 : v > high ? high : v; }

void gve_inter_predict(const gve_frame *ref, int cidx, int x0, int y0, int n, int mvx, int mvy,
                       uint8_t *pred) {
  if (cidx == 0) {
    for (int y = 0; y < n; y++) {
      int sy = clip_coord(y0 + y + mvy, ref->height - 1);
      for (int x = 0; x < n; x++) {
        int sx = clip_coord(x0 + x + mvx, ref->width - 1);
        pred[y * n + x] = ref->plane[0][sy * ref->width + sx];
      }
    }
    return;
  }

  {
    int cw = ref->width >> 1;
    int ch = ref->height >> 1;
    int fx = mvx & 1;
    int fy = mvy & 1;
    const uint8_t *plane = ref->plane[cidx];
    for (int y = 0; y < n; y++) {
      int cy = (y0 >> 1) + y + (mvy >> 1);
      int y_a = clip_coord(cy, ch - 1);
      int y_c = clip_coord(cy + 1, ch - 1);
      for (int x = 0; x < n; x++) {
        int cx = (x0 >> 1) + x + (mvx >> 1);
        int x_a = clip_coord(cx, cw - 1);
        int x_b = clip_coord(cx + 1, cw - 1);
        int a = plane[y_a * cw + x_a];
        int b = plane[y_a * cw + x_b];
        int c = plane[y_c * cw + x_a];
        int d = plane[y_c * cw + x_b];
        int v = (2 - fx) * (2 - fy) * a + fx * (2 - fy) * b + (2 - fx) * fy * c + fx * fy * d + 2;
        pred[y * n + x] = (uint8_t)(v >> 2);
      }
    }
  }
}

void gve_predict_cu(const gve_geom *geom, const gve_frame *recon, const gve_frame *ref, const gve_cu *cu, int cidx,
                    uint8_t *pred) {
  int shift = cidx ? 1 : 0;
  int n = 1 << (cu->log2size - shift);
  uint8_t line[GVE_REF_MAX];
  gve_ref_source source;

  if (cu->inter) {
    gve_inter_predict(ref, cidx, cu->x0, cu->y0, n, cu->mvx, cu->mvy, pred);
    return;
  }
  source.upper = recon->plane[cidx];
  source.lower = recon->plane[cidx];
  source.stride = recon->width >> shift;
  source.split_y = 0;
  gve_intra_refs(geom, &source, cidx != 0, cu->x0 >> shift, cu->y0 >> shift, n, line);
  gve_intra_predict(line, n, cu->mode, cidx == 0, pred);
}
