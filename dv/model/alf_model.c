/* Allegheny-FEC fixed-point reference model */
#include <stdlib.h>
#include <string.h>

#include "alf_model.h"

#define SAT_EXT 127
#define CHAN_MAX 31
#define COUNT_MAX 65535
#define NEG_INF INT64_MIN

/* Integer helpers */
static int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

static int64_t clamp64(int64_t x, int64_t lo, int64_t hi) {
  return x < lo ? lo : (x > hi ? hi : x);
}

static int gcd(int a, int b) {
  while (b != 0) {
    int t = a % b;
    a = b;
    b = t;
  }
  return a;
}

/* Interleaver */
int alf_pi(const alf_code_t *c, int i) {
  int64_t v = (int64_t)c->p * i + c->s[i & 3];
  return (int)(v % c->k);
}

/* Bits in binary mode, couples in duo-binary mode */
int alf_ilv_bijective(const alf_code_t *c) {
  int duo = c->code == ALF_CODE_DUO;
  int n = duo ? c->k / 2 : c->k;
  uint8_t *seen;
  int ok = 1;

  if (c->k <= 0 || c->k > ALF_K_MAX) return 0;
  seen = (uint8_t *)calloc((size_t)n, 1);
  for (int i = 0; i < n && ok; i++) {
    int v = duo ? alf_duo_pi(c, i) : alf_pi(c, i);
    if (v < 0 || seen[v]) ok = 0;
    else seen[v] = 1;
  }
  free(seen);
  return ok;
}

int alf_ilv_contention_free(const alf_code_t *c) {
  int used = 0;

  for (int l = 0; l < 4; l++) used |= 1 << (((int64_t)c->p * l + c->s[l]) & 3);
  return used == 0xF;
}

int alf_windows(int k, int lanes) {
  int m = k / 32;
  return m < lanes ? m : lanes;
}

int alf_windows_of(const alf_code_t *c) { return alf_windows(c->k, c->lanes); }

/* Constituent code, state 4*s1 + 2*s2 + s3 */
int alf_trellis_next(int state, int u) {
  int s1 = (state >> 2) & 1, s2 = (state >> 1) & 1, s3 = state & 1;
  int a = u ^ s2 ^ s3;
  return (a << 2) | (s1 << 1) | s2;
}

int alf_trellis_parity(int state, int u) {
  int s1 = (state >> 2) & 1, s2 = (state >> 1) & 1, s3 = state & 1;
  int a = u ^ s2 ^ s3;
  return a ^ s1 ^ s3;
}

int alf_circulation_state(int k, int zero_start_final) {
  int found = -1;

  for (int cand = 0; cand < ALF_STATES; cand++) {
    int s = cand;
    for (int n = 0; n < k % 7; n++) s = alf_trellis_next(s, 0);
    if ((s ^ zero_start_final) == cand) {
      if (found >= 0) return -1;
      found = cand;
    }
  }
  return found;
}

/* Encode one constituent with circular termination */
static void encode_one(int k, const uint8_t *u, uint8_t *p) {
  int s = 0, c;

  for (int i = 0; i < k; i++) s = alf_trellis_next(s, u[i]);
  c = alf_circulation_state(k, s);
  s = c < 0 ? 0 : c;
  for (int i = 0; i < k; i++) {
    p[i] = (uint8_t)alf_trellis_parity(s, u[i]);
    s = alf_trellis_next(s, u[i]);
  }
}

/* Encode K/2 symbols with circular termination, Y to p(2j) and W to p(2j + 1) */
static void encode_duo_one(int couples, const uint8_t *z, uint8_t *p) {
  int s = 0, c;

  for (int j = 0; j < couples; j++) s = alf_duo_next(s, z[j]);
  c = alf_duo_circulation_state(2 * couples, s);
  s = c < 0 ? 0 : c;
  for (int j = 0; j < couples; j++) {
    int yw = alf_duo_parity(s, z[j]);
    p[2 * j] = (uint8_t)(yw >> 1);
    p[2 * j + 1] = (uint8_t)(yw & 1);
    s = alf_duo_next(s, z[j]);
  }
}

