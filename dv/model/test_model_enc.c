/* Encoder and HARQ model self test */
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

/* Register value of a mask string, leftmost character in bit 0 */
static uint16_t mask_of(const char *text) {
  uint16_t m = 0;

  for (int j = 0; text[j] != '\0'; j++)
    if (text[j] == '1') m |= (uint16_t)(1u << j);
  return m;
}

static alf_code_t make_code(int k, uint16_t data_mask, uint16_t parity_mask, int period) {
  alf_code_t c;

  memset(&c, 0, sizeof(c));
  c.k = k;
  c.lanes = 32;
  c.p = 9;
  c.s[0] = 3;
  c.s[1] = 13;
  c.s[2] = 27;
  c.s[3] = 5;
  c.data_mask = data_mask;
  c.parity_mask = parity_mask;
  c.period = period;
  c.ext_scale = 6;
  c.crc_poly = 0x1021;
  c.crc_len = 16;
  c.max_iter = 8;
  c.et_en = 1;
  c.llr_scale = ALF_LLR_SCALE_AWGN;
  c.rep = 1;
  return c;
}

static void random_bits(uint64_t *rng, uint8_t *u, int k) {
  for (int i = 0; i < k; i++) u[i] = (uint8_t)(alf_rand64(rng) >> 63);
}

/* Expected stream from the existing encoder and the masks, bit by bit */
static int expect_stream(const alf_code_t *c, const uint8_t *u, uint8_t *out) {
  static uint8_t s[ALF_K_MAX], p1[ALF_K_MAX], p2[ALF_K_MAX];
  int n = 0;

  alf_encode(c, u, s, p1, p2);
  for (int i = 0; i < c->k; i++) {
    int j = i % c->period;
    if (c->data_mask & (1u << j)) out[n++] = s[i];
    if (c->parity_mask & (1u << j)) {
      out[n++] = p1[i];
      out[n++] = p2[i];
    }
  }
  return n;
}

static void test_interleaver(void) {
  alf_code_t c = make_code(128, 1, 1, 1);
  uint8_t seen[ALF_K_MAX];
  int ok_bij = 1, ok_inv = 1;

  printf("interleaver and its inverse, P = 9, S = [3, 13, 27, 5], K = 128\n");
  memset(seen, 0, sizeof(seen));
  for (int i = 0; i < c.k; i++) {
    int v = alf_pi(&c, i);
    if (v < 0 || v >= c.k || seen[v]) ok_bij = 0;
    else seen[v] = 1;
    ok_inv &= alf_pi_inv(&c, v) == i;
  }
  for (int j = 0; j < c.k; j++) ok_inv &= alf_pi(&c, alf_pi_inv(&c, j)) == j;
  check("pi is a bijection", ok_bij);
  check("pi_inv inverts pi both ways", ok_inv);
  check("pi_inv(3) = 0 and pi_inv(124) = 127",
        alf_pi_inv(&c, 3) == 0 && alf_pi_inv(&c, 124) == 127);

  /* Every allowed length up to the largest, P = 9 being coprime with each */
  ok_inv = 1;
  for (int k = 128; k <= ALF_K_MAX; k += 128) {
    if (k % 7 == 0 || k % 3 == 0) continue;
    c.k = k;
    for (int i = 0; i < k; i++) ok_inv &= alf_pi_inv(&c, alf_pi(&c, i)) == i;
  }
  check("pi_inv inverts pi for every K coprime with 9 up to 8192", ok_inv);
  c.k = 128;
  c.s[1] = 3;
  check("colliding classes have no inverse", alf_pi_inv(&c, 0) < 0);
}

static void test_circulation(void) {
  static uint8_t u[ALF_K_MAX];
  uint64_t rng = 21;
  int residues = 0;
  char name[96];

  printf("circulation state\n");
  for (int k = 128; k <= 7 * 128; k += 128) {
    int ok = 1;
    if (k % 7 == 0) {
      random_bits(&rng, u, k);
      check("K = 896 has no circulation state", alf_enc_circulation(k, u) < 0);
      continue;
    }
    residues |= 1 << (k % 7);
    for (int trial = 0; trial < 20; trial++) {
      int start;
      random_bits(&rng, u, k);
      if (trial == 0) memset(u, 0, (size_t)k);
      start = alf_enc_circulation(k, u);
      ok &= start >= 0 && alf_enc_run(k, u, start, NULL) == start;
      ok &= trial != 0 || start == 0;
      ok &= start == alf_circulation_state(k, alf_enc_run(k, u, 0, NULL));
    }
    snprintf(name, sizeof(name), "K = %d (K mod 7 = %d) ends where it started", k, k % 7);
    check(name, ok);
  }
  check("every residue 1 to 6 covered", residues == 0x7E);

  random_bits(&rng, u, ALF_K_MAX);
  check("K = 8192 ends where it started",
        alf_enc_run(8192, u, alf_enc_circulation(8192, u), NULL) == alf_enc_circulation(8192, u));
}

static void test_masks(void) {
  static const struct {
    const char *data;
    const char *parity;
    uint16_t data_reg;
    uint16_t parity_reg;
    int period;
    int k;
    int nbits;
  } rates[] = {{"1", "1", 0x0001, 0x0001, 1, 128, 384},
               {"01111110", "11000001", 0x007E, 0x0083, 8, 256, 384},
               {"0111111101111111", "1010000000000000", 0xFEFE, 0x0005, 16, 1280, 1440},
               {"1101", "1001", 0x000B, 0x0009, 4, 512, 896}};
  static uint8_t u[ALF_K_MAX], coded[3 * ALF_K_MAX], expect[3 * ALF_K_MAX];
  uint64_t rng = 33;
  char name[96];

  printf("puncturing and beat packing\n");
  for (unsigned r = 0; r < sizeof(rates) / sizeof(rates[0]); r++) {
    alf_code_t c = make_code(rates[r].k, mask_of(rates[r].data), mask_of(rates[r].parity),
                             rates[r].period);
    int nbits, n, status, beats, ok = 1;
    uint32_t data[4];

    snprintf(name, sizeof(name), "masks %s / %s are 0x%04X / 0x%04X", rates[r].data,
             rates[r].parity, rates[r].data_reg, rates[r].parity_reg);
    check(name, c.data_mask == rates[r].data_reg && c.parity_mask == rates[r].parity_reg);

    random_bits(&rng, u, c.k);
    status = alf_enc_block(&c, u, coded, &nbits);
    n = expect_stream(&c, u, expect);
    snprintf(name, sizeof(name), "K = %d period %d carries %d bits", c.k, c.period,
             rates[r].nbits);
    check(name, status == ALF_ST_OK && nbits == rates[r].nbits && n == nbits &&
                    nbits == alf_tx_len(&c));
    snprintf(name, sizeof(name), "K = %d period %d stream matches", c.k, c.period);
    check(name, memcmp(coded, expect, (size_t)n) == 0);

    /* Beats: 128 bits each, the last one partial */
    beats = alf_enc_beats(nbits);
    for (int b = 0; b < beats; b++) {
      int valid = alf_enc_beat(coded, nbits, b, data);
      int want = b < beats - 1 ? 128 : nbits - 128 * (beats - 1);
      ok &= valid == want;
      ok &= alf_enc_tuser_count(valid) == (want == 128 ? 0 : want);
      for (int j = 0; j < 128; j++) {
        int bit = (data[j / 32] >> (j % 32)) & 1;
        ok &= bit == (j < valid ? coded[128 * b + j] : 0);
      }
    }
    snprintf(name, sizeof(name), "K = %d period %d packs into %d beats", c.k, c.period, beats);
    check(name, ok && beats == (nbits + 127) / 128);

    /* The empty phase carries nothing: phase 2 of 1101 and phase 8 of the R = 8/9 masks */
    if (r >= 2) {
      int empty = r == 2 ? 8 : 2;
      int pos = 0, found = 1;
      for (int i = 0; i < c.k; i++) {
        int j = i % c.period;
        int here = ((c.data_mask >> j) & 1) + 2 * ((c.parity_mask >> j) & 1);
        if (j == empty) found &= here == 0;
        if ((c.data_mask >> j) & 1) found &= coded[pos] == u[i];
        pos += here;
      }
      snprintf(name, sizeof(name), "phase %d of period %d is empty", empty, c.period);
      check(name, found && pos == nbits);
    }
  }

  /* R = 2/3 and 8/9 at K = 8192 fill whole beats exactly */
  {
    alf_code_t c = make_code(8192, 0xFEFE, 0x0005, 16);
    int nbits;
    random_bits(&rng, u, c.k);
    alf_enc_block(&c, u, coded, &nbits);
    check("K = 8192, R = 8/9 gives 72 full beats", nbits == 9216 && alf_enc_beats(nbits) == 72);
  }

  /* Input beats */
  {
    uint64_t w;
    random_bits(&rng, u, 256);
    w = alf_enc_in_word(u, 256, 3);
    int ok = 1;
    for (int b = 0; b < 64; b++) ok &= (int)((w >> b) & 1) == u[192 + b];
    check("bit-stream beat 3 carries u(192) in bit 0", ok);
  }
}

