/* Rate estimator testbench stimulus and expected rates */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"
#include "tb_gve_rate_groups.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Event kinds and fields, shared with tb_gve_rate.sv */
enum { EV_JOB = 0, EV_OP = 1, EV_RECORD = 2, EV_MVP = 3, EV_START = 4 };

enum {
  E_KIND = 0,
  E_WAIT,
  E_DELAY,
  E_TAG,
  E_SIZE,
  E_ZIDX,
  E_CHROMA,
  E_INTRA,
  E_MV_X,
  E_MV_Y,
  E_MVD_X,
  E_MVD_Y,
  E_MVP_LATE,
  E_MPM_FLAG,
  E_MPM_IDX,
  E_REM_MODE,
  E_RUN,
  E_BANK,
  E_INTER_SLICE,
  E_CTU_JOB,
  E_CTU_ADDR,
  E_CTU_X,
  E_CTU_Y,
  E_CTU_FIRST,
  E_CTU_LAST,
  E_SEQ,
  E_SPLIT_CODED,
  E_SPLIT_INC,
  E_GROUP_FIRST,
  E_GROUP_COUNT,
  E_RATE,
  E_CBF,
  E_CBF_CR,
  E_SPLIT_RATE,
  E_OP_KIND,
  E_SPLIT0_CODED,
  E_SPLIT0,
  E_SPLIT0_INC,
  E_SPLIT1_CODED,
  E_SPLIT1,
  E_SPLIT1_INC,
  E_CBF_LUMA,
  E_CBF_CB,
  E_CBF_CR2,
  E_MVP_X,
  E_MVP_Y,
  E_RESET,
  E_PART,
  E_FIELDS
};

#define EVENT_FIELDS 64

/* Bank channel kinds and banks, as in the rate package */
enum { OP_GATE = 0, OP_SNAP_QUAD = 1, OP_SNAP_CTU = 2, OP_RESTORE_QUAD = 3, OP_RESTORE_CTU = 4, OP_RESET = 5 };
enum { BANK_WORK = 0, BANK_QUAD = 1, BANK_CTU = 2 };
enum { RUN_STORE = 0, RUN_COST = 1, RUN_REGEN = 2 };
enum { PART_WHOLE = 0, PART_LUMA = 1, PART_CHROMA = 2 };

/* Run modes of the generator */
enum { MODE_NORMAL = 0, MODE_INTER_AHEAD = 1 };

/* Hand-over timing of a CU with late inter candidates */
enum { HAND_EARLY = 0, HAND_DELAYED = 1 };

/* Coverage items */
enum {
  COV_LUMA8 = 0,
  COV_LUMA16,
  COV_LUMA32,
  COV_CHROMA4,
  COV_CHROMA8,
  COV_CHROMA16,
  COV_INTER,
  COV_LATE,
  COV_LATE_AHEAD,
  COV_CHROMA_PART,
  COV_HAND_EARLY,
  COV_HAND_DELAYED,
  COV_REGEN16,
  COV_REGEN32,
  COV_SLICE_RESET,
  COV_SEQ_WRAP,
  COV_SEGMENT_RESET,
  COV_SEGMENT_FLUSH,
  COV_SEGMENT_CUT,
  COV_COUNT
};

static const char *const cov_names[COV_COUNT] = {"8x8 luma job",
                                                 "16x16 luma job",
                                                 "32x32 luma job",
                                                 "4x4 chroma job",
                                                 "8x8 chroma job",
                                                 "16x16 chroma job",
                                                 "inter luma job",
                                                 "late predictor job",
                                                 "late predictor job ahead of the record",
                                                 "chroma part after the luma part",
                                                 "hand-over before its job",
                                                 "hand-over delayed past its job",
                                                 "16x16 regeneration",
                                                 "32x32 regeneration",
                                                 "slice reset inside a run",
                                                 "record count wrap",
                                                 "start after a reset",
                                                 "start after a flush",
                                                 "run cut in mid-traffic"};

typedef struct {
  int f[EVENT_FIELDS];
} tb_event;

typedef struct {
  int log2size;
  int intra;
  int mode;
  int mpm_flag;
  int mpm_idx;
  int rem_mode;
  int mv[2];
  int mvp[2];
  int cbf[3];
  int level[3][256];
} tb_cand;

