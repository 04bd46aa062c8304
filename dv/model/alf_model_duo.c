/* Duo-binary code and lane arithmetic */
#include <stdint.h>

#include "alf_model.h"

#define NEG_INF INT64_MIN
#define SYMBOLS 4
#define WINDOW_COUPLE_ALIGN 4

/* Constituent code, state 4*s1 + 2*s2 + s3, symbol z = 2*A + B */
static int feedback(int state, int z) {
  int s1 = (state >> 2) & 1, s3 = state & 1;
  return ((z >> 1) ^ z ^ s1 ^ s3) & 1;
}

int alf_duo_next(int state, int z) {
  int s1 = (state >> 2) & 1, s2 = (state >> 1) & 1;
  int b = z & 1;
  return (feedback(state, z) << 2) | ((s1 ^ b) << 1) | (s2 ^ b);
}

int alf_duo_parity(int state, int z) {
  int s2 = (state >> 1) & 1, s3 = state & 1;
  int f = feedback(state, z);
  return ((f ^ s2 ^ s3) << 1) | (f ^ s3);
}

int alf_duo_label(int state) {
  int s1 = (state >> 2) & 1, s2 = (state >> 1) & 1, s3 = state & 1;
  return 4 * (s1 ^ s2) + 2 * s1 + (s2 ^ s3);
}

/* Circulation state by (K/2) mod 7 (rows 1 to 6) and the zero-start final state */
static const int8_t circulation[6][ALF_STATES] = {
    {0, 6, 4, 2, 7, 1, 3, 5}, {0, 3, 7, 4, 5, 6, 2, 1}, {0, 5, 3, 6, 2, 7, 1, 4},
    {0, 4, 1, 5, 6, 2, 7, 3}, {0, 2, 5, 7, 1, 3, 4, 6}, {0, 7, 6, 1, 3, 4, 5, 2}};

int alf_duo_circulation_state(int k, int zero_start_final) {
  int row = (k / 2) % 7;

  if (k <= 0 || k % 2 != 0 || row == 0) return -1;
  if (zero_start_final < 0 || zero_start_final >= ALF_STATES) return -1;
  return circulation[row - 1][zero_start_final];
}

/* Couple interleaver over K/2 */
int alf_duo_pi(const alf_code_t *c, int x) {
  int64_t couples = c->k / 2;
  int64_t v = (int64_t)c->p * x + c->s[x & 3];
  return (int)(((v % couples) + couples) % couples);
}

int alf_duo_rules_ok(const alf_code_t *c) {
  return alf_ilv_contention_free(c) && ((c->s[0] ^ c->s[3]) & 1) == 0 &&
         ((c->s[1] ^ c->s[2]) & 1) == 0;
}

/* Windows: halve M when W = K/(2M) is not a multiple of 4 */
static int duo_windows(int k, int lanes) {
  int m = alf_windows(k, lanes);

  if (m > 1 && (k / (2 * m)) % WINDOW_COUPLE_ALIGN != 0) m /= 2;
  return m;
}

int alf_duo_k_valid(int k, int lanes, int k_max) {
  int m;

  if (k < 128 || k % 128 != 0 || k > k_max || k % 7 == 0 || lanes < 1) return 0;
  m = duo_windows(k, lanes);
  return k / (2 * m) <= k_max / (2 * lanes);
}

int alf_job_windows(const alf_code_t *c) {
  if (c->code == ALF_CODE_DUO) return duo_windows(c->k, c->lanes);
  return alf_windows(c->k, c->lanes);
}

int alf_job_win_steps(const alf_code_t *c) {
  int m = alf_job_windows(c);
  return m > 0 ? c->k / (2 * m) : 0;
}

/* Radix-4 paths: end label, symbol z and parities 2*Y + W of each duo-binary edge */
typedef struct {
  uint8_t end;
  uint8_t symbol;
  uint8_t parity;
} path_t;