/* Port beats from FIFO beats: port beat r of a FIFO beat carries FIFO bits floor((128r + k)/REP) */
static int repeater_beats(const uint8_t *fifo_bits, int nbits, int rep, uint32_t (*port)[4],
                          int *last_count) {
  int fifo_beats = (nbits + 127) / 128, count = 0;

  for (int f = 0; f < fifo_beats; f++) {
    int c = f < fifo_beats - 1 ? 128 : nbits - 128 * f;
    int out_bits = rep * c, out_beats = (out_bits + 127) / 128;
    for (int r = 0; r < out_beats; r++) {
      memset(port[count], 0, sizeof(port[count]));
      for (int k = 0; k < 128 && 128 * r + k < out_bits; k++) {
        int bit = fifo_bits[128 * f + (128 * r + k) / rep];
        port[count][k / 32] |= (uint32_t)bit << (k % 32);
      }
      *last_count = (out_bits - 128 * r) >= 128 ? 0 : out_bits - 128 * r;
      count++;
    }
  }
  return count;
}

static void test_repeater(void) {
  static const struct {
    const char *data;
    const char *parity;
    int period;
    int k;
    int nbits;
  } rates[] = {{"01111110", "11000001", 8, 128, 192},
               {"111", "100", 3, 128, 214},
               {"11111", "10000", 5, 128, 180},
               {"0111111101111111", "1010000000000000", 16, 128, 144},
               {"1", "1", 1, 8192, 24576}};
  static uint8_t u[ALF_K_MAX], base[ALF_TX_MAX], coded[ALF_TX_MAX];
  static uint32_t port[ALF_TX_MAX / 128 + 4][4];
  uint64_t rng = 47;
  char name[128];

  printf("repeated coded stream\n");
  for (unsigned r = 0; r < sizeof(rates) / sizeof(rates[0]); r++) {
    alf_code_t c = make_code(rates[r].k, mask_of(rates[r].data), mask_of(rates[r].parity),
                             rates[r].period);
    int base_bits;

    random_bits(&rng, u, c.k);
    c.rep = 1;
    alf_enc_block(&c, u, base, &base_bits);
    for (int rep = 1; rep <= ALF_REP_MAX; rep++) {
      int nbits, status, beats, port_beats, last_count = -1, ok = 1;
      uint32_t data[4];

      c.rep = rep;
      status = alf_enc_block(&c, u, coded, &nbits);
      for (int j = 0; j < nbits; j++) ok &= coded[j] == base[j / rep];

      /* Packed stream against the repeater rule, beat by beat */
      beats = alf_enc_beats(nbits);
      port_beats = repeater_beats(base, base_bits, rep, port, &last_count);
      ok &= beats == port_beats;
      for (int b = 0; b < beats && ok; b++) {
        int valid = alf_enc_beat(coded, nbits, b, data);
        ok &= memcmp(data, port[b], sizeof(data)) == 0;
        if (b == beats - 1) ok &= alf_enc_tuser_count(valid) == last_count;
        else ok &= valid == 128;
      }
      ok &= last_count == (rep * rates[r].nbits) % 128;

      snprintf(name, sizeof(name),
               "K = %d, masks %s / %s, REP = %d: %d bits in %d beats, last count %d", c.k,
               rates[r].data, rates[r].parity, rep, rep * rates[r].nbits, beats, last_count);
      check(name, ok && status == ALF_ST_OK && base_bits == rates[r].nbits &&
                      nbits == rep * rates[r].nbits && nbits == alf_tx_len(&c));
    }
  }
}

static void test_collision(void) {
  alf_code_t c = make_code(256, 1, 1, 1);
  static uint8_t u[ALF_K_MAX], coded[3 * ALF_K_MAX];
  int nbits = -1;

  printf("encoder status\n");
  c.s[1] = 0;
  c.s[0] = 0;
  c.s[2] = 0;
  c.s[3] = 3;
  check("S = [0, 0, 0, 3] gives ILV_COLLISION and no bits",
        alf_enc_block(&c, u, coded, &nbits) == ALF_ST_ILV_COLLISION && nbits == 0);
  c = make_code(896, 1, 1, 1);
  check("K = 896 is refused", alf_enc_block(&c, u, coded, &nbits) == ALF_ST_K_INVALID);
}

/* Encode, channel, rate recovery and the model decoder */
static int closed_loop(alf_code_t *c, double es_n0_db, uint64_t seed, int *iterations) {
  static uint8_t u[ALF_K_MAX], coded[ALF_TX_MAX], hd[ALF_K_MAX];
  static int8_t llr[ALF_TX_MAX], chan[3 * ALF_K_MAX];
  static int8_t ys[ALF_K_MAX], yp1[ALF_K_MAX], yp2[ALF_K_MAX];
  uint64_t rng = seed;
  alf_dec_result_t res;
  int nbits, errors = 0;

  random_bits(&rng, u, c->k);
  alf_crc_attach(u, c->k, c->crc_poly, c->crc_len);
  if (alf_enc_block(c, u, coded, &nbits) != ALF_ST_OK) return -1;
  alf_enc_channel(coded, nbits, es_n0_db, seed + 1, llr);
  alf_rate_recover(c, llr, chan, NULL, NULL);
  alf_depuncture(c, chan, ys, yp1, yp2);
  alf_decode(c, ys, yp1, yp2, hd, &res);
  for (int i = 0; i < c->k; i++) errors += hd[i] != u[i];
  *iterations = res.iterations;
  return res.status == ALF_ST_OK ? errors : -1;
}

