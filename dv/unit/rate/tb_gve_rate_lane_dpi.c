/* Replay lane testbench records and model context states */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"
#include "tb_gve_rate_groups.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Record fields, shared with tb_gve_rate_lane.sv */
enum {
  R_SEGMENT = 0,
  R_STYLE,
  R_SIZE,
  R_INTER_SLICE,
  R_INTRA,
  R_MPM_FLAG,
  R_MVD_X,
  R_MVD_Y,
  R_SPLIT0_CODED,
  R_SPLIT0,
  R_SPLIT0_INC,
  R_SPLIT1_CODED,
  R_SPLIT1,
  R_SPLIT1_INC,
  R_CBF_LUMA,
  R_CBF_CB,
  R_CBF_CR,
  R_GROUP_FIRST,
  R_GROUP_COUNT,
  R_OP_KIND,
  R_STALL,
  R_FIELDS
};

#define RECORD_FIELDS 32

/* Content styles; the testbench reports bins per cycle for each */
enum { STYLE_DENSE = 0, STYLE_SPARSE, STYLE_LARGE, STYLE_RUNS, STYLE_MIXED, STYLE_COUNT };

/* Bank operations, as in the rate package; 0 is none here */
enum { OP_NONE = 0, OP_SNAP_QUAD = 1, OP_SNAP_CTU = 2, OP_RESTORE_QUAD = 3, OP_RESTORE_CTU = 4, OP_RESET = 5 };

typedef struct {
  int f[RECORD_FIELDS];
} tb_record;

typedef struct {
  uint16_t p[GVE_NUM_CTX];
  uint8_t n[GVE_NUM_CTX];
} tb_state;

static tb_record *records;
static tb_state *states;
static int record_count;
static int record_cap;

static gve_context bank_work[GVE_NUM_CTX];
static gve_context bank_quad[GVE_NUM_CTX];
static gve_context bank_ctu[GVE_NUM_CTX];
static gve_pic_state pic;
static int pic_ready;
static tb_record *new_record(void) {
  if (record_count == record_cap) {
    record_cap = record_cap ? 2 * record_cap : 1024;
    records = (tb_record *)realloc(records, sizeof(tb_record) * (size_t)record_cap);
    states = (tb_state *)realloc(states, sizeof(tb_state) * (size_t)record_cap);
    if (!records || !states) abort();
  }
  memset(&records[record_count], 0, sizeof(tb_record));
  return &records[record_count++];
}

/* Levels of one block in raster order, in the given style; returns 1 when any is nonzero */
static int draw_levels(int style, int coded_log2, int *level) {
  int size = 1 << coded_log2;
  int total = size * size;
  const int *scan = gve_scan(coded_log2);
  int nonzero = 0;

  memset(level, 0, sizeof(int) * (size_t)total);
  if (style == STYLE_MIXED) style = draw(STYLE_MIXED);
  switch (style) {
    case STYLE_DENSE:
      /* Nearly every position up to a late last position, mostly small */
      {
        int last = total - 1 - draw(total / 4);
        for (int s = 0; s <= last; s++) {
          if (s != last && percent(10)) continue;
          level[scan[s]] = percent(50) ? 1 : percent(60) ? 2 : 3 + draw(6);
        }
      }
      break;
    case STYLE_SPARSE:
      /* A few small levels, sometimes none, often only in far groups */
      if (percent(15)) break;
      {
        int count = 1 + draw(3);
        for (int i = 0; i < count; i++) level[scan[draw(total)]] = percent(80) ? 1 : 2;
      }
      break;
    case STYLE_LARGE:
      /* Large levels everywhere, some at the limit */
      for (int s = 0; s < total; s++) {
        if (percent(20)) continue;
        level[scan[s]] = percent(30) ? GVE_LEVEL_MAX : 1 + draw(GVE_LEVEL_MAX);
      }
      break;
    default:
      /* Runs that repeat one context: all ones (c1 saturates), all above one (c1 stays 0), or a
         dense first group behind an empty middle */
      {
        int kind = draw(3);
        int last = draw(total);
        for (int s = 0; s <= last; s++) {
          if (kind == 0) level[scan[s]] = 1;
          else if (kind == 1) level[scan[s]] = 2 + draw(4);
          else if (s < 16 || s == last) level[scan[s]] = 1 + draw(2);
        }
      }
      break;
  }
  for (int i = 0; i < total; i++) {
    if (level[i] == 0) continue;
    nonzero++;
    if (percent(50)) level[i] = -level[i];
  }
  return nonzero > 0;
}