/* Second constituent takes natural couple pi(x), with A and B swapped for even x */
static void encode_duo(const alf_code_t *c, const uint8_t *u, uint8_t *p1, uint8_t *p2) {
  int couples = c->k / 2;
  uint8_t *z = (uint8_t *)calloc((size_t)couples, 1);

  for (int j = 0; j < couples; j++) z[j] = (uint8_t)(2 * u[2 * j] + u[2 * j + 1]);
  encode_duo_one(couples, z, p1);
  for (int x = 0; x < couples; x++) {
    int j = alf_duo_pi(c, x);
    int a = u[2 * j], b = u[2 * j + 1];
    z[x] = (uint8_t)(x % 2 == 0 ? 2 * b + a : 2 * a + b);
  }
  encode_duo_one(couples, z, p2);
  free(z);
}

void alf_encode(const alf_code_t *c, const uint8_t *u, uint8_t *s, uint8_t *p1, uint8_t *p2) {
  uint8_t *ui;

  if (c->code == ALF_CODE_DUO) {
    memcpy(s, u, (size_t)c->k);
    encode_duo(c, u, p1, p2);
    return;
  }
  ui = (uint8_t *)malloc((size_t)c->k);
  for (int i = 0; i < c->k; i++) {
    s[i] = u[i];
    ui[i] = u[alf_pi(c, i)];
  }
  encode_one(c->k, u, p1);
  encode_one(c->k, ui, p2);
  free(ui);
}

/* Puncturing */
static int mask_bit(uint16_t mask, int i, int period) { return (mask >> (i % period)) & 1; }

/* A code built without a repetition count (rep 0) sends every value once */
int alf_rep_of(const alf_code_t *c) {
  return (c->rep >= 1 && c->rep <= ALF_REP_MAX) ? c->rep : 1;
}

int alf_kept_len(const alf_code_t *c) {
  int n = 0;

  for (int i = 0; i < c->k; i++)
    n += mask_bit(c->data_mask, i, c->period) + 2 * mask_bit(c->parity_mask, i, c->period);
  return n;
}

int alf_tx_len(const alf_code_t *c) { return alf_rep_of(c) * alf_kept_len(c); }

int alf_repeat(const alf_code_t *c, const int8_t *kept, int n, int8_t *tx) {
  int rep = alf_rep_of(c);

  for (int j = n - 1; j >= 0; j--)
    for (int r = rep - 1; r >= 0; r--) tx[rep * j + r] = kept[j];
  return rep * n;
}

int alf_puncture(const alf_code_t *c, const int8_t *ys, const int8_t *yp1, const int8_t *yp2,
                 int8_t *tx) {
  int n = 0;

  for (int i = 0; i < c->k; i++) {
    if (mask_bit(c->data_mask, i, c->period)) tx[n++] = ys[i];
    if (mask_bit(c->parity_mask, i, c->period)) {
      tx[n++] = yp1[i];
      tx[n++] = yp2[i];
    }
  }
  return n;
}

void alf_depuncture(const alf_code_t *c, const int8_t *tx, int8_t *ys, int8_t *yp1, int8_t *yp2) {
  int n = 0;

  for (int i = 0; i < c->k; i++) {
    ys[i] = 0;
    yp1[i] = 0;
    yp2[i] = 0;
    if (mask_bit(c->data_mask, i, c->period)) ys[i] = tx[n++];
    if (mask_bit(c->parity_mask, i, c->period)) {
      yp1[i] = tx[n++];
      yp2[i] = tx[n++];
    }
  }
}

/* CRC register after a run of bits */
static uint32_t crc_run(const uint8_t *bits, int n, uint32_t poly, int len) {
  uint32_t mask = (len >= 32) ? 0xFFFFFFFFu : ((1u << len) - 1u);
  uint32_t r = mask;

  for (int i = 0; i < n; i++) {
    uint32_t f = ((r >> (len - 1)) & 1u) ^ (bits[i] & 1u);
    r = (r << 1) & mask;
    if (f) r ^= poly & mask;
  }
  return r;
}

