/* Motion-estimation engine model and candidate packets */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

#ifdef __cplusplus
extern "C" {
#endif

void gve_tb_cand_set(int x0, int y0, int log2size, int count, int mvx0, int mvy0, int mvx1, int mvy1);

static gve_packet built;
static gve_packet fed;
static char feed_message[256];
static int feed_bad_beat;

/* Search the previous frame's recon and build the packet of one CTU */
int gve_tb_me_packet(void *src, void *ref, int tag, int ctu_addr, int count, int vary_seed) {
  gve_me_config config;
  config.range = GVE_ME_RANGE;
  config.count = count;
  config.vary_seed = (uint32_t)vary_seed;
  if (!src || !ref) return -1;
  if (gve_me_packet((const gve_frame *)src, (const gve_frame *)ref, tag, ctu_addr, &config, &built)) return -1;
  return built.count;
}

long long gve_tb_me_beat_data(int index) {
  if (index < 0 || index >= built.count) return 0;
  return (long long)built.beat[index].data;
}

int gve_tb_me_beat_flags(int index) {
  if (index < 0 || index >= built.count) return 0;
  return built.beat[index].user | (built.beat[index].last << 1);
}

/* The beats that the testbench sends, read back into the model's candidates */
void gve_tb_feed_clear(void) { fed.count = 0; }

void gve_tb_feed_beat(long long data, int user, int last) {
  if (fed.count >= GVE_PACKET_MAX_BEATS) return;
  fed.beat[fed.count].data = (uint64_t)data;
  fed.beat[fed.count].user = (uint8_t)(user != 0);
  fed.beat[fed.count].last = (uint8_t)(last != 0);
  fed.count++;
}

/* Check the fed packet against the layout and the format's prediction from
   ref, then hand its candidates to the model encoder. Returns the malformed
   cause, 0 for a good packet. */
int gve_tb_feed_parse(void *ref, int width, int height, int tag, int ctu_addr) {
  gve_cand_table table;
  gve_record_pos records[21];
  int width_ctu = (width + 31) >> 5;
  int record_total;
  int cause;

  if (gve_cand_table_init(&table, width, height)) return -1;
  cause = gve_packet_parse(&fed, width, height, tag, ctu_addr, (const gve_frame *)ref, &table, &feed_bad_beat,
                           feed_message, sizeof(feed_message));
  if (cause == GVE_CAND_OK) {
    record_total = gve_packet_records(width, height, ctu_addr, records);
    for (int r = 0; r < record_total; r++) {
      int x0 = (ctu_addr % width_ctu) * 32 + records[r].x * 8;
      int y0 = (ctu_addr / width_ctu) * 32 + records[r].y * 8;
      gve_inter_cands cands;
      gve_cand_table_lookup(&table, x0, y0, records[r].log2size, &cands);
      gve_tb_cand_set(x0, y0, records[r].log2size, cands.count, cands.mvx[0], cands.mvy[0], cands.mvx[1],
                      cands.mvy[1]);
    }
  }
  gve_cand_table_free(&table);
  return cause;
}

const char *gve_tb_feed_error(void) { return feed_message; }

/* Reference pictures that only the model encodes */
void gve_tb_frame_copy(void *dst, void *src) {
  gve_frame *to = (gve_frame *)dst;
  const gve_frame *from = (const gve_frame *)src;
  if (!to || !from || to->width != from->width || to->height != from->height) return;
  for (int p = 0; p < 3; p++) memcpy(to->plane[p], from->plane[p], (size_t)to->width * to->height / (p ? 4 : 1));
}

int gve_tb_feed_bad_beat(void) { return feed_bad_beat; }

#ifdef __cplusplus
}
#endif
