/* Arithmetic coder and contexts */

#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

static const uint8_t context_init[GVE_NUM_CTX] = {
    77,  141, 205, 179, 154, 154, 128, 128, 192,                          /* 0-8 */
    140, 128, 110, 150, 140, 128, 115,                                    /* 9-15 */
    140, 128, 110, 150, 140, 128, 115,                                    /* 16-22 */
    102, 205,                                                             /* 23-24 */
    180, 90,  120, 150, 70,  100, 130, 80,  110, 140, 60,  90,  120,      /* 25-37 */
    154, 102, 77,  64,  154, 102, 77,  64,  154, 102, 77,  64,            /* 38-49 */
    154, 102, 77,  64,                                                    /* 50-53 */
    102, 102, 90,  90,                                                    /* 54-57 */
    102, 77,                                                              /* 58-59 */
    140, 120, 100, 140, 120, 100,                                         /* 60-65 */
    77,  179,                                                             /* 66-67 */
    170, 150, 130, 140, 110, 110, 100, 90,  80,  90,  120, 150, 80,  110, /* 68-81 */
    140,                                                                  /* 82 */
    154, 102, 77,  64,  154, 102, 77,  64,                                /* 83-90 */
    102, 90                                                               /* 91-92 */
};

int gve_ctx_init_value(int index) { return context_init[index]; }

void gve_ctx_init(gve_context *ctx) {
  for (int i = 0; i < GVE_NUM_CTX; i++) {
    ctx[i].p = (uint16_t)(context_init[i] << 7);
    ctx[i].n = 0;
  }
}

void gve_ctx_update(gve_context *context, int bin) {
  int shift = context->n < 3 ? 4 : 7;
  int p = context->p;
  if (bin) {
    p += (32768 - p) >> shift;
  } else {
    p -= p >> shift;
  }
  context->p = (uint16_t)p;
  if (context->n < 3) context->n++;
}

int gve_rlps(int p, int range) {
  int mps = p >= 16384;
  int q = mps ? 32768 - p : p;
  return (((q >> 7) * (range >> 5)) >> 3) + 4;
}

/* Encoder */

/* Longest run of pending 0xFF bytes that a carry turned into 0x00, over every
   encoder since the last clear */
static int longest_carry_run;

void gve_carry_run_clear(void) { longest_carry_run = 0; }

int gve_carry_run_longest(void) { return longest_carry_run; }

static void note_carry_run(int64_t run) {
  if (run > longest_carry_run) longest_carry_run = run > 0x7FFFFFFF ? 0x7FFFFFFF : (int)run;
}

static void emit_byte(gve_cabac_enc *enc, int byte) {
  if (enc->size == enc->cap) {
    enc->cap = enc->cap ? enc->cap * 2 : 4096;
    enc->data = (uint8_t *)realloc(enc->data, enc->cap);
    if (!enc->data) abort();
  }
  enc->data[enc->size++] = (uint8_t)byte;
}

static void log_range(gve_cabac_enc *enc) {
  if (enc->range < enc->range_min) enc->range_min = enc->range;
  if (enc->range > enc->range_max) enc->range_max = enc->range;
  enc->bins++;
  if (!enc->log_ranges) return;
  if (enc->range_log_len == enc->range_log_cap) {
    enc->range_log_cap = enc->range_log_cap ? enc->range_log_cap * 2 : 4096;
    enc->range_log = (int *)realloc(enc->range_log, enc->range_log_cap * sizeof(int));
    if (!enc->range_log) abort();
  }
  enc->range_log[enc->range_log_len++] = enc->range;
}

static void write_out(gve_cabac_enc *enc) {
  int64_t lead = (int64_t)(enc->low >> (24 - enc->bits_left));
  enc->bits_left += 8;
  enc->low &= 0xFFFFFFFFull >> enc->bits_left;
  if (lead == 0xFF) {
    enc->num_buffered++;
    if (enc->num_buffered > enc->max_buffered) enc->max_buffered = enc->num_buffered;
  } else if (enc->num_buffered > 0) {
    int carry = (int)(lead >> 8);
    enc->carries += carry;
    if (carry) note_carry_run(enc->num_buffered - 1);
    emit_byte(enc, (enc->buffered_byte + carry) & 0xFF);
    enc->buffered_byte = (int)(lead & 0xFF);
    for (int64_t i = 0; i < enc->num_buffered - 1; i++) emit_byte(enc, (0xFF + carry) & 0xFF);
    enc->num_buffered = 1;
  } else {
    enc->num_buffered = 1;
    enc->buffered_byte = (int)lead;
  }
}

