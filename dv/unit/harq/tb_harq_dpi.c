/* HARQ combiner model calls for the unit testbench */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "alf_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Combine a whole job: sums and engine values in value order, returns the sums outside -31..31 */
int tb_harq_model_combine(int k, int combine, const svOpenArrayHandle stored,
                          const svOpenArrayHandle fresh, const svOpenArrayHandle sums,
                          const svOpenArrayHandle engine) {
  int8_t *ys = (int8_t *)malloc((size_t)k);
  int8_t *yp1 = (int8_t *)malloc((size_t)k);
  int8_t *yp2 = (int8_t *)malloc((size_t)k);
  int8_t *eys = (int8_t *)malloc((size_t)k);
  int8_t *eyp1 = (int8_t *)malloc((size_t)k);
  int8_t *eyp2 = (int8_t *)malloc((size_t)k);
  int8_t *dst = (int8_t *)malloc((size_t)(3 * k));
  int8_t *src = (int8_t *)malloc((size_t)(3 * k));
  int outside;

  for (int i = 0; i < k; i++) {
    ys[i] = *(int8_t *)svGetArrElemPtr1(fresh, 3 * i);
    yp1[i] = *(int8_t *)svGetArrElemPtr1(fresh, 3 * i + 1);
    yp2[i] = *(int8_t *)svGetArrElemPtr1(fresh, 3 * i + 2);
  }
  for (int v = 0; v < 3 * k; v++) src[v] = *(int8_t *)svGetArrElemPtr1(stored, v);
  outside = alf_harq_combine(k, combine, src, ys, yp1, yp2, dst, eys, eyp1, eyp2);
  for (int i = 0; i < k; i++) {
    *(int8_t *)svGetArrElemPtr1(engine, 3 * i) = eys[i];
    *(int8_t *)svGetArrElemPtr1(engine, 3 * i + 1) = eyp1[i];
    *(int8_t *)svGetArrElemPtr1(engine, 3 * i + 2) = eyp2[i];
  }
  for (int v = 0; v < 3 * k; v++) *(int8_t *)svGetArrElemPtr1(sums, v) = dst[v];
  free(ys);
  free(yp1);
  free(yp2);
  free(eys);
  free(eyp1);
  free(eyp2);
  free(dst);
  free(src);
  return outside;
}

/* Header check of a 64-byte header image against a job of the given code, returns the model's
   status */
int tb_harq_model_check(const svOpenArrayHandle header, int k, int pset, int code) {
  uint8_t image[ALF_HARQ_HDR_BYTES];
  for (int b = 0; b < ALF_HARQ_HDR_BYTES; b++) image[b] = *(uint8_t *)svGetArrElemPtr1(header, b);
  return alf_harq_check_code(image, k, pset, code);
}

int tb_harq_model_count(int combine, int src_count) { return alf_harq_count(combine, src_count); }

/* Stored value of every value of a source image in its format */
void tb_harq_model_stored(const svOpenArrayHandle image, int format, int k,
                          const svOpenArrayHandle stored) {
  static uint8_t bytes[ALF_HARQ_IMAGE_MAX];
  for (int b = 0; b < alf_harq_bytes(k, format); b++)
    bytes[b] = *(uint8_t *)svGetArrElemPtr1(image, b);
  for (int v = 0; v < 3 * k; v++)
    *(int8_t *)svGetArrElemPtr1(stored, v) = (int8_t)alf_harq_stored(bytes, format, v);
}

/* Whole job on buffer images: engine values in value order and the destination image */
int tb_harq_model_job(int k, int pset, int code, int combine, int store, int dst_format,
                      const svOpenArrayHandle src_image, const svOpenArrayHandle fresh,
                      const svOpenArrayHandle engine, const svOpenArrayHandle dst_image) {
  static uint8_t src[ALF_HARQ_IMAGE_MAX];
  static uint8_t dst[ALF_HARQ_IMAGE_MAX];
  static int8_t ys[ALF_K_MAX];
  static int8_t yp1[ALF_K_MAX];
  static int8_t yp2[ALF_K_MAX];
  int clip_count = 0;
  int status;

  for (int b = 0; b < ALF_HARQ_IMAGE_MAX; b++) src[b] = *(uint8_t *)svGetArrElemPtr1(src_image, b);
  memset(dst, 0, sizeof(dst));
  for (int i = 0; i < k; i++) {
    ys[i] = *(int8_t *)svGetArrElemPtr1(fresh, 3 * i);
    yp1[i] = *(int8_t *)svGetArrElemPtr1(fresh, 3 * i + 1);
    yp2[i] = *(int8_t *)svGetArrElemPtr1(fresh, 3 * i + 2);
  }
  status = alf_harq_job_code(k, pset, code, combine, store, dst_format, src, ys, yp1, yp2,
                             &clip_count, dst);
  for (int i = 0; i < k; i++) {
    *(int8_t *)svGetArrElemPtr1(engine, 3 * i) = ys[i];
    *(int8_t *)svGetArrElemPtr1(engine, 3 * i + 1) = yp1[i];
    *(int8_t *)svGetArrElemPtr1(engine, 3 * i + 2) = yp2[i];
  }
  for (int b = 0; b < ALF_HARQ_IMAGE_MAX; b++) *(uint8_t *)svGetArrElemPtr1(dst_image, b) = dst[b];
  return status;
}

int tb_harq_model_dither(int v, int count) { return alf_harq_dither(v, count); }

int tb_harq_model_quant(int sum, int v, int count) { return alf_harq_quant(sum, v, count); }

#ifdef __cplusplus
}
#endif
