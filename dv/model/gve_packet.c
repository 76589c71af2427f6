/* Motion search and candidate packets */

#include <stdarg.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

/* Packet fields */
#define FIRST_TAG_LSB 0
#define FIRST_CTU_LSB 16
#define RECORD_X_LSB 0
#define RECORD_Y_LSB 2
#define RECORD_SIZE_LSB 4
#define RECORD_COUNT_LSB 6
#define RECORD_MV_LSB 16
#define MV_BITS 12

static int clip_coord(int v, int high) { return v < 0 ? 0 : v > high ? high : v; }

/* Motion search */

static int64_t block_sad(const gve_frame *src, const gve_frame *ref, int x0, int y0, int n, int mvx, int mvy) {
  int64_t sad = 0;
  for (int y = 0; y < n; y++) {
    const uint8_t *src_row = src->plane[0] + (y0 + y) * src->width + x0;
    const uint8_t *ref_row = ref->plane[0] + clip_coord(y0 + y + mvy, ref->height - 1) * ref->width;
    for (int x = 0; x < n; x++) {
      int diff = src_row[x] - ref_row[clip_coord(x0 + x + mvx, ref->width - 1)];
      sad += diff < 0 ? -diff : diff;
    }
  }
  return sad;
}

static int me_better(int64_t sad_a, int mvx_a, int mvy_a, int64_t sad_b, int mvx_b, int mvy_b) {
  int length_a = abs(mvx_a) + abs(mvy_a);
  int length_b = abs(mvx_b) + abs(mvy_b);
  if (sad_a != sad_b) return sad_a < sad_b;
  return length_a < length_b;
}

void gve_me_search(const gve_frame *src, const gve_frame *ref, int x0, int y0, int log2size, int range,
                   gve_inter_cands *cands) {
  int n = 1 << log2size;
  int64_t best_sad[GVE_MAX_INTER_CAND];

  /* Keep the two lowest SADs in raster order of the window */
  cands->count = 0;
  for (int mvy = -range; mvy <= range; mvy++) {
    for (int mvx = -range; mvx <= range; mvx++) {
      int64_t sad = block_sad(src, ref, x0, y0, n, mvx, mvy);
      int slot = cands->count;
      while (slot > 0 && me_better(sad, mvx, mvy, best_sad[slot - 1], cands->mvx[slot - 1], cands->mvy[slot - 1]))
        slot--;
      if (slot >= GVE_MAX_INTER_CAND) continue;
      for (int i = (cands->count < GVE_MAX_INTER_CAND ? cands->count : GVE_MAX_INTER_CAND - 1); i > slot; i--) {
        best_sad[i] = best_sad[i - 1];
        cands->mvx[i] = cands->mvx[i - 1];
        cands->mvy[i] = cands->mvy[i - 1];
      }
      best_sad[slot] = sad;
      cands->mvx[slot] = mvx;
      cands->mvy[slot] = mvy;
      if (cands->count < GVE_MAX_INTER_CAND) cands->count++;
    }
  }
}

/* Records of one CTU in stream order */

int gve_packet_records(int width, int height, int ctu_addr, gve_record_pos *records) {
  int width_ctu = (width + 31) >> 5;
  int ctu_x = (ctu_addr % width_ctu) << GVE_CTU_LOG2;
  int ctu_y = (ctu_addr / width_ctu) << GVE_CTU_LOG2;
  int count = 0;

  for (int q = 0; q < 4; q++) {
    for (int part = -1; part < 4; part++) {
      int log2size = part < 0 ? 4 : 3;
      int x = (q & 1) * 2 + (part < 0 ? 0 : part & 1);
      int y = (q >> 1) * 2 + (part < 0 ? 0 : part >> 1);
      int span = 1 << log2size;
      if (ctu_x + x * 8 + span > width || ctu_y + y * 8 + span > height) continue;
      records[count].x = x;
      records[count].y = y;
      records[count].log2size = log2size;
      count++;
    }
  }
  if (ctu_x + 32 <= width && ctu_y + 32 <= height) {
    records[count].x = 0;
    records[count].y = 0;
    records[count].log2size = 5;
    count++;
  }
  return count;
}

