/* Early stop points of the last model encode */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

/* One 16x16 node of the split path, with the first point at which the full
   J of its decided 8x8 CUs plus the split flag reaches the unsplit side */
typedef struct {
  int ctu;
  int x;
  int y;
  int coded;
  int whole;
  int reach;
  int equal;
} stop_node;

enum { STOP_NODES_MAX = 8192, QUAD_CUS = 4 };

static stop_node nodes[STOP_NODES_MAX];
static int node_count;
static int presel8_count;
static int presel8_planar_dc;
static int presel16_count;
static int presel16_modes_min;
static int cand16_intra;

void gve_tb_stop_begin(void) {
  node_count = 0;
  presel8_count = 0;
  presel8_planar_dc = 0;
  presel16_count = 0;
  presel16_modes_min = 99;
  cand16_intra = 0;
}

/* Count the modes of a pre-selection line and check its first two */
static void take_presel(const char *line) {
  int x;
  int y;
  int size;
  int offset = 0;
  int modes[40];
  int count = 0;
  const char *cursor;
  if (sscanf(line, " presel %d %d %d%n", &x, &y, &size, &offset) != 3) return;
  cursor = line + offset;
  while (count < 40) {
    int mode;
    int used = 0;
    if (sscanf(cursor, " %d:%*[^ \n]%n", &mode, &used) != 1 || used == 0) break;
    modes[count++] = mode;
    cursor += used;
  }
  if (size == 8) {
    presel8_count++;
    if (count >= 2 && modes[0] == 0 && modes[1] == 1) presel8_planar_dc++;
  } else if (size == 16) {
    presel16_count++;
    if (count < presel16_modes_min) presel16_modes_min = count;
  }
}

/* Read the CU costs and 16x16 verdicts of every CTU from the trace */
void gve_tb_stop_trace(const char *text) {
  const char *line = text;
  int ctu = -1;
  int cu_x[QUAD_CUS * 4];
  int cu_y[QUAD_CUS * 4];
  long long cu_cost[QUAD_CUS * 4];
  int cu_count = 0;
  while (line && *line) {
    int x;
    int y;
    int size;
    char kind[8];
    long long split_cost;
    long long whole_cost;
    char verdict[8];
    if (!strncmp(line, "ctu ", 4)) {
      ctu++;
      cu_count = 0;
    } else if (!strncmp(line, "  presel ", 9)) {
      take_presel(line);
    } else if (sscanf(line, " cand %d %d %d %7s", &x, &y, &size, kind) == 4) {
      if (size == 16 && !strcmp(kind, "intra")) cand16_intra++;
    } else if (sscanf(line, " cu %d %d %d", &x, &y, &size) == 3) {
      const char *cost = strstr(line, " cost ");
      if (size == 8 && cost && cu_count < QUAD_CUS * 4) {
        cu_x[cu_count] = x;
        cu_y[cu_count] = y;
        cu_cost[cu_count] = atoll(cost + 6);
        cu_count++;
      }
    } else if (sscanf(line, " node %d %d %d split %lld whole %lld %7s", &x, &y, &size, &split_cost, &whole_cost,
                      verdict) == 6 &&
               size == 16 && node_count < STOP_NODES_MAX) {
      stop_node *node = &nodes[node_count++];
      long long costs[QUAD_CUS];
      long long sum = 0;
      int count = 0;

      /* The split flag's cost is what the node adds to the sum of its CUs */
      for (int i = 0; i < cu_count; i++)
        if (cu_x[i] >= x && cu_x[i] < x + 16 && cu_y[i] >= y && cu_y[i] < y + 16 && count < QUAD_CUS) {
          costs[count++] = cu_cost[i];
          sum += cu_cost[i];
        }
      node->ctu = ctu;
      node->x = x;
      node->y = y;
      node->coded = count;
      node->whole = !strcmp(verdict, "whole");
      node->reach = 0;
      node->equal = 0;
      sum = split_cost - sum;
      for (int k = 0; k < count; k++) {
        sum += costs[k];
        if (sum >= whole_cost) {
          node->reach = k + 1;
          node->equal = sum == whole_cost;
          break;
        }
      }
    }
    line = strchr(line, '\n');
    if (line) line++;
  }
}

int gve_tb_stop_node_count(void) { return node_count; }

/* Fields: 0 CTU of the slice, 1 x, 2 y, 3 coded 8x8 CUs, 4 unsplit wins,
   5 CUs decided when the sum first reaches the unsplit cost (0 never),
   6 the sum equals it there */
int gve_tb_stop_node(int index, int field) {
  const stop_node *node;
  if (index < 0 || index >= node_count) return -1;
  node = &nodes[index];
  switch (field) {
    case 0: return node->ctu;
    case 1: return node->x;
    case 2: return node->y;
    case 3: return node->coded;
    case 4: return node->whole;
    case 5: return node->reach;
    case 6: return node->equal;
    default: return -1;
  }
}

/* Fields: 0 8x8 lists, 1 of them ranking planar then DC first, 2 16x16
   lists, 3 fewest modes in a 16x16 list, 4 16x16 intra candidates costed */
int gve_tb_stop_presel(int field) {
  switch (field) {
    case 0: return presel8_count;
    case 1: return presel8_planar_dc;
    case 2: return presel16_count;
    case 3: return presel16_count ? presel16_modes_min : 0;
    case 4: return cand16_intra;
    default: return -1;
  }
}

#ifdef __cplusplus
}
#endif
