/* Intra core testbench references */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define LINES 64
#define PLANE_SIZE 256

typedef struct {
  int n;
  int chroma;
  uint8_t raw[GVE_REF_MAX];
  uint8_t avail[GVE_REF_MAX];
  uint8_t line[GVE_REF_MAX];
  int mode;
  uint8_t pred[32 * 32];
} tb_line;

static tb_line lines[LINES];
static uint8_t plane[PLANE_SIZE * PLANE_SIZE];
static uint32_t state = 1;

static int draw(int range) {
  state = state * 1103515245u + 12345u;
  return (int)((state >> 8) % (uint32_t)range);
}

/* Fill the plane with a ramp plus noise, so smoothing changes the samples */
void tb_intra_seed(int seed) {
  state = (uint32_t)seed * 2654435761u + 1u;
  int slope_x = draw(5) - 2;
  int slope_y = draw(5) - 2;
  int noise = 1 + draw(64);
  for (int y = 0; y < PLANE_SIZE; y++) {
    for (int x = 0; x < PLANE_SIZE; x++) {
      int v = 128 + slope_x * x + slope_y * y + draw(noise) - noise / 2;
      plane[y * PLANE_SIZE + x] = (uint8_t)(v < 0 ? 0 : v > 255 ? 255 : v);
    }
  }
}

/* Gather the raw references of a block in visiting order, then let the
   reference model substitute them. Unavailable raw samples get noise, since
   the design must ignore them. */
void tb_intra_line(int id, int width, int height, int first_ctu, int chroma, int x0, int y0, int n) {
  tb_line *entry = &lines[id % LINES];
  gve_geom geom;
  gve_ref_source source;
  int total = 4 * n + 1;
  int scale = chroma ? 2 : 1;

  gve_geom_set(&geom, width, height, first_ctu);
  source.upper = plane;
  source.lower = plane;
  source.stride = PLANE_SIZE;
  source.split_y = PLANE_SIZE;

  entry->n = n;
  entry->chroma = chroma;
  entry->mode = -1;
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
    entry->avail[i] = (uint8_t)gve_available(&geom, (x0 + x) * scale, (y0 + y) * scale, x0 * scale, y0 * scale);
    entry->raw[i] = entry->avail[i] ? plane[(y0 + y) * PLANE_SIZE + x0 + x] : (uint8_t)draw(256);
  }
  gve_intra_refs(&geom, &source, chroma, x0, y0, n, entry->line);
}

/* Raw sample and availability at a visiting index, as avail * 256 + sample */
int tb_intra_raw(int id, int index) {
  tb_line *entry = &lines[id % LINES];
  return entry->avail[index] * 256 + entry->raw[index];
}

/* Predicted sample of a mode at a raster index */
int tb_intra_pred(int id, int mode, int index) {
  tb_line *entry = &lines[id % LINES];
  if (entry->mode != mode) {
    gve_intra_predict(entry->line, entry->n, mode, !entry->chroma, entry->pred);
    entry->mode = mode;
  }
  return entry->pred[index];
}

#ifdef __cplusplus
}
#endif