int gve_record_beats(int log2size, int count) {
  int n = 1 << log2size;
  return 1 + count * (n * n + n * n / 2) / 8;
}

/* Packet building */

static void add_beat(gve_packet *packet, uint64_t data, int user) {
  if (packet->count >= GVE_PACKET_MAX_BEATS) return;
  packet->beat[packet->count].data = data;
  packet->beat[packet->count].user = (uint8_t)user;
  packet->beat[packet->count].last = 0;
  packet->count++;
}

static void add_samples(gve_packet *packet, const uint8_t *samples, int total) {
  for (int i = 0; i < total; i += 8) {
    uint64_t word = 0;
    for (int lane = 0; lane < 8 && i + lane < total; lane++) word |= (uint64_t)samples[i + lane] << (8 * lane);
    add_beat(packet, word, 0);
  }
}

/* Candidate count of one record when the configuration varies it */
static int record_count(const gve_me_config *config, int ctu_addr, int record) {
  uint32_t hash;
  if (!config->vary_seed) return config->count;
  hash = config->vary_seed * 2654435761u ^ (uint32_t)ctu_addr * 40503u ^ (uint32_t)record * 2246822519u;
  hash ^= hash >> 15;
  hash *= 2654435761u;
  hash ^= hash >> 13;
  return (int)(hash % (uint32_t)(config->count + 1));
}

int gve_me_packet(const gve_frame *src, const gve_frame *ref, int tag, int ctu_addr, const gve_me_config *config,
                  gve_packet *packet) {
  gve_record_pos records[21];
  int width_ctu = (src->width + 31) >> 5;
  int ctu_x = (ctu_addr % width_ctu) << GVE_CTU_LOG2;
  int ctu_y = (ctu_addr / width_ctu) << GVE_CTU_LOG2;
  int record_total = gve_packet_records(src->width, src->height, ctu_addr, records);

  packet->count = 0;
  if (config->count < 0 || config->count > GVE_MAX_INTER_CAND) return -1;
  add_beat(packet, ((uint64_t)(tag & 0xFF) << FIRST_TAG_LSB) | ((uint64_t)(ctu_addr & 0xFFFF) << FIRST_CTU_LSB), 1);

  for (int r = 0; r < record_total; r++) {
    int log2size = records[r].log2size;
    int n = 1 << log2size;
    int x0 = ctu_x + records[r].x * 8;
    int y0 = ctu_y + records[r].y * 8;
    int count = record_count(config, ctu_addr, r);
    gve_inter_cands cands;
    uint64_t header;
    uint8_t pred[32 * 32];

    /* Header with the motion vectors of the chosen candidates */
    gve_me_search(src, ref, x0, y0, log2size, config->range, &cands);
    if (count > cands.count) count = cands.count;
    header = ((uint64_t)records[r].x << RECORD_X_LSB) | ((uint64_t)records[r].y << RECORD_Y_LSB) |
             ((uint64_t)(log2size - 3) << RECORD_SIZE_LSB) | ((uint64_t)count << RECORD_COUNT_LSB);
    for (int c = 0; c < count; c++) {
      header |= (uint64_t)(cands.mvx[c] & 0xFFF) << (RECORD_MV_LSB + 24 * c);
      header |= (uint64_t)(cands.mvy[c] & 0xFFF) << (RECORD_MV_LSB + 24 * c + MV_BITS);
    }
    add_beat(packet, header, 0);

    /* Luma of every candidate, then Cb and Cr of every candidate */
    for (int c = 0; c < count; c++) {
      gve_inter_predict(ref, 0, x0, y0, n, cands.mvx[c], cands.mvy[c], pred);
      add_samples(packet, pred, n * n);
    }
    for (int c = 0; c < count; c++) {
      for (int cidx = 1; cidx <= 2; cidx++) {
        gve_inter_predict(ref, cidx, x0, y0, n / 2, cands.mvx[c], cands.mvy[c], pred);
        add_samples(packet, pred, n * n / 4);
      }
    }
  }
  packet->beat[packet->count - 1].last = 1;
  return 0;
}

/* Candidate table of one picture */