int alf_crc_pass(const uint8_t *bits, int k, uint32_t poly, int len) {
  if (len <= 0) return 1;
  return crc_run(bits, k, poly, len) == 0;
}

void alf_crc_attach(uint8_t *bits, int k, uint32_t poly, int len) {
  uint32_t r;

  if (len <= 0) return;
  r = crc_run(bits, k - len, poly, len);
  for (int j = 0; j < len; j++) bits[k - len + j] = (uint8_t)((r >> (len - 1 - j)) & 1u);
}

/* Rate recovery */
int alf_scale_clip(int x, int llr_scale, int *clipped) {
  int64_t y = floor_div((int64_t)x * llr_scale + 8, 16);
  int out = (int)clamp64(y, -CHAN_MAX, CHAN_MAX);

  if (clipped != NULL) *clipped = (out != y);
  return out;
}

/* Exact sum of run j, the REP LLRs tx(REP*j) to tx(REP*j + REP - 1) */
int alf_rep_sum(const alf_code_t *c, const int8_t *tx, int j) {
  int rep = alf_rep_of(c);
  int x = 0;

  for (int r = 0; r < rep; r++) x += tx[rep * j + r];
  return x;
}

void alf_rate_recover(const alf_code_t *c, const int8_t *tx, int8_t *chan, int *clip_count,
                      int *nonzero_count) {
  int n = alf_kept_len(c);
  int clips = 0, nonzero = 0;

  for (int j = 0; j < n; j++) {
    int clipped;
    int y = alf_scale_clip(alf_rep_sum(c, tx, j), c->llr_scale, &clipped);
    chan[j] = (int8_t)y;
    if (clipped && clips < COUNT_MAX) clips++;
    if (y != 0 && nonzero < COUNT_MAX) nonzero++;
  }
  if (clip_count != NULL) *clip_count = clips;
  if (nonzero_count != NULL) *nonzero_count = nonzero;
}

/* Metric statistics for the range checks */
static int stats_on;
static alf_metric_stats_t stats;

void alf_metric_stats_enable(int enable) {
  stats_on = enable;
  memset(&stats, 0, sizeof(stats));
}

void alf_metric_stats_get(alf_metric_stats_t *out) { *out = stats; }

static void note_vector(const int64_t v[ALF_STATES]) {
  int64_t lo = v[0], hi = v[0];

  for (int s = 1; s < ALF_STATES; s++) {
    if (v[s] < lo) lo = v[s];
    if (v[s] > hi) hi = v[s];
  }
  if (hi - lo > stats.max_spread) stats.max_spread = hi - lo;
  stats.vectors++;
}

/* Largest minus smallest of n values */
static int64_t spread_of(const int64_t *v, int n) {
  int64_t lo = v[0], hi = v[0];

  for (int j = 1; j < n; j++) {
    if (v[j] < lo) lo = v[j];
    if (v[j] > hi) hi = v[j];
  }
  return hi - lo;
}

/* Path metrics of a couple and the forward candidates of every end label */
static void note_duo_forward(const int64_t alpha[ALF_STATES], const int lu[3], int ly, int lw) {
  int64_t g[ALF_DUO_PATHS], cand[ALF_STATES][4];
  int fill[ALF_STATES] = {0};

  for (int path = 0; path < ALF_DUO_PATHS; path++) {
    int end = alf_duo_path_end(path);
    g[path] = alf_duo_path_branch(path, lu, ly, lw);
    cand[end][fill[end]++] = alpha[path >> 2] + g[path];
  }
  if (spread_of(g, ALF_DUO_PATHS) > stats.max_branch_spread)
    stats.max_branch_spread = spread_of(g, ALF_DUO_PATHS);
  for (int s = 0; s < ALF_STATES; s++)
    if (spread_of(cand[s], 4) > stats.max_acs_spread) stats.max_acs_spread = spread_of(cand[s], 4);
}