void gve_enc_reset(gve_cabac_enc *enc) {
  enc->size = 0;
  enc->low = 0;
  enc->range = 510;
  enc->bits_left = 23;
  enc->buffered_byte = 0xFF;
  enc->num_buffered = 0;
  enc->range_min = 510;
  enc->range_max = 510;
  enc->bins = 0;
  enc->range_log_len = 0;
  enc->flushed = 0;
  enc->carries = 0;
  enc->max_buffered = 0;
  gve_ctx_init(enc->ctx);
}

void gve_enc_init(gve_cabac_enc *enc) {
  memset(enc, 0, sizeof(*enc));
  gve_enc_reset(enc);
}

void gve_enc_free(gve_cabac_enc *enc) {
  free(enc->data);
  free(enc->range_log);
  memset(enc, 0, sizeof(*enc));
}

void gve_enc_bin(gve_cabac_enc *enc, int ctx, int bin) {
  gve_context *context = &enc->ctx[ctx];
  int mps = context->p >= 16384;
  int rlps = gve_rlps(context->p, enc->range);

  enc->range -= rlps;
  if ((bin != 0) != mps) {
    enc->low += (uint64_t)enc->range;
    enc->range = rlps;
  }
  while (enc->range < 256) {
    enc->range <<= 1;
    enc->low <<= 1;
    enc->bits_left--;
  }
  if (enc->bits_left < 12) write_out(enc);
  gve_ctx_update(context, bin != 0);
  log_range(enc);
}

void gve_enc_bypass(gve_cabac_enc *enc, int bin) {
  enc->low = (enc->low << 1) + (bin ? (uint64_t)enc->range : 0);
  enc->bits_left--;
  if (enc->bits_left < 12) write_out(enc);
  log_range(enc);
}

void gve_enc_bypass4(gve_cabac_enc *enc, int value) {
  enc->low = (enc->low << 4) + (uint64_t)(value & 15) * (uint64_t)enc->range;
  enc->bits_left -= 4;
  while (enc->bits_left < 12) write_out(enc);
  for (int i = 0; i < 4; i++) log_range(enc);
}

void gve_enc_term(gve_cabac_enc *enc, int bin) {
  enc->range -= 2;
  if (bin) {
    enc->low += (uint64_t)enc->range;
    enc->range = 2;
  }
  while (enc->range < 256) {
    enc->range <<= 1;
    enc->low <<= 1;
    enc->bits_left--;
  }
  if (enc->bits_left < 12) write_out(enc);
  log_range(enc);
  if (bin) gve_enc_flush(enc);
}

void gve_enc_flush(gve_cabac_enc *enc) {
  int count = 24 - enc->bits_left;
  uint64_t tail;
  int acc = 0;
  int acc_bits = 0;

  /* Resolve the buffered bytes */
  if ((enc->low >> (32 - enc->bits_left)) != 0) {
    if (enc->num_buffered > 0) note_carry_run(enc->num_buffered - 1);
    emit_byte(enc, (enc->buffered_byte + 1) & 0xFF);
    for (int64_t i = 0; i < enc->num_buffered - 1; i++) emit_byte(enc, 0x00);
    enc->low -= (uint64_t)1 << (32 - enc->bits_left);
  } else {
    if (enc->num_buffered > 0) emit_byte(enc, enc->buffered_byte);
    for (int64_t i = 0; i < enc->num_buffered - 1; i++) emit_byte(enc, 0xFF);
  }
  enc->num_buffered = 0;

  /* Write the remaining bits, the stop bit and the alignment */
  tail = enc->low >> 8;
  for (int i = count - 1; i >= 0; i--) {
    acc = (acc << 1) | (int)((tail >> i) & 1);
    if (++acc_bits == 8) {
      emit_byte(enc, acc);
      acc = 0;
      acc_bits = 0;
    }
  }
  acc = (acc << 1) | 1;
  acc_bits++;
  if (acc_bits == 8) {
    emit_byte(enc, acc);
  } else {
    emit_byte(enc, acc << (8 - acc_bits));
  }
  enc->flushed = 1;
}

/* Decoder */

static int read_bit(gve_cabac_dec *dec) {
  size_t pos = dec->bit_pos++;
  if (pos >= dec->size * 8) {
    dec->overrun = 1;
    return 0;
  }
  return (dec->data[pos >> 3] >> (7 - (pos & 7))) & 1;
}

