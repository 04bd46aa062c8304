/* Fixed-point loss against the floating-point decoder */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#include "alf_model.h"

#define K_FER 1024
#define ITERATIONS 8
#define TARGET_FER 1e-2
#define TARGET_GAP_DB 0.2
#define MAX_POINTS 32
#define REP_MAX_FER (ALF_REP_MAX + 1)

typedef struct {
  const char *name;
  uint16_t data_mask;
  uint16_t parity_mask;
  int period;
  double first_db;
  double last_db;
  int llr_scale;
  int rep;
  int steps;
  int harq;
  int required;
  int code;
} rate_t;

enum { DEC_FLOAT, DEC_FIXED, DEC_ONE_WINDOW, DECODERS };

typedef struct {
  double eb_n0_db;
  long frames[DECODERS];
  long errors[DECODERS];
} point_t;

static const char *const decoder_names[DECODERS] = {"float", "fixed", "fixed, one window"};

/*
 * The 8-bit steps per amplitude put the input clip near the amplitude plus three noise
 * deviations of one copy, and the LLR scale puts the 6-bit clip near the amplitude of the
 * combined value plus two of its deviations, both at the floating-point decoder's FER 1e-2.
 * The HARQ point sends REP 1, then REP 4, and combines them in the HARQ model.
 */
static const rate_t rates[] = {{"1/3", 0x0001, 0x0001, 1, 0.25, 2.5, 4, 1, 32, 0, 1, 0},
                               {"8/9", 0xFEFE, 0x0005, 16, 3.75, 6.0, 8, 1, 32, 0, 1, 0},
                               {"1/6", 0x0001, 0x0001, 1, 0.25, 2.5, 3, 2, 24, 0, 0, 0},
                               {"1/12", 0x0001, 0x0001, 1, 0.25, 2.5, 2, 4, 16, 0, 0, 0},
                               {"1/3 REP 1 + REP 4", 0x0001, 0x0001, 1, 0.25, 2.5, 2, 4, 16, 1, 0,
                                0}};

#define RATES ((int)(sizeof(rates) / sizeof(rates[0])))

/* Duo-binary points, measured after the storage points so that those keep their frames */
static const rate_t duo_rates[] = {
    {"1/3 duo-binary", 0x0001, 0x0001, 1, 0.25, 2.5, 4, 1, 32, 0, 1, 1},
    {"8/9 duo-binary", 0xFEFE, 0x0005, 16, 3.0, 6.0, 8, 1, 32, 0, 1, 1}};

#define DUO_RATES ((int)(sizeof(duo_rates) / sizeof(duo_rates[0])))

/* HARQ storage scenarios, decoded with 8-bit and with 4-bit buffers */
enum { STORE_CHASE, STORE_IR, STORE_REP, STORE_WRONG };
enum { DEC_SUM8, DEC_CODE4 };

typedef struct {
  const char *name;
  int kind;
  int transmissions;
  int llr_scale;
  int steps;
  double first_db;
  double last_db;
} storage_t;

static const char *const storage_decoders[2] = {"8-bit", "4-bit"};

/*
 * Chase points put the 6-bit clip near the combined value as the rates above do. The last of
 * the four transmissions of STORE_WRONG is saturated against the sent bits, and every one of
 * them has the LLR scale of a single R = 8/9 copy. At a lower scale the saturated copy
 * outweighs the three good ones and no Eb/N0 decodes.
 */
static const storage_t storage[] = {{"chase 2 x 8/9", STORE_CHASE, 2, 4, 32, 4.0, 6.5},
                                    {"chase 4 x 8/9", STORE_CHASE, 4, 2, 32, 4.0, 6.5},
                                    {"chase 8 x 8/9", STORE_CHASE, 8, 1, 32, 4.0, 8.0},
                                    {"IR 8/9 + 1/3", STORE_IR, 2, 4, 32, 0.25, 2.5},
                                    {"1/3 REP 1 + REP 4", STORE_REP, 2, 2, 16, 0.25, 2.5},
                                    {"chase 4 x 8/9, last wrong", STORE_WRONG, 4, 8, 32, 14.0,
                                     21.75}};

#define STORES ((int)(sizeof(storage) / sizeof(storage[0])))