typedef struct {
  int event;
  int chroma;
  int seq;
  int inter_slice;
  tb_cand cand;
} tb_pending;

/* One 8x8 CU of the split path */
typedef struct {
  int intra_count;
  int inter_count;
  tb_cand cand[5];
  int winner;
  int late;
  int ahead;
  int hand;
  int issued_inter;
} tb_cu_plan;

static tb_event *events;
static int event_count;
static int event_cap;
static tb_pending pending[8];
static int pending_count;
static long coverage[COV_COUNT];

static gve_context bank_work[GVE_NUM_CTX];
static gve_context bank_quad[GVE_NUM_CTX];
static gve_context bank_ctu[GVE_NUM_CTX];
static gve_pic_state pic;
static int pic_ready;

/* Chroma half of the working bank after the CU whose chroma part is still to come */
static gve_context chroma_after[GVE_NUM_CTX];

/* Segment state: records replayed into the luma and the chroma half */
static int records;
static int chroma_records;
static int jobs;
static int tag;
static int inter_slice;
static int ctu_job;
static int ctu_addr;
static int ctu_first;
static int ctu_last;
static int run_mode;
static int inter_forced;

static tb_event *new_event(int kind, int wait) {
  if (event_count == event_cap) {
    event_cap = event_cap ? 2 * event_cap : 4096;
    events = (tb_event *)realloc(events, sizeof(tb_event) * (size_t)event_cap);
    if (!events) abort();
  }
  memset(&events[event_count], 0, sizeof(tb_event));
  events[event_count].f[E_KIND] = kind;
  events[event_count].f[E_WAIT] = wait;
  return &events[event_count++];
}

static void set_ctu(tb_event *event) {
  event->f[E_CTU_JOB] = ctu_job;
  event->f[E_CTU_ADDR] = ctu_addr;
  event->f[E_CTU_X] = ctu_addr % 60;
  event->f[E_CTU_Y] = ctu_addr / 60;
  event->f[E_CTU_FIRST] = ctu_first;
  event->f[E_CTU_LAST] = ctu_last;
}

/* Draw the levels of one block in raster order; returns 1 when any is nonzero */
static int draw_levels(int coded_log2, int *level) {
  int size = 1 << coded_log2;
  int total = size * size;
  const int *scan = gve_scan(coded_log2);
  int nonzero = 0;
  int style = draw(10);

  memset(level, 0, sizeof(int) * (size_t)total);
  switch (style) {
    case 0:
    case 1:
      break;
    case 2:
    case 3: {
      /* A few small levels anywhere */
      int count = 1 + draw(4);
      for (int i = 0; i < count; i++) level[scan[draw(total)]] = percent(70) ? 1 : 2 + draw(6);
      break;
    }
    case 4:
    case 5: {
      /* Every position up to a random last, with a spread of magnitudes */
      int last = draw(total);
      for (int s = 0; s <= last; s++) {
        if (s != last && percent(25)) continue;
        if (percent(45)) level[scan[s]] = 1;
        else if (percent(40)) level[scan[s]] = 2;
        else if (percent(70)) level[scan[s]] = 3 + draw(20);
        else level[scan[s]] = 23 + draw(GVE_LEVEL_MAX - 22);
      }
      break;
    }
    case 6: {
      /* One level, often at the far corner */
      level[scan[percent(40) ? total - 1 : draw(total)]] = 1 + draw(percent(80) ? 3 : 300);
      break;
    }
    case 7: {
      /* Small levels in the first group only, so c1 climbs to 3 */
      int count = 3 + draw(8);
      for (int i = 0; i < count; i++) level[scan[draw(16)]] = percent(80) ? 1 : 2;
      break;
    }
    case 8: {
      /* Ones and twos in alternation through the first groups */
      int last = draw(total < 48 ? total : 48);
      for (int s = 0; s <= last; s++) level[scan[s]] = 1 + (draw(3) == 0);
      break;
    }
    default: {
      /* Large levels everywhere, some at the limit */
      for (int s = 0; s < total; s++) level[scan[s]] = percent(30) ? GVE_LEVEL_MAX : 1 + draw(GVE_LEVEL_MAX);
      break;
    }
  }
  for (int i = 0; i < total; i++) {
    if (level[i] == 0) continue;
    nonzero++;
    if (percent(50)) level[i] = -level[i];
  }
  return nonzero > 0;
}

