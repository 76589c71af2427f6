/* Reference model DPI-C functions */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Unit functions */

void gve_dpi_fwd_transform(int log2n, const int *residual, int *coef) {
  memset(coef, 0, sizeof(int) * 1024);
  if (log2n < 2 || log2n > 5) return;
  gve_fwd_transform(log2n, residual, coef);
}

int gve_dpi_quant(int log2n, int qp, int intra, const int *coef, int *level) {
  memset(level, 0, sizeof(int) * 1024);
  if (log2n < 2 || log2n > 5 || qp < 0 || qp > 51) return 0;
  return gve_quant(log2n, qp, intra != 0, coef, level);
}

void gve_dpi_dequant(int log2n, int qp, const int *level, int *dcoef) {
  memset(dcoef, 0, sizeof(int) * 1024);
  if (log2n < 2 || log2n > 5 || qp < 0 || qp > 51) return;
  gve_dequant(log2n, qp, level, dcoef);
}

void gve_dpi_inv_transform(int log2n, const int *dcoef, int *residual) {
  memset(residual, 0, sizeof(int) * 1024);
  if (log2n < 2 || log2n > 5) return;
  gve_inv_transform(log2n, dcoef, residual);
}

void gve_dpi_scan(int coded_log2, int *scan_to_raster) {
  memset(scan_to_raster, 0, sizeof(int) * 256);
  if (coded_log2 < 2 || coded_log2 > 4) return;
  memcpy(scan_to_raster, gve_scan(coded_log2), sizeof(int) << (2 * coded_log2));
}

/* Arithmetic coder */

static gve_cabac_enc dpi_cabac;
static int dpi_cabac_ready;

static gve_cabac_enc *cabac(void) {
  if (!dpi_cabac_ready) {
    gve_enc_init(&dpi_cabac);
    dpi_cabac_ready = 1;
  }
  return &dpi_cabac;
}

void gve_dpi_cabac_reset(void) { gve_enc_reset(cabac()); }

void gve_dpi_cabac_ctx(int ctx, int bin) {
  if (ctx < 0 || ctx >= GVE_NUM_CTX) return;
  gve_enc_bin(cabac(), ctx, bin != 0);
}

void gve_dpi_cabac_bypass(int bin) { gve_enc_bypass(cabac(), bin != 0); }

void gve_dpi_cabac_term(int bin) { gve_enc_term(cabac(), bin != 0); }

int gve_dpi_cabac_range(void) { return cabac()->range; }

int gve_dpi_cabac_byte_count(void) { return (int)cabac()->size; }

int gve_dpi_cabac_byte(int index) {
  if (index < 0 || (size_t)index >= cabac()->size) return -1;
  return cabac()->data[index];
}

int gve_dpi_cabac_ctx_prob(int ctx) {
  if (ctx < 0 || ctx >= GVE_NUM_CTX) return -1;
  return cabac()->ctx[ctx].p;
}

/* Slice encoder */

typedef struct {
  int width;
  int height;
  gve_frame src;
  gve_frame ref;
  gve_frame recon;
  int have_src;
  int have_ref;
  gve_slice_out out;
  int cand_count;
  int cand_x[4096];
  int cand_y[4096];
  int cand_log2[4096];
  int cand_mvx[4096];
  int cand_mvy[4096];
  gve_frame dec_recon;
  uint8_t *dec_data;
  size_t dec_size;
  size_t dec_cap;
  size_t dec_length;
  char dec_error[256];
} dpi_state;

static dpi_state dpi;

static int ensure_picture(int width, int height) {
  if (width < 8 || height < 8 || width > 1920 || height > 1080 || width % 8 || height % 8) return -1;
  if (dpi.width == width && dpi.height == height) return 0;
  gve_frame_free(&dpi.src);
  gve_frame_free(&dpi.ref);
  gve_frame_free(&dpi.recon);
  gve_frame_free(&dpi.dec_recon);
  if (gve_frame_alloc(&dpi.src, width, height) || gve_frame_alloc(&dpi.ref, width, height) ||
      gve_frame_alloc(&dpi.recon, width, height) || gve_frame_alloc(&dpi.dec_recon, width, height))
    return -1;
  dpi.width = width;
  dpi.height = height;
  dpi.have_src = 0;
  dpi.have_ref = 0;
  return 0;
}

static int load_frame(gve_frame *frame, const char *path, int index) {
  size_t bytes = gve_frame_bytes(frame->width, frame->height);
  uint8_t *buffer = (uint8_t *)malloc(bytes);
  FILE *file = fopen(path, "rb");
  int status = -1;

  if (buffer && file && fseek(file, (long)(bytes * (size_t)index), SEEK_SET) == 0 && fread(buffer, 1, bytes, file) == bytes) {
    gve_frame_read(frame, buffer);
    status = 0;
  }
  if (file) fclose(file);
  free(buffer);
  return status;
}

int gve_dpi_picture(int width, int height) { return ensure_picture(width, height); }

int gve_dpi_load_source(const char *path, int frame_index) {
  if (!dpi.width || load_frame(&dpi.src, path, frame_index)) return -1;
  dpi.have_src = 1;
  return 0;
}

int gve_dpi_load_ref(const char *path, int frame_index) {
  if (!dpi.width || load_frame(&dpi.ref, path, frame_index)) return -1;
  dpi.have_ref = 1;
  return 0;
}

void gve_dpi_ref_from_recon(void) {
  if (!dpi.width) return;
  for (int p = 0; p < 3; p++) {
    size_t bytes = (size_t)dpi.width * dpi.height / (p ? 4 : 1);
    memcpy(dpi.ref.plane[p], dpi.recon.plane[p], bytes);
  }
  dpi.have_ref = 1;
}