static long max_errors = 100;
static long max_frames = 30000;
static const char *only_points;

/*
 * The duo-binary points take their own permutation over the 512 couples. S = [3, 13, 27, 5]
 * gives two code words with one stream under the reference R = 2/3 masks for P 3 mod 4, and
 * under the R = 8/9 masks for P 1 mod 4. This set keeps both rules of a duo-binary set, has no
 * such pair under the 1/3, 2/3 and 8/9 masks, and its spread is 26 couples.
 */
static const int p_binary = 429;
static const int s_binary[4] = {3, 13, 27, 5};
static const int p_duo = 481;
static const int s_duo[4] = {34, 24, 30, 36};

static alf_code_t code_of(const rate_t *r) {
  alf_code_t c;

  memset(&c, 0, sizeof(c));
  c.k = K_FER;
  c.lanes = 32;
  c.p = r->code == ALF_CODE_DUO ? p_duo : p_binary;
  memcpy(c.s, r->code == ALF_CODE_DUO ? s_duo : s_binary, sizeof(c.s));
  c.data_mask = r->data_mask;
  c.parity_mask = r->parity_mask;
  c.period = r->period;
  c.ext_scale = 6;
  c.crc_len = 0;
  c.max_iter = ITERATIONS;
  c.et_en = 0;
  c.llr_scale = r->llr_scale;
  c.rep = r->rep;
  c.code = r->code;
  return c;
}

/* Quantize to 8 bits at the rate's steps per unit of received amplitude */
static void quantize(const double *llr, int n, double es_n0_db, int steps, int8_t *x) {
  double to_steps = 0.5 * steps * alf_es_n0_sigma2(es_n0_db);

  for (int j = 0; j < n; j++) {
    double v = llr[j] * to_steps;
    double r = v >= 0.0 ? floor(v + 0.5) : -floor(-v + 0.5);
    if (r > 127.0) r = 127.0;
    if (r < -128.0) r = -128.0;
    x[j] = (int8_t)r;
  }
}

/* Add the exact LLRs of every run of rep copies onto sum */
static void add_runs(const double *llr, int kept, int rep, double *sum) {
  for (int v = 0; v < kept; v++)
    for (int r = 0; r < rep; r++) sum[v] += llr[rep * v + r];
}

/* De-puncture soft values of the floating-point path */
static void depuncture_double(const alf_code_t *c, const double *tx, double *ys, double *yp1,
                              double *yp2) {
  int n = 0;

  for (int i = 0; i < c->k; i++) {
    int j = i % c->period;
    ys[i] = ((c->data_mask >> j) & 1) ? tx[n++] : 0.0;
    yp1[i] = 0.0;
    yp2[i] = 0.0;
    if ((c->parity_mask >> j) & 1) {
      yp1[i] = tx[n++];
      yp2[i] = tx[n++];
    }
  }
}

/* Count a frame error */
static int frame_wrong(const uint8_t *hd, const uint8_t *info, int k) {
  for (int i = 0; i < k; i++)
    if (hd[i] != info[i]) return 1;
  return 0;
}