static void test_closed_loop(void) {
  static const struct {
    int k;
    int lanes;
    uint16_t data_mask;
    uint16_t parity_mask;
    int period;
    int llr_scale;
    double es_n0_db;
    int rep;
  } cases[] = {{128, 4, 1, 1, 1, 4, 4.0, 1},        {1024, 32, 0x7E, 0x83, 8, 4, 6.0, 1},
               {1280, 4, 0xFEFE, 5, 16, 8, 10.0, 1}, {8192, 32, 0xFEFE, 5, 16, 8, 10.0, 1},
               {512, 4, 0x000B, 0x0009, 4, 4, 8.0, 1}, {2048, 32, 1, 1, 1, 3, -2.0, 2},
               {1024, 32, 1, 1, 1, 2, -5.0, 4},      {1280, 4, 0xFEFE, 5, 16, 4, 4.0, 3}};
  char name[96];

  printf("closed loop through the model channel and decoder\n");
  for (unsigned n = 0; n < sizeof(cases) / sizeof(cases[0]); n++) {
    alf_code_t c = make_code(cases[n].k, cases[n].data_mask, cases[n].parity_mask,
                             cases[n].period);
    int iterations = 0, errors;

    c.lanes = cases[n].lanes;
    c.llr_scale = cases[n].llr_scale;
    c.rep = cases[n].rep;
    errors = closed_loop(&c, cases[n].es_n0_db, 500 + n, &iterations);
    snprintf(name, sizeof(name), "K = %d period %d REP %d at %.0f dB decodes to the same bits",
             c.k, c.period, c.rep, cases[n].es_n0_db);
    check(name, errors == 0 && iterations > 0);
  }
}

/* HARQ helpers */
static void make_src(uint8_t *image, int valid, int k, int pset, int count, int value) {
  alf_harq_hdr_t h = {valid, k, pset, count, 0, 0};

  alf_harq_hdr_pack(&h, image);
  memset(image + ALF_HARQ_HDR_BYTES, (uint8_t)(int8_t)value, (size_t)(3 * k));
}

static void test_harq_header(void) {
  static uint8_t image[ALF_HARQ_HDR_BYTES + 3 * ALF_K_MAX];
  alf_harq_hdr_t h;

  printf("HARQ header\n");
  make_src(image, 1, 0x1480, 0xB, 200, 0);
  check("header bytes", image[0] == 1 && image[4] == 0x80 && image[5] == 0x14 &&
                            image[6] == 0x0B && image[8] == 200 && image[1] == 0 &&
                            image[63] == 0);
  check("good header passes", alf_harq_check(image, 0x1480, 11) == ALF_ST_OK);
  check("K mismatch", alf_harq_check(image, 0x1400, 11) == ALF_ST_HARQ_MISMATCH);
  check("PSET mismatch", alf_harq_check(image, 0x1480, 10) == ALF_ST_HARQ_MISMATCH);
  image[0] = 0xFE;
  check("VALID clear", alf_harq_check(image, 0x1480, 11) == ALF_ST_HARQ_MISMATCH);

  /* Other header bits are ignored on read, bits 3:2 of byte 0x0A are CODE */
  memset(image, 0xFF, ALF_HARQ_HDR_BYTES);
  image[4] = 0x80;
  image[5] = 0x14;
  image[6] = 0xFB;
  image[0x0A] = 0xF0;
  alf_harq_hdr_unpack(image, &h);
  check("reserved bits ignored", alf_harq_check(image, 0x1480, 11) == ALF_ST_OK &&
                                     h.count == 255 && h.format == 0 && h.code == 0);
  image[0x0A] = 0xF1;
  check("FORMAT 1 passes", alf_harq_check(image, 0x1480, 11) == ALF_ST_OK);
  image[0x0A] = 0xF2;
  check("FORMAT 2 is a mismatch", alf_harq_check(image, 0x1480, 11) == ALF_ST_HARQ_MISMATCH);
  image[0x0A] = 0x03;
  check("FORMAT 3 is a mismatch", alf_harq_check(image, 0x1480, 11) == ALF_ST_HARQ_MISMATCH);

  /* CODE must equal the job's, and 0 reads as binary */
  image[0x0A] = 0xF5;
  alf_harq_hdr_unpack(image, &h);
  check("CODE 1 with FORMAT 1 unpacks", h.code == 1 && h.format == 1);
  check("CODE 1 passes a duo-binary job",
        alf_harq_check_code(image, 0x1480, 11, ALF_CODE_DUO) == ALF_ST_OK);
  check("CODE 1 fails a binary job",
        alf_harq_check_code(image, 0x1480, 11, ALF_CODE_BINARY) == ALF_ST_HARQ_MISMATCH &&
            alf_harq_check(image, 0x1480, 11) == ALF_ST_HARQ_MISMATCH);
  image[0x0A] = 0xF1;
  check("CODE 0 fails a duo-binary job",
        alf_harq_check_code(image, 0x1480, 11, ALF_CODE_DUO) == ALF_ST_HARQ_MISMATCH);
  for (int code = 2; code <= 3; code++) {
    char name[64];
    image[0x0A] = (uint8_t)(0xF0 | (code << 2));
    snprintf(name, sizeof(name), "CODE %d fails either job", code);
    check(name, alf_harq_check_code(image, 0x1480, 11, ALF_CODE_BINARY) == ALF_ST_HARQ_MISMATCH &&
                    alf_harq_check_code(image, 0x1480, 11, ALF_CODE_DUO) == ALF_ST_HARQ_MISMATCH);
  }
  {
    alf_harq_hdr_t duo = {1, 0x1480, 11, 3, 1, ALF_CODE_DUO};
    alf_harq_hdr_pack(&duo, image);
    check("CODE packs into bits 3:2 of byte 0x0A", image[0x0A] == 0x05 && image[0x0B] == 0);
  }
  check("count saturates at 255", alf_harq_count(1, 255) == 255 && alf_harq_count(1, 7) == 8 &&
                                      alf_harq_count(0, 9) == 1);
}

static void test_harq_saturation(void) {
  static uint8_t src[ALF_HARQ_HDR_BYTES + 3 * ALF_K_MAX], dst[ALF_HARQ_HDR_BYTES + 3 * ALF_K_MAX];
  static int8_t ys[ALF_K_MAX], yp1[ALF_K_MAX], yp2[ALF_K_MAX];
  const int k = 256;
  char name[96];

  printf("HARQ saturation over same-sign transmissions\n");
  for (int sign = -1; sign <= 1; sign += 2) {
    make_src(src, 0, 0, 0, 0, 0);
    for (int t = 1; t <= 5; t++) {
      int clips = 3, status, ok = 1;
      int expect = t * 31 > 127 ? 127 : t * 31;
      for (int i = 0; i < k; i++) {
        ys[i] = (int8_t)(31 * sign);
        yp1[i] = (int8_t)(31 * sign);
        yp2[i] = (int8_t)(31 * sign);
      }
      status = alf_harq_job(k, 2, t > 1, 1, 0, src, ys, yp1, yp2, &clips, dst);
      for (int j = 0; j < 3 * k; j++) ok &= (int8_t)dst[ALF_HARQ_HDR_BYTES + j] == sign * expect;
      for (int i = 0; i < k; i++) ok &= ys[i] == 31 * sign && yp2[i] == 31 * sign;
      ok &= dst[0] == 1 && dst[8] == t;
      snprintf(name, sizeof(name), "sign %+d transmission %d: sums %d, count %d, clips 3", sign,
               t, sign * expect, t);
      check(name, status == ALF_ST_OK && ok && clips == 3);
      memcpy(src, dst, sizeof(src));
    }
  }

  /* Stored -128 is limited like any other sum, and the clip count is left alone */
  {
    int clips = 65000, ok = 1;
    make_src(src, 1, k, 2, 1, -128);
    memset(ys, 0, sizeof(ys));
    memset(yp1, 0, sizeof(yp1));
    memset(yp2, 0, sizeof(yp2));
    alf_harq_job(k, 2, 1, 1, 0, src, ys, yp1, yp2, &clips, dst);
    for (int j = 0; j < 3 * k; j++) ok &= (int8_t)dst[ALF_HARQ_HDR_BYTES + j] == -127;
    check("stored -128 plus 0 gives -127, clip count unchanged", ok && clips == 65000 &&
                                                                      ys[5] == -31);
  }
}

