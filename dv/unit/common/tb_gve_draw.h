/* Seeded random draws of the testbench stimulus generators */

#ifndef TB_GVE_DRAW_H
#define TB_GVE_DRAW_H

#include <stdint.h>

static uint32_t rng = 1;

/* Start the draws of one run from its seed */
static void seed_draws(int seed) {
  rng = (uint32_t)seed * 2654435761u + 0x9E3779B9u;
  if (rng == 0) rng = 1;
}

/* Xorshift step, scaled to 0 .. range - 1 */
static int draw(int range) {
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return (int)(((uint64_t)rng * (uint32_t)range) >> 32);
}

static int percent(int chance) { return draw(100) < chance; }

#endif