void gve_dec_init(gve_cabac_dec *dec, const uint8_t *data, size_t size) {
  memset(dec, 0, sizeof(*dec));
  dec->data = data;
  dec->size = size;
  dec->range = 510;
  for (int i = 0; i < 9; i++) dec->offset = (dec->offset << 1) | read_bit(dec);
  gve_ctx_init(dec->ctx);
}

int gve_dec_bin(gve_cabac_dec *dec, int ctx) {
  gve_context *context = &dec->ctx[ctx];
  int mps = context->p >= 16384;
  int rlps = gve_rlps(context->p, dec->range);
  int bin;

  dec->range -= rlps;
  if (dec->offset >= dec->range) {
    bin = !mps;
    dec->offset -= dec->range;
    dec->range = rlps;
  } else {
    bin = mps;
  }
  while (dec->range < 256) {
    dec->range <<= 1;
    dec->offset = (dec->offset << 1) | read_bit(dec);
  }
  gve_ctx_update(context, bin);
  return bin;
}

int gve_dec_bypass(gve_cabac_dec *dec) {
  dec->offset = (dec->offset << 1) | read_bit(dec);
  if (dec->offset >= dec->range) {
    dec->offset -= dec->range;
    return 1;
  }
  return 0;
}

int gve_dec_bypass_bits(gve_cabac_dec *dec, int count) {
  int value = 0;
  for (int i = 0; i < count; i++) value = (value << 1) | gve_dec_bypass(dec);
  return value;
}

int gve_dec_term(gve_cabac_dec *dec) {
  dec->range -= 2;
  if (dec->offset >= dec->range) return 1;
  while (dec->range < 256) {
    dec->range <<= 1;
    dec->offset = (dec->offset << 1) | read_bit(dec);
  }
  return 0;
}

size_t gve_dec_payload_bytes(const gve_cabac_dec *dec) { return (dec->bit_pos + 7) >> 3; }

/* Bin sinks */

void gve_sink_code(gve_sink *sink, gve_cabac_enc *enc) {
  sink->kind = GVE_SINK_CODE;
  sink->enc = enc;
  sink->ctx = enc->ctx;
  sink->rate = 0;
}

void gve_sink_cost(gve_sink *sink, gve_context *bank) {
  sink->kind = GVE_SINK_COST;
  sink->enc = NULL;
  sink->ctx = bank;
  sink->rate = 0;
}

void gve_sink_update(gve_sink *sink, gve_context *bank) {
  sink->kind = GVE_SINK_UPDATE;
  sink->enc = NULL;
  sink->ctx = bank;
  sink->rate = 0;
}

void gve_sink_trace(gve_sink *sink, gve_bin_fn trace, void *user) {
  sink->kind = GVE_SINK_TRACE;
  sink->enc = NULL;
  sink->ctx = NULL;
  sink->rate = 0;
  sink->trace = trace;
  sink->trace_user = user;
}

void gve_put_bin(gve_sink *sink, int ctx, int bin) {
  switch (sink->kind) {
    case GVE_SINK_CODE:
      gve_enc_bin(sink->enc, ctx, bin);
      break;
    case GVE_SINK_COST: {
      int p = sink->ctx[ctx].p;
      int prob = bin ? p : 32768 - p;
      sink->rate += gve_cost_tab(prob >> 8);
      break;
    }
    case GVE_SINK_TRACE:
      sink->trace(sink->trace_user, GVE_BIN_CONTEXT, ctx, bin != 0);
      break;
    default:
      gve_ctx_update(&sink->ctx[ctx], bin != 0);
      break;
  }
}

void gve_put_bypass(gve_sink *sink, int bin) {
  if (sink->kind == GVE_SINK_CODE) {
    gve_enc_bypass(sink->enc, bin);
  } else if (sink->kind == GVE_SINK_COST) {
    sink->rate += 32;
  } else if (sink->kind == GVE_SINK_TRACE) {
    sink->trace(sink->trace_user, GVE_BIN_BYPASS, -1, bin != 0);
  }
}

void gve_put_bypass_bits(gve_sink *sink, unsigned value, int count) {
  for (int i = count - 1; i >= 0; i--) gve_put_bypass(sink, (value >> i) & 1);
}

void gve_put_term(gve_sink *sink, int bin) {
  if (sink->kind == GVE_SINK_CODE) gve_enc_term(sink->enc, bin);
  else if (sink->kind == GVE_SINK_TRACE) sink->trace(sink->trace_user, GVE_BIN_TERM, -1, bin != 0);
}