static int clip_mv(int v) { return v < GVE_MV_MIN ? GVE_MV_MIN : v > GVE_MV_MAX ? GVE_MV_MAX : v; }

static int draw_mv(int around) {
  switch (draw(6)) {
    case 0:
      return around;
    case 1:
      return clip_mv(around + (percent(50) ? 1 : -1));
    case 2:
      return clip_mv(around + draw(9) - 4);
    case 3:
      return percent(50) ? GVE_MV_MAX : GVE_MV_MIN;
    default:
      return GVE_MV_MIN + draw(256);
  }
}

/* A candidate of one CU; intra modes are drawn against the list 0, 1, 26 of a CU without neighbours */
static void draw_cand(tb_cand *cand, int log2size, int intra) {
  static const int list[3] = {GVE_MODE_PLANAR, GVE_MODE_DC, GVE_MODE_VER};
  memset(cand, 0, sizeof(*cand));
  cand->log2size = log2size;
  cand->intra = intra;
  if (intra) {
    int choice = draw(4);
    cand->mpm_flag = choice < 3;
    if (choice < 3) {
      cand->mpm_idx = choice;
      cand->mode = list[choice];
    } else {
      cand->rem_mode = draw(32);
      cand->mode = cand->rem_mode;
      for (int i = 0; i < 3; i++) {
        static const int sorted[3] = {0, 1, 26};
        if (cand->mode >= sorted[i]) cand->mode++;
      }
    }
  } else {
    cand->mode = GVE_MODE_DC;
    cand->mvp[0] = percent(30) ? 0 : GVE_MV_MIN + draw(256);
    cand->mvp[1] = percent(30) ? 0 : GVE_MV_MIN + draw(256);
    cand->mv[0] = draw_mv(cand->mvp[0]);
    cand->mv[1] = draw_mv(cand->mvp[1]);
  }
  cand->cbf[0] = draw_levels(gve_coded_log2(log2size), cand->level[0]);
  cand->cbf[1] = draw_levels(log2size - 1, cand->level[1]);
  cand->cbf[2] = draw_levels(log2size - 1, cand->level[2]);
}

/* Model CU of a candidate: an intra CU has no neighbours, and an inter CU has its predictor on its left */
static void model_cu(const tb_cand *cand, int slice_p, gve_cu *cu) {
  size_t blocks = (size_t)pic.blocks_w * pic.blocks_h;
  memset(pic.inter, 0, blocks);
  memset(pic.mode, 0, blocks);
  memset(pic.mvx, 0, blocks);
  memset(pic.mvy, 0, blocks);
  memset(pic.depth, 0, blocks);
  pic.frame_type = slice_p ? GVE_FRAME_P : GVE_FRAME_I;

  memset(cu, 0, sizeof(*cu));
  cu->log2size = cand->log2size;
  cu->inter = !cand->intra;
  cu->mode = cand->mode;
  cu->mvx = cand->mv[0];
  cu->mvy = cand->mv[1];
  memcpy(cu->cbf, cand->cbf, sizeof(cu->cbf));
  memcpy(cu->level, cand->level, sizeof(cu->level));
  if (cu->inter) {
    int left = 3;
    cu->x0 = 32;
    pic.inter[left] = 1;
    pic.mvx[left] = (int8_t)cand->mvp[0];
    pic.mvy[left] = (int8_t)cand->mvp[1];
  }
}

static gve_context *bank_of(int bank) {
  return bank == BANK_QUAD ? bank_quad : bank == BANK_CTU ? bank_ctu : bank_work;
}

/* Expected result of a job from the model's bins on the job's bank */
static void expect_job(tb_event *event, const tb_cand *cand, int chroma, int slice_p) {
  gve_context *bank = bank_of(event->f[E_BANK]);
  gve_sink sink;
  gve_cu cu;

  model_cu(cand, slice_p, &cu);
  gve_sink_cost(&sink, bank);
  if (chroma) {
    gve_write_chroma(&sink, &cu);
    event->f[E_CBF] = cu.cbf[1];
    event->f[E_CBF_CR] = cu.cbf[2];
    event->f[E_SPLIT_RATE] = 0;
  } else {
    if (event->f[E_SPLIT_CODED]) gve_put_bin(&sink, GVE_CTX_SPLIT + event->f[E_SPLIT_INC], 0);
    gve_write_pred(&sink, &pic, &cu);
    gve_write_luma(&sink, &pic, &cu);
    event->f[E_CBF] = cu.cbf[0];
    event->f[E_CBF_CR] = 0;
    event->f[E_SPLIT_RATE] = 0;
    if (event->f[E_SPLIT_CODED]) {
      gve_sink split;
      gve_sink_cost(&split, bank);
      gve_put_bin(&split, GVE_CTX_SPLIT + event->f[E_SPLIT_INC], 1);
      event->f[E_SPLIT_RATE] = (int)split.rate;
    }
  }
  event->f[E_RATE] = (int)sink.rate;
}