/* Info bits with CRC and the rate-recovered values of one transmission */
static void transmission(const alf_code_t *c, const uint8_t *u, double es_n0_db, uint64_t seed,
                         int8_t *ys, int8_t *yp1, int8_t *yp2, int *clips) {
  static uint8_t coded[3 * ALF_K_MAX];
  static int8_t llr[3 * ALF_K_MAX], chan[3 * ALF_K_MAX];
  int nbits;

  alf_enc_block(c, u, coded, &nbits);
  alf_enc_channel(coded, nbits, es_n0_db, seed, llr);
  alf_rate_recover(c, llr, chan, clips, NULL);
  alf_depuncture(c, chan, ys, yp1, yp2);
}

static void test_harq_combining(void) {
  static uint8_t src[ALF_HARQ_HDR_BYTES + 3 * ALF_K_MAX], dst[ALF_HARQ_HDR_BYTES + 3 * ALF_K_MAX];
  static int8_t ys[ALF_K_MAX], yp1[ALF_K_MAX], yp2[ALF_K_MAX];
  static int8_t rs[ALF_K_MAX], rp1[ALF_K_MAX], rp2[ALF_K_MAX];
  static int8_t acc[3 * ALF_K_MAX];
  static uint8_t u[ALF_K_MAX], hd[ALF_K_MAX];
  static const struct {
    uint16_t data_mask;
    uint16_t parity_mask;
    int period;
    int llr_scale;
  } ir[] = {{0xFEFE, 5, 16, 4}, {0x7E, 0x83, 8, 4}, {1, 1, 1, 4}};
  const int k = 1024;
  uint64_t rng = 77;
  alf_dec_result_t res;
  char name[120];

  printf("HARQ chase combining and incremental redundancy\n");
  random_bits(&rng, u, k);

  /* Chase: the same R = 8/9 block three times at an Es/N0 where one copy is not enough */
  for (int mode = 0; mode < 2; mode++) {
    int decoded_at = 0;
    memset(acc, 0, sizeof(acc));
    for (int t = 0; t < 3; t++) {
      int m = mode == 0 ? 0 : t;
      alf_code_t c = make_code(k, ir[m].data_mask, ir[m].parity_mask, ir[m].period);
      int rr_clips = 0, clips, status, ok = 1, errors = 0;

      c.llr_scale = ir[m].llr_scale;
      alf_crc_attach(u, k, c.crc_poly, c.crc_len);
      transmission(&c, u, mode == 0 ? 3.0 : 0.0, 900 + 10 * mode + t, rs, rp1, rp2, &rr_clips);
      memcpy(ys, rs, (size_t)k);
      memcpy(yp1, rp1, (size_t)k);
      memcpy(yp2, rp2, (size_t)k);
      clips = rr_clips;
      status = alf_harq_job(k, 5, t > 0, 1, 0, src, ys, yp1, yp2, &clips, dst);

      /* Expected sums and engine values, worked position by position */
      for (int i = 0; i < k; i++) {
        const int8_t fresh[3] = {rs[i], rp1[i], rp2[i]};
        const int8_t engine[3] = {ys[i], yp1[i], yp2[i]};
        for (int r = 0; r < 3; r++) {
          int sum = acc[3 * i + r] + fresh[r];
          sum = sum > 127 ? 127 : (sum < -127 ? -127 : sum);
          acc[3 * i + r] = (int8_t)sum;
          ok &= (int8_t)dst[ALF_HARQ_HDR_BYTES + 3 * i + r] == sum;
          ok &= engine[r] == (sum > 31 ? 31 : (sum < -31 ? -31 : sum));
        }
      }
      ok &= dst[0] == 1 && dst[4] == (k & 0xFF) && dst[5] == (k >> 8) && dst[6] == 5 &&
            dst[8] == t + 1;
      ok &= clips == rr_clips;
      snprintf(name, sizeof(name), "%s transmission %d: sums, engine values, clips, header",
               mode == 0 ? "chase" : "IR", t + 1);
      check(name, status == ALF_ST_OK && ok);

      alf_decode(&c, ys, yp1, yp2, hd, &res);
      for (int i = 0; i < k; i++) errors += hd[i] != u[i];
      printf("  %s transmission %d: %d bit errors, status %d\n", mode == 0 ? "chase" : "IR",
             t + 1, errors, res.status);
      if (errors == 0 && res.status == ALF_ST_OK && decoded_at == 0) decoded_at = t + 1;
      memcpy(src, dst, sizeof(src));
    }
    snprintf(name, sizeof(name), "%s decodes after combining, not from the first copy",
             mode == 0 ? "chase" : "IR");
    check(name, decoded_at > 1);
  }

  /* IR keeps positions that no transmission carried at zero */
  {
    int ok = 1;
    alf_code_t c = make_code(k, 0xFEFE, 5, 16);
    int clips = 0;
    transmission(&c, u, 20.0, 1, ys, yp1, yp2, &clips);
    alf_harq_job(k, 5, 0, 1, 0, NULL, ys, yp1, yp2, &clips, dst);
    for (int i = 0; i < k; i++) {
      int j = i % 16;
      ok &= (dst[ALF_HARQ_HDR_BYTES + 3 * i] != 0) == ((0xFEFE >> j) & 1);
      ok &= (dst[ALF_HARQ_HDR_BYTES + 3 * i + 1] != 0) == ((5 >> j) & 1);
      ok &= dst[8] == 1;
    }
    check("store-only R = 8/9 leaves punctured sums at 0", ok);
  }

  /* A mismatch changes nothing */
  {
    int clips = 17;
    make_src(src, 1, k, 5, 3, 9);
    memset(dst, 0x55, sizeof(dst));
    memset(ys, 1, sizeof(ys));
    check("mismatch leaves values, clips and destination alone",
          alf_harq_job(k, 6, 1, 1, 0, src, ys, yp1, yp2, &clips, dst) == ALF_ST_HARQ_MISMATCH &&
              clips == 17 && ys[0] == 1 && dst[0] == 0x55);
  }
}

/* Levels of the 4-bit format as the algorithm specification lists them */
static const int spec_levels[8] = {0, 2, 4, 8, 16, 24, 40, 56};

static int spec_level(int code) {
  int level = spec_levels[code & 7];
  return (code & 8) ? -level : level;
}

static int clip6(int x) { return x > 31 ? 31 : (x < -31 ? -31 : x); }

/* Dither written out bit by bit */
static int spec_dither(int v, int count) {
  int d = 0;

  for (int b = 0; b < 4; b++) d |= ((v >> b) & 1) << (3 - b);
  for (int nibble = 1; nibble < 4; nibble++) d ^= (v >> (4 * nibble)) & 0xF;
  for (int b = 0; b < 4; b++) d ^= ((((count & 0xF) + ((count >> 4) & 0xF)) >> b) & 1) << (3 - b);
  return d;
}

/* Value index with a given dither at a COUNT, searched among the first 16 */
static int value_with_dither(int dither, int count) {
  for (int v = 0; v < 16; v++)
    if (spec_dither(v, count) == dither) return v;
  return -1;
}