/* Run every stride-th frame of one point until each decoder has its share of errors */
static void run_rate_share(int rate_index, point_t *pt, const int *active, int first, int stride) {
  const rate_t *r = rate_index < RATES ? &rates[rate_index]
                                       : &duo_rates[rate_index - RATES - STORES];
  alf_code_t c = code_of(r);
  alf_code_t single = c;
  alf_code_t one = c;
  int kept = alf_kept_len(&c);
  int n = alf_tx_len(&c);
  int sent = r->harq ? n + kept : n;
  double es_n0_db = pt->eb_n0_db + 10.0 * log10(2.0 * c.k / sent);
  long error_share = (max_errors + stride - 1) / stride;
  static uint8_t info[K_FER], s[K_FER], p1[K_FER], p2[K_FER], hd[K_FER];
  static uint8_t image[ALF_HARQ_HDR_BYTES + 3 * K_FER];
  static int8_t cs[K_FER], c1[K_FER], c2[K_FER], bits[REP_MAX_FER * 3 * K_FER];
  static int8_t x8[REP_MAX_FER * 3 * K_FER], chan[3 * K_FER];
  static int8_t ys[K_FER], yp1[K_FER], yp2[K_FER], hs[K_FER], h1[K_FER], h2[K_FER];
  static double llr[REP_MAX_FER * 3 * K_FER], sum[3 * K_FER];
  static double fs[K_FER], f1[K_FER], f2[K_FER];

  single.rep = 1;
  one.lanes = 1;
  for (long frame = first; frame < max_frames; frame += stride) {
    uint64_t state = 0x5EED000000000000ull ^ ((uint64_t)rate_index << 40) ^
                     ((uint64_t)(pt->eb_n0_db * 100.0 + 0.5) << 24) ^ (uint64_t)frame;
    int need[DECODERS], any = 0;
    alf_dec_result_t res;

    /* Retire a decoder once it has its errors */
    for (int d = 0; d < DECODERS; d++) {
      need[d] = active[d] && pt->errors[d] < error_share;
      any |= need[d];
    }
    if (!any) break;

    /* Encode and send one frame */
    for (int i = 0; i < c.k; i++) info[i] = (uint8_t)(alf_rand64(&state) >> 63);
    alf_encode(&c, info, s, p1, p2);
    for (int i = 0; i < c.k; i++) {
      cs[i] = (int8_t)s[i];
      c1[i] = (int8_t)p1[i];
      c2[i] = (int8_t)p2[i];
    }
    alf_puncture(&c, cs, c1, c2, bits);

    /* Send the REP 1 copy of a HARQ point first, then the repeated block */
    if (r->harq) {
      memcpy(bits + kept, bits, (size_t)kept);
      alf_repeat(&c, bits + kept, kept, bits + kept);
    } else {
      alf_repeat(&c, bits, kept, bits);
    }
    alf_awgn_qpsk(bits, sent, es_n0_db, &state, llr);

    /* Floating-point decoder on the exact sum of every copy */
    if (need[DEC_FLOAT]) {
      memset(sum, 0, sizeof(double) * (size_t)kept);
      if (r->harq) {
        add_runs(llr, kept, 1, sum);
        add_runs(llr + kept, kept, c.rep, sum);
      } else {
        add_runs(llr, kept, c.rep, sum);
      }
      depuncture_double(&c, sum, fs, f1, f2);
      alf_float_decode(&c, fs, f1, f2, ITERATIONS, c.ext_scale / 8.0, hd);
      pt->errors[DEC_FLOAT] += frame_wrong(hd, info, c.k);
      pt->frames[DEC_FLOAT]++;
    }

    /* Fixed-point model on 8-bit inputs, with the shipped windows and with one window */
    quantize(llr, sent, es_n0_db, r->steps, x8);
    if (r->harq) {
      alf_rate_recover(&single, x8, chan, NULL, NULL);
      alf_depuncture(&single, chan, hs, h1, h2);
      alf_harq_job(c.k, 0, 0, 1, ALF_HARQ_FMT_SUM8, NULL, hs, h1, h2, NULL, image);
      alf_rate_recover(&c, x8 + kept, chan, NULL, NULL);
      alf_depuncture(&c, chan, ys, yp1, yp2);
      alf_harq_job(c.k, 0, 1, 0, ALF_HARQ_FMT_SUM8, image, ys, yp1, yp2, NULL, NULL);
    } else {
      alf_rate_recover(&c, x8, chan, NULL, NULL);
      alf_depuncture(&c, chan, ys, yp1, yp2);
    }
    if (need[DEC_FIXED]) {
      alf_decode(&c, ys, yp1, yp2, hd, &res);
      pt->errors[DEC_FIXED] += frame_wrong(hd, info, c.k);
      pt->frames[DEC_FIXED]++;
    }
    if (need[DEC_ONE_WINDOW]) {
      alf_decode(&one, ys, yp1, yp2, hd, &res);
      pt->errors[DEC_ONE_WINDOW] += frame_wrong(hd, info, c.k);
      pt->frames[DEC_ONE_WINDOW]++;
    }
  }
}

