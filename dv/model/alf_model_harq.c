/* Allegheny-FEC HARQ combiner model */
#include <string.h>

#include "alf_model.h"

#define SUM_MAX 127
#define CHAN_MAX 31
#define HARQ_COUNT_MAX 255
#define CODE_SIGN 0x8
#define CODE_INDEX 0x7

/* Levels of the 4-bit format, every gap a power of two of at most 16 */
static const int levels[ALF_HARQ_LEVELS] = {0, 2, 4, 8, 16, 24, 40, 56};

static int sat(int x, int limit) { return x > limit ? limit : (x < -limit ? -limit : x); }

/* Header layout */
void alf_harq_hdr_pack(const alf_harq_hdr_t *h, uint8_t *image) {
  memset(image, 0, ALF_HARQ_HDR_BYTES);
  image[0x00] = (uint8_t)(h->valid & 1);
  image[0x04] = (uint8_t)(h->k & 0xFF);
  image[0x05] = (uint8_t)((h->k >> 8) & 0xFF);
  image[0x06] = (uint8_t)(h->pset & 0xF);
  image[0x08] = (uint8_t)(h->count & 0xFF);
  image[0x0A] = (uint8_t)((h->format & 0x3) | ((h->code & 0x3) << 2));
}

void alf_harq_hdr_unpack(const uint8_t *image, alf_harq_hdr_t *h) {
  h->valid = image[0x00] & 1;
  h->k = image[0x04] | (image[0x05] << 8);
  h->pset = image[0x06] & 0xF;
  h->count = image[0x08];
  h->format = image[0x0A] & 0x3;
  h->code = (image[0x0A] >> 2) & 0x3;
}

/* FORMAT 2 and 3 are not defined and fail like a mismatch */
int alf_harq_check_code(const uint8_t *src_image, int k, int pset, int code) {
  alf_harq_hdr_t h;

  alf_harq_hdr_unpack(src_image, &h);
  if (!h.valid || h.k != k || h.pset != pset || h.code != code) return ALF_ST_HARQ_MISMATCH;
  if (h.format != ALF_HARQ_FMT_SUM8 && h.format != ALF_HARQ_FMT_CODE4)
    return ALF_ST_HARQ_MISMATCH;
  return ALF_ST_OK;
}

int alf_harq_check(const uint8_t *src_image, int k, int pset) {
  return alf_harq_check_code(src_image, k, pset, ALF_CODE_BINARY);
}

/* Dither hash of value index v and destination COUNT */
static int reverse4(int x) {
  return ((x & 1) << 3) | ((x & 2) << 1) | ((x & 4) >> 1) | ((x & 8) >> 3);
}

int alf_harq_dither(int v, int count) {
  int count_term = reverse4(((count & 0xF) + ((count >> 4) & 0xF)) & 0xF);

  return (reverse4(v & 0xF) ^ (v >> 4) ^ (v >> 8) ^ (v >> 12) ^ count_term) & 0xF;
}

/* Round a sum to a code, up when its sixteenths in the gap exceed the dither */
int alf_harq_quant(int sum, int v, int count) {
  int a = sum < 0 ? -sum : sum;
  int m = ALF_HARQ_LEVELS - 1;

  if (a < levels[ALF_HARQ_LEVELS - 1]) {
    int gap, f;

    m = 0;
    while (levels[m + 1] <= a) m++;
    gap = levels[m + 1] - levels[m];
    f = 16 * (a - levels[m]) / gap;
    if (f > alf_harq_dither(v, count)) m++;
  }

  if (m == 0) return 0;
  return sum < 0 ? (m | CODE_SIGN) : m;
}

int alf_harq_level(int code) {
  int level = levels[code & CODE_INDEX];
  return (code & CODE_SIGN) ? -level : level;
}

/* Header and data bytes of a buffer */
int alf_harq_bytes(int k, int format) {
  return ALF_HARQ_HDR_BYTES + (format == ALF_HARQ_FMT_CODE4 ? 3 * k / 2 : 3 * k);
}

/* Nibble access, low nibble first */
int alf_harq_code(const uint8_t *image, int v) {
  return (image[ALF_HARQ_HDR_BYTES + v / 2] >> (4 * (v % 2))) & 0xF;
}

void alf_harq_set_code(uint8_t *image, int v, int code) {
  uint8_t *byte = &image[ALF_HARQ_HDR_BYTES + v / 2];
  int shift = 4 * (v % 2);

  *byte = (uint8_t)((*byte & ~(0xF << shift)) | ((code & 0xF) << shift));
}

int alf_harq_stored(const uint8_t *image, int format, int v) {
  if (format == ALF_HARQ_FMT_CODE4) return alf_harq_level(alf_harq_code(image, v));
  return (int8_t)image[ALF_HARQ_HDR_BYTES + v];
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
int alf_harq_job_code(int k, int pset, int code, int combine, int store, int dst_format,
                      const uint8_t *src_image, int8_t *ys, int8_t *yp1, int8_t *yp2,
                      int *clip_count, uint8_t *dst_image) {
  static int8_t stored[3 * ALF_K_MAX];
  static int8_t sums[3 * ALF_K_MAX];
  alf_harq_hdr_t h = {0, 0, 0, 0, 0, 0};

  if (k <= 0 || k > ALF_K_MAX) return ALF_ST_K_INVALID;
  if (dst_format != ALF_HARQ_FMT_SUM8 && dst_format != ALF_HARQ_FMT_CODE4)
    return ALF_ST_DESC_INVALID;

  /* Check the source and read it in its own format */
  if (combine) {
    if (alf_harq_check_code(src_image, k, pset, code) != ALF_ST_OK) return ALF_ST_HARQ_MISMATCH;
    alf_harq_hdr_unpack(src_image, &h);
    for (int v = 0; v < 3 * k; v++) stored[v] = (int8_t)alf_harq_stored(src_image, h.format, v);
  }

  /* The clip count stays rate recovery's: sums outside the channel range are not counted */
  (void)clip_count;
  alf_harq_combine(k, combine, stored, ys, yp1, yp2, sums, ys, yp1, yp2);

  /* Commit the exact sums or their codes */
  if (store && dst_image != NULL) {
    alf_harq_hdr_t d = {1, k, pset, alf_harq_count(combine, h.count), dst_format, code};
    alf_harq_hdr_pack(&d, dst_image);
    if (dst_format == ALF_HARQ_FMT_SUM8) {
      memcpy(dst_image + ALF_HARQ_HDR_BYTES, sums, (size_t)(3 * k));
    } else {
      for (int v = 0; v < 3 * k; v++)
        alf_harq_set_code(dst_image, v, alf_harq_quant(sums[v], v, d.count));
    }
  }
  return ALF_ST_OK;
}

int alf_harq_job(int k, int pset, int combine, int store, int dst_format,
                 const uint8_t *src_image, int8_t *ys, int8_t *yp1, int8_t *yp2, int *clip_count,
                 uint8_t *dst_image) {
  return alf_harq_job_code(k, pset, ALF_CODE_BINARY, combine, store, dst_format, src_image, ys,
                           yp1, yp2, clip_count, dst_image);
}