/* Issue one RDO job with its gate; a working-bank job whose records are still to come is costed later */
static int emit_job(const tb_cand *cand, int chroma, int zidx, int bank, int seq, int run, int late, int wait) {
  tb_event *event = new_event(EV_JOB, wait);
  int log2size = cand->log2size;
  int index = event_count - 1;

  event->f[E_TAG] = tag;
  event->f[E_SIZE] = log2size - 3;
  event->f[E_ZIDX] = zidx;
  event->f[E_CHROMA] = chroma;
  event->f[E_INTRA] = cand->intra;
  event->f[E_MV_X] = cand->mv[0];
  event->f[E_MV_Y] = cand->mv[1];
  event->f[E_MVP_LATE] = late;
  if (late) {
    /* The job's own difference must not be used */
    event->f[E_MVD_X] = draw(511) - 255;
    event->f[E_MVD_Y] = draw(511) - 255;
  } else {
    event->f[E_MVD_X] = cand->intra ? 0 : cand->mv[0] - cand->mvp[0];
    event->f[E_MVD_Y] = cand->intra ? 0 : cand->mv[1] - cand->mvp[1];
  }
  event->f[E_MPM_FLAG] = cand->mpm_flag;
  event->f[E_MPM_IDX] = cand->mpm_idx;
  event->f[E_REM_MODE] = cand->rem_mode;
  event->f[E_RUN] = run;
  event->f[E_BANK] = bank;
  event->f[E_INTER_SLICE] = inter_slice;
  set_ctu(event);
  event->f[E_SEQ] = seq & 255;
  event->f[E_SPLIT_CODED] = !chroma && log2size > 3 && percent(90);
  event->f[E_SPLIT_INC] = draw(3);
  event->f[E_RATE] = -1;

  event->f[E_GROUP_FIRST] = group_count;
  if (chroma) {
    add_block(tag, 1, log2size - 1, cand->level[1], 1);
    add_block(tag, 2, log2size - 1, cand->level[2], 1);
  } else {
    add_block(tag, 0, gve_coded_log2(log2size), cand->level[0], 1);
  }
  event->f[E_GROUP_COUNT] = group_count - event->f[E_GROUP_FIRST];

  if (chroma) coverage[COV_CHROMA4 + log2size - 3]++;
  else coverage[COV_LUMA8 + log2size - 3]++;
  if (!chroma && !cand->intra) coverage[COV_INTER]++;
  if (!chroma && !cand->intra && late) coverage[COV_LATE]++;

  if (bank == BANK_WORK && seq != (chroma ? chroma_records : records)) {
    if (pending_count == 8 || seq != (chroma ? chroma_records : records) + 1) {
      fprintf(stderr, "tb_gve_rate: job gated past the next record\n");
      abort();
    }
    pending[pending_count].event = index;
    pending[pending_count].chroma = chroma;
    pending[pending_count].seq = seq;
    pending[pending_count].inter_slice = inter_slice;
    pending[pending_count].cand = *cand;
    pending_count++;
  } else {
    expect_job(event, cand, chroma, inter_slice);
  }
  tag = (tag + 1) & 63;
  jobs++;
  return jobs;
}

static void check_no_pending(void) {
  if (chroma_records != records) {
    fprintf(stderr, "tb_gve_rate: bank operation between the two parts of a record\n");
    abort();
  }
  for (int i = 0; i < pending_count; i++) {
    if (pending[i].seq == records) {
      fprintf(stderr, "tb_gve_rate: bank operation between a job and its gate\n");
      abort();
    }
  }
}