/* Code of transmission t of a storage scenario */
static alf_code_t storage_code(const storage_t *st, int t) {
  rate_t r = {st->name, 0xFEFE, 0x0005, 16, 0.0, 0.0, st->llr_scale, 1, st->steps, 0, 0, 0};

  /* Send what the 1/3 entry adds to R = 8/9, or the 1/3 entry at REP 1, then REP 4 */
  if (st->kind == STORE_IR && t > 0) {
    r.data_mask = 0x0101;
    r.parity_mask = 0xFFFA;
  }
  if (st->kind == STORE_REP) {
    r.data_mask = 1;
    r.parity_mask = 1;
    r.period = 1;
    r.rep = t == 0 ? 1 : 4;
  }
  return code_of(&r);
}

static void run_storage_share(int index, point_t *pt, const int *active, int first, int stride) {
  const storage_t *st = &storage[index - RATES];
  alf_code_t c = storage_code(st, 0);
  int last = st->transmissions - 1;
  int sent = 0;
  double es_n0_db;
  long error_share = (max_errors + stride - 1) / stride;
  static uint8_t info[K_FER], s[K_FER], p1[K_FER], p2[K_FER], hd[K_FER];
  static uint8_t image[2][2][ALF_HARQ_HDR_BYTES + 3 * K_FER];
  static int8_t cs[K_FER], c1[K_FER], c2[K_FER], bits[ALF_REP_MAX * 3 * K_FER];
  static int8_t x8[ALF_REP_MAX * 3 * K_FER], chan[3 * K_FER];
  static int8_t fs[K_FER], f1[K_FER], f2[K_FER];
  static int8_t ys[2][K_FER], yp1[2][K_FER], yp2[2][K_FER];
  static double llr[ALF_REP_MAX * 3 * K_FER];

  /* Eb/N0 counts every transmission sent, the saturated one too */
  for (int t = 0; t <= last; t++) {
    alf_code_t tc = storage_code(st, t);
    sent += alf_tx_len(&tc);
  }
  es_n0_db = pt->eb_n0_db + 10.0 * log10(2.0 * c.k / sent);

  for (long frame = first; frame < max_frames; frame += stride) {
    uint64_t state = 0x5EED000000000000ull ^ ((uint64_t)index << 40) ^
                     ((uint64_t)(pt->eb_n0_db * 100.0 + 0.5) << 24) ^ (uint64_t)frame;
    int need[2], any = 0;
    alf_dec_result_t res;

    /* Retire a decoder once it has its errors */
    for (int d = 0; d < 2; d++) {
      need[d] = active[d] && pt->errors[d] < error_share;
      any |= need[d];
    }
    if (!any) break;

    /* Encode one frame */
    for (int i = 0; i < c.k; i++) info[i] = (uint8_t)(alf_rand64(&state) >> 63);
    alf_encode(&c, info, s, p1, p2);
    for (int i = 0; i < c.k; i++) {
      cs[i] = (int8_t)s[i];
      c1[i] = (int8_t)p1[i];
      c2[i] = (int8_t)p2[i];
    }

    /* Send every transmission and combine it in both formats */
    for (int t = 0; t <= last; t++) {
      alf_code_t tc = storage_code(st, t);
      int kept = alf_puncture(&tc, cs, c1, c2, bits);
      int n = alf_repeat(&tc, bits, kept, bits);

      if (st->kind == STORE_WRONG && t == last) {
        for (int j = 0; j < n; j++) x8[j] = (int8_t)(bits[j] ? 127 : -128);
      } else {
        alf_awgn_qpsk(bits, n, es_n0_db, &state, llr);
        quantize(llr, n, es_n0_db, st->steps, x8);
      }
      alf_rate_recover(&tc, x8, chan, NULL, NULL);
      alf_depuncture(&tc, chan, fs, f1, f2);
      for (int f = 0; f < 2; f++) {
        memcpy(ys[f], fs, sizeof(fs));
        memcpy(yp1[f], f1, sizeof(f1));
        memcpy(yp2[f], f2, sizeof(f2));
        alf_harq_job(c.k, 0, t > 0, t < last, f, image[f][t % 2], ys[f], yp1[f], yp2[f], NULL,
                     image[f][(t + 1) % 2]);
      }
    }

    /* Decode the last combination of each format */
    for (int d = 0; d < 2; d++) {
      if (!need[d]) continue;
      alf_decode(&c, ys[d], yp1[d], yp2[d], hd, &res);
      pt->errors[d] += frame_wrong(hd, info, c.k);
      pt->frames[d]++;
    }
  }
}

