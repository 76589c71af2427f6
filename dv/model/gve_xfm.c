/* Transform, quantizer and rate tables */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

static int matrix[4][32][32];
static int scan_table[3][256];
static int cost_table[128];
static int64_t lambda_table[52];
static int lambda_s_table[52];
static int initialized;

static const int quant_scale[6] = {26214, 23302, 20560, 18396, 16384, 14564};
static const int dequant_scale[6] = {40, 45, 51, 57, 64, 72};

static int clip3(int low, int high, int64_t value) {
  if (value < low) return low;
  if (value > high) return high;
  return (int)value;
}

static void build_scan(int coded_log2, int *table) {
  int size = 1 << coded_log2;
  int groups = size >> 2;
  int group_x[16];
  int group_y[16];
  int count = 0;
  int pos_x[16];
  int pos_y[16];
  int pos = 0;

  /* Order the groups, then the positions inside one group */
  for (int d = 0; d <= 2 * (groups - 1); d++) {
    for (int y = groups - 1; y >= 0; y--) {
      int x = d - y;
      if (x < 0 || x >= groups) continue;
      group_x[count] = x;
      group_y[count] = y;
      count++;
    }
  }
  for (int d = 0; d <= 6; d++) {
    for (int y = 3; y >= 0; y--) {
      int x = d - y;
      if (x < 0 || x > 3) continue;
      pos_x[pos] = x;
      pos_y[pos] = y;
      pos++;
    }
  }

  for (int g = 0; g < count; g++) {
    for (int p = 0; p < 16; p++) {
      int x = group_x[g] * 4 + pos_x[p];
      int y = group_y[g] * 4 + pos_y[p];
      table[g * 16 + p] = y * size + x;
    }
  }
}

void gve_init(void) {
  if (initialized) return;

  /* Generate the matrices from the DCT-II basis */
  for (int log2n = 2; log2n <= 5; log2n++) {
    int n = 1 << log2n;
    for (int k = 0; k < n; k++) {
      double ck = k == 0 ? sqrt(1.0 / n) : sqrt(2.0 / n);
      for (int i = 0; i < n; i++) {
        double value = 64.0 * sqrt((double)n) * ck * cos(acos(-1.0) * (2 * i + 1) * k / (2.0 * n));
        matrix[log2n - 2][k][i] = (int)floor(value + 0.5);
      }
    }
  }

  for (int c = 2; c <= 4; c++) build_scan(c, scan_table[c - 2]);

  /* Generate the rate tables */
  for (int i = 0; i < 128; i++) {
    cost_table[i] = (int)floor(-32.0 * log2((2.0 * i + 1.0) / 256.0) + 0.5);
  }
  for (int qp = 0; qp < 52; qp++) {
    double scale = 0.57 * pow(2.0, (qp - 12) / 3.0);
    lambda_table[qp] = (int64_t)floor(256.0 * scale + 0.5);
    lambda_s_table[qp] = (int)floor(16.0 * sqrt(scale) + 0.5);
  }

  initialized = 1;
}

int gve_matrix(int log2n, int k, int n) {
  gve_init();
  return matrix[log2n - 2][k][n];
}

int gve_cost_tab(int index) {
  gve_init();
  return cost_table[index];
}

int64_t gve_lambda(int qp) {
  gve_init();
  return lambda_table[qp];
}

int gve_lambda_s(int qp) {
  gve_init();
  return lambda_s_table[qp];
}

int gve_coded_log2(int log2n) { return log2n > 4 ? 4 : log2n; }

const int *gve_scan(int coded_log2) {
  gve_init();
  return scan_table[coded_log2 - 2];
}

void gve_fwd_transform(int log2n, const int *residual, int *coef) {
  int n = 1 << log2n;
  int keep = n > 16 ? 16 : n;
  int s1 = log2n - 1;
  int s2 = log2n + 6;
  static int mid[32 * 32];
  const int (*t)[32];

  gve_init();
  t = matrix[log2n - 2];
  memset(coef, 0, sizeof(int) * n * n);

  /* Transform the rows */
  for (int y = 0; y < n; y++) {
    for (int k = 0; k < keep; k++) {
      int64_t sum = 0;
      for (int i = 0; i < n; i++) sum += (int64_t)t[k][i] * residual[y * n + i];
      mid[y * n + k] = clip3(-32768, 32767, (sum + (1 << (s1 - 1))) >> s1);
    }
  }

  /* Transform the columns */
  for (int k = 0; k < keep; k++) {
    for (int l = 0; l < keep; l++) {
      int64_t sum = 0;
      for (int y = 0; y < n; y++) sum += (int64_t)t[k][y] * mid[y * n + l];
      coef[k * n + l] = clip3(-32768, 32767, (sum + (1 << (s2 - 1))) >> s2);
    }
  }
}

int gve_quant(int log2n, int qp, int intra, const int *coef, int *level) {
  int n = 1 << log2n;
  int coded_log2 = gve_coded_log2(log2n);
  int size = 1 << coded_log2;
  int total = size * size;
  int qbits = 21 + qp / 6 - log2n;
  int64_t f = (int64_t)(intra ? 171 : 85) << (qbits - 9);
  const int *scan = gve_scan(coded_log2);
  int last = -1;

  /* Quantize with the dead zone */
  for (int y = 0; y < size; y++) {
    for (int x = 0; x < size; x++) {
      int c = coef[y * n + x];
      int64_t magnitude = ((int64_t)abs(c) * quant_scale[qp % 6] + f) >> qbits;
      if (magnitude > GVE_LEVEL_MAX) magnitude = GVE_LEVEL_MAX;
      level[y * size + x] = c < 0 ? -(int)magnitude : (int)magnitude;
    }
  }

  /* Find the trimmed last position */
  for (int s = total - 1; s >= 0; s--) {
    int value = level[scan[s]];
    int before1 = s >= 1 ? level[scan[s - 1]] : 0;
    int before2 = s >= 2 ? level[scan[s - 2]] : 0;
    if (value == 0) continue;
    if (abs(value) == 1 && before1 == 0 && before2 == 0) continue;
    last = s;
    break;
  }

  for (int s = last + 1; s < total; s++) level[scan[s]] = 0;
  return last >= 0;
}

