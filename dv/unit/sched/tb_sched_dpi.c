/* Reference model calls for the scheduler testbench */
#include <string.h>

#include "alf_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Fill the fields that the checks read */
static void code_of(alf_code_t *c, int k, int lanes, int code, int p, int s0, int s1, int s2,
                    int s3) {
  memset(c, 0, sizeof(*c));
  c->k = k;
  c->lanes = lanes;
  c->code = code;
  c->p = p;
  c->s[0] = s0;
  c->s[1] = s1;
  c->s[2] = s2;
  c->s[3] = s3;
}

/* K, CODE and permutation checks of the model, OK or a status */
int tb_sched_model_status(int k, int lanes, int code, int p, int s0, int s1, int s2, int s3) {
  alf_code_t c;
  code_of(&c, k, lanes, code, p, s0, s1, s2, s3);
  return alf_job_status(&c);
}

/* Windows M and steps or couples W of a job */
int tb_sched_model_windows(int k, int lanes, int code) {
  alf_code_t c;
  code_of(&c, k, lanes, code, 1, 0, 1, 2, 3);
  return alf_job_windows(&c);
}

int tb_sched_model_win_steps(int k, int lanes, int code) {
  alf_code_t c;
  code_of(&c, k, lanes, code, 1, 0, 1, 2, 3);
  return alf_job_win_steps(&c);
}

#ifdef __cplusplus
}
#endif