static void emit_op(int kind, int wait) {
  tb_event *event = new_event(EV_OP, wait);
  event->f[E_OP_KIND] = kind;
  event->f[E_SEQ] = records & 255;
  check_no_pending();
  switch (kind) {
    case OP_RESET:
      gve_ctx_init(bank_work);
      gve_ctx_init(bank_quad);
      gve_ctx_init(bank_ctu);
      break;
    case OP_SNAP_QUAD:
      memcpy(bank_quad, bank_work, sizeof(bank_work));
      break;
    case OP_SNAP_CTU:
      memcpy(bank_ctu, bank_work, sizeof(bank_work));
      break;
    case OP_RESTORE_QUAD:
      memcpy(bank_work, bank_quad, sizeof(bank_work));
      break;
    case OP_RESTORE_CTU:
      memcpy(bank_work, bank_ctu, sizeof(bank_work));
      break;
    default:
      break;
  }
}

static void emit_mvp(int zidx, const int *mvp, int wait, int delay) {
  tb_event *event = new_event(EV_MVP, wait);
  event->f[E_DELAY] = delay;
  set_ctu(event);
  event->f[E_ZIDX] = zidx;
  event->f[E_MVP_X] = mvp[0];
  event->f[E_MVP_Y] = mvp[1];
}

/* Write a decided CU's record, or its luma or chroma part, to the replay. The model's working
   bank takes the whole CU with the record or its luma part, since the two halves are disjoint. */
static void emit_record(const tb_cand *cand, int zidx, const int *split, int wait, int part) {
  tb_event *event = new_event(EV_RECORD, wait);
  gve_sink sink;
  gve_cu cu;
  int log2size = cand->log2size;

  event->f[E_TAG] = tag;
  event->f[E_SIZE] = log2size - 3;
  event->f[E_ZIDX] = zidx;
  event->f[E_INTRA] = cand->intra;
  event->f[E_MPM_FLAG] = cand->mpm_flag;
  event->f[E_MPM_IDX] = cand->mpm_idx;
  event->f[E_REM_MODE] = cand->rem_mode;
  event->f[E_MVD_X] = cand->intra ? 0 : cand->mv[0] - cand->mvp[0];
  event->f[E_MVD_Y] = cand->intra ? 0 : cand->mv[1] - cand->mvp[1];
  event->f[E_INTER_SLICE] = inter_slice;
  set_ctu(event);
  for (int i = 0; i < 6; i++) event->f[E_SPLIT0_CODED + i] = split[i];
  event->f[E_CBF_LUMA] = cand->cbf[0];
  event->f[E_CBF_CB] = part == PART_LUMA ? 0 : cand->cbf[1];
  event->f[E_CBF_CR2] = part == PART_LUMA ? 0 : cand->cbf[2];
  event->f[E_PART] = part;
  event->f[E_GROUP_FIRST] = group_count;
  if (cand->cbf[0] && part != PART_CHROMA) add_block(tag, 0, gve_coded_log2(log2size), cand->level[0], 0);
  if (cand->cbf[1] && part != PART_LUMA) add_block(tag, 1, log2size - 1, cand->level[1], 0);
  if (cand->cbf[2] && part != PART_LUMA) add_block(tag, 2, log2size - 1, cand->level[2], 0);
  event->f[E_GROUP_COUNT] = group_count - event->f[E_GROUP_FIRST];

  /* Replay in the model; a luma part keeps the chroma half for its chroma part */
  if (part == PART_CHROMA) {
    memcpy(&bank_work[GVE_CTX_CBF_CHROMA], &chroma_after[GVE_CTX_CBF_CHROMA],
           sizeof(gve_context) * (GVE_NUM_CTX - GVE_CTX_CBF_CHROMA));
    coverage[COV_CHROMA_PART]++;
  } else {
    gve_context chroma_before[GVE_NUM_CTX];
    memcpy(chroma_before, bank_work, sizeof(bank_work));
    model_cu(cand, inter_slice, &cu);
    gve_sink_update(&sink, bank_work);
    if (split[0]) gve_put_bin(&sink, GVE_CTX_SPLIT + split[2], split[1]);
    if (split[3]) gve_put_bin(&sink, GVE_CTX_SPLIT + split[5], split[4]);
    gve_write_cu(&sink, &pic, &cu);
    if (part == PART_LUMA) {
      memcpy(chroma_after, bank_work, sizeof(bank_work));
      memcpy(&bank_work[GVE_CTX_CBF_CHROMA], &chroma_before[GVE_CTX_CBF_CHROMA],
             sizeof(gve_context) * (GVE_NUM_CTX - GVE_CTX_CBF_CHROMA));
    }
    records++;
    if ((records & 255) == 0) coverage[COV_SEQ_WRAP]++;
  }
  if (part != PART_LUMA) chroma_records++;

  /* Cost the jobs that waited for this record */
  for (int i = 0; i < pending_count;) {
    if (pending[i].seq == (pending[i].chroma ? chroma_records : records)) {
      expect_job(&events[pending[i].event], &pending[i].cand, pending[i].chroma, pending[i].inter_slice);
      pending[i] = pending[--pending_count];
    } else {
      i++;
    }
  }
}