static void test_harq_rounding(void) {
  int ok_dither = 1, ok_spread = 1, ok_between = 1, ok_rule = 1, ok_mean = 1, ok_exact = 1;
  int ok_code = 1, ok_step = 1;
  char name[120];

  printf("4-bit format: dither, rounding and levels\n");

  /* Dither values worked by hand */
  check("d(0, 1) = 8 and d(1, 1) = 0", alf_harq_dither(0, 1) == 8 && alf_harq_dither(1, 1) == 0);
  check("d(0x1234, 0x56) = 15", alf_harq_dither(0x1234, 0x56) == 15);
  check("d(0x5A7C, 0xFF) = 12", alf_harq_dither(0x5A7C, 0xFF) == 12);

  /* Every value index of the largest block at every COUNT */
  for (int count = 1; count <= 255; count++) {
    for (int base = 0; base < 3 * ALF_K_MAX; base += 16) {
      int seen = 0;
      for (int v = base; v < base + 16; v++) {
        int d = alf_harq_dither(v, count);
        ok_dither &= d == spec_dither(v, count);
        seen |= 1 << d;
      }
      ok_spread &= seen == 0xFFFF;
    }
  }
  check("dither matches the hash at every value of K = 8192 and every COUNT", ok_dither);
  check("16 values sharing v[15:4] take every dither once", ok_spread);

  /* Dither of a value moves at every COUNT step */
  for (int count = 1; count < 255; count++)
    for (int v = 0; v < 64; v++) ok_step &= alf_harq_dither(v, count) != alf_harq_dither(v, count + 1);
  check("the dither of a value changes at every COUNT step up to 255", ok_step);

  /* Every sum at every dither */
  for (int sum = -127; sum <= 127; sum++) {
    int a = sum < 0 ? -sum : sum;
    int sign = sum < 0 ? -1 : 1;
    int lower = 0, upper = 0, total = 0;
    for (int m = 0; m < 8; m++)
      if (spec_levels[m] <= a) lower = spec_levels[m];
    upper = lower;
    for (int m = 7; m >= 0; m--)
      if (spec_levels[m] > a) upper = spec_levels[m];
    for (int d = 0; d < 16; d++) {
      int count = 1 + 17 * d;
      int v = value_with_dither(d, count);
      int code = alf_harq_quant(sum, v, count);
      int level = alf_harq_level(code);
      int want;
      ok_code &= code >= 0 && code <= 15 && code != 8;
      if (a >= 56) {
        ok_between &= level == 56 * sign;
        want = 56;
      } else {
        ok_between &= level == lower * sign || level == upper * sign;
        want = 16 * (a - lower) > d * (upper - lower) ? upper : lower;
      }
      ok_rule &= level == want * sign && spec_level(code) == level;
      total += level;
    }
    if (a < 56) ok_mean &= total == 16 * sum;
  }
  check("every sum and dither gives one of the two levels around the sum", ok_between);
  check("rounded up exactly when the sixteenths in the gap exceed the dither", ok_rule);
  check("a sum below 56 is the mean of its 16 dithered levels", ok_mean);
  check("codes are 4 bits and never 0b1000", ok_code);

  /* Levels and their negatives stay exact at every value and COUNT */
  for (int m = 0; m < 8; m++)
    for (int count = 1; count <= 255; count += 7)
      for (int v = 0; v < 64; v++) {
        ok_exact &= alf_harq_quant(spec_levels[m], v, count) == m;
        ok_exact &= alf_harq_level(alf_harq_quant(-spec_levels[m], v, count)) == -spec_levels[m];
      }
  check("levels stay exact", ok_exact);
  check("0b1000 reads 0", alf_harq_level(8) == 0);
  for (int code = 0; code < 16; code++) {
    snprintf(name, sizeof(name), "code 0x%X reads %d", code, spec_level(code));
    check(name, alf_harq_level(code) == spec_level(code));
  }
}

/* Fresh values all alike */
static void fresh_values(int k, int value, int8_t *ys, int8_t *yp1, int8_t *yp2) {
  memset(ys, value, (size_t)k);
  memset(yp1, value, (size_t)k);
  memset(yp2, value, (size_t)k);
}

static double mean_stored(const uint8_t *image, int k) {
  long total = 0;

  for (int v = 0; v < 3 * k; v++) total += alf_harq_level(alf_harq_code(image, v));
  return (double)total / (3 * k);
}

static void test_harq_weak_chase(void) {
  static uint8_t src[ALF_HARQ_IMAGE_MAX], dst[ALF_HARQ_IMAGE_MAX];
  static int8_t ys[ALF_K_MAX], yp1[ALF_K_MAX], yp2[ALF_K_MAX];
  const int k = 1024;
  double previous = 0.0;
  int ok_grow = 1, ok_track = 1;
  char name[120];

  printf("4-bit chase combining of weak and strong transmissions\n");

  /* Store +2 twenty times over, each transmission a combining job */
  for (int t = 1; t <= 20; t++) {
    double mean;
    fresh_values(k, 2, ys, yp1, yp2);
    alf_harq_job(k, 3, t > 1, 1, ALF_HARQ_FMT_CODE4, src, ys, yp1, yp2, NULL, dst);
    mean = mean_stored(dst, k);
    printf("  +2 transmission %d: mean stored %.3f, header COUNT %d\n", t, mean, dst[8]);
    ok_grow &= mean > previous + 1.0;
    ok_track &= mean > 2.0 * t - 1.0 && mean < 2.0 * t + 1.0;
    ok_track &= dst[8] == t && dst[0x0A] == ALF_HARQ_FMT_CODE4;
    previous = mean;
    memcpy(src, dst, sizeof(src));
  }
  check("transmissions of +2 keep growing on average", ok_grow);
  snprintf(name, sizeof(name), "mean after t transmissions of +2 within 1 of 2t, t = 1 to 20");
  check(name, ok_track);

  /* Three of +20, then a saturated -31 */
  {
    int ok_pos = 1, ok_engine = 1, ok_top = 1;
    for (int t = 1; t <= 4; t++) {
      int fresh = t < 4 ? 20 : -31;
      fresh_values(k, fresh, ys, yp1, yp2);
      alf_harq_job(k, 3, t > 1, 1, ALF_HARQ_FMT_CODE4, src, ys, yp1, yp2, NULL, dst);
      for (int v = 0; v < 3 * k; v++) {
        int stored_before = t > 1 ? alf_harq_level(alf_harq_code(src, v)) : 0;
        int stored = alf_harq_level(alf_harq_code(dst, v));
        int8_t engine = v % 3 == 0 ? ys[v / 3] : (v % 3 == 1 ? yp1[v / 3] : yp2[v / 3]);
        int sum = stored_before + fresh;
        ok_engine &= engine == clip6(sum);
        ok_pos &= stored > 0 && engine > 0;
        if (t == 3) ok_top &= stored == 40 || stored == 56;
      }
      memcpy(src, dst, sizeof(src));
    }
    check("three of +20 store 40 or 56", ok_top);
    check("three of +20, then a saturated -31, stay positive", ok_pos);
    check("engine values are clip6 of the exact sums", ok_engine);
  }
}

