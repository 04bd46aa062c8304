// Decoder engine local types

package alf_engine_pkg;
  import alf_pkg::*;

  // Control pipeline stages, counted from the cycle of adv
  localparam int ST_ADDR = 1;
  localparam int ST_READ = 2;
  localparam int ST_LANE = 3;
  localparam int ST_MET = ST_LANE + LANE_MET_LAT;
  localparam int ST_EXT = ST_LANE + LANE_EXT_LAT;
  localparam int ST_WR = ST_EXT + BANK_NET_LAT;
  localparam int CTL_DEPTH = ST_WR + 1;

  // Idle cycles between the two halves of the schedule, so that the metric stacks can forward
  localparam int MID_GAP = 2;

  // Warm-up radix-4 steps in front of each recursion, G = 16 trellis steps
  localparam int WARM_STEPS = 8;

  // Cycles of a half-iteration beyond W
  localparam int HALF_EXTRA = WARM_STEPS + MID_GAP + ST_WR - 1;

  // Step control word, one per adv. A warm-up step carries its warm-up cycle in step, any other
  // step its cycle of the X schedule.
  typedef struct packed {
    logic           valid;
    logic           warm;
    logic           second;
    logic           first;
    logic           capt;
    logic           d2;
    logic           iter1;
    logic [K_W-1:0] step;
  } eng_step_t;

  // Finished block waiting for its output
  typedef struct packed {
    alf_job_t          job;
    logic              decoded;
    logic [7:0]        status;
    logic [ITER_W-1:0] iterations;
    logic              hd_buf;
    logic [K_W-1:0]    quads;
    logic [K_W-1:0]    beats;
  } eng_rec_t;

  // Decode bound T(K, I) of a block from its own W, 2*I*(W + 24) + 40 cycles
  function automatic logic [TIME_W+3:0] block_bound(logic [K_W-1:0] win_steps,
                                                    logic [ITER_W-1:0] iters);
    logic [TIME_W+3:0] half_time;
    half_time = (TIME_W + 4)'(win_steps) + (TIME_W + 4)'(HALF_LAT);
    return (TIME_W + 4)'(iters) * half_time * 2 + (TIME_W + 4)'(BLOCK_OVH);
  endfunction

endpackage