int gve_cand_table_init(gve_cand_table *table, int width, int height) {
  table->blocks_w = (width + 7) >> 3;
  table->blocks_h = (height + 7) >> 3;
  table->entry = (gve_inter_cands *)calloc((size_t)table->blocks_w * table->blocks_h * 3, sizeof(gve_inter_cands));
  return table->entry ? 0 : -1;
}

void gve_cand_table_free(gve_cand_table *table) {
  free(table->entry);
  table->entry = NULL;
}

void gve_cand_table_clear(gve_cand_table *table) {
  memset(table->entry, 0, (size_t)table->blocks_w * table->blocks_h * 3 * sizeof(gve_inter_cands));
}

static gve_inter_cands *table_entry(gve_cand_table *table, int x0, int y0, int log2size) {
  int bx = x0 >> 3;
  int by = y0 >> 3;
  if (x0 < 0 || y0 < 0 || bx >= table->blocks_w || by >= table->blocks_h || log2size < 3 || log2size > 5) return NULL;
  return &table->entry[((size_t)by * table->blocks_w + bx) * 3 + (log2size - 3)];
}

void gve_cand_table_lookup(void *user, int x0, int y0, int log2size, gve_inter_cands *cands) {
  gve_inter_cands *entry = table_entry((gve_cand_table *)user, x0, y0, log2size);
  memset(cands, 0, sizeof(*cands));
  if (entry) *cands = *entry;
}

/* Packet parsing */

static int sign_extend(uint64_t value) {
  int v = (int)(value & 0xFFF);
  return v >= 0x800 ? v - 0x1000 : v;
}

static void parse_error(char *error, size_t error_size, const char *format, ...) {
  va_list args;
  if (!error || !error_size) return;
  va_start(args, format);
  vsnprintf(error, error_size, format, args);
  va_end(args);
}

/* A beat that is not a first beat, checked for the tuser and tlast causes.
   last_beat says whether the packet's layout ends at this beat. */
static int check_beat(const gve_beat *beat, int last_beat) {
  if (beat->user) return GVE_CAND_TUSER;
  if (beat->last && !last_beat) return GVE_CAND_TLAST_EARLY;
  if (!beat->last && last_beat) return GVE_CAND_TLAST_LATE;
  return GVE_CAND_OK;
}