static void test_harq_formats(void) {
  static uint8_t src[ALF_HARQ_IMAGE_MAX], dst8[ALF_HARQ_IMAGE_MAX], dst4[ALF_HARQ_IMAGE_MAX];
  static uint8_t back[ALF_HARQ_IMAGE_MAX];
  static int8_t ys[ALF_K_MAX], yp1[ALF_K_MAX], yp2[ALF_K_MAX];
  static int8_t fs[ALF_K_MAX], f1[ALF_K_MAX], f2[ALF_K_MAX];
  static int8_t e8[3 * ALF_K_MAX];
  const int k = 1280;
  const int bytes4 = ALF_HARQ_HDR_BYTES + 3 * k / 2;
  uint64_t rng = 91;
  int ok, clips;

  printf("HARQ buffer formats\n");
  check("buffer sizes", alf_harq_bytes(k, 0) == 64 + 3840 && alf_harq_bytes(k, 1) == 64 + 1920 &&
                            alf_harq_bytes(128, 1) == 64 + 3 * 64);

  /* Random 8-bit source, fresh values of either sign */
  make_src(src, 1, k, 7, 4, 0);
  for (int v = 0; v < 3 * k; v++)
    src[ALF_HARQ_HDR_BYTES + v] = (uint8_t)(int8_t)((int)(alf_rand64(&rng) % 255) - 127);
  for (int i = 0; i < k; i++) {
    fs[i] = (int8_t)((int)(alf_rand64(&rng) % 63) - 31);
    f1[i] = (int8_t)((int)(alf_rand64(&rng) % 63) - 31);
    f2[i] = (int8_t)((int)(alf_rand64(&rng) % 63) - 31);
  }

  /* Same job with either destination format */
  memcpy(ys, fs, (size_t)k);
  memcpy(yp1, f1, (size_t)k);
  memcpy(yp2, f2, (size_t)k);
  alf_harq_job(k, 7, 1, 1, ALF_HARQ_FMT_SUM8, src, ys, yp1, yp2, NULL, dst8);
  for (int i = 0; i < k; i++) {
    e8[3 * i] = ys[i];
    e8[3 * i + 1] = yp1[i];
    e8[3 * i + 2] = yp2[i];
  }
  memcpy(ys, fs, (size_t)k);
  memcpy(yp1, f1, (size_t)k);
  memcpy(yp2, f2, (size_t)k);
  memset(dst4, 0x5A, sizeof(dst4));
  clips = 33;
  check("8-bit source into a 4-bit destination",
        alf_harq_job(k, 7, 1, 1, ALF_HARQ_FMT_CODE4, src, ys, yp1, yp2, &clips, dst4) ==
            ALF_ST_OK && clips == 33);
  ok = 1;
  for (int i = 0; i < k; i++)
    ok &= e8[3 * i] == ys[i] && e8[3 * i + 1] == yp1[i] && e8[3 * i + 2] == yp2[i];
  check("the decoder sees the same values whatever the destination format", ok);

  /* Header and nibbles: code of byte v/2, low nibble first */
  check("4-bit header: VALID, K, PSET, COUNT 5, FORMAT 1",
        dst4[0] == 1 && dst4[4] == (k & 0xFF) && dst4[5] == (k >> 8) && dst4[6] == 7 &&
            dst4[8] == 5 && dst4[0x0A] == 1 && dst8[0x0A] == 0 && dst8[8] == 5);
  ok = 1;
  for (int v = 0; v < 3 * k; v++) {
    int sum = (int8_t)dst8[ALF_HARQ_HDR_BYTES + v];
    int byte = dst4[ALF_HARQ_HDR_BYTES + v / 2];
    int nibble = v % 2 == 0 ? byte & 0xF : byte >> 4;
    ok &= nibble == alf_harq_quant(sum, v, 5);
  }
  check("4-bit data: each value the code of its 8-bit sum at COUNT 5", ok);
  ok = 1;
  for (int b = bytes4; b < bytes4 + 64; b++) ok &= dst4[b] == 0x5A;
  check("nothing written past 64 + 3K/2 bytes", ok);

  /* 4-bit source back into an 8-bit destination with zero fresh values */
  memset(ys, 0, sizeof(ys));
  memset(yp1, 0, sizeof(yp1));
  memset(yp2, 0, sizeof(yp2));
  alf_harq_set_code(dst4, 1, 8);
  check("4-bit source into an 8-bit destination",
        alf_harq_job(k, 7, 1, 1, ALF_HARQ_FMT_SUM8, dst4, ys, yp1, yp2, NULL, back) == ALF_ST_OK);
  ok = 1;
  for (int v = 0; v < 3 * k; v++) {
    int level = spec_level(alf_harq_code(dst4, v));
    ok &= (int8_t)back[ALF_HARQ_HDR_BYTES + v] == level;
  }
  ok &= back[ALF_HARQ_HDR_BYTES + 1] == 0 && yp1[0] == 0;
  ok &= ys[1] == clip6(spec_level(alf_harq_code(dst4, 3)));
  check("a 4-bit source reads as its levels, 0b1000 as 0", ok && back[8] == 6 && back[0x0A] == 0);

  /* A 4-bit destination of a store-only job rounds at COUNT 1 */
  fresh_values(k, -13, ys, yp1, yp2);
  alf_harq_job(k, 7, 0, 1, ALF_HARQ_FMT_CODE4, NULL, ys, yp1, yp2, NULL, dst4);
  ok = dst4[8] == 1 && ys[0] == -13;
  for (int v = 0; v < 3 * k; v++) {
    int want = 16 * (13 - 8) > spec_dither(v, 1) * 8 ? 0xC : 0xB;
    ok &= alf_harq_code(dst4, v) == want;
  }
  check("store-only -13 gives -16 or -8 by the dither at COUNT 1", ok);

  /* FORMAT 2 and 3 mismatch and change nothing */
  for (int format = 2; format <= 3; format++) {
    char name[64];
    make_src(src, 1, k, 7, 4, 9);
    src[0x0A] = (uint8_t)format;
    memset(dst4, 0x55, 64);
    ys[0] = 1;
    snprintf(name, sizeof(name), "source FORMAT %d is HARQ_MISMATCH", format);
    check(name, alf_harq_job(k, 7, 1, 1, 1, src, ys, yp1, yp2, NULL, dst4) ==
                    ALF_ST_HARQ_MISMATCH &&
                    ys[0] == 1 && dst4[0] == 0x55);
  }
  check("a destination format other than 0 or 1 is refused",
        alf_harq_job(k, 7, 0, 1, 2, NULL, ys, yp1, yp2, NULL, dst4) == ALF_ST_DESC_INVALID);
}

/* Duo-binary trellis of the algorithm specification, next state and 2*Y + W */
static const int spec_duo[8][4][2] = {
    {{0, 0}, {7, 3}, {4, 3}, {3, 0}}, {{4, 0}, {3, 3}, {0, 3}, {7, 0}},
    {{1, 2}, {6, 1}, {5, 1}, {2, 2}}, {{5, 2}, {2, 1}, {1, 1}, {6, 2}},
    {{6, 3}, {1, 0}, {2, 0}, {5, 3}}, {{2, 3}, {5, 0}, {6, 0}, {1, 3}},
    {{7, 1}, {0, 2}, {3, 2}, {4, 1}}, {{3, 1}, {4, 2}, {7, 2}, {0, 1}}};

/* Run symbols through the table from a start state, returns the end state */
static int table_run(int couples, const uint8_t *z, int start, uint8_t *parity) {
  int s = start;

  for (int j = 0; j < couples; j++) {
    if (parity != NULL) {
      parity[2 * j] = (uint8_t)(spec_duo[s][z[j]][1] >> 1);
      parity[2 * j + 1] = (uint8_t)(spec_duo[s][z[j]][1] & 1);
    }
    s = spec_duo[s][z[j]][0];
  }
  return s;
}

