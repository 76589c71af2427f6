/* Slice parser and decoder */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

typedef struct {
  gve_job job;
  gve_pic_state state;
  gve_cabac_dec cabac;
  const gve_frame *ref;
  gve_frame *recon;
  char *error;
  size_t error_size;
  int failed;
} gve_decoder;

static void fail(gve_decoder *decoder, const char *format, ...) {
  va_list args;
  if (decoder->failed) return;
  decoder->failed = 1;
  if (!decoder->error || !decoder->error_size) return;
  va_start(args, format);
  vsnprintf(decoder->error, decoder->error_size, format, args);
  va_end(args);
}

static int parse_eg(gve_cabac_dec *dec, int k) {
  int value = 0;
  while (gve_dec_bypass(dec)) {
    value += 1 << k;
    k++;
    if (k > 20) return -1;
  }
  return value + gve_dec_bypass_bits(dec, k);
}

static void parse_mvd(gve_decoder *decoder, int *mvd) {
  gve_cabac_dec *dec = &decoder->cabac;
  int gt0[2];
  int gt1[2] = {0, 0};

  gt0[0] = gve_dec_bin(dec, GVE_CTX_MVD_GT0);
  gt0[1] = gve_dec_bin(dec, GVE_CTX_MVD_GT0);
  if (gt0[0]) gt1[0] = gve_dec_bin(dec, GVE_CTX_MVD_GT1);
  if (gt0[1]) gt1[1] = gve_dec_bin(dec, GVE_CTX_MVD_GT1);
  for (int c = 0; c < 2; c++) {
    int magnitude = 0;
    mvd[c] = 0;
    if (!gt0[c]) continue;
    magnitude = 1;
    if (gt1[c]) {
      int rest = parse_eg(dec, 1);
      if (rest < 0) {
        fail(decoder, "motion vector difference code too long");
        rest = 0;
      }
      magnitude = 2 + rest;
    }
    mvd[c] = gve_dec_bypass(dec) ? -magnitude : magnitude;
  }
}

static void parse_cu(gve_decoder *decoder, int x0, int y0, int log2size) {
  gve_cabac_dec *dec = &decoder->cabac;
  gve_pic_state *state = &decoder->state;
  gve_cu cu;

  memset(&cu, 0, sizeof(cu));
  cu.x0 = x0;
  cu.y0 = y0;
  cu.log2size = log2size;
  cu.mode = GVE_MODE_DC;
  if (decoder->job.frame_type == GVE_FRAME_P) cu.inter = gve_dec_bin(dec, GVE_CTX_INTER);

  /* Parse the prediction */
  if (cu.inter) {
    int px;
    int py;
    int mvd[2];
    gve_mv_pred(state, x0, y0, &px, &py);
    parse_mvd(decoder, mvd);
    cu.mvx = px + mvd[0];
    cu.mvy = py + mvd[1];
    if (cu.mvx < GVE_MV_MIN || cu.mvx > GVE_MV_MAX || cu.mvy < GVE_MV_MIN || cu.mvy > GVE_MV_MAX) {
      fail(decoder, "motion vector (%d, %d) out of range at (%d, %d)", cu.mvx, cu.mvy, x0, y0);
      cu.mvx = cu.mvy = 0;
    }
  } else {
    int list[3];
    gve_mpm_list(state, x0, y0, list);
    if (gve_dec_bin(dec, GVE_CTX_PREV_INTRA)) {
      int index = 0;
      if (gve_dec_bypass(dec)) index = 1 + gve_dec_bypass(dec);
      cu.mode = list[index];
    } else {
      int sorted[3] = {list[0], list[1], list[2]};
      int mode = gve_dec_bypass_bits(dec, 5);
      for (int i = 0; i < 3; i++) {
        for (int j = i + 1; j < 3; j++) {
          if (sorted[j] < sorted[i]) {
            int t = sorted[i];
            sorted[i] = sorted[j];
            sorted[j] = t;
          }
        }
      }
      for (int i = 0; i < 3; i++) {
        if (mode >= sorted[i]) mode++;
      }
      if (mode > 34) {
        fail(decoder, "intra mode %d out of range at (%d, %d)", mode, x0, y0);
        mode = GVE_MODE_DC;
      }
      cu.mode = mode;
    }
  }

  /* Parse the residuals */
  cu.cbf[0] = gve_dec_bin(dec, GVE_CTX_CBF_LUMA + !cu.inter);
  if (cu.cbf[0] && gve_parse_residual(dec, 0, gve_coded_log2(log2size), cu.level[0]))
    fail(decoder, "bad luma last position at (%d, %d)", x0, y0);
  cu.cbf[1] = gve_dec_bin(dec, GVE_CTX_CBF_CHROMA + !cu.inter);
  cu.cbf[2] = gve_dec_bin(dec, GVE_CTX_CBF_CHROMA + !cu.inter);
  for (int cidx = 1; cidx <= 2; cidx++) {
    if (cu.cbf[cidx] && gve_parse_residual(dec, 1, log2size - 1, cu.level[cidx]))
      fail(decoder, "bad chroma last position at (%d, %d)", x0, y0);
  }

  /* Reconstruct */
  for (int cidx = 0; cidx < 3; cidx++) {
    int shift = cidx ? 1 : 0;
    int log2n = log2size - shift;
    int n = 1 << log2n;
    int stride = decoder->job.width >> shift;
    uint8_t pred[32 * 32];
    uint8_t rec[32 * 32];
    uint8_t *plane = decoder->recon->plane[cidx];
    gve_predict_cu(&state->geom, decoder->recon, decoder->ref, &cu, cidx, pred);
    gve_recon_block(log2n, decoder->job.qp, pred, cu.level[cidx], cu.cbf[cidx], rec);
    for (int y = 0; y < n; y++) memcpy(plane + ((y0 >> shift) + y) * stride + (x0 >> shift), rec + y * n, (size_t)n);
  }
  gve_pic_state_store(state, &cu);
}

