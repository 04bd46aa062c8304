/* Floating-point decoder, channel and stimulus */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "alf_model.h"

#define LN2 0.69314718055994530942
#define LN10 2.30258509299404568402

/* Random numbers, splitmix64 */
uint64_t alf_rand64(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double rand_unit(uint64_t *state) { return (double)(alf_rand64(state) >> 11) * 0x1.0p-53; }

/* Own log and exp, so that the noise never depends on the C library */
static double scale_pow2(double x, int e) {
  uint64_t bits;
  double f;

  bits = (uint64_t)(e + 1023) << 52;
  memcpy(&f, &bits, sizeof(f));
  return x * f;
}

static double own_log(double x) {
  uint64_t bits;
  int e;
  double m, z, z2, term, sum;

  memcpy(&bits, &x, sizeof(bits));
  e = (int)((bits >> 52) & 0x7FF) - 1023;
  bits = (bits & 0x000FFFFFFFFFFFFFull) | 0x3FF0000000000000ull;
  memcpy(&m, &bits, sizeof(m));
  if (m > 1.41421356237309504880) {
    m *= 0.5;
    e++;
  }
  z = (m - 1.0) / (m + 1.0);
  z2 = z * z;
  term = z;
  sum = 0.0;
  for (int n = 1; n < 40; n += 2) {
    sum += term / n;
    term *= z2;
  }
  return 2.0 * sum + e * LN2;
}

static double own_exp(double x) {
  double n = floor(x / LN2 + 0.5);
  double r = x - n * LN2;
  double term = 1.0, sum = 1.0;

  for (int j = 1; j < 24; j++) {
    term *= r / j;
    sum += term;
  }
  return scale_pow2(sum, (int)n);
}

/* Standard normal pair, Marsaglia polar method */
static void gauss_pair(uint64_t *state, double *g0, double *g1) {
  double u, v, s, f;

  do {
    u = 2.0 * rand_unit(state) - 1.0;
    v = 2.0 * rand_unit(state) - 1.0;
    s = u * u + v * v;
  } while (s >= 1.0 || s == 0.0);
  f = sqrt(-2.0 * own_log(s) / s);
  *g0 = u * f;
  *g1 = v * f;
}

/* Channel */
double alf_es_n0_sigma2(double es_n0_db) { return 1.0 / own_exp(es_n0_db * LN10 / 10.0); }

void alf_awgn_qpsk(const int8_t *bits, int n, double es_n0_db, uint64_t *seed, double *llr) {
  double sigma2 = alf_es_n0_sigma2(es_n0_db);
  double sigma = sqrt(sigma2);

  for (int j = 0; j < n; j += 2) {
    double g[2];
    gauss_pair(seed, &g[0], &g[1]);
    for (int d = 0; d < 2 && j + d < n; d++) {
      double y = (bits[j + d] ? -1.0 : 1.0) + sigma * g[d];
      llr[j + d] = 2.0 * y / sigma2;
    }
  }
}

/* Quantize LLRs to the 8-bit input, 32 steps per unit of received amplitude */
void alf_quantize_llr8(const double *llr, int n, double es_n0_db, int8_t *x) {
  double to_steps = 0.5 * ALF_LLR8_PER_AMPLITUDE * alf_es_n0_sigma2(es_n0_db);

  for (int j = 0; j < n; j++) {
    double v = llr[j] * to_steps;
    double r = v >= 0.0 ? floor(v + 0.5) : -floor(-v + 0.5);
    if (r > 127.0) r = 127.0;
    if (r < -128.0) r = -128.0;
    x[j] = (int8_t)r;
  }
}

/* Stimulus: info bits with CRC, encode, puncture and soft values */
int alf_make_block(const alf_code_t *c, uint64_t seed, double es_n0_db, int mode, uint8_t *info,
                   int8_t *tx) {
  uint64_t state = seed;
  int k = c->k;
  int kept = alf_kept_len(c);
  int n = alf_tx_len(c);
  uint8_t *s = (uint8_t *)malloc((size_t)k);
  uint8_t *p1 = (uint8_t *)malloc((size_t)k);
  uint8_t *p2 = (uint8_t *)malloc((size_t)k);
  int8_t *cs = (int8_t *)malloc((size_t)k);
  int8_t *c1 = (int8_t *)malloc((size_t)k);
  int8_t *c2 = (int8_t *)malloc((size_t)k);
  int8_t *bits = (int8_t *)malloc((size_t)n + 1);
  double *llr = (double *)malloc(sizeof(double) * ((size_t)n + 1));

  for (int i = 0; i < k; i++) info[i] = (uint8_t)(alf_rand64(&state) >> 63);
  if (c->crc_len > 0) alf_crc_attach(info, k, c->crc_poly, c->crc_len);
  alf_encode(c, info, s, p1, p2);
  for (int i = 0; i < k; i++) {
    cs[i] = (int8_t)s[i];
    c1[i] = (int8_t)p1[i];
    c2[i] = (int8_t)p2[i];
  }
  alf_puncture(c, cs, c1, c2, bits);
  alf_repeat(c, bits, kept, bits);

  switch (mode) {
    case ALF_MODE_AWGN:
      alf_awgn_qpsk(bits, n, es_n0_db, &state, llr);
      alf_quantize_llr8(llr, n, es_n0_db, tx);
      break;
    case ALF_MODE_NOISELESS:
      for (int j = 0; j < n; j++) tx[j] = (int8_t)(bits[j] ? -64 : 64);
      break;
    case ALF_MODE_ERASURE:
      memset(tx, 0, (size_t)n);
      break;
    case ALF_MODE_SAT_TRUE:
      for (int j = 0; j < n; j++) tx[j] = (int8_t)(bits[j] ? -128 : 127);
      break;
    case ALF_MODE_SAT_RANDOM:
      for (int j = 0; j < n; j++) tx[j] = (int8_t)((alf_rand64(&state) >> 63) ? -128 : 127);
      break;
    default:
      for (int j = 0; j < n; j++) tx[j] = (int8_t)(bits[j] ? 127 : -128);
      break;
  }

  free(s);
  free(p1);
  free(p2);
  free(cs);
  free(c1);
  free(c2);
  free(bits);
  free(llr);
  return n;
}

/* Floating-point Max-Log-MAP over the whole circular trellis */
static int fnext[ALF_STATES][2];
static int fparity[ALF_STATES][2];

static void fill_float_tables(void) {
  for (int s = 0; s < ALF_STATES; s++) {
    for (int u = 0; u < 2; u++) {
      fnext[s][u] = alf_trellis_next(s, u);
      fparity[s][u] = alf_trellis_parity(s, u);
    }
  }
}

static double fbranch(int u, int p, double lu, double lp) {
  return (u == 0 ? lu : 0.0) + (p == 0 ? lp : 0.0);
}

static void ffwd(const double *in, double lu, double lp, double *out) {
  double top = -HUGE_VAL;

  for (int s = 0; s < ALF_STATES; s++) out[s] = -HUGE_VAL;
  for (int s = 0; s < ALF_STATES; s++) {
    for (int u = 0; u < 2; u++) {
      int n = fnext[s][u];
      double m = in[s] + fbranch(u, fparity[s][u], lu, lp);
      if (m > out[n]) out[n] = m;
    }
  }
  for (int s = 0; s < ALF_STATES; s++)
    if (out[s] > top) top = out[s];
  for (int s = 0; s < ALF_STATES; s++) out[s] -= top;
}

static void fbwd(const double *in, double lu, double lp, double *out) {
  double top = -HUGE_VAL;

  for (int s = 0; s < ALF_STATES; s++) {
    double best = -HUGE_VAL;
    for (int u = 0; u < 2; u++) {
      double m = fbranch(u, fparity[s][u], lu, lp) + in[fnext[s][u]];
      if (m > best) best = m;
    }
    out[s] = best;
    if (best > top) top = best;
  }
  for (int s = 0; s < ALF_STATES; s++) out[s] -= top;
}

/* One constituent pass, a warm-up lap in each direction closes the circle */
static void float_siso(int k, const double *lu, const double *lp, double (*alpha)[ALF_STATES],
                       double (*beta)[ALF_STATES], double *llr) {
  double tmp[ALF_STATES];

  memset(alpha[0], 0, sizeof(alpha[0]));
  for (int j = 0; j < k; j++) {
    ffwd(alpha[0], lu[j], lp[j], tmp);
    memcpy(alpha[0], tmp, sizeof(tmp));
  }
  for (int j = 0; j < k; j++) ffwd(alpha[j], lu[j], lp[j], alpha[j + 1]);

  memset(beta[k], 0, sizeof(beta[k]));
  for (int j = k - 1; j >= 0; j--) {
    fbwd(beta[k], lu[j], lp[j], tmp);
    memcpy(beta[k], tmp, sizeof(tmp));
  }
  for (int j = k - 1; j >= 0; j--) fbwd(beta[j + 1], lu[j], lp[j], beta[j]);

  for (int j = 0; j < k; j++) {
    double best[2] = {-HUGE_VAL, -HUGE_VAL};
    for (int s = 0; s < ALF_STATES; s++) {
      for (int u = 0; u < 2; u++) {
        double m = alpha[j][s] + fbranch(u, fparity[s][u], lu[j], lp[j]) + beta[j + 1][fnext[s][u]];
        if (m > best[u]) best[u] = m;
      }
    }
    llr[j] = best[0] - best[1];
  }
}

/* Duo-binary Max-Log-MAP on natural states, symbol values against 00 */
#define SYMBOLS 4

static int dnext[ALF_STATES][SYMBOLS];
static int dparity[ALF_STATES][SYMBOLS];

static void fill_duo_tables(void) {
  for (int s = 0; s < ALF_STATES; s++) {
    for (int z = 0; z < SYMBOLS; z++) {
      dnext[s][z] = alf_duo_next(s, z);
      dparity[s][z] = alf_duo_parity(s, z);
    }
  }
}

static double duo_branch(int s, int z, const double *lu, double ly, double lw) {
  int yw = dparity[s][z];
  return (z != 0 ? lu[z - 1] : 0.0) + ((yw & 2) ? 0.0 : ly) + ((yw & 1) ? 0.0 : lw);
}

static void duo_ffwd(const double *in, const double *lu, double ly, double lw, double *out) {
  double top = -HUGE_VAL;

  for (int s = 0; s < ALF_STATES; s++) out[s] = -HUGE_VAL;
  for (int s = 0; s < ALF_STATES; s++) {
    for (int z = 0; z < SYMBOLS; z++) {
      double m = in[s] + duo_branch(s, z, lu, ly, lw);
      if (m > out[dnext[s][z]]) out[dnext[s][z]] = m;
    }
  }
  for (int s = 0; s < ALF_STATES; s++)
    if (out[s] > top) top = out[s];
  for (int s = 0; s < ALF_STATES; s++) out[s] -= top;
}

static void duo_fbwd(const double *in, const double *lu, double ly, double lw, double *out) {
  double top = -HUGE_VAL;

  for (int s = 0; s < ALF_STATES; s++) {
    double best = -HUGE_VAL;
    for (int z = 0; z < SYMBOLS; z++) {
      double m = duo_branch(s, z, lu, ly, lw) + in[dnext[s][z]];
      if (m > best) best = m;
    }
    out[s] = best;
    if (best > top) top = best;
  }
  for (int s = 0; s < ALF_STATES; s++) out[s] -= top;
}

/* One constituent pass over the couples, a warm-up lap in each direction closes the circle */
static void float_duo_siso(int couples, const double (*lu)[3], const double *ly, const double *lw,
                           double (*alpha)[ALF_STATES], double (*beta)[ALF_STATES],
                           double (*llr)[3]) {
  double tmp[ALF_STATES];

  memset(alpha[0], 0, sizeof(alpha[0]));
  for (int j = 0; j < couples; j++) {
    duo_ffwd(alpha[0], lu[j], ly[j], lw[j], tmp);
    memcpy(alpha[0], tmp, sizeof(tmp));
  }
  for (int j = 0; j < couples; j++) duo_ffwd(alpha[j], lu[j], ly[j], lw[j], alpha[j + 1]);

  memset(beta[couples], 0, sizeof(beta[couples]));
  for (int j = couples - 1; j >= 0; j--) {
    duo_fbwd(beta[couples], lu[j], ly[j], lw[j], tmp);
    memcpy(beta[couples], tmp, sizeof(tmp));
  }
  for (int j = couples - 1; j >= 0; j--) duo_fbwd(beta[j + 1], lu[j], ly[j], lw[j], beta[j]);

  for (int j = 0; j < couples; j++) {
    double best[SYMBOLS] = {-HUGE_VAL, -HUGE_VAL, -HUGE_VAL, -HUGE_VAL};
    for (int s = 0; s < ALF_STATES; s++) {
      for (int z = 0; z < SYMBOLS; z++) {
        double m = alpha[j][s] + duo_branch(s, z, lu[j], ly[j], lw[j]) + beta[j + 1][dnext[s][z]];
        if (m > best[z]) best[z] = m;
      }
    }
    for (int z = 1; z < SYMBOLS; z++) llr[j][z - 1] = best[z] - best[0];
  }
}

/* Symbol z of interleaved couple x as held by its natural couple */
static int natural_symbol(int x, int z) { return x % 2 == 0 ? ((z & 1) << 1) | (z >> 1) : z; }

static void float_duo_decode(const alf_code_t *c, const double *ys, const double *yp1,
                             const double *yp2, int iterations, double ext_scale, uint8_t *hd) {
  int couples = c->k / 2;
  double (*alpha)[ALF_STATES] =
      (double (*)[ALF_STATES])malloc(sizeof(*alpha) * ((size_t)couples + 1));
  double (*beta)[ALF_STATES] =
      (double (*)[ALF_STATES])malloc(sizeof(*beta) * ((size_t)couples + 1));
  double (*e1)[3] = (double (*)[3])calloc((size_t)couples, sizeof(*e1));
  double (*e2)[3] = (double (*)[3])calloc((size_t)couples, sizeof(*e2));
  double (*ls)[3] = (double (*)[3])calloc((size_t)couples, sizeof(*ls));
  double (*lu)[3] = (double (*)[3])calloc((size_t)couples, sizeof(*lu));
  double (*llr)[3] = (double (*)[3])calloc((size_t)couples, sizeof(*llr));
  double *ly = (double *)calloc((size_t)couples, sizeof(double));
  double *lw = (double *)calloc((size_t)couples, sizeof(double));
  int *pi = (int *)calloc((size_t)couples, sizeof(int));

  fill_duo_tables();
  for (int j = 0; j < couples; j++) {
    pi[j] = alf_duo_pi(c, j);
    ls[j][0] = -ys[2 * j + 1];
    ls[j][1] = -ys[2 * j];
    ls[j][2] = -ys[2 * j] - ys[2 * j + 1];
  }

  for (int t = 0; t < iterations; t++) {
    /* First constituent in natural order */
    for (int j = 0; j < couples; j++) {
      for (int z = 0; z < 3; z++) lu[j][z] = e2[j][z] + ls[j][z];
      ly[j] = yp1[2 * j];
      lw[j] = yp1[2 * j + 1];
    }
    float_duo_siso(couples, (const double (*)[3])lu, ly, lw, alpha, beta, llr);
    for (int j = 0; j < couples; j++)
      for (int z = 0; z < 3; z++) e1[j][z] = ext_scale * (llr[j][z] - lu[j][z]);

    /* Second constituent on interleaved couples, 01 and 10 exchanged on even ones */
    for (int x = 0; x < couples; x++) {
      for (int z = 1; z < SYMBOLS; z++) {
        int n = natural_symbol(x, z) - 1;
        lu[x][z - 1] = e1[pi[x]][n] + ls[pi[x]][n];
      }
      ly[x] = yp2[2 * x];
      lw[x] = yp2[2 * x + 1];
    }
    float_duo_siso(couples, (const double (*)[3])lu, ly, lw, alpha, beta, llr);
    for (int x = 0; x < couples; x++) {
      int j = pi[x], decided = 0;
      double top = 0.0;
      for (int z = 1; z < SYMBOLS; z++) {
        e2[j][natural_symbol(x, z) - 1] = ext_scale * (llr[x][z - 1] - lu[x][z - 1]);
        if (llr[x][z - 1] > top) {
          top = llr[x][z - 1];
          decided = z;
        }
      }
      decided = natural_symbol(x, decided);
      hd[2 * j] = (uint8_t)(decided >> 1);
      hd[2 * j + 1] = (uint8_t)(decided & 1);
    }
  }

  free(alpha);
  free(beta);
  free(e1);
  free(e2);
  free(ls);
  free(lu);
  free(llr);
  free(ly);
  free(lw);
  free(pi);
}

void alf_float_decode(const alf_code_t *c, const double *ys, const double *yp1, const double *yp2,
                      int iterations, double ext_scale, uint8_t *hd) {
  int k = c->k;
  double (*alpha)[ALF_STATES], (*beta)[ALF_STATES];
  double *e1, *e2, *lu, *lp, *llr;
  int *pi;

  if (c->code == ALF_CODE_DUO) {
    float_duo_decode(c, ys, yp1, yp2, iterations, ext_scale, hd);
    return;
  }
  alpha = (double (*)[ALF_STATES])malloc(sizeof(*alpha) * ((size_t)k + 1));
  beta = (double (*)[ALF_STATES])malloc(sizeof(*beta) * ((size_t)k + 1));
  e1 = (double *)calloc((size_t)k, sizeof(double));
  e2 = (double *)calloc((size_t)k, sizeof(double));
  lu = (double *)calloc((size_t)k, sizeof(double));
  lp = (double *)calloc((size_t)k, sizeof(double));
  llr = (double *)calloc((size_t)k, sizeof(double));
  pi = (int *)calloc((size_t)k, sizeof(int));
  fill_float_tables();
  for (int j = 0; j < k; j++) pi[j] = alf_pi(c, j);

  for (int t = 0; t < iterations; t++) {
    /* First constituent in natural order */
    for (int j = 0; j < k; j++) {
      lu[j] = ys[j] + e2[j];
      lp[j] = yp1[j];
    }
    float_siso(k, lu, lp, alpha, beta, llr);
    for (int j = 0; j < k; j++) e1[j] = ext_scale * (llr[j] - lu[j]);

    /* Second constituent in interleaved order */
    for (int j = 0; j < k; j++) {
      lu[j] = ys[pi[j]] + e1[pi[j]];
      lp[j] = yp2[j];
    }
    float_siso(k, lu, lp, alpha, beta, llr);
    for (int j = 0; j < k; j++) {
      e2[pi[j]] = ext_scale * (llr[j] - lu[j]);
      hd[pi[j]] = (uint8_t)(llr[j] < 0.0);
    }
  }

  free(alpha);
  free(beta);
  free(e1);
  free(e2);
  free(lu);
  free(lp);
  free(llr);
  free(pi);
}
