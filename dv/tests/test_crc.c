/* CRC check against long division */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "alf_model.h"

static int passed;
static int failed;

static void check(const char *name, int ok) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("  FAIL %s\n", name);
  }
}

/*
 * Remainder of the bits, first bit highest, times x^len, divided by x^len + poly. Inverting the
 * first len bits stands for the all-ones start of the register in the algorithm specification,
 * so a zero remainder means that the CRC passes.
 */
static uint32_t divide(const uint8_t *bits, int count, uint32_t poly, int len, int invert) {
  uint32_t top = 1u << len;
  uint32_t divisor = top | (poly & (top - 1u));
  uint32_t r = 0;

  for (int i = 0; i < count + len; i++) {
    uint32_t b = (i < count) ? (bits[i] & 1u) : 0u;
    if (invert && i < len) b ^= 1u;
    r = (r << 1) | b;
    if (r & top) r ^= divisor;
  }
  return r;
}

static int passes(const uint8_t *bits, int k, uint32_t poly, int len) {
  return divide(bits, k, poly, len, 1) == 0;
}

/* CRC field of a block, its last len bits, most significant first */
static uint32_t field_of(const uint8_t *bits, int k, int len) {
  uint32_t r = 0;

  for (int j = 0; j < len; j++) r = (r << 1) | bits[k - len + j];
  return r;
}

/* Check value of CRC-16/CCITT-FALSE over "123456789" */
static void check_reference_value(void) {
  const char *text = "123456789";
  uint8_t bits[72];
  int n = 0;

  for (int b = 0; b < 9; b++)
    for (int j = 7; j >= 0; j--) bits[n++] = (uint8_t)((text[b] >> j) & 1);
  check("long division gives the CRC-16/CCITT-FALSE check value 0x29B1",
        divide(bits, 72, 0x1021, 16, 1) == 0x29B1);
}

/* Random blocks of every K class against the model */
static void check_random_blocks(void) {
  static const int sizes[] = {128, 256, 640, 1024, 1152, 2560, 4096, 4224, 6016, 8192};
  static const uint32_t polys[] = {0x1021, 0x864CFB, 0x07, 0x8005};
  static const int lens[] = {16, 24, 8, 16};
  uint8_t bits[ALF_K_MAX];
  uint8_t copy[ALF_K_MAX];
  uint64_t state = 0x5EED0C2C;
  int disagree = 0;
  int blocks = 0;

  for (size_t s = 0; s < sizeof(sizes) / sizeof(sizes[0]); s++) {
    int k = sizes[s];

    for (int c = 0; c < 8; c++) {
      uint32_t poly;
      int len;

      /* Pick the project's polynomials, then random ones with bit 0 set */
      if (c < 4) {
        poly = polys[c];
        len = lens[c];
      } else {
        len = 1 + (int)(alf_rand64(&state) % 24);
        poly = ((uint32_t)alf_rand64(&state) & ((1u << len) - 1u)) | 1u;
      }

      for (int trial = 0; trial < 16; trial++) {
        int model;
        int own;
        uint32_t value;

        blocks++;
        for (int i = 0; i < k; i++) bits[i] = (uint8_t)(alf_rand64(&state) >> 63);

        /* Compare the verdict on a random block */
        model = alf_crc_pass(bits, k, poly, len);
        own = passes(bits, k, poly, len);
        if (model != own) disagree++;

        /* Attach the model CRC and compare it with the division */
        alf_crc_attach(bits, k, poly, len);
        value = divide(bits, k - len, poly, len, 1);
        if (field_of(bits, k, len) != value || !passes(bits, k, poly, len) ||
            !alf_crc_pass(bits, k, poly, len))
          disagree++;

        /* Add a multiple of the generator, which no CRC can see */
        memcpy(copy, bits, (size_t)k);
        {
          int shift = (int)(alf_rand64(&state) % (uint64_t)(k - len));
          for (int j = 0; j <= len; j++) {
            int coefficient = (j == len) ? 1 : (int)((poly >> j) & 1u);
            if (coefficient) copy[shift + len - j] ^= 1u;
          }
        }
        if (!passes(copy, k, poly, len) || !alf_crc_pass(copy, k, poly, len)) disagree++;

        /* Flip one bit, which every generator with bit 0 set sees */
        memcpy(copy, bits, (size_t)k);
        copy[alf_rand64(&state) % (uint64_t)k] ^= 1u;
        if (passes(copy, k, poly, len) || alf_crc_pass(copy, k, poly, len)) disagree++;

        /* Flip random bits and compare the verdicts */
        for (int e = 0; e < 4; e++) copy[alf_rand64(&state) % (uint64_t)k] ^= 1u;
        if (passes(copy, k, poly, len) != alf_crc_pass(copy, k, poly, len)) disagree++;
      }
    }
  }
  printf("  %d random blocks of K = 128 to 8,192, %d disagreements with the model\n", blocks,
         disagree);
  check("model CRC agrees with long division on random blocks of every K class", disagree == 0);
}

typedef struct {
  alf_code_t code;
  int mode;
  unsigned seed;
  int es_n0_cdb;
  int status;
  int wrong_bytes;
} crc_case_t;