static void copy_bank(gve_context *to, const gve_context *from) { memcpy(to, from, sizeof(gve_context) * GVE_NUM_CTX); }

static void apply_op(int kind) {
  switch (kind) {
    case OP_SNAP_QUAD:
      copy_bank(bank_quad, bank_work);
      break;
    case OP_SNAP_CTU:
      copy_bank(bank_ctu, bank_work);
      break;
    case OP_RESTORE_QUAD:
      copy_bank(bank_work, bank_quad);
      break;
    case OP_RESTORE_CTU:
      copy_bank(bank_work, bank_ctu);
      break;
    case OP_RESET:
      gve_ctx_init(bank_work);
      gve_ctx_init(bank_quad);
      gve_ctx_init(bank_ctu);
      break;
    default:
      break;
  }
}

/* One record: draw it, write its groups, and replay it into the model's working bank */
static void gen_record(int segment, int style, int slice_p, int with_ops, int stall) {
  tb_record *record = new_record();
  int *f = record->f;
  gve_cu cu;
  gve_sink sink;
  int mvp[2];
  size_t blocks = (size_t)pic.blocks_w * pic.blocks_h;
  int log2size = 3 + (percent(70) ? 0 : draw(3));

  /* An operation with this record's sequence number runs before it */
  f[R_OP_KIND] = with_ops && percent(20) ? 1 + draw(4) : OP_NONE;
  apply_op(f[R_OP_KIND]);

  f[R_SEGMENT] = segment;
  f[R_STYLE] = style;
  f[R_SIZE] = log2size - 3;
  f[R_INTER_SLICE] = slice_p;
  f[R_INTRA] = !slice_p || percent(40);
  f[R_STALL] = stall;
  f[R_SPLIT0_CODED] = percent(50);
  f[R_SPLIT0] = percent(50);
  f[R_SPLIT0_INC] = draw(3);
  f[R_SPLIT1_CODED] = percent(40);
  f[R_SPLIT1] = percent(50);
  f[R_SPLIT1_INC] = draw(3);

  /* The CU in the model: an intra CU without neighbours, an inter CU with its predictor on its left */
  memset(pic.inter, 0, blocks);
  memset(pic.mode, 0, blocks);
  memset(pic.mvx, 0, blocks);
  memset(pic.mvy, 0, blocks);
  memset(pic.depth, 0, blocks);
  pic.frame_type = slice_p ? GVE_FRAME_P : GVE_FRAME_I;
  memset(&cu, 0, sizeof(cu));
  cu.log2size = log2size;
  cu.inter = !f[R_INTRA];
  if (f[R_INTRA]) {
    static const int list[3] = {GVE_MODE_PLANAR, GVE_MODE_DC, GVE_MODE_VER};
    f[R_MPM_FLAG] = percent(60);
    cu.mode = f[R_MPM_FLAG] ? list[draw(3)] : 2 + draw(24);
    if (!f[R_MPM_FLAG] && cu.mode >= GVE_MODE_VER) cu.mode++;
  } else {
    int left = 3;
    cu.x0 = 32;
    for (int c = 0; c < 2; c++) {
      mvp[c] = GVE_MV_MIN + draw(256);
      /* Differences of 0 and of one in either sign, so both greater-than flags take both values */
      int step = draw(4) == 0 ? 0 : draw(3) == 0 ? (percent(50) ? 1 : -1) : draw(41) - 20;
      int mv = mvp[c] + step;
      if (mv < GVE_MV_MIN) mv = GVE_MV_MIN;
      if (mv > GVE_MV_MAX) mv = GVE_MV_MAX;
      if (c == 0) cu.mvx = mv;
      else cu.mvy = mv;
    }
    pic.inter[left] = 1;
    pic.mvx[left] = (int8_t)mvp[0];
    pic.mvy[left] = (int8_t)mvp[1];
    f[R_MVD_X] = cu.mvx - mvp[0];
    f[R_MVD_Y] = cu.mvy - mvp[1];
  }
  cu.cbf[0] = draw_levels(style, gve_coded_log2(log2size), cu.level[0]);
  cu.cbf[1] = draw_levels(style, log2size - 1, cu.level[1]);
  cu.cbf[2] = draw_levels(style, log2size - 1, cu.level[2]);
  f[R_CBF_LUMA] = cu.cbf[0];
  f[R_CBF_CB] = cu.cbf[1];
  f[R_CBF_CR] = cu.cbf[2];

  f[R_GROUP_FIRST] = group_count;
  if (cu.cbf[0]) add_block(record_count & 15, 0, gve_coded_log2(log2size), cu.level[0], 0);
  if (cu.cbf[1]) add_block(record_count & 15, 1, log2size - 1, cu.level[1], 0);
  if (cu.cbf[2]) add_block(record_count & 15, 2, log2size - 1, cu.level[2], 0);
  f[R_GROUP_COUNT] = group_count - f[R_GROUP_FIRST];

  /* Replay in the model */
  gve_sink_update(&sink, bank_work);
  if (f[R_SPLIT0_CODED]) gve_put_bin(&sink, GVE_CTX_SPLIT + f[R_SPLIT0_INC], f[R_SPLIT0]);
  if (f[R_SPLIT1_CODED]) gve_put_bin(&sink, GVE_CTX_SPLIT + f[R_SPLIT1_INC], f[R_SPLIT1]);
  gve_write_cu(&sink, &pic, &cu);
  for (int c = 0; c < GVE_NUM_CTX; c++) {
    states[record_count - 1].p[c] = bank_work[c].p;
    states[record_count - 1].n[c] = bank_work[c].n;
  }
}

