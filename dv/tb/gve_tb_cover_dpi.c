/* Decision outcomes of the last model encode for the cover points */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Event words: kind in bits 28 and up, size in bits 16 to 27, then fields */
enum { EVENT_CU = 0, EVENT_NODE = 1 };

static int *events;
static int event_count;
static int event_capacity;
static int carry_run;

static void add_event(int value) {
  if (event_count == event_capacity) {
    int capacity = event_capacity ? 2 * event_capacity : 1024;
    int *grown = (int *)realloc(events, (size_t)capacity * sizeof(*grown));
    if (!grown) return;
    events = grown;
    event_capacity = capacity;
  }
  events[event_count++] = value;
}

/* Start an encode: forget the last one and restart the carry run count */
void gve_tb_cover_begin(void) {
  event_count = 0;
  carry_run = 0;
  gve_carry_run_clear();
}

/* Take the chosen CUs and node verdicts from the encoder's trace */
void gve_tb_cover_trace(const char *text) {
  const char *line = text;
  carry_run = gve_carry_run_longest();
  while (line && *line) {
    int x;
    int y;
    int size;
    int mode;
    long long split_cost;
    long long whole_cost;
    char kind[8];
    char verdict[8];
    if (sscanf(line, " cu %d %d %d %7s %d", &x, &y, &size, kind, &mode) == 5) {
      int inter = !strcmp(kind, "inter");
      add_event((EVENT_CU << 28) | (size << 16) | (inter << 8) | (inter ? 0 : mode));
    } else if (sscanf(line, " node %d %d %d split %lld whole %lld %7s", &x, &y, &size, &split_cost, &whole_cost,
                      verdict) == 6) {
      add_event((EVENT_NODE << 28) | (size << 16) | (strcmp(verdict, "whole") == 0));
    }
    line = strchr(line, '\n');
    if (line) line++;
  }
}

int gve_tb_cover_count(void) { return event_count; }

int gve_tb_cover_event(int index) { return (index >= 0 && index < event_count) ? events[index] : -1; }

int gve_tb_cover_carry_run(void) { return carry_run; }

#ifdef __cplusplus
}
#endif
