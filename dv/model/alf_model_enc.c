/* Allegheny-FEC encoder model */
#include <stdlib.h>
#include <string.h>

#include "alf_model.h"

/* Extended Euclid, returns the inverse of a mod m or -1 */
static int64_t mod_inverse(int64_t a, int64_t m) {
  int64_t r0 = m, r1 = ((a % m) + m) % m, t0 = 0, t1 = 1;

  while (r1 != 0) {
    int64_t q = r0 / r1, r = r0 - q * r1, t = t0 - q * t1;
    r0 = r1;
    r1 = r;
    t0 = t1;
    t1 = t;
  }
  if (r0 != 1) return -1;
  return ((t0 % m) + m) % m;
}

/* De-interleaver: the class l of i follows from j mod 4, then i = P^-1 (j - S(l)) mod K */
int alf_pi_inv(const alf_code_t *c, int j) {
  int64_t p_inv = mod_inverse(c->p, c->k);
  int l_found = -1;

  if (p_inv < 0 || c->k % 4 != 0) return -1;
  for (int l = 0; l < 4; l++) {
    if ((((int64_t)c->p * l + c->s[l]) & 3) == (j & 3)) {
      if (l_found >= 0) return -1;
      l_found = l;
    }
  }
  if (l_found < 0) return -1;
  return (int)(((((int64_t)j - c->s[l_found]) % c->k + c->k) % c->k * p_inv) % c->k);
}

/* One constituent from a start state, returns the end state */
int alf_enc_run(int k, const uint8_t *u, int start, uint8_t *parity) {
  int s1 = (start >> 2) & 1, s2 = (start >> 1) & 1, s3 = start & 1;

  for (int i = 0; i < k; i++) {
    int a = (u[i] ^ s2 ^ s3) & 1;
    if (parity != NULL) parity[i] = (uint8_t)(a ^ s1 ^ s3);
    s3 = s2;
    s2 = s1;
    s1 = a;
  }
  return 4 * s1 + 2 * s2 + s3;
}

/* Circulation state of one constituent, or -1 when K is a multiple of 7 */
int alf_enc_circulation(int k, const uint8_t *u) {
  static const uint8_t zeros[7] = {0};
  int z = alf_enc_run(k, u, 0, NULL);
  int found = -1;

  /* Solve C = A^(K mod 7) C xor Z over the eight states */
  for (int cand = 0; cand < ALF_STATES; cand++) {
    if ((alf_enc_run(k % 7, zeros, cand, NULL) ^ z) == cand) {
      if (found >= 0) return -1;
      found = cand;
    }
  }
  return found;
}

/* Duo-binary constituent over couples from a start state, Y and W to parity(2j) and (2j + 1) */
static int duo_run(int couples, const uint8_t *a, const uint8_t *b, int start, uint8_t *parity) {
  int s1 = (start >> 2) & 1, s2 = (start >> 1) & 1, s3 = start & 1;

  for (int j = 0; j < couples; j++) {
    int f = (a[j] ^ b[j] ^ s1 ^ s3) & 1;
    if (parity != NULL) {
      parity[2 * j] = (uint8_t)(f ^ s2 ^ s3);
      parity[2 * j + 1] = (uint8_t)(f ^ s3);
    }
    s3 = (s2 ^ b[j]) & 1;
    s2 = (s1 ^ b[j]) & 1;
    s1 = f;
  }
  return 4 * s1 + 2 * s2 + s3;
}

/* Solve C = A^((K/2) mod 7) C xor Z, -1 when no state or several do */
static int duo_circulation(int couples, const uint8_t *a, const uint8_t *b) {
  static const uint8_t zeros[7] = {0};
  int z = duo_run(couples, a, b, 0, NULL);
  int found = -1;

  for (int cand = 0; cand < ALF_STATES; cand++) {
    if ((duo_run(couples % 7, zeros, zeros, cand, NULL) ^ z) == cand) {
      if (found >= 0) return -1;
      found = cand;
    }
  }
  return found;
}

/* Duo-binary constituents, the second on couple pi(x) with A and B swapped for even x */
static int duo_parity(const alf_code_t *c, const uint8_t *u, uint8_t *p1, uint8_t *p2,
                      int circ[2]) {
  int couples = c->k / 2;
  uint8_t *a = (uint8_t *)malloc((size_t)couples);
  uint8_t *b = (uint8_t *)malloc((size_t)couples);
  uint8_t *ai = (uint8_t *)malloc((size_t)couples);
  uint8_t *bi = (uint8_t *)malloc((size_t)couples);
  int c1, c2;

  for (int x = 0; x < couples; x++) {
    int j = alf_duo_pi(c, x);
    a[x] = u[2 * x];
    b[x] = u[2 * x + 1];
    ai[x] = x % 2 == 0 ? u[2 * j + 1] : u[2 * j];
    bi[x] = x % 2 == 0 ? u[2 * j] : u[2 * j + 1];
  }
  c1 = duo_circulation(couples, a, b);
  c2 = duo_circulation(couples, ai, bi);
  duo_run(couples, a, b, c1, p1);
  duo_run(couples, ai, bi, c2, p2);
  if (circ != NULL) {
    circ[0] = c1;
    circ[1] = c2;
  }
  free(a);
  free(b);
  free(ai);
  free(bi);
  return ALF_ST_OK;
}