static void plan_cu(tb_cu_plan *plan, int zidx) {
  memset(plan, 0, sizeof(*plan));
  plan->intra_count = 1 + draw(3);
  plan->inter_count = inter_slice ? draw(3) : 0;
  for (int i = 0; i < plan->intra_count + plan->inter_count; i++)
    draw_cand(&plan->cand[i], 3, i < plan->intra_count);
  for (int i = plan->intra_count + 1; i < plan->intra_count + plan->inter_count; i++) {
    /* Every candidate of a CU has the same predictor */
    plan->cand[i].mvp[0] = plan->cand[plan->intra_count].mvp[0];
    plan->cand[i].mvp[1] = plan->cand[plan->intra_count].mvp[1];
    plan->cand[i].mv[0] = draw_mv(plan->cand[i].mvp[0]);
    plan->cand[i].mv[1] = draw_mv(plan->cand[i].mvp[1]);
  }
  plan->winner = draw(plan->intra_count + plan->inter_count);
  plan->late = (zidx & 1) && plan->inter_count > 0 && percent(80);
  plan->ahead = plan->late && percent(40);
  plan->hand = plan->late && run_mode == MODE_NORMAL && percent(50) ? HAND_DELAYED : HAND_EARLY;
}

static void emit_inter(tb_cu_plan *plan, int zidx, int seq, int wait) {
  for (int i = plan->intra_count; i < plan->intra_count + plan->inter_count; i++)
    emit_job(&plan->cand[i], 0, zidx, BANK_WORK, seq, RUN_STORE, plan->late, wait);
  plan->issued_inter = 1;
  if (plan->ahead) coverage[COV_LATE_AHEAD] += plan->inter_count;
}

