/* Reference model context state at CTU starts */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CAPTURE_MAX 2040

typedef struct {
  int count;
  int addr[CAPTURE_MAX];
  gve_context contexts[CAPTURE_MAX][GVE_NUM_CTX];
} ctx_capture;

static ctx_capture capture;

static void capture_ctu(void *user, int ctu_addr, const gve_context *contexts) {
  ctx_capture *log = (ctx_capture *)user;
  if (log->count >= CAPTURE_MAX) return;
  log->addr[log->count] = ctu_addr;
  memcpy(log->contexts[log->count], contexts, sizeof(log->contexts[0]));
  log->count++;
}

/* Encode an intra job into a scratch recon and keep the coder's contexts at
   every CTU start. Intra slices use no sample outside themselves, so the
   scratch recon gives the same decisions as the job's own encode. */
int gve_tb_ctx_capture(void *src, int first_ctu, int ctu_count, int qp, int decision) {
  const gve_frame *source = (const gve_frame *)src;
  gve_frame recon;
  gve_job job;
  gve_enc_options options;
  gve_slice_out out;
  int status;

  capture.count = 0;
  if (gve_frame_alloc(&recon, source->width, source->height)) return -1;
  gve_frame_fill(&recon, 0);
  job.width = source->width;
  job.height = source->height;
  job.first_ctu = first_ctu;
  job.ctu_count = ctu_count;
  job.frame_type = GVE_FRAME_I;
  job.qp = qp;
  job.tag = 0;
  job.frame_number = 0;
  gve_enc_options_default(&options);
  options.decision = decision;
  options.ctu_start = capture_ctu;
  options.ctu_user = &capture;
  status = gve_encode_slice(&job, source, NULL, &recon, &options, &out);

  /* Refuse the capture of a slice that breaks the model's own invariants */
  if (status == 0) {
    if (out.cost_violations || out.bank_mismatches) {
      printf("model: I slice of CTUs %d+%d at QP %d breaks the model's invariants: %lld chosen-cost violations, "
             "%lld bank mismatches\n",
             first_ctu, ctu_count, qp, (long long)out.cost_violations, (long long)out.bank_mismatches);
      fflush(stdout);
      status = -1;
    }
    gve_slice_out_free(&out);
  }
  gve_frame_free(&recon);
  return status == 0 ? capture.count : -1;
}

int gve_tb_ctx_capture_addr(int index) {
  return (index >= 0 && index < capture.count) ? capture.addr[index] : -1;
}

/* One context as the hardware packs it: probability above a 2-bit count */
int gve_tb_ctx_capture_value(int index, int ctx_index) {
  const gve_context *state;
  if (index < 0 || index >= capture.count || ctx_index < 0 || ctx_index >= GVE_NUM_CTX) return -1;
  state = &capture.contexts[index][ctx_index];
  return (state->p << 2) | state->n;
}

#ifdef __cplusplus
}
#endif
