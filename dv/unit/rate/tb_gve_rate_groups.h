/* Level groups and random draws of the rate testbenches */

#ifndef TB_GVE_RATE_GROUPS_H
#define TB_GVE_RATE_GROUPS_H

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"
#include "tb_gve_draw.h"

#define GROUP_FIELDS 32

/* Level group fields, shared with the testbenches */
enum { G_TAG = 0, G_COMP, G_CODED_SIZE, G_EMPTY, G_FIRST, G_LAST, G_GROUP, G_LAST_X, G_LAST_Y, G_LEVELS };

typedef struct {
  int f[GROUP_FIELDS];
} tb_group;

static tb_group *groups;
static int group_count;
static int group_cap;

static tb_group *new_group(void) {
  if (group_count == group_cap) {
    group_cap = group_cap ? 2 * group_cap : 16384;
    groups = (tb_group *)realloc(groups, sizeof(tb_group) * (size_t)group_cap);
    if (!groups) abort();
  }
  memset(&groups[group_count], 0, sizeof(tb_group));
  return &groups[group_count++];
}

/* Level groups of one block, last group first; an empty block is one beat if empty_beat is set */
static void add_block(int tag, int comp, int coded_log2, const int *level, int empty_beat) {
  int size = 1 << coded_log2;
  int total = size * size;
  const int *scan = gve_scan(coded_log2);
  int last = -1;

  for (int s = 0; s < total; s++) {
    if (level[scan[s]] != 0) last = s;
  }
  if (last < 0) {
    if (empty_beat) {
      tb_group *group = new_group();
      group->f[G_TAG] = tag;
      group->f[G_COMP] = comp;
      group->f[G_CODED_SIZE] = coded_log2 - 2;
      group->f[G_EMPTY] = 1;
      group->f[G_FIRST] = 1;
      group->f[G_LAST] = 1;
    }
    return;
  }
  for (int g = last >> 4; g >= 0; g--) {
    tb_group *group = new_group();
    group->f[G_TAG] = tag;
    group->f[G_COMP] = comp;
    group->f[G_CODED_SIZE] = coded_log2 - 2;
    group->f[G_FIRST] = g == (last >> 4);
    group->f[G_LAST] = g == 0;
    group->f[G_GROUP] = g;
    group->f[G_LAST_X] = scan[last] % size;
    group->f[G_LAST_Y] = scan[last] / size;
    for (int n = 0; n < 16; n++) group->f[G_LEVELS + n] = level[scan[16 * g + n]];
  }
}

#endif