static void note_duo_backward(const int64_t beta[ALF_STATES], const int lu[3], int ly, int lw) {
  for (int s = 0; s < ALF_STATES; s++) {
    int64_t cand[4];
    for (int e = 0; e < 4; e++) {
      int path = 4 * s + e;
      cand[e] = alf_duo_path_branch(path, lu, ly, lw) + beta[alf_duo_path_end(path)];
    }
    if (spread_of(cand, 4) > stats.max_acs_spread) stats.max_acs_spread = spread_of(cand, 4);
  }
}

/* Path sums of the LLR units, both vectors taken relative to label 0 */
static void note_duo_llr(const int64_t alpha[ALF_STATES], const int64_t beta[ALF_STATES],
                         const int lu[3], int ly, int lw) {
  for (int path = 0; path < ALF_DUO_PATHS; path++) {
    int64_t m = (alpha[path >> 2] - alpha[0]) + alf_duo_path_branch(path, lu, ly, lw) +
                (beta[alf_duo_path_end(path)] - beta[0]);
    int64_t mag = m < 0 ? -m : m;
    if (mag > stats.max_candidate) stats.max_candidate = mag;
  }
}

/* Trellis tables, filled from the functions above on first use */
static int next_tab[ALF_STATES][2];
static int parity_tab[ALF_STATES][2];
static int tables_ready;

static void fill_tables(void) {
  if (tables_ready) return;
  for (int s = 0; s < ALF_STATES; s++) {
    for (int u = 0; u < 2; u++) {
      next_tab[s][u] = alf_trellis_next(s, u);
      parity_tab[s][u] = alf_trellis_parity(s, u);
    }
  }
  tables_ready = 1;
}

/* Branch metric */
static int64_t branch(int u, int p, int lu, int lp) {
  return (u == 0 ? lu : 0) + (p == 0 ? lp : 0);
}

/* Radix-2 recursions on exact metrics */
static void r2_fwd(const int64_t *in, int lu, int lp, int64_t *out) {
  for (int s = 0; s < ALF_STATES; s++) out[s] = NEG_INF;
  for (int s = 0; s < ALF_STATES; s++) {
    for (int u = 0; u < 2; u++) {
      int n = next_tab[s][u];
      int64_t m = in[s] + branch(u, parity_tab[s][u], lu, lp);
      if (m > out[n]) out[n] = m;
    }
  }
}

static void r2_bwd(const int64_t *in, int lu, int lp, int64_t *out) {
  for (int s = 0; s < ALF_STATES; s++) {
    int64_t m0 = branch(0, parity_tab[s][0], lu, lp) + in[next_tab[s][0]];
    int64_t m1 = branch(1, parity_tab[s][1], lu, lp) + in[next_tab[s][1]];
    out[s] = m0 > m1 ? m0 : m1;
  }
}

static int64_t r2_llr(const int64_t *alpha, const int64_t *beta, int lu, int lp) {
  int64_t best[2] = {NEG_INF, NEG_INF};

  for (int s = 0; s < ALF_STATES; s++) {
    for (int u = 0; u < 2; u++) {
      int64_t m = alpha[s] + branch(u, parity_tab[s][u], lu, lp) + beta[next_tab[s][u]];
      if (m > best[u]) best[u] = m;
    }
  }
  return best[0] - best[1];
}

/* Radix-4 lane arithmetic over the four paths of two trellis steps */
void alf_r4_fwd(const int64_t alpha_in[ALF_STATES], const int lu[2], const int lp[2],
                int64_t alpha_out[ALF_STATES]) {
  for (int s = 0; s < ALF_STATES; s++) alpha_out[s] = NEG_INF;
  for (int s = 0; s < ALF_STATES; s++) {
    for (int path = 0; path < 4; path++) {
      int u0 = path & 1, u1 = path >> 1;
      int mid = alf_trellis_next(s, u0);
      int end = alf_trellis_next(mid, u1);
      int64_t m = alpha_in[s] + branch(u0, alf_trellis_parity(s, u0), lu[0], lp[0]) +
                  branch(u1, alf_trellis_parity(mid, u1), lu[1], lp[1]);
      if (m > alpha_out[end]) alpha_out[end] = m;
    }
  }
}

