/* Allegheny-FEC HARQ combiner model */
#include <string.h>

#include "alf_model.h"

#define SUM_MAX 127
#define CHAN_MAX 31
#define HARQ_COUNT_MAX 255

static int sat(int x, int limit) { return x > limit ? limit : (x < -limit ? -limit : x); }

/* Header layout */
void alf_harq_hdr_pack(const alf_harq_hdr_t *h, uint8_t *image) {
  memset(image, 0, ALF_HARQ_HDR_BYTES);
  image[0x00] = (uint8_t)(h->valid & 1);
  image[0x04] = (uint8_t)(h->k & 0xFF);
  image[0x05] = (uint8_t)((h->k >> 8) & 0xFF);
  image[0x06] = (uint8_t)(h->pset & 0xF);
  image[0x08] = (uint8_t)(h->count & 0xFF);
}

void alf_harq_hdr_unpack(const uint8_t *image, alf_harq_hdr_t *h) {
  h->valid = image[0x00] & 1;
  h->k = image[0x04] | (image[0x05] << 8);
  h->pset = image[0x06] & 0xF;
  h->count = image[0x08];
}

int alf_harq_check(const uint8_t *src_image, int k, int pset) {
  alf_harq_hdr_t h;

  alf_harq_hdr_unpack(src_image, &h);
  if (!h.valid || h.k != k || h.pset != pset) return ALF_ST_HARQ_MISMATCH;
  return ALF_ST_OK;
}

/* Sums and engine values, returns the number of sums outside the channel range */
int alf_harq_combine(int k, int combine, const int8_t *src_sums, const int8_t *ys,
                     const int8_t *yp1, const int8_t *yp2, int8_t *dst_sums, int8_t *eys,
                     int8_t *eyp1, int8_t *eyp2) {
  int outside = 0;

  for (int i = 0; i < k; i++) {
    const int8_t fresh[3] = {ys[i], yp1[i], yp2[i]};
    int8_t *engine[3] = {eys, eyp1, eyp2};
    for (int r = 0; r < 3; r++) {
      int stored = combine ? src_sums[3 * i + r] : 0;
      int sum = sat(stored + fresh[r], SUM_MAX);
      if (dst_sums != NULL) dst_sums[3 * i + r] = (int8_t)sum;
      engine[r][i] = (int8_t)sat(sum, CHAN_MAX);
      if (sum < -CHAN_MAX || sum > CHAN_MAX) outside++;
    }
  }
  return outside;
}

int alf_harq_count(int combine, int src_count) {
  if (!combine) return 1;
  return src_count >= HARQ_COUNT_MAX ? HARQ_COUNT_MAX : src_count + 1;
}

/* Whole job on buffer images, channel values updated in place */
int alf_harq_job(int k, int pset, int combine, int store, const uint8_t *src_image, int8_t *ys,
                 int8_t *yp1, int8_t *yp2, int *clip_count, uint8_t *dst_image) {
  static int8_t sums[3 * ALF_K_MAX];
  alf_harq_hdr_t h = {0, 0, 0, 0};
  int outside;

  if (k <= 0 || k > ALF_K_MAX) return ALF_ST_K_INVALID;
  if (combine) {
    if (alf_harq_check(src_image, k, pset) != ALF_ST_OK) return ALF_ST_HARQ_MISMATCH;
    alf_harq_hdr_unpack(src_image, &h);
  }

  outside = alf_harq_combine(k, combine, combine ? (const int8_t *)(src_image + ALF_HARQ_HDR_BYTES)
                                                 : NULL,
                             ys, yp1, yp2, sums, ys, yp1, yp2);

  /* The clip count stays rate recovery's: sums outside the channel range are not counted */
  (void)clip_count;
  (void)outside;

  if (store && dst_image != NULL) {
    alf_harq_hdr_t d = {1, k, pset, alf_harq_count(combine, h.count)};
    alf_harq_hdr_pack(&d, dst_image);
    memcpy(dst_image + ALF_HARQ_HDR_BYTES, sums, (size_t)(3 * k));
  }
  return ALF_ST_OK;
}