/* One CTU of the split path with its 16x16 and 32x32 candidates and regenerations */
static void gen_ctu(void) {
  tb_cu_plan plan[16];
  tb_cand cand16[4][3];
  tb_cand cand32[3];
  int count16[4];
  int count32 = 1 + draw(3);
  int issued32 = 0;
  int issued16 = 0;
  int ctu_seq;
  int quad_seq = 0;
  int wait = jobs;

  for (int z = 0; z < 16; z++) plan_cu(&plan[z], z);
  for (int i = 0; i < count32; i++) draw_cand(&cand32[i], 5, !inter_slice || percent(50));

  emit_op(OP_SNAP_CTU, jobs);
  ctu_seq = records;

  for (int z = 0; z < 16; z++) {
    tb_cu_plan *cu = &plan[z];
    int q = z >> 2;
    int cu_seq = records;
    int decision;
    int chroma_done;
    int split[6] = {0, 0, 0, 0, 0, 0};

    /* Quadrant start */
    if ((z & 3) == 0) {
      emit_op(OP_SNAP_QUAD, jobs);
      quad_seq = records;
      issued16 = 0;
      count16[q] = 1 + draw(3);
      for (int i = 0; i < count16[q]; i++) draw_cand(&cand16[q][i], 4, !inter_slice || percent(50));
      if (issued32 < count32 && percent(50)) {
        emit_job(&cand32[issued32], 0, 0, BANK_CTU, ctu_seq, RUN_COST, 0, wait);
        issued32++;
      }
    }

    /* Fill with a cost-only 16x16 job of this quadrant */
    if (issued16 < count16[q] && percent(60)) {
      emit_job(&cand16[q][issued16], 0, q << 2, BANK_QUAD, quad_seq, RUN_COST, 0, wait);
      issued16++;
    }

    /* A delayed hand-over goes out after the record before, so the job can reach the engine first */
    if (cu->late && cu->hand == HAND_DELAYED) {
      emit_mvp(z, cu->cand[cu->intra_count].mvp, wait, draw(200));
      coverage[COV_HAND_DELAYED]++;
    }

    /* Candidates of this CU in coding order */
    if (cu->ahead && cu->issued_inter) {
      for (int i = 0; i < cu->intra_count; i++)
        emit_job(&cu->cand[i], 0, z, BANK_WORK, cu_seq, RUN_STORE, 0, wait);
    } else if (percent(30)) {
      emit_inter(cu, z, cu_seq, wait);
      for (int i = 0; i < cu->intra_count; i++)
        emit_job(&cu->cand[i], 0, z, BANK_WORK, cu_seq, RUN_STORE, 0, wait);
    } else {
      for (int i = 0; i < cu->intra_count; i++)
        emit_job(&cu->cand[i], 0, z, BANK_WORK, cu_seq, RUN_STORE, 0, wait);
      emit_inter(cu, z, cu_seq, wait);
    }
    decision = jobs;
    if (run_mode == MODE_INTER_AHEAD && (z & 3) != 3 && plan[z + 1].inter_count > 0) {
      /* The next CU's inter candidates before this CU's decision, as the scheduler's list allows */
      plan[z + 1].ahead = 1;
      emit_inter(&plan[z + 1], z + 1, cu_seq + 1, wait);
    }

    /* Split flags of the CU's record */
    if (z == 0) {
      split[0] = 1;
      split[1] = 1;
      split[2] = draw(3);
    }
    if ((z & 3) == 0) {
      split[3] = 1;
      split[4] = 1;
      split[5] = draw(3);
    }

    /* Decision: hand the next CU its predictor, write the luma part, then cost the winner's chroma */
    if (z < 15) {
      tb_cu_plan *next = &plan[z + 1];
      int mvp[2];
      if (next->inter_count > 0) {
        mvp[0] = next->cand[next->intra_count].mvp[0];
        mvp[1] = next->cand[next->intra_count].mvp[1];
      } else {
        mvp[0] = draw(256) - 128;
        mvp[1] = draw(256) - 128;
      }
      if (!(next->late && next->hand == HAND_DELAYED)) {
        emit_mvp(z + 1, mvp, decision, 0);
        if (next->late) coverage[COV_HAND_EARLY]++;
      }
    }
    emit_record(&cu->cand[cu->winner], z, split, decision, PART_LUMA);
    emit_job(&cu->cand[cu->winner], 1, z, BANK_WORK, cu_seq, RUN_STORE, percent(10), decision);
    chroma_done = jobs;
    if (z < 15 && plan[z + 1].ahead && !plan[z + 1].issued_inter)
      emit_inter(&plan[z + 1], z + 1, cu_seq + 1, decision);

    /* Chroma part once the chroma cost is back */
    emit_record(&cu->cand[cu->winner], z, split, chroma_done, PART_CHROMA);
    wait = chroma_done;

    /* Quadrant end: the rest of its 16x16 jobs, a chroma job, and maybe a regeneration */
    if ((z & 3) == 3) {
      int winner16 = draw(count16[q]);
      for (; issued16 < count16[q]; issued16++)
        emit_job(&cand16[q][issued16], 0, q << 2, BANK_QUAD, quad_seq, RUN_COST, 0, wait);
      emit_job(&cand16[q][winner16], 1, q << 2, BANK_QUAD, quad_seq, RUN_COST, 0, wait);
      if (percent(30)) {
        int regen_split[6] = {q == 0, 1, draw(3), 1, 0, draw(3)};
        emit_op(OP_RESTORE_QUAD, jobs);
        emit_job(&cand16[q][winner16], 0, q << 2, BANK_QUAD, quad_seq, RUN_REGEN, 0, jobs);
        emit_job(&cand16[q][winner16], 1, q << 2, BANK_QUAD, quad_seq, RUN_REGEN, 0, jobs);
        emit_record(&cand16[q][winner16], q << 2, regen_split, jobs, PART_WHOLE);
        coverage[COV_REGEN16]++;
      }
      wait = jobs;
    }
  }

  /* CTU end: the rest of the 32x32 jobs, a chroma job, and maybe a regeneration */
  for (; issued32 < count32; issued32++) emit_job(&cand32[issued32], 0, 0, BANK_CTU, ctu_seq, RUN_COST, 0, wait);
  {
    int winner32 = draw(count32);
    emit_job(&cand32[winner32], 1, 0, BANK_CTU, ctu_seq, RUN_COST, 0, wait);
    if (percent(20)) {
      int regen_split[6] = {1, 0, draw(3), 0, 0, 0};
      emit_op(OP_RESTORE_CTU, jobs);
      emit_job(&cand32[winner32], 0, 0, BANK_CTU, ctu_seq, RUN_REGEN, 0, jobs);
      emit_job(&cand32[winner32], 1, 0, BANK_CTU, ctu_seq, RUN_REGEN, 0, jobs);
      emit_record(&cand32[winner32], 0, regen_split, jobs, PART_WHOLE);
      coverage[COV_REGEN32]++;
    }
  }
}