void alf_r4_bwd(const int64_t beta_in[ALF_STATES], const int lu[2], const int lp[2],
                int64_t beta_out[ALF_STATES]) {
  for (int s = 0; s < ALF_STATES; s++) {
    int64_t best = NEG_INF;
    for (int path = 0; path < 4; path++) {
      int u0 = path & 1, u1 = path >> 1;
      int mid = alf_trellis_next(s, u0);
      int end = alf_trellis_next(mid, u1);
      int64_t m = branch(u0, alf_trellis_parity(s, u0), lu[0], lp[0]) +
                  branch(u1, alf_trellis_parity(mid, u1), lu[1], lp[1]) + beta_in[end];
      if (m > best) best = m;
    }
    beta_out[s] = best;
  }
}

void alf_r4_llr(const int64_t alpha[ALF_STATES], const int64_t beta[ALF_STATES], const int lu[2],
                const int lp[2], int64_t llr[2]) {
  int64_t best[2][2] = {{NEG_INF, NEG_INF}, {NEG_INF, NEG_INF}};

  for (int s = 0; s < ALF_STATES; s++) {
    for (int path = 0; path < 4; path++) {
      int u0 = path & 1, u1 = path >> 1;
      int mid = alf_trellis_next(s, u0);
      int end = alf_trellis_next(mid, u1);
      int64_t m = (alpha[s] - alpha[0]) + branch(u0, alf_trellis_parity(s, u0), lu[0], lp[0]) +
                  branch(u1, alf_trellis_parity(mid, u1), lu[1], lp[1]) + (beta[end] - beta[0]);
      int64_t mag = m < 0 ? -m : m;
      if (stats_on && mag > stats.max_candidate) stats.max_candidate = mag;
      if (m > best[0][u0]) best[0][u0] = m;
      if (m > best[1][u1]) best[1][u1] = m;
    }
  }
  llr[0] = best[0][0] - best[0][1];
  llr[1] = best[1][0] - best[1][1];
}

int alf_ext_value(int64_t llr, int lu, int ls, int ext_scale) {
  int64_t e = floor_div((llr - lu) * ext_scale + 4, 8);
  return (int)clamp64(e + ls, -SAT_EXT, SAT_EXT);
}

/* Windowed decoder */
struct alf_decoder {
  alf_code_t code;
  int windows;
  int win_len;
  int half;
  int8_t ys[ALF_K_MAX];
  int8_t yp1[ALF_K_MAX];
  int8_t yp2[ALF_K_MAX];
  int8_t ext[3 * ALF_K_MAX / 2];
  uint8_t hd[ALF_K_MAX];
  int lu[ALF_K_MAX];
  int lp[ALF_K_MAX];
  int ls[ALF_K_MAX];
  int pos[ALF_K_MAX];
  int sym_lu[ALF_K_MAX / 2][3];
  int sym_ls[ALF_K_MAX / 2][3];
  int64_t start_alpha[2][ALF_K_MAX / 32][ALF_STATES];
  int64_t start_beta[2][ALF_K_MAX / 32][ALF_STATES];
  int64_t end_alpha[ALF_K_MAX / 32][ALF_STATES];
  int64_t end_beta[ALF_K_MAX / 32][ALF_STATES];
  int64_t alpha[ALF_K_MAX + ALF_WARMUP + 1][ALF_STATES];
  int64_t beta[ALF_K_MAX + ALF_WARMUP + 1][ALF_STATES];
};