int gve_packet_parse(const gve_packet *packet, int width, int height, int tag, int ctu_addr, const gve_frame *ref,
                     gve_cand_table *table, int *bad_beat, char *error, size_t error_size) {
  gve_record_pos records[21];
  int width_ctu = (width + 31) >> 5;
  int ctu_x = (ctu_addr % width_ctu) << GVE_CTU_LOG2;
  int ctu_y = (ctu_addr / width_ctu) << GVE_CTU_LOG2;
  int record_total = gve_packet_records(width, height, ctu_addr, records);
  int pos = 0;
  int cause;

  if (error && error_size) error[0] = 0;
  if (bad_beat) *bad_beat = -1;
#define FAIL_AT(beat_index, code, ...)              \
  do {                                              \
    if (bad_beat) *bad_beat = (beat_index);         \
    parse_error(error, error_size, __VA_ARGS__);    \
    return (code);                                  \
  } while (0)

  /* First beat */
  if (packet->count < 1 || !packet->beat[0].user) FAIL_AT(0, GVE_CAND_INCOMPLETE, "packet has no first beat");
  if ((int)((packet->beat[0].data >> FIRST_TAG_LSB) & 0xFF) != (tag & 0xFF))
    FAIL_AT(0, GVE_CAND_INCOMPLETE, "first beat carries tag %d, expected %d",
            (int)(packet->beat[0].data & 0xFF), tag);
  if ((int)((packet->beat[0].data >> FIRST_CTU_LSB) & 0xFFFF) != ctu_addr)
    FAIL_AT(0, GVE_CAND_CTU_ADDR, "first beat names CTU %d, expected %d",
            (int)((packet->beat[0].data >> FIRST_CTU_LSB) & 0xFFFF), ctu_addr);
  if (packet->beat[0].last) FAIL_AT(0, GVE_CAND_TLAST_EARLY, "tlast on the first beat");
  pos = 1;

  for (int r = 0; r < record_total; r++) {
    const gve_beat *header = pos < packet->count ? &packet->beat[pos] : NULL;
    int log2size = records[r].log2size;
    int n = 1 << log2size;
    int x0 = ctu_x + records[r].x * 8;
    int y0 = ctu_y + records[r].y * 8;
    int count;
    int beats;
    gve_inter_cands cands;
    uint8_t expected[32 * 32];

    if (!header) FAIL_AT(pos, GVE_CAND_INCOMPLETE, "packet ends before record %d", r);

    /* Header beat: the lowest cause code of the beat wins */
    count = (int)((header->data >> RECORD_COUNT_LSB) & 3);
    memset(&cands, 0, sizeof(cands));
    cands.count = count;
    for (int c = 0; c < GVE_MAX_INTER_CAND; c++) {
      cands.mvx[c] = sign_extend(header->data >> (RECORD_MV_LSB + 24 * c));
      cands.mvy[c] = sign_extend(header->data >> (RECORD_MV_LSB + 24 * c + MV_BITS));
    }
    beats = count <= GVE_MAX_INTER_CAND ? gve_record_beats(log2size, count) : 1;
    cause = check_beat(header, r == record_total - 1 && beats == 1);
    if (cause == GVE_CAND_TUSER) FAIL_AT(pos, cause, "tuser on the header of record %d", r);
    if ((int)((header->data >> RECORD_X_LSB) & 3) != records[r].x ||
        (int)((header->data >> RECORD_Y_LSB) & 3) != records[r].y ||
        (int)((header->data >> RECORD_SIZE_LSB) & 3) != log2size - 3)
      FAIL_AT(pos, GVE_CAND_ORDER, "record %d header is not the next record of the CTU", r);
    if (count > GVE_MAX_INTER_CAND) FAIL_AT(pos, GVE_CAND_COUNT, "record %d has COUNT 3", r);
    for (int c = 0; c < count; c++) {
      if (cands.mvx[c] < GVE_MV_MIN || cands.mvx[c] > GVE_MV_MAX || cands.mvy[c] < GVE_MV_MIN ||
          cands.mvy[c] > GVE_MV_MAX)
        FAIL_AT(pos, GVE_CAND_MV, "record %d candidate %d has motion vector (%d, %d)", r, c, cands.mvx[c],
                cands.mvy[c]);
    }
    if (cause != GVE_CAND_OK) FAIL_AT(pos, cause, "tlast wrong on the header of record %d", r);
    pos++;

    /* Sample beats */
    for (int b = 1; b < beats; b++) {
      if (pos >= packet->count) FAIL_AT(pos, GVE_CAND_INCOMPLETE, "packet ends inside record %d", r);
      cause = check_beat(&packet->beat[pos], r == record_total - 1 && b == beats - 1);
      if (cause != GVE_CAND_OK) FAIL_AT(pos, cause, "beat %d of record %d breaks the layout", b, r);
      pos++;
    }

    /* Samples against the format's inter prediction */
    if (ref) {
      int start = pos - beats + 1;
      for (int c = 0; c < count; c++) {
        for (int cidx = 0; cidx < 3; cidx++) {
          int side = cidx ? n / 2 : n;
          int offset = cidx == 0 ? c * n * n : count * n * n + (c * 2 + cidx - 1) * side * side;
          gve_inter_predict(ref, cidx, x0, y0, side, cands.mvx[c], cands.mvy[c], expected);
          for (int i = 0; i < side * side; i++) {
            int index = offset + i;
            int value = (int)((packet->beat[start + index / 8].data >> (8 * (index % 8))) & 0xFF);
            if (value != expected[i])
              FAIL_AT(start + index / 8, GVE_CAND_PREDICTION,
                      "record %d candidate %d plane %d sample %d is %d, the format's prediction %d", r, c, cidx, i,
                      value, expected[i]);
          }
        }
      }
    }

    if (table) {
      gve_inter_cands *entry = table_entry(table, x0, y0, log2size);
      if (entry) *entry = cands;
    }
  }
  if (pos != packet->count) FAIL_AT(pos, GVE_CAND_INCOMPLETE, "%d beats after the packet's last", packet->count - pos);
#undef FAIL_AT
  return GVE_CAND_OK;
}