static void run_share(int index, point_t *pt, const int *active, int first, int stride) {
  if (index < RATES || index >= RATES + STORES) run_rate_share(index, pt, active, first, stride);
  else run_storage_share(index, pt, active, first, stride);
}

/* Run one point over all workers and add up their counts */
static int run_point(int rate_index, point_t *pt, const int *active, int workers) {
  pid_t pid[64];
  int fd[64];

  for (int w = 0; w < workers; w++) {
    int ends[2];
    if (pipe(ends) != 0) return -1;
    pid[w] = fork();
    if (pid[w] < 0) return -1;
    if (pid[w] == 0) {
      point_t part;
      memset(&part, 0, sizeof(part));
      part.eb_n0_db = pt->eb_n0_db;
      close(ends[0]);
      run_share(rate_index, &part, active, w, workers);
      if (write(ends[1], &part, sizeof(part)) != (ssize_t)sizeof(part)) _exit(1);
      _exit(0);
    }
    close(ends[1]);
    fd[w] = ends[0];
  }
  for (int w = 0; w < workers; w++) {
    point_t part;
    int status;
    ssize_t got = read(fd[w], &part, sizeof(part));
    close(fd[w]);
    if (waitpid(pid[w], &status, 0) != pid[w] || !WIFEXITED(status) ||
        WEXITSTATUS(status) != 0 || got != (ssize_t)sizeof(part))
      return -1;
    for (int d = 0; d < DECODERS; d++) {
      pt->frames[d] += part.frames[d];
      pt->errors[d] += part.errors[d];
    }
  }
  return 0;
}

static double fer_of(const point_t *pt, int dec) {
  return pt->frames[dec] > 0 ? (double)pt->errors[dec] / pt->frames[dec] : NAN;
}

/* Eb/N0 at the target FER, interpolated in the log domain */
static double crossing(const point_t *pts, int count, int dec) {
  for (int j = 1; j < count; j++) {
    double fa = fer_of(&pts[j - 1], dec);
    double fb = fer_of(&pts[j], dec);
    if (fa >= TARGET_FER && fb < TARGET_FER) {
      double la = log10(fa), lb = fb > 0.0 ? log10(fb) : log10(0.5 / pts[j].frames[dec]);
      double t = (la - log10(TARGET_FER)) / (la - lb);
      return pts[j - 1].eb_n0_db + t * (pts[j].eb_n0_db - pts[j - 1].eb_n0_db);
    }
  }
  return NAN;
}

/* Sweep upwards in 0.25 dB steps, each decoder until it is below the target FER */
static int sweep(int index, const char *name, double first_db, double last_db, int decoders,
                 const char *const *names, int workers, double *at, double *reached_db) {
  static point_t pts[MAX_POINTS];
  int count = 0;
  int active[DECODERS] = {0, 0, 0};
  time_t started = time(NULL);

  for (int d = 0; d < decoders; d++) active[d] = 1;
  for (double db = first_db; db <= last_db + 1e-9 && count < MAX_POINTS; db += 0.25) {
    point_t *pt = &pts[count++];
    int more = 0;

    memset(pt, 0, sizeof(*pt));
    pt->eb_n0_db = db;
    if (run_point(index, pt, active, workers) != 0) {
      printf("%s, Eb/N0 = %.2f dB: a worker did not finish\n", name, db);
      return -1;
    }
    printf("%s  Eb/N0 %5.2f dB", name, db);
    for (int d = 0; d < decoders; d++) {
      if (!active[d]) continue;
      printf("  %s %.3e (%ld/%ld)", names[d], fer_of(pt, d), pt->errors[d], pt->frames[d]);
      if (fer_of(pt, d) < TARGET_FER) active[d] = 0;
      more |= active[d];
    }
    printf("\n");
    fflush(stdout);
    if (!more) break;
  }

  for (int d = 0; d < decoders; d++) {
    at[d] = crossing(pts, count, d);
    printf("%s: FER 1e-2 at %.3f dB (%s)\n", name, at[d], names[d]);
  }
  *reached_db = pts[count - 1].eb_n0_db;
  printf("%s: %d points in %ld s\n", name, count, (long)(time(NULL) - started));
  return 0;
}