/* Symbols of both constituents, the second from couple pi(x) with A and B swapped for even x */
static void duo_symbols(const alf_code_t *c, const uint8_t *u, uint8_t *z1, uint8_t *z2) {
  int couples = c->k / 2;

  for (int x = 0; x < couples; x++) {
    int j = (int)(((int64_t)c->p * x + c->s[x % 4]) % couples);
    z1[x] = (uint8_t)(2 * u[2 * x] + u[2 * x + 1]);
    z2[x] = (uint8_t)(x % 2 == 0 ? 2 * u[2 * j + 1] + u[2 * j] : 2 * u[2 * j] + u[2 * j + 1]);
  }
}

static void test_duo_encoder(void) {
  static const struct {
    int k, p;
  } sizes[] = {{128, 9},    {256, 9},    {384, 11},   {512, 9},    {640, 9},    {768, 11},
               {1024, 379}, {1152, 385}, {1280, 379}, {3968, 385}, {4096, 429}, {8192, 379}};
  static const struct {
    const char *data, *parity;
  } rates[] = {{"1", "1"}, {"01111110", "11000001"}, {"0111111101111111", "1010000000000000"}};
  static uint8_t u[ALF_K_MAX], coded[ALF_TX_MAX], expect[ALF_TX_MAX];
  static uint8_t z1[ALF_K_MAX / 2], z2[ALF_K_MAX / 2], q1[ALF_K_MAX], q2[ALF_K_MAX];
  static uint8_t p1[ALF_K_MAX], p2[ALF_K_MAX], s[ALF_K_MAX], e1[ALF_K_MAX], e2[ALF_K_MAX];
  uint64_t rng = 61;
  char name[128];

  printf("duo-binary encoder\n");
  for (unsigned n = 0; n < sizeof(sizes) / sizeof(sizes[0]); n++) {
    alf_code_t c = make_code(sizes[n].k, 1, 1, 1);
    int circ[2] = {-1, -1}, couples = c.k / 2, ok = 1, z;

    c.code = ALF_CODE_DUO;
    c.p = sizes[n].p;
    random_bits(&rng, u, c.k);

    /* Both encoders of the model, and one from the trellis table */
    check("status OK", alf_enc_parity(&c, u, p1, p2, circ) == ALF_ST_OK);
    alf_encode(&c, u, s, e1, e2);
    duo_symbols(&c, u, z1, z2);
    z = table_run(couples, z1, 0, NULL);
    ok &= circ[0] == alf_duo_circulation_state(c.k, z);
    ok &= table_run(couples, z1, circ[0], q1) == circ[0];
    z = table_run(couples, z2, 0, NULL);
    ok &= circ[1] == alf_duo_circulation_state(c.k, z);
    ok &= table_run(couples, z2, circ[1], q2) == circ[1];
    ok &= memcmp(p1, q1, (size_t)c.k) == 0 && memcmp(p2, q2, (size_t)c.k) == 0;
    ok &= memcmp(e1, q1, (size_t)c.k) == 0 && memcmp(e2, q2, (size_t)c.k) == 0;
    ok &= memcmp(s, u, (size_t)c.k) == 0;
    snprintf(name, sizeof(name),
             "K = %d, (K/2) mod 7 = %d: both constituents end in their circulation states %d, %d",
             c.k, couples % 7, circ[0], circ[1]);
    check(name, ok);

    /* Coded stream from the mother layout */
    for (unsigned r = 0; r < sizeof(rates) / sizeof(rates[0]); r++) {
      int nbits = -1, len;
      c.data_mask = mask_of(rates[r].data);
      c.parity_mask = mask_of(rates[r].parity);
      c.period = (int)strlen(rates[r].data);
      len = expect_stream(&c, u, expect);
      snprintf(name, sizeof(name), "K = %d, masks %s / %s: %d coded bits", c.k, rates[r].data,
               rates[r].parity, len);
      check(name, alf_enc_block(&c, u, coded, &nbits) == ALF_ST_OK && nbits == len &&
                      nbits == alf_kept_len(&c) && memcmp(coded, expect, (size_t)len) == 0);
    }
  }

  /* REP repeats the duo-binary stream as the binary one */
  {
    alf_code_t c = make_code(1152, mask_of("01111110"), mask_of("11000001"), 8);
    int nbits, base, ok = 1;
    c.code = ALF_CODE_DUO;
    c.p = 385;
    random_bits(&rng, u, c.k);
    alf_enc_block(&c, u, expect, &base);
    c.rep = 3;
    ok &= alf_enc_block(&c, u, coded, &nbits) == ALF_ST_OK && nbits == 3 * base;
    for (int j = 0; j < nbits; j++) ok &= coded[j] == expect[j / 3];
    check("K = 1152 at REP = 3 sends every duo-binary bit three times", ok);
  }
}

/* Flip every bit that the masks puncture and compare the coded streams */
static int punctured_twin(alf_code_t *c, uint64_t seed) {
  static uint8_t u[ALF_K_MAX], v[ALF_K_MAX], a[ALF_TX_MAX], b[ALF_TX_MAX];
  uint64_t rng = seed;
  int na, nb;

  random_bits(&rng, u, c->k);
  memcpy(v, u, (size_t)c->k);
  for (int i = 0; i < c->k; i++)
    if (((c->data_mask >> (i % c->period)) & 1) == 0) v[i] ^= 1;
  alf_enc_block(c, u, a, &na);
  alf_enc_block(c, v, b, &nb);
  return na == nb && memcmp(a, b, (size_t)na) == 0;
}

static void test_duo_twins(void) {
  static const int jobs[][3] = {
      /* K, P, twin */
      {128, 9, 1}, {1024, 429, 1}, {8192, 9, 1}, {128, 11, 0}, {1024, 379, 0}, {8192, 379, 0}};
  char name[128];

  printf("duo-binary code words under the R = 8/9 masks\n");
  for (unsigned j = 0; j < sizeof(jobs) / sizeof(jobs[0]); j++) {
    alf_code_t c = make_code(jobs[j][0], mask_of("0111111101111111"),
                             mask_of("1010000000000000"), 16);
    c.code = ALF_CODE_DUO;
    c.p = jobs[j][1];
    snprintf(name, sizeof(name), "K = %d, P = %d: flipping every punctured A bit %s the stream",
             c.k, c.p, jobs[j][2] ? "keeps" : "changes");
    check(name, punctured_twin(&c, 70 + j) == jobs[j][2]);
  }

  /* Nor has the permutation of the duo-binary error-rate points */
  {
    alf_code_t c = make_code(1024, mask_of("0111111101111111"), mask_of("1010000000000000"), 16);
    static const int s_duo[4] = {34, 24, 30, 36};
    c.code = ALF_CODE_DUO;
    c.p = 481;
    memcpy(c.s, s_duo, sizeof(c.s));
    check("K = 1024, P = 481, S = [34, 24, 30, 36] changes the stream", !punctured_twin(&c, 79));
  }

  /* Binary mode has no such pair */
  {
    alf_code_t c = make_code(1024, mask_of("0111111101111111"), mask_of("1010000000000000"), 16);
    c.p = 429;
    check("binary K = 1024, P = 429 changes the stream", !punctured_twin(&c, 80));
  }
}

