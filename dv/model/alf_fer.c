/* Fixed-point loss against the floating-point decoder */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/wait.h>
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
static const rate_t rates[] = {{"1/3", 0x0001, 0x0001, 1, 0.25, 2.5, 4, 1, 32, 0, 1},
                               {"8/9", 0xFEFE, 0x0005, 16, 3.75, 6.0, 8, 1, 32, 0, 1},
                               {"1/6", 0x0001, 0x0001, 1, 0.25, 2.5, 3, 2, 24, 0, 0},
                               {"1/12", 0x0001, 0x0001, 1, 0.25, 2.5, 2, 4, 16, 0, 0},
                               {"1/3 REP 1 + REP 4", 0x0001, 0x0001, 1, 0.25, 2.5, 2, 4, 16, 1, 0}};

#define RATES ((int)(sizeof(rates) / sizeof(rates[0])))

static long max_errors = 100;
static long max_frames = 30000;

static alf_code_t code_of(const rate_t *r) {
  alf_code_t c;

  memset(&c, 0, sizeof(c));
  c.k = K_FER;
  c.lanes = 32;
  c.p = 429;
  c.s[0] = 3;
  c.s[1] = 13;
  c.s[2] = 27;
  c.s[3] = 5;
  c.data_mask = r->data_mask;
  c.parity_mask = r->parity_mask;
  c.period = r->period;
  c.ext_scale = 6;
  c.crc_len = 0;
  c.max_iter = ITERATIONS;
  c.et_en = 0;
  c.llr_scale = r->llr_scale;
  c.rep = r->rep;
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
static void run_share(int rate_index, point_t *pt, const int *active, int first, int stride) {
  const rate_t *r = &rates[rate_index];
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

int main(int argc, char **argv) {
  static point_t pts[MAX_POINTS];
  int workers = argc > 1 ? atoi(argv[1]) : 8;
  int fails = 0, passes = 0;

  if (argc > 2) max_errors = atol(argv[2]);
  if (argc > 3) max_frames = atol(argv[3]);
  if (workers < 1) workers = 1;
  if (workers > 64) workers = 64;
  printf("K = %d, %d iterations, early termination off, %ld frame errors or %ld frames a point,"
         " %d workers\n",
         K_FER, ITERATIONS, max_errors, max_frames, workers);
  fflush(stdout);

  for (int r = 0; r < RATES; r++) {
    int count = 0;
    int active[DECODERS] = {1, 1, 1};
    double at[DECODERS], gap;
    int ok;

    /* Sweep upwards, each decoder until it is below the target FER */
    for (double db = rates[r].first_db; db <= rates[r].last_db + 1e-9 && count < MAX_POINTS;
         db += 0.25) {
      point_t *pt = &pts[count++];
      int more = 0;

      memset(pt, 0, sizeof(*pt));
      pt->eb_n0_db = db;
      if (run_point(r, pt, active, workers) != 0) {
        printf("R = %s, Eb/N0 = %.2f dB: a worker did not finish\n", rates[r].name, db);
        return 2;
      }
      printf("R = %s  Eb/N0 %5.2f dB", rates[r].name, db);
      for (int d = 0; d < DECODERS; d++) {
        if (!active[d]) continue;
        printf("  %s %.3e (%ld/%ld)", decoder_names[d], fer_of(pt, d), pt->errors[d],
               pt->frames[d]);
        if (fer_of(pt, d) < TARGET_FER) active[d] = 0;
        more |= active[d];
      }
      printf("\n");
      fflush(stdout);
      if (!more) break;
    }

    /* Compare the crossings */
    for (int d = 0; d < DECODERS; d++) {
      at[d] = crossing(pts, count, d);
      printf("R = %s: FER 1e-2 at %.3f dB (%s)\n", rates[r].name, at[d], decoder_names[d]);
    }
    printf("R = %s: one-window loss %.3f dB\n", rates[r].name, at[DEC_ONE_WINDOW] - at[DEC_FLOAT]);
    gap = at[DEC_FIXED] - at[DEC_FLOAT];

    /* Only the required rates have a target, every point must find its crossings */
    if (rates[r].required) {
      ok = !isnan(gap) && gap <= TARGET_GAP_DB;
      printf("R = %s: fixed-point loss %.3f dB, target %.1f dB: %s\n", rates[r].name, gap,
             TARGET_GAP_DB, ok ? "pass" : "FAIL");
    } else {
      ok = !isnan(gap);
      printf("R = %s: fixed-point loss %.3f dB, no target: %s\n", rates[r].name, gap,
             ok ? "measured" : "FAIL, no crossing");
    }
    fflush(stdout);
    if (ok) passes++;
    else fails++;
  }
  printf("%d passed, %d failed\n", passes, fails);
  return fails != 0;
}