alf_decoder_t *alf_decoder_new(const alf_code_t *c, const int8_t *ys, const int8_t *yp1,
                               const int8_t *yp2) {
  alf_decoder_t *d;
  int m = alf_job_windows(c);

  if (c->code == ALF_CODE_DUO) {
    if (c->k <= 0 || c->k > ALF_K_MAX || c->k % 2 != 0 || m <= 0 || (c->k / 2) % m != 0 ||
        c->k / (2 * m) < ALF_DUO_WARMUP)
      return NULL;
  } else if (c->code != ALF_CODE_BINARY || c->k <= 0 || c->k > ALF_K_MAX || m <= 0 ||
             c->k % m != 0 || (c->k / m) % 2 != 0 || c->k / m < ALF_WARMUP) {
    return NULL;
  }
  fill_tables();
  d = (alf_decoder_t *)calloc(1, sizeof(*d));
  if (d == NULL) return NULL;
  d->code = *c;
  d->windows = m;
  d->win_len = c->code == ALF_CODE_DUO ? c->k / (2 * m) : c->k / m;
  memcpy(d->ys, ys, (size_t)c->k);
  memcpy(d->yp1, yp1, (size_t)c->k);
  memcpy(d->yp2, yp2, (size_t)c->k);
  return d;
}

void alf_decoder_free(alf_decoder_t *d) { free(d); }

const int8_t *alf_decoder_extrinsic(const alf_decoder_t *d) { return d->ext; }

const uint8_t *alf_decoder_hard(const alf_decoder_t *d) { return d->hd; }

/* Step of the half-iteration order at local offset x of window w */
static int window_step(const alf_decoder_t *d, int w, int x) {
  int k = d->code.k;
  return ((w * d->win_len + x) % k + k) % k;
}

/* Run one window of a half-iteration on exact metrics */
static void run_window(alf_decoder_t *d, int second, int w) {
  const alf_code_t *c = &d->code;
  int n = d->win_len;
  int g = ALF_WARMUP;

  /* Forward from x = -G, alpha[x + G] */
  memcpy(d->alpha[0], d->start_alpha[second][w], sizeof(d->alpha[0]));
  for (int x = -g; x < n; x++) {
    int k = window_step(d, w, x);
    r2_fwd(d->alpha[x + g], d->lu[k], d->lp[k], d->alpha[x + g + 1]);
    if (stats_on) note_vector(d->alpha[x + g + 1]);
  }

  /* Backward from x = N + G, beta[x] */
  memcpy(d->beta[n + g], d->start_beta[second][w], sizeof(d->beta[0]));
  for (int x = n + g - 1; x >= 0; x--) {
    int k = window_step(d, w, x);
    r2_bwd(d->beta[x + 1], d->lu[k], d->lp[k], d->beta[x]);
    if (stats_on) note_vector(d->beta[x]);
  }

  /* Check the radix-4 candidate range on even step pairs */
  if (stats_on) {
    for (int x = 0; x + 1 < n; x += 2) {
      int k = window_step(d, w, x);
      int lu[2] = {d->lu[k], d->lu[k + 1]};
      int lp[2] = {d->lp[k], d->lp[k + 1]};
      int64_t llr[2];
      alf_r4_llr(d->alpha[x + g], d->beta[x + 2], lu, lp, llr);
    }
  }

  /* Write outputs of the window's own steps only */
  for (int x = 0; x < n; x++) {
    int k = window_step(d, w, x);
    int i = d->pos[k];
    int64_t l = r2_llr(d->alpha[x + g], d->beta[x + 1], d->lu[k], d->lp[k]);
    d->ext[i] = (int8_t)alf_ext_value(l, d->lu[k], d->ls[k], c->ext_scale);
    if (second) d->hd[i] = (uint8_t)(l < 0);
  }

  /* Capture alpha at x = N - G and beta at x = G for the neighbours */
  memcpy(d->end_alpha[w], d->alpha[n], sizeof(d->end_alpha[w]));
  memcpy(d->end_beta[w], d->beta[g], sizeof(d->end_beta[w]));
}

/* Duo-binary: symbol 01 and 10 exchanged, 00 and 11 kept */
static int swap_symbol(int z) { return ((z & 1) << 1) | (z >> 1); }

/* Symbol z of step k as stored at natural couple pos(k) */
static int stored_symbol(int second, int k, int z) {
  return second && k % 2 == 0 ? swap_symbol(z) : z;
}

/* Couple of the half-iteration order at local offset x of window w */
static int window_couple(const alf_decoder_t *d, int w, int x) {
  int couples = d->code.k / 2;
  return ((w * d->win_len + x) % couples + couples) % couples;
}