void gve_dequant(int log2n, int qp, const int *level, int *dcoef) {
  int n = 1 << log2n;
  int size = 1 << gve_coded_log2(log2n);
  int bd = log2n + 3;

  memset(dcoef, 0, sizeof(int) * n * n);
  for (int y = 0; y < size; y++) {
    for (int x = 0; x < size; x++) {
      int64_t value = ((int64_t)level[y * size + x] * 16 * dequant_scale[qp % 6]) * ((int64_t)1 << (qp / 6));
      dcoef[y * n + x] = clip3(-32768, 32767, (value + (1 << (bd - 1))) >> bd);
    }
  }
}

void gve_inv_transform(int log2n, const int *dcoef, int *residual) {
  int n = 1 << log2n;
  int keep = n > 16 ? 16 : n;
  static int mid[32 * 32];
  const int (*t)[32];

  gve_init();
  t = matrix[log2n - 2];

  /* Transform the columns */
  for (int y = 0; y < n; y++) {
    for (int l = 0; l < keep; l++) {
      int64_t sum = 0;
      for (int k = 0; k < keep; k++) sum += (int64_t)t[k][y] * dcoef[k * n + l];
      mid[y * n + l] = clip3(-32768, 32767, (sum + 64) >> 7);
    }
  }

  /* Transform the rows */
  for (int y = 0; y < n; y++) {
    for (int x = 0; x < n; x++) {
      int64_t sum = 0;
      for (int l = 0; l < keep; l++) sum += (int64_t)t[l][x] * mid[y * n + l];
      residual[y * n + x] = clip3(-32768, 32767, (sum + 2048) >> 12);
    }
  }
}

void gve_recon_block(int log2n, int qp, const uint8_t *pred, const int *level, int cbf, uint8_t *rec) {
  int n = 1 << log2n;
  int dcoef[32 * 32];
  int residual[32 * 32];

  if (!cbf) {
    memcpy(rec, pred, (size_t)n * n);
    return;
  }
  gve_dequant(log2n, qp, level, dcoef);
  gve_inv_transform(log2n, dcoef, residual);
  for (int i = 0; i < n * n; i++) rec[i] = (uint8_t)clip3(0, 255, pred[i] + residual[i]);
}

int64_t gve_code_block(int log2n, int qp, int intra, const uint8_t *src, int src_stride, const uint8_t *pred,
                       uint8_t *rec, int *level, int *cbf) {
  int n = 1 << log2n;
  int residual[32 * 32] = {0};
  int coef[32 * 32];
  int64_t distortion = 0;

  /* Transform and quantize the residual */
  for (int y = 0; y < n; y++) {
    for (int x = 0; x < n; x++) residual[y * n + x] = src[y * src_stride + x] - pred[y * n + x];
  }
  gve_fwd_transform(log2n, residual, coef);
  *cbf = gve_quant(log2n, qp, intra, coef, level);

  /* Reconstruct and measure */
  gve_recon_block(log2n, qp, pred, level, *cbf, rec);
  for (int y = 0; y < n; y++) {
    for (int x = 0; x < n; x++) {
      int diff = src[y * src_stride + x] - rec[y * n + x];
      distortion += diff * diff;
    }
  }
  return distortion;
}

void gve_hadamard8(const int *diff, int stride, int *coef) {
  int t[8][8];

  for (int i = 0; i < 8; i++) {
    for (int j = 0; j < 8; j++) {
      int s = 0;
      for (int k = 0; k < 8; k++) s += ((__builtin_popcount(i & k) & 1) ? -1 : 1) * diff[k * stride + j];
      t[i][j] = s;
    }
  }
  for (int i = 0; i < 8; i++) {
    for (int j = 0; j < 8; j++) {
      int s = 0;
      for (int k = 0; k < 8; k++) s += t[i][k] * ((__builtin_popcount(k & j) & 1) ? -1 : 1);
      coef[i * 8 + j] = s;
    }
  }
}

int gve_satd8(const int *diff, int stride) {
  int m[8][8];
  int t[8][8];
  int sum = 0;

  for (int y = 0; y < 8; y++) {
    for (int x = 0; x < 8; x++) m[y][x] = diff[y * stride + x];
  }

  /* Apply the Sylvester Hadamard on both sides */
  for (int i = 0; i < 8; i++) {
    for (int j = 0; j < 8; j++) {
      int s = 0;
      for (int k = 0; k < 8; k++) s += ((__builtin_popcount(i & k) & 1) ? -1 : 1) * m[k][j];
      t[i][j] = s;
    }
  }
  for (int i = 0; i < 8; i++) {
    for (int j = 0; j < 8; j++) {
      int s = 0;
      for (int k = 0; k < 8; k++) s += t[i][k] * ((__builtin_popcount(k & j) & 1) ? -1 : 1);
      sum += abs(s);
    }
  }
  return (sum + 2) >> 2;
}