static void test_duo_status(void) {
  static const struct {
    const char *name;
    int k, p, s[4], code, status;
  } jobs[] = {{"duo-binary K = 4224 is K_INVALID", 4224, 385, {3, 13, 27, 5}, 1, ALF_ST_K_INVALID},
              {"duo-binary K = 896 is K_INVALID", 896, 9, {3, 13, 27, 5}, 1, ALF_ST_K_INVALID},
              {"duo-binary P = 9 at K = 1152 is PSET_INVALID", 1152, 9, {3, 13, 27, 5}, 1,
               ALF_ST_PSET_INVALID},
              {"duo-binary P = 1, S = [0, 0, 2, 2] is ILV_COLLISION", 1024, 1, {0, 0, 2, 2}, 1,
               ALF_ST_ILV_COLLISION},
              {"duo-binary S = [0, 0, 1, 3] is ILV_COLLISION", 1024, 1, {0, 0, 1, 3}, 1,
               ALF_ST_ILV_COLLISION},
              {"CODE 2 is PSET_INVALID", 1024, 9, {3, 13, 27, 5}, 2, ALF_ST_PSET_INVALID},
              {"binary K = 4224 is OK", 4224, 385, {3, 13, 27, 5}, 0, ALF_ST_OK}};
  static uint8_t u[ALF_K_MAX], coded[ALF_TX_MAX];

  printf("duo-binary encoder status\n");
  for (unsigned j = 0; j < sizeof(jobs) / sizeof(jobs[0]); j++) {
    alf_code_t c = make_code(jobs[j].k, 1, 1, 1);
    int nbits = -1, status;
    c.code = jobs[j].code;
    c.p = jobs[j].p;
    memcpy(c.s, jobs[j].s, sizeof(c.s));
    status = alf_enc_block(&c, u, coded, &nbits);
    check(jobs[j].name, status == jobs[j].status &&
                            (status == ALF_ST_OK ? nbits == 3 * c.k : nbits == 0));
  }
}

static void test_duo_closed_loop(void) {
  static const struct {
    int k, p;
    uint16_t data_mask, parity_mask;
    int period, llr_scale;
    double es_n0_db;
    int rep;
  } cases[] = {{128, 9, 1, 1, 1, 4, 4.0, 1},         {1024, 429, 0x7E, 0x83, 8, 4, 6.0, 1},
               {1152, 379, 0xFEFE, 5, 16, 8, 10.0, 1}, {3968, 379, 0xFEFE, 5, 16, 8, 10.0, 1},
               {8192, 379, 0xFEFE, 5, 16, 8, 10.0, 1}, {2048, 429, 1, 1, 1, 3, -2.0, 2},
               {1280, 379, 0xFEFE, 5, 16, 4, 4.0, 3}};
  char name[128];

  printf("duo-binary closed loop through the model channel and decoder\n");
  for (unsigned n = 0; n < sizeof(cases) / sizeof(cases[0]); n++) {
    alf_code_t c = make_code(cases[n].k, cases[n].data_mask, cases[n].parity_mask,
                             cases[n].period);
    int iterations = 0, errors;

    c.code = ALF_CODE_DUO;
    c.p = cases[n].p;
    c.llr_scale = cases[n].llr_scale;
    c.rep = cases[n].rep;
    errors = closed_loop(&c, cases[n].es_n0_db, 900 + n, &iterations);
    snprintf(name, sizeof(name), "K = %d period %d REP %d at %.0f dB decodes to the same bits",
             c.k, c.period, c.rep, cases[n].es_n0_db);
    check(name, errors == 0 && iterations > 0);
  }
}

static void test_duo_harq(void) {
  static uint8_t src[ALF_HARQ_IMAGE_MAX], dst[ALF_HARQ_IMAGE_MAX], u[ALF_K_MAX], hd[ALF_K_MAX];
  static int8_t ys[ALF_K_MAX], yp1[ALF_K_MAX], yp2[ALF_K_MAX];
  alf_code_t c = make_code(1024, mask_of("0111111101111111"), mask_of("1010000000000000"), 16);
  uint64_t rng = 33;
  alf_dec_result_t res;
  int ok, errors = 0;

  printf("duo-binary HARQ\n");
  c.code = ALF_CODE_DUO;
  c.p = 379;
  random_bits(&rng, u, c.k);
  alf_crc_attach(u, c.k, c.crc_poly, c.crc_len);

  /* Store a weak duo-binary copy, the header carries CODE 1 */
  transmission(&c, u, 3.0, 41, ys, yp1, yp2, NULL);
  alf_decode(&c, ys, yp1, yp2, hd, &res);
  check("one R = 8/9 copy at Es/N0 = 3 dB fails the CRC", res.status == ALF_ST_CRC_FAIL);
  check("store-only duo-binary job",
        alf_harq_job_code(c.k, 6, ALF_CODE_DUO, 0, 1, ALF_HARQ_FMT_SUM8, NULL, ys, yp1, yp2, NULL,
                          src) == ALF_ST_OK &&
            src[0x0A] == 0x04 && src[8] == 1);
  alf_harq_job_code(c.k, 6, ALF_CODE_DUO, 0, 1, ALF_HARQ_FMT_CODE4, NULL, ys, yp1, yp2, NULL,
                    dst);
  check("4-bit destination header holds CODE 1 and FORMAT 1", dst[0x0A] == 0x05);

  /* A binary job never adds duo-binary sums */
  transmission(&c, u, 3.0, 42, ys, yp1, yp2, NULL);
  memset(dst, 0x5A, sizeof(dst));
  ok = alf_harq_job(c.k, 6, 1, 1, ALF_HARQ_FMT_SUM8, src, ys, yp1, yp2, NULL, dst) ==
       ALF_ST_HARQ_MISMATCH;
  ok &= alf_harq_job_code(c.k, 6, ALF_CODE_BINARY, 1, 1, 0, src, ys, yp1, yp2, NULL, dst) ==
        ALF_ST_HARQ_MISMATCH;
  check("binary job on a CODE 1 source is HARQ_MISMATCH and writes nothing", ok && dst[0] == 0x5A);

  /* The duo-binary job combines, commits CODE 1 and decodes */
  ok = alf_harq_job_code(c.k, 6, ALF_CODE_DUO, 1, 1, ALF_HARQ_FMT_SUM8, src, ys, yp1, yp2, NULL,
                         dst) == ALF_ST_OK;
  ok &= dst[0] == 1 && dst[8] == 2 && dst[0x0A] == 0x04;
  for (int v = 0; v < 3 * c.k; v++) {
    int sum = (int8_t)dst[ALF_HARQ_HDR_BYTES + v];
    int fresh = v % 3 == 0 ? ys[v / 3] : (v % 3 == 1 ? yp1[v / 3] : yp2[v / 3]);
    ok &= fresh == (sum > 31 ? 31 : (sum < -31 ? -31 : sum));
  }
  check("duo-binary job combines and commits CODE 1, COUNT 2", ok);
  alf_decode(&c, ys, yp1, yp2, hd, &res);
  for (int i = 0; i < c.k; i++) errors += hd[i] != u[i];
  check("two combined copies decode", res.status == ALF_ST_OK && errors == 0);

  /* A binary store still writes CODE 0 */
  alf_harq_job(c.k, 6, 0, 1, ALF_HARQ_FMT_SUM8, NULL, ys, yp1, yp2, NULL, dst);
  check("binary store writes CODE 0", dst[0x0A] == 0 && alf_harq_check(dst, c.k, 6) == ALF_ST_OK);
}

int main(void) {
  test_interleaver();
  test_circulation();
  test_masks();
  test_repeater();
  test_collision();
  test_closed_loop();
  test_harq_header();
  test_harq_saturation();
  test_harq_combining();
  test_harq_rounding();
  test_harq_weak_chase();
  test_harq_formats();
  test_duo_encoder();
  test_duo_twins();
  test_duo_status();
  test_duo_closed_loop();
  test_duo_harq();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