/* Both constituents, two passes each */
int alf_enc_parity(const alf_code_t *c, const uint8_t *u, uint8_t *p1, uint8_t *p2,
                   int circ[2]) {
  uint8_t *ui;
  int c1, c2;

  /* Any CODE other than binary takes the descriptor checks of its own mode */
  if (c->code != ALF_CODE_BINARY) {
    int status = alf_job_status(c);
    return status == ALF_ST_OK ? duo_parity(c, u, p1, p2, circ) : status;
  }
  if (c->k <= 0 || c->k > ALF_K_MAX || c->k % 7 == 0) return ALF_ST_K_INVALID;
  if (!alf_ilv_contention_free(c)) return ALF_ST_ILV_COLLISION;
  ui = (uint8_t *)malloc((size_t)c->k);
  for (int i = 0; i < c->k; i++) ui[i] = u[alf_pi(c, i)];

  c1 = alf_enc_circulation(c->k, u);
  c2 = alf_enc_circulation(c->k, ui);
  alf_enc_run(c->k, u, c1, p1);
  alf_enc_run(c->k, ui, c2, p2);
  if (circ != NULL) {
    circ[0] = c1;
    circ[1] = c2;
  }
  free(ui);
  return ALF_ST_OK;
}

/* Puncture into transmission order */
int alf_enc_block(const alf_code_t *c, const uint8_t *u, uint8_t *coded, int *nbits) {
  uint8_t *p1, *p2;
  int n = 0, status;

  *nbits = 0;
  if (c->period < 1 || c->period > 16) return ALF_ST_PSET_INVALID;
  p1 = (uint8_t *)malloc((size_t)ALF_K_MAX);
  p2 = (uint8_t *)malloc((size_t)ALF_K_MAX);
  status = alf_enc_parity(c, u, p1, p2, NULL);
  if (status == ALF_ST_OK) {
    for (int i = 0; i < c->k; i++) {
      int phase = i % c->period;
      if ((c->data_mask >> phase) & 1) coded[n++] = u[i] & 1;
      if ((c->parity_mask >> phase) & 1) {
        coded[n++] = p1[i];
        coded[n++] = p2[i];
      }
    }
    n = alf_repeat(c, (const int8_t *)coded, n, (int8_t *)coded);
  }
  *nbits = n;
  free(p1);
  free(p2);
  return status;
}

/* Coded beats of 128 bits, first bit in bit 0 */
int alf_enc_beats(int nbits) { return (nbits + ALF_COD_BEAT_BITS - 1) / ALF_COD_BEAT_BITS; }

int alf_enc_beat(const uint8_t *coded, int nbits, int beat, uint32_t data[4]) {
  int first = beat * ALF_COD_BEAT_BITS;
  int valid = nbits - first;

  if (valid > ALF_COD_BEAT_BITS) valid = ALF_COD_BEAT_BITS;
  memset(data, 0, 4 * sizeof(uint32_t));
  for (int b = 0; b < valid; b++) data[b / 32] |= (uint32_t)(coded[first + b] & 1) << (b % 32);
  return valid < 0 ? 0 : valid;
}

int alf_enc_tuser_count(int valid) { return valid & 0x7F; }

/* Bit-stream beat n carries u(64n) in bit 0 */
uint64_t alf_enc_in_word(const uint8_t *u, int k, int beat) {
  uint64_t w = 0;

  for (int b = 0; b < 64 && 64 * beat + b < k; b++) w |= (uint64_t)(u[64 * beat + b] & 1) << b;
  return w;
}

/* QPSK over AWGN and 8-bit quantization of the coded stream */
void alf_enc_channel(const uint8_t *coded, int nbits, double es_n0_db, uint64_t seed,
                     int8_t *llr8) {
  int8_t *bits = (int8_t *)malloc((size_t)nbits + 1);
  double *llr = (double *)malloc(sizeof(double) * ((size_t)nbits + 1));
  uint64_t state = seed;

  for (int j = 0; j < nbits; j++) bits[j] = (int8_t)(coded[j] & 1);
  alf_awgn_qpsk(bits, nbits, es_n0_db, &state, llr);
  alf_quantize_llr8(llr, nbits, es_n0_db, llr8);
  free(bits);
  free(llr);
}