/* One run between resets or flushes: slices of CTUs, cut short in mid-traffic when cut is set */
static void gen_segment(int reset, int ctus, int cut) {
  tb_event *start = new_event(EV_START, jobs);
  tb_cand opening;

  /* A cut run is flushed or reset with its last jobs still in the engine */
  if (cut) {
    start->f[E_WAIT] = jobs > 4 ? jobs - 1 - draw(4) : 0;
    start->f[E_DELAY] = draw(30);
    coverage[COV_SEGMENT_CUT]++;
  }
  start->f[E_RESET] = reset;
  coverage[reset ? COV_SEGMENT_RESET : COV_SEGMENT_FLUSH]++;
  records = 0;
  chroma_records = 0;
  jobs = 0;
  pending_count = 0;
  gve_ctx_init(bank_work);
  gve_ctx_init(bank_quad);
  gve_ctx_init(bank_ctu);
  inter_slice = inter_forced || percent(70);
  ctu_job = draw(8);
  ctu_addr = draw(1000);
  ctu_first = 1;

  /* A job in the first cycle after the reset or flush, on the initial CTU bank */
  draw_cand(&opening, 5, !inter_slice || percent(50));
  emit_job(&opening, 0, 0, BANK_CTU, 0, RUN_COST, 0, 0);
  if (percent(50)) emit_op(OP_RESET, 0);

  for (int i = 0; i < ctus; i++) {
    if (i > 0 && percent(25)) {
      /* Next slice */
      emit_op(OP_RESET, jobs);
      inter_slice = inter_forced || percent(70);
      ctu_job = (ctu_job + 1) & 7;
      ctu_first = 1;
      coverage[COV_SLICE_RESET]++;
    }
    ctu_last = i == ctus - 1;
    gen_ctu();
    ctu_addr++;
    ctu_first = 0;
  }
}

/* Build the whole run; returns the number of events */
int tb_rate_build(int seed, int mode) {
  seed_draws(seed);
  run_mode = mode;
  event_count = 0;
  group_count = 0;
  tag = 0;
  memset(coverage, 0, sizeof(coverage));
  gve_init();
  if (!pic_ready) {
    if (gve_pic_state_init(&pic, 64, 32, 0, GVE_FRAME_P, 30)) return -1;
    pic_ready = 1;
  }

  jobs = 0;
  if (mode == MODE_INTER_AHEAD) {
    inter_forced = 1;
    gen_segment(1, 1, 0);
    return event_count;
  }
  gen_segment(1, 2, 0);
  gen_segment(0, 2, 1);
  gen_segment(0, 16, 0);
  gen_segment(1, 2, 1);
  gen_segment(0, 3, 1);
  gen_segment(1, 3, 0);
  return event_count;
}

void tb_rate_event(int index, int *field) { memcpy(field, events[index].f, sizeof(int) * EVENT_FIELDS); }

void tb_rate_group(int index, int *field) { memcpy(field, groups[index].f, sizeof(int) * GROUP_FIELDS); }

/* Print the coverage and return the number of items never hit */
int tb_rate_coverage(int mode) {
  int missing = 0;
  for (int i = 0; i < COV_COUNT; i++) {
    printf("tb_gve_rate: cover %-40s %ld\n", cov_names[i], coverage[i]);
    if (coverage[i] == 0 && mode == MODE_NORMAL) missing++;
  }
  fflush(stdout);
  return missing;
}

#ifdef __cplusplus
}
#endif