static void parse_node(gve_decoder *decoder, int x0, int y0, int log2size) {
  gve_pic_state *state = &decoder->state;
  int half = 1 << (log2size - 1);
  int split;

  if (decoder->failed) return;
  if (gve_split_coded(state, x0, y0, log2size)) {
    int ctx = GVE_CTX_SPLIT + gve_split_ctx(state, x0, y0, GVE_CTU_LOG2 - log2size);
    split = gve_dec_bin(&decoder->cabac, ctx);
  } else {
    split = log2size > 3;
  }

  if (!split) {
    parse_cu(decoder, x0, y0, log2size);
    return;
  }
  for (int q = 0; q < 4; q++) {
    int x1 = x0 + (q & 1) * half;
    int y1 = y0 + (q >> 1) * half;
    if (x1 < state->geom.width && y1 < state->geom.height) parse_node(decoder, x1, y1, log2size - 1);
  }
}

int gve_decode_slice(const uint8_t *data, size_t size, const gve_frame *ref, gve_frame *recon,
                     gve_slice_info *info, char *error, size_t error_size) {
  gve_decoder decoder;
  size_t payload;
  int ctus;

  gve_init();
  memset(&decoder, 0, sizeof(decoder));
  decoder.error = error;
  decoder.error_size = error_size;
  if (error && error_size) error[0] = 0;
  if (gve_read_header(data, size, &decoder.job)) {
    fail(&decoder, "bad slice header");
    return -1;
  }
  ctus = ((decoder.job.width + 31) >> 5) * ((decoder.job.height + 31) >> 5);
  if (decoder.job.ctu_count < 1 || decoder.job.first_ctu + decoder.job.ctu_count > ctus) {
    fail(&decoder, "slice CTUs %d+%d outside the picture", decoder.job.first_ctu, decoder.job.ctu_count);
    return -1;
  }
  if (recon->width != decoder.job.width || recon->height != decoder.job.height) {
    fail(&decoder, "picture is %dx%d, slice says %dx%d", recon->width, recon->height, decoder.job.width,
         decoder.job.height);
    return -1;
  }
  if (decoder.job.frame_type == GVE_FRAME_P &&
      (!ref || ref->width != decoder.job.width || ref->height != decoder.job.height)) {
    fail(&decoder, "P slice without a matching reference picture");
    return -1;
  }
  decoder.ref = ref;
  decoder.recon = recon;
  if (gve_pic_state_init(&decoder.state, decoder.job.width, decoder.job.height, decoder.job.first_ctu,
                         decoder.job.frame_type, decoder.job.qp)) {
    fail(&decoder, "out of memory");
    return -1;
  }
  gve_dec_init(&decoder.cabac, data + GVE_HEADER_BYTES, size - GVE_HEADER_BYTES);

  /* Parse every CTU and its end flag */
  for (int i = 0; i < decoder.job.ctu_count && !decoder.failed; i++) {
    int addr = decoder.job.first_ctu + i;
    int x0 = (addr % decoder.state.geom.width_ctu) << GVE_CTU_LOG2;
    int y0 = (addr / decoder.state.geom.width_ctu) << GVE_CTU_LOG2;
    int end;
    parse_node(&decoder, x0, y0, GVE_CTU_LOG2);
    end = gve_dec_term(&decoder.cabac);
    if (end != (i == decoder.job.ctu_count - 1)) fail(&decoder, "end_of_slice_flag %d after CTU %d", end, addr);
  }

  /* Check the stop bit and the alignment */
  payload = gve_dec_payload_bytes(&decoder.cabac);
  if (!decoder.failed) {
    size_t last_bit = decoder.cabac.bit_pos - 1;
    int byte = payload <= size - GVE_HEADER_BYTES ? data[GVE_HEADER_BYTES + payload - 1] : 0;
    int tail_bits = 8 - (int)(decoder.cabac.bit_pos & 7);
    if (decoder.cabac.overrun) {
      fail(&decoder, "payload runs past the end of the data");
    } else if (((byte >> (7 - (last_bit & 7))) & 1) != 1) {
      fail(&decoder, "stop bit missing");
    } else if (tail_bits < 8 && (byte & ((1 << tail_bits) - 1)) != 0) {
      fail(&decoder, "alignment bits not zero");
    }
  }

  if (info) {
    info->job = decoder.job;
    info->length = GVE_HEADER_BYTES + payload;
    info->padded = (info->length + 7) & ~(size_t)7;
  }
  gve_pic_state_free(&decoder.state);
  return decoder.failed ? -1 : 0;
}