void gve_dpi_recon_clear(void) {
  if (dpi.width) gve_frame_fill(&dpi.recon, 0);
}

void gve_dpi_cand_clear(void) { dpi.cand_count = 0; }

int gve_dpi_cand_add(int x0, int y0, int log2size, int mvx, int mvy) {
  if (dpi.cand_count >= 4096) return -1;
  dpi.cand_x[dpi.cand_count] = x0;
  dpi.cand_y[dpi.cand_count] = y0;
  dpi.cand_log2[dpi.cand_count] = log2size;
  dpi.cand_mvx[dpi.cand_count] = mvx;
  dpi.cand_mvy[dpi.cand_count] = mvy;
  dpi.cand_count++;
  return 0;
}

static void dpi_candidates(void *user, int x0, int y0, int log2size, gve_inter_cands *cands) {
  (void)user;
  cands->count = 0;
  for (int i = 0; i < dpi.cand_count && cands->count < GVE_MAX_INTER_CAND; i++) {
    if (dpi.cand_x[i] != x0 || dpi.cand_y[i] != y0 || dpi.cand_log2[i] != log2size) continue;
    cands->mvx[cands->count] = dpi.cand_mvx[i];
    cands->mvy[cands->count] = dpi.cand_mvy[i];
    cands->count++;
  }
}

int gve_dpi_encode_slice(int frame_type, int qp, int first_ctu, int ctu_count, int tag, int frame_number,
                         int decision) {
  gve_job job;
  gve_enc_options opt;

  gve_slice_out_free(&dpi.out);
  if (!dpi.width || !dpi.have_src) return -1;
  if (frame_type == GVE_FRAME_P && !dpi.have_ref) return -1;
  job.width = dpi.width;
  job.height = dpi.height;
  job.first_ctu = first_ctu;
  job.ctu_count = ctu_count;
  job.frame_type = frame_type;
  job.qp = qp;
  job.tag = tag & 0xFF;
  job.frame_number = frame_number & 0xFFFF;
  gve_enc_options_default(&opt);
  opt.decision = decision;
  opt.cands = dpi_candidates;
  if (gve_encode_slice(&job, &dpi.src, &dpi.ref, &dpi.recon, &opt, &dpi.out)) return -1;
  return (int)dpi.out.length;
}

int gve_dpi_slice_length(void) { return (int)dpi.out.length; }

int gve_dpi_slice_padded(void) { return (int)dpi.out.padded; }

int gve_dpi_slice_byte(int index) {
  if (index < 0 || (size_t)index >= dpi.out.padded) return -1;
  return dpi.out.data[index];
}

int gve_dpi_slice_range_ok(void) { return dpi.out.range_min >= 256 && dpi.out.range_max <= 510; }

static int sample(const gve_frame *frame, int plane, int x, int y) {
  int w;
  int h;
  if (!dpi.width || plane < 0 || plane > 2) return -1;
  w = plane ? dpi.width / 2 : dpi.width;
  h = plane ? dpi.height / 2 : dpi.height;
  if (x < 0 || y < 0 || x >= w || y >= h) return -1;
  return frame->plane[plane][y * w + x];
}

int gve_dpi_recon_sample(int plane, int x, int y) { return sample(&dpi.recon, plane, x, y); }

int gve_dpi_save_recon(const char *path) {
  size_t bytes;
  uint8_t *buffer;
  FILE *file;
  int status = -1;

  if (!dpi.width) return -1;
  bytes = gve_frame_bytes(dpi.width, dpi.height);
  buffer = (uint8_t *)malloc(bytes);
  file = fopen(path, "wb");
  if (buffer && file) {
    gve_frame_write(&dpi.recon, buffer);
    status = fwrite(buffer, 1, bytes, file) == bytes ? 0 : -1;
  }
  if (file) fclose(file);
  free(buffer);
  return status;
}

/* Slice decoder */

void gve_dpi_decode_clear(void) {
  dpi.dec_size = 0;
  dpi.dec_length = 0;
}

void gve_dpi_decode_push(int byte) {
  if (dpi.dec_size == dpi.dec_cap) {
    dpi.dec_cap = dpi.dec_cap ? dpi.dec_cap * 2 : 65536;
    dpi.dec_data = (uint8_t *)realloc(dpi.dec_data, dpi.dec_cap);
    if (!dpi.dec_data) abort();
  }
  dpi.dec_data[dpi.dec_size++] = (uint8_t)byte;
}

void gve_dpi_decode_recon_clear(void) {
  if (dpi.width) gve_frame_fill(&dpi.dec_recon, 0);
}

int gve_dpi_decode_slice(void) {
  gve_slice_info info;
  if (!dpi.width) {
    snprintf(dpi.dec_error, sizeof(dpi.dec_error), "no picture size set");
    return -1;
  }
  if (gve_decode_slice(dpi.dec_data, dpi.dec_size, dpi.have_ref ? &dpi.ref : NULL, &dpi.dec_recon, &info,
                       dpi.dec_error, sizeof(dpi.dec_error)))
    return -1;
  dpi.dec_length = info.length;
  return (int)info.length;
}

const char *gve_dpi_decode_error(void) { return dpi.dec_error; }

int gve_dpi_decode_sample(int plane, int x, int y) { return sample(&dpi.dec_recon, plane, x, y); }

int gve_dpi_decode_matches_recon(void) {
  if (!dpi.width) return 0;
  return gve_frame_equal(&dpi.recon, &dpi.dec_recon, NULL, NULL, NULL);
}

#ifdef __cplusplus
}
#endif