static void run_window_duo(alf_decoder_t *d, int second, int w) {
  const alf_code_t *c = &d->code;
  int n = d->win_len;
  int g = ALF_DUO_WARMUP;

  /* Forward from x = -G, alpha[x + G] */
  memcpy(d->alpha[0], d->start_alpha[second][w], sizeof(d->alpha[0]));
  for (int x = -g; x < n; x++) {
    int k = window_couple(d, w, x);
    alf_duo_fwd(d->alpha[x + g], d->sym_lu[k], d->lp[2 * k], d->lp[2 * k + 1],
                d->alpha[x + g + 1]);
    if (stats_on) {
      note_duo_forward(d->alpha[x + g], d->sym_lu[k], d->lp[2 * k], d->lp[2 * k + 1]);
      note_vector(d->alpha[x + g + 1]);
    }
  }

  /* Backward from x = W + G, beta[x] */
  memcpy(d->beta[n + g], d->start_beta[second][w], sizeof(d->beta[0]));
  for (int x = n + g - 1; x >= 0; x--) {
    int k = window_couple(d, w, x);
    alf_duo_bwd(d->beta[x + 1], d->sym_lu[k], d->lp[2 * k], d->lp[2 * k + 1], d->beta[x]);
    if (stats_on) {
      note_duo_backward(d->beta[x + 1], d->sym_lu[k], d->lp[2 * k], d->lp[2 * k + 1]);
      note_vector(d->beta[x]);
    }
  }

  /* Write outputs of the window's own couples only */
  for (int x = 0; x < n; x++) {
    int k = window_couple(d, w, x);
    int j = d->pos[k];
    int64_t llr[3];

    alf_duo_llr(d->alpha[x + g], d->beta[x + 1], d->sym_lu[k], d->lp[2 * k], d->lp[2 * k + 1],
                llr);
    if (stats_on)
      note_duo_llr(d->alpha[x + g], d->beta[x + 1], d->sym_lu[k], d->lp[2 * k], d->lp[2 * k + 1]);
    for (int z = 1; z <= 3; z++) {
      int ls = second ? 0 : d->sym_ls[k][z - 1];
      d->ext[3 * j + stored_symbol(second, k, z) - 1] =
          (int8_t)alf_ext_value(llr[z - 1], d->sym_lu[k][z - 1], ls, c->ext_scale);
    }

    /* Swap the decided bits back on an even interleaved couple */
    if (second) {
      int decided = stored_symbol(second, k, alf_duo_hard(llr));
      d->hd[2 * j] = (uint8_t)(decided >> 1);
      d->hd[2 * j + 1] = (uint8_t)(decided & 1);
    }
  }

  /* Capture alpha at x = W - G and beta at x = G for the neighbours */
  memcpy(d->end_alpha[w], d->alpha[n], sizeof(d->end_alpha[w]));
  memcpy(d->end_beta[w], d->beta[g], sizeof(d->end_beta[w]));
}

/* Duo-binary inputs of every couple, read before any write */
static void read_duo_inputs(alf_decoder_t *d, int second) {
  const alf_code_t *c = &d->code;
  static const int no_apriori[3] = {0, 0, 0};

  for (int k = 0; k < c->k / 2; k++) {
    int j = second ? alf_duo_pi(c, k) : k;
    int la[3], ls[2] = {0, 0};

    for (int z = 1; z <= 3; z++) la[z - 1] = d->ext[3 * j + stored_symbol(second, k, z) - 1];
    if (!second) {
      ls[0] = d->ys[2 * j];
      ls[1] = d->ys[2 * j + 1];
    }
    d->pos[k] = j;
    alf_duo_lu(la, ls, d->sym_lu[k]);
    alf_duo_lu(no_apriori, ls, d->sym_ls[k]);
    d->lp[2 * k] = second ? d->yp2[2 * k] : d->yp1[2 * k];
    d->lp[2 * k + 1] = second ? d->yp2[2 * k + 1] : d->yp1[2 * k + 1];
  }
}