/* Sweep one rate point, 1 when it passes */
static int measure_rate(const rate_t *r, int index, int workers) {
  char name[64];
  double at[DECODERS], reached, gap;
  int ok;

  snprintf(name, sizeof(name), "R = %s", r->name);
  if (sweep(index, name, r->first_db, r->last_db, DECODERS, decoder_names, workers, at,
            &reached) != 0)
    return -1;
  printf("%s: one-window loss %.3f dB\n", name, at[DEC_ONE_WINDOW] - at[DEC_FLOAT]);
  gap = at[DEC_FIXED] - at[DEC_FLOAT];

  /* Only the required rates have a target, every point must find its crossings */
  if (r->required) {
    ok = !isnan(gap) && gap <= TARGET_GAP_DB;
    printf("%s: fixed-point loss %.3f dB, target %.1f dB: %s\n", name, gap, TARGET_GAP_DB,
           ok ? "pass" : "FAIL");
  } else {
    ok = !isnan(gap);
    printf("%s: fixed-point loss %.3f dB, no target: %s\n", name, gap,
           ok ? "measured" : "FAIL, no crossing");
  }
  fflush(stdout);
  return ok;
}

/* A fourth argument runs only the points whose name contains it */
static int selected(const char *name) {
  return only_points == NULL || strstr(name, only_points) != NULL;
}

int main(int argc, char **argv) {
  int workers = argc > 1 ? atoi(argv[1]) : 8;
  int fails = 0, passes = 0;
  time_t started = time(NULL);

  if (argc > 2) max_errors = atol(argv[2]);
  if (argc > 3) max_frames = atol(argv[3]);
  if (argc > 4) only_points = argv[4];
  if (workers < 1) workers = 1;
  if (workers > 64) workers = 64;
  printf("K = %d, %d iterations, early termination off, %ld frame errors or %ld frames a point,"
         " %d workers\n",
         K_FER, ITERATIONS, max_errors, max_frames, workers);
  fflush(stdout);

  for (int r = 0; r < RATES; r++) {
    int ok;
    if (!selected(rates[r].name)) continue;
    ok = measure_rate(&rates[r], r, workers);
    if (ok < 0) return 2;
    if (ok) passes++;
    else fails++;
  }

  /* HARQ storage: the loss of 4-bit buffers against 8-bit ones, no target */
  for (int j = 0; j < STORES; j++) {
    const storage_t *st = &storage[j];
    double at[DECODERS], reached;
    int ok;

    if (!selected(st->name)) continue;
    if (sweep(RATES + j, st->name, st->first_db, st->last_db, 2, storage_decoders, workers, at,
              &reached) != 0)
      return 2;

    /* A 4-bit decoder still above the target FER at the end of the sweep gives a bound */
    ok = !isnan(at[DEC_SUM8]);
    if (!ok)
      printf("%s: FAIL, no crossing of the 8-bit decoder\n", st->name);
    else if (isnan(at[DEC_CODE4]))
      printf("%s: 4-bit storage loss above %.3f dB, FER above 1e-2 up to %.2f dB, no target:"
             " measured\n",
             st->name, reached - at[DEC_SUM8], reached);
    else
      printf("%s: 4-bit storage loss %.3f dB, no target: measured\n", st->name,
             at[DEC_CODE4] - at[DEC_SUM8]);
    fflush(stdout);
    if (ok) passes++;
    else fails++;
  }

  /* Duo-binary rates against the floating-point duo-binary decoder */
  for (int r = 0; r < DUO_RATES; r++) {
    int ok;
    if (!selected(duo_rates[r].name)) continue;
    ok = measure_rate(&duo_rates[r], RATES + STORES + r, workers);
    if (ok < 0) return 2;
    if (ok) passes++;
    else fails++;
  }

  /* A filter that selects nothing runs no check */
  if (passes + fails == 0) {
    printf("no point selected\n");
    fails++;
  }
  printf("whole run in %ld s\n", (long)(time(NULL) - started));
  printf("%d passed, %d failed\n", passes, fails);
  return fails != 0;
}