static void gen_segment(int segment, int style, int count, int slice_p, int with_ops, int stall) {
  gve_ctx_init(bank_work);
  gve_ctx_init(bank_quad);
  gve_ctx_init(bank_ctu);
  for (int i = 0; i < count; i++) gen_record(segment, style, slice_p, with_ops, stall);
}

/* Build the whole run; returns the number of records */
int tb_lane_build(int seed) {
  seed_draws(seed);
  record_count = 0;
  group_count = 0;
  gve_init();
  if (!pic_ready) {
    if (gve_pic_state_init(&pic, 64, 32, 0, GVE_FRAME_P, 30)) return -1;
    pic_ready = 1;
  }

  /* Measured segments run without stalls; the last two add them and bank operations */
  gen_segment(0, STYLE_DENSE, 150, 0, 0, 0);
  gen_segment(1, STYLE_SPARSE, 300, 1, 0, 0);
  gen_segment(2, STYLE_LARGE, 100, 0, 0, 0);
  gen_segment(3, STYLE_RUNS, 200, 1, 0, 0);
  gen_segment(4, STYLE_MIXED, 300, 1, 1, 1);
  gen_segment(5, STYLE_MIXED, 300, 0, 1, 1);
  return record_count;
}

void tb_lane_record(int index, int *field) { memcpy(field, records[index].f, sizeof(int) * RECORD_FIELDS); }

void tb_lane_group(int index, int *field) { memcpy(field, groups[index].f, sizeof(int) * GROUP_FIELDS); }

/* Model context state after a record: probability and adaptation count of one context */
int tb_lane_prob(int index, int ctx) { return states[index].p[ctx]; }

int tb_lane_count(int index, int ctx) { return states[index].n[ctx]; }

#ifdef __cplusplus
}
#endif
