/* Picture buffers */

#include <stdlib.h>
#include <string.h>

#include "gve_model.h"

size_t gve_frame_bytes(int width, int height) { return (size_t)width * height * 3 / 2; }

int gve_frame_alloc(gve_frame *frame, int width, int height) {
  frame->width = width;
  frame->height = height;
  frame->plane[0] = (uint8_t *)calloc((size_t)width * height, 1);
  frame->plane[1] = (uint8_t *)calloc((size_t)width * height / 4, 1);
  frame->plane[2] = (uint8_t *)calloc((size_t)width * height / 4, 1);
  if (!frame->plane[0] || !frame->plane[1] || !frame->plane[2]) {
    gve_frame_free(frame);
    return -1;
  }
  return 0;
}

void gve_frame_free(gve_frame *frame) {
  for (int i = 0; i < 3; i++) {
    free(frame->plane[i]);
    frame->plane[i] = NULL;
  }
}

void gve_frame_fill(gve_frame *frame, int value) {
  size_t luma = (size_t)frame->width * frame->height;
  memset(frame->plane[0], value, luma);
  memset(frame->plane[1], value, luma / 4);
  memset(frame->plane[2], value, luma / 4);
}

int gve_frame_read(gve_frame *frame, const uint8_t *data) {
  size_t luma = (size_t)frame->width * frame->height;
  memcpy(frame->plane[0], data, luma);
  memcpy(frame->plane[1], data + luma, luma / 4);
  memcpy(frame->plane[2], data + luma + luma / 4, luma / 4);
  return 0;
}

void gve_frame_write(const gve_frame *frame, uint8_t *data) {
  size_t luma = (size_t)frame->width * frame->height;
  memcpy(data, frame->plane[0], luma);
  memcpy(data + luma, frame->plane[1], luma / 4);
  memcpy(data + luma + luma / 4, frame->plane[2], luma / 4);
}

int gve_frame_equal(const gve_frame *a, const gve_frame *b, int *first_plane, int *first_x, int *first_y) {
  if (a->width != b->width || a->height != b->height) return 0;
  for (int p = 0; p < 3; p++) {
    int w = p ? a->width / 2 : a->width;
    int h = p ? a->height / 2 : a->height;
    for (int y = 0; y < h; y++) {
      for (int x = 0; x < w; x++) {
        if (a->plane[p][y * w + x] == b->plane[p][y * w + x]) continue;
        if (first_plane) *first_plane = p;
        if (first_x) *first_x = x;
        if (first_y) *first_y = y;
        return 0;
      }
    }
  }
  return 1;
}