void alf_decoder_half(alf_decoder_t *d) {
  const alf_code_t *c = &d->code;
  int second = d->half & 1;
  int m = d->windows;

  if (c->code == ALF_CODE_DUO) {
    read_duo_inputs(d, second);
    for (int w = 0; w < m; w++) run_window_duo(d, second, w);
  } else {
    /* Read every input before any write */
    for (int k = 0; k < c->k; k++) {
      int i = second ? alf_pi(c, k) : k;
      d->pos[k] = i;
      d->lu[k] = second ? d->ext[i] : d->ext[i] + d->ys[i];
      d->lp[k] = second ? d->yp2[k] : d->yp1[k];
      d->ls[k] = second ? 0 : d->ys[i];
    }

    for (int w = 0; w < m; w++) run_window(d, second, w);
  }

  /* Hand the window boundaries to the neighbours */
  for (int w = 0; w < m; w++) {
    memcpy(d->start_alpha[second][w], d->end_alpha[(w + m - 1) % m], sizeof(d->end_alpha[0]));
    memcpy(d->start_beta[second][w], d->end_beta[(w + 1) % m], sizeof(d->end_beta[0]));
  }
  d->half++;
}

/* Checks in the order of the descriptor checker, OK when the job can run */
int alf_job_status(const alf_code_t *c) {
  if (c->code == ALF_CODE_DUO) {
    int couples = c->k / 2;
    if (!alf_duo_k_valid(c->k, c->lanes, ALF_K_MAX)) return ALF_ST_K_INVALID;
    for (int l = 0; l < 4; l++)
      if (c->s[l] < 0 || c->s[l] >= couples) return ALF_ST_PSET_INVALID;
    if (c->p < 0 || c->p >= couples || gcd(c->p, c->k) != 1) return ALF_ST_PSET_INVALID;
    if (!alf_duo_rules_ok(c)) return ALF_ST_ILV_COLLISION;
    return ALF_ST_OK;
  }
  if (c->k <= 0 || c->k > ALF_K_MAX || c->k % 7 == 0) return ALF_ST_K_INVALID;
  if (c->code != ALF_CODE_BINARY || gcd(c->p, c->k) != 1) return ALF_ST_PSET_INVALID;
  if (!alf_ilv_contention_free(c)) return ALF_ST_ILV_COLLISION;
  return ALF_ST_OK;
}

void alf_decode(const alf_code_t *c, const int8_t *ys, const int8_t *yp1, const int8_t *yp2,
                uint8_t *hd, alf_dec_result_t *res) {
  alf_decoder_t *d;
  uint8_t *prev;
  int bound = c->max_iter < 1 ? 1 : (c->max_iter > 16 ? 16 : c->max_iter);
  int t;

  memset(hd, 0, (size_t)c->k);
  res->iterations = 0;
  res->crc_pass = 0;
  res->status = alf_job_status(c);
  if (res->status != ALF_ST_OK) return;

  d = alf_decoder_new(c, ys, yp1, yp2);
  if (d == NULL) {
    res->status = ALF_ST_K_INVALID;
    return;
  }
  prev = (uint8_t *)calloc((size_t)c->k, 1);
  for (t = 1;; t++) {
    int stable, pass;
    alf_decoder_half(d);
    alf_decoder_half(d);
    stable = t > 1 && memcmp(prev, d->hd, (size_t)c->k) == 0;
    pass = alf_crc_pass(d->hd, c->k, c->crc_poly, c->crc_len);
    memcpy(prev, d->hd, (size_t)c->k);
    if ((c->et_en && c->crc_len > 0 && pass && stable) || t >= bound) {
      res->crc_pass = pass;
      break;
    }
  }
  memcpy(hd, d->hd, (size_t)c->k);
  res->iterations = t;
  if (c->crc_len == 0) res->status = ALF_ST_NO_CRC;
  else res->status = res->crc_pass ? ALF_ST_OK : ALF_ST_CRC_FAIL;
  free(prev);
  alf_decoder_free(d);
}