static int read_case(const char *path, crc_case_t *cc) {
  FILE *f = fopen(path, "r");
  char line[256];
  int fields = 0;

  if (f == NULL) {
    printf("  cannot open %s\n", path);
    return 0;
  }
  memset(cc, 0, sizeof(*cc));
  while (fgets(line, sizeof(line), f) != NULL) {
    char key[64];
    long value;

    if (line[0] == '#' || sscanf(line, "%63s %li", key, &value) != 2) continue;
    fields++;
    if (!strcmp(key, "k")) cc->code.k = (int)value;
    else if (!strcmp(key, "lanes")) cc->code.lanes = (int)value;
    else if (!strcmp(key, "p")) cc->code.p = (int)value;
    else if (!strcmp(key, "s0")) cc->code.s[0] = (int)value;
    else if (!strcmp(key, "s1")) cc->code.s[1] = (int)value;
    else if (!strcmp(key, "s2")) cc->code.s[2] = (int)value;
    else if (!strcmp(key, "s3")) cc->code.s[3] = (int)value;
    else if (!strcmp(key, "data_mask")) cc->code.data_mask = (uint16_t)value;
    else if (!strcmp(key, "parity_mask")) cc->code.parity_mask = (uint16_t)value;
    else if (!strcmp(key, "period")) cc->code.period = (int)value;
    else if (!strcmp(key, "ext_scale")) cc->code.ext_scale = (int)value;
    else if (!strcmp(key, "crc_poly")) cc->code.crc_poly = (uint32_t)value;
    else if (!strcmp(key, "crc_len")) cc->code.crc_len = (int)value;
    else if (!strcmp(key, "max_iter")) cc->code.max_iter = (int)value;
    else if (!strcmp(key, "et")) cc->code.et_en = (int)value;
    else if (!strcmp(key, "llr_scale")) cc->code.llr_scale = (int)value;
    else if (!strcmp(key, "mode")) cc->mode = (int)value;
    else if (!strcmp(key, "seed")) cc->seed = (unsigned)value;
    else if (!strcmp(key, "es_n0_cdb")) cc->es_n0_cdb = (int)value;
    else if (!strcmp(key, "status")) cc->status = (int)value;
    else if (!strcmp(key, "wrong_bytes")) cc->wrong_bytes = (int)value;
    else {
      printf("  unknown field %s in %s\n", key, path);
      fclose(f);
      return 0;
    }
  }
  fclose(f);
  if (fields != 21) printf("  %s has %d of 21 fields\n", path, fields);
  return fields == 21;
}

/* Rebuild a block of a top-level test and divide its decoded and sent bits */
static void check_case(const char *path) {
  crc_case_t cc;
  uint8_t info[ALF_K_MAX];
  uint8_t hd[ALF_K_MAX];
  uint8_t error[ALF_K_MAX];
  int8_t tx[3 * ALF_K_MAX];
  int8_t chan[3 * ALF_K_MAX];
  int8_t ys[ALF_K_MAX], yp1[ALF_K_MAX], yp2[ALF_K_MAX];
  alf_dec_result_t res;
  int clip, nonzero, k, len, wrong_bytes = 0, weight = 0;
  uint32_t poly, hd_value, info_value, error_rem;

  printf("case %s\n", path);
  if (!read_case(path, &cc)) {
    check("case file read", 0);
    return;
  }
  k = cc.code.k;
  len = cc.code.crc_len;
  poly = cc.code.crc_poly;
  alf_make_block(&cc.code, (uint64_t)cc.seed, cc.es_n0_cdb / 100.0, cc.mode, info, tx);
  alf_rate_recover(&cc.code, tx, chan, &clip, &nonzero);
  alf_depuncture(&cc.code, chan, ys, yp1, yp2);
  alf_decode(&cc.code, ys, yp1, yp2, hd, &res);

  for (int i = 0; i < k; i++) {
    error[i] = hd[i] ^ info[i];
    weight += error[i];
  }
  for (int b = 0; b < k / 8; b++) {
    int differ = 0;
    for (int j = 0; j < 8; j++) differ |= error[8 * b + j];
    wrong_bytes += differ;
  }
  hd_value = divide(hd, k - len, poly, len, 1);
  info_value = divide(info, k - len, poly, len, 1);
  error_rem = divide(error, k, poly, len, 0);

  printf("  model status %d after %d iterations, %d wrong bytes, %d wrong bits\n", res.status,
         res.iterations, wrong_bytes, weight);
  printf("  sent block: CRC of its first %d bits 0x%06X, field 0x%06X\n", k - len, info_value,
         field_of(info, k, len));
  printf("  decoded block: CRC of its first %d bits 0x%06X, field 0x%06X\n", k - len, hd_value,
         field_of(hd, k, len));
  printf("  error pattern modulo the generator: 0x%06X\n", error_rem);

  check("case reproduces the status of the test", res.status == cc.status);
  check("case reproduces the wrong bytes of the test", wrong_bytes == cc.wrong_bytes);
  check("sent block passes the divided CRC", passes(info, k, poly, len));
  check("model verdict on the decoded block equals the divided CRC",
        res.crc_pass == passes(hd, k, poly, len));
  check("error pattern is a multiple of the generator exactly when the decoded block passes",
        (error_rem == 0) == passes(hd, k, poly, len));
  if (passes(hd, k, poly, len))
    printf("  the decoded block passes the CRC, so the CRC check is right and misses this block\n");
  else
    printf("  the decoded block fails the CRC, so the CRC check passed a wrong block\n");
}

int main(int argc, char **argv) {
  printf("CRC reference value\n");
  check_reference_value();
  printf("random blocks\n");
  check_random_blocks();
  for (int a = 1; a < argc; a++) check_case(argv[a]);
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