static const path_t paths[ALF_DUO_PATHS] = {
    {0, 0, 0}, {4, 3, 0}, {2, 1, 3}, {6, 2, 3}, {2, 3, 0}, {6, 0, 0}, {0, 2, 3}, {4, 1, 3},
    {6, 1, 2}, {2, 2, 2}, {4, 0, 1}, {0, 3, 1}, {4, 2, 2}, {0, 1, 2}, {6, 3, 1}, {2, 0, 1},
    {5, 1, 1}, {1, 2, 1}, {7, 0, 2}, {3, 3, 2}, {7, 2, 1}, {3, 1, 1}, {5, 3, 2}, {1, 0, 2},
    {3, 0, 3}, {7, 3, 3}, {1, 1, 0}, {5, 2, 0}, {1, 3, 3}, {5, 0, 3}, {3, 2, 0}, {7, 1, 0}};

int alf_duo_path_symbol(int path) { return paths[path].symbol; }

int alf_duo_path_end(int path) { return paths[path].end; }

int alf_duo_path_parity(int path) { return paths[path].parity; }

/* Symbol values against 00, ls[0] the A bit and ls[1] the B bit */
void alf_duo_lu(const int la[3], const int ls[2], int lu[3]) {
  lu[0] = la[0] - ls[1];
  lu[1] = la[1] - ls[0];
  lu[2] = la[2] - ls[0] - ls[1];
}

int64_t alf_duo_path_branch(int path, const int lu[3], int ly, int lw) {
  const path_t *p = &paths[path];
  int64_t g = p->symbol != 0 ? lu[p->symbol - 1] : 0;

  if ((p->parity & 2) == 0) g += ly;
  if ((p->parity & 1) == 0) g += lw;
  return g;
}

/* Recursions over the 32 paths, vectors indexed by label */
void alf_duo_fwd(const int64_t alpha_in[ALF_STATES], const int lu[3], int ly, int lw,
                 int64_t alpha_out[ALF_STATES]) {
  for (int s = 0; s < ALF_STATES; s++) alpha_out[s] = NEG_INF;
  for (int path = 0; path < ALF_DUO_PATHS; path++) {
    int64_t m = alpha_in[path >> 2] + alf_duo_path_branch(path, lu, ly, lw);
    if (m > alpha_out[paths[path].end]) alpha_out[paths[path].end] = m;
  }
}

void alf_duo_bwd(const int64_t beta_in[ALF_STATES], const int lu[3], int ly, int lw,
                 int64_t beta_out[ALF_STATES]) {
  for (int s = 0; s < ALF_STATES; s++) {
    int64_t best = NEG_INF;
    for (int path = 4 * s; path < 4 * s + 4; path++) {
      int64_t m = alf_duo_path_branch(path, lu, ly, lw) + beta_in[paths[path].end];
      if (m > best) best = m;
    }
    beta_out[s] = best;
  }
}

/* Symbol values from metrics taken relative to label 0, as the LLR units do */
void alf_duo_llr(const int64_t alpha[ALF_STATES], const int64_t beta[ALF_STATES],
                 const int lu[3], int ly, int lw, int64_t llr[3]) {
  int64_t best[SYMBOLS] = {NEG_INF, NEG_INF, NEG_INF, NEG_INF};

  for (int path = 0; path < ALF_DUO_PATHS; path++) {
    int64_t m = (alpha[path >> 2] - alpha[0]) + alf_duo_path_branch(path, lu, ly, lw) +
                (beta[paths[path].end] - beta[0]);
    if (m > best[paths[path].symbol]) best[paths[path].symbol] = m;
  }
  for (int z = 1; z < SYMBOLS; z++) llr[z - 1] = best[z] - best[0];
}

/* Largest symbol value, 00 counting as 0, the first of equal values wins */
int alf_duo_hard(const int64_t llr[3]) {
  int64_t top = 0;
  int decided = 0;

  for (int z = 1; z < SYMBOLS; z++) {
    if (llr[z - 1] > top) {
      top = llr[z - 1];
      decided = z;
    }
  }
  return decided;
}
