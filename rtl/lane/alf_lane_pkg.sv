// SISO lane trellis helpers

package alf_lane_pkg;

  import alf_pkg::*;

  // Radix-4 sizes
  localparam int NUM_CANDIDATES = 4;
  localparam int NUM_PATHS = NUM_STATES * NUM_CANDIDATES;
  localparam int NUM_BRANCHES = 16;

  // Datapath widths
  localparam int BM_W = LU_W + 1;
  localparam int PATH_W = SM_W + 1;
  localparam int LLR_W = SM_W + 2;
  localparam int LE_W = LLR_W + 1;
  localparam int SCALED_W = LE_W + 5;
  localparam int SUM_W = SCALED_W - 2;

  // Input and metric bounds
  localparam int LU_MAX = 158;
  localparam int CH_MAX = 31;
  localparam int EXT_MAX = 127;
  localparam int SPREAD_SETTLED = 567;
  localparam int SPREAD_FIRST = 945;
  localparam int CANDIDATE_GAP = 1323;
  localparam int STEP_SPREAD = LU_MAX + CH_MAX;

  // Trellis distance of every state pair, up to three steps
  localparam int DISTANCE_W = 2;
  typedef logic [NUM_STATES-1:0][NUM_STATES-1:0][DISTANCE_W-1:0] distance_t;

  function automatic int trellis_next(int state, int u);
    int s1;
    int s2;
    int s3;
    int a;
    s1 = (state >> 2) & 1;
    s2 = (state >> 1) & 1;
    s3 = state & 1;
    a  = u ^ s2 ^ s3;
    return 4 * a + 2 * s1 + s2;
  endfunction

  function automatic int trellis_parity(int state, int u);
    int s1;
    int s2;
    int s3;
    s1 = (state >> 2) & 1;
    s2 = (state >> 1) & 1;
    s3 = state & 1;
    return u ^ s2 ^ s3 ^ s1 ^ s3;
  endfunction

  // One-step metric of the branch labelled {u, p}
  function automatic logic [BM_W-1:0] step_metric(logic [BM_W-1:0] sum, logic signed [LU_W-1:0] lu,
                                                  logic signed [CH_W-1:0] lp, int u, int p);
    if (u == 0 && p == 0) return sum;
    if (u == 0) return BM_W'(lu);
    if (p == 0) return BM_W'(lp);
    return '0;
  endfunction

  // Path index 4*s + 2*u0 + u1 names the two steps taken from state s
  function automatic int path_origin(int path);
    return path >> 2;
  endfunction

  function automatic int path_middle(int path);
    return trellis_next(path_origin(path), (path >> 1) & 1);
  endfunction

  function automatic int path_end(int path);
    return trellis_next(path_middle(path), path & 1);
  endfunction

  // Branch index {u0, p0, u1, p1}
  function automatic int path_branch(int path);
    int u0;
    int u1;
    int p0;
    int p1;
    u0 = (path >> 1) & 1;
    u1 = path & 1;
    p0 = trellis_parity(path_origin(path), u0);
    p1 = trellis_parity(path_middle(path), u1);
    return 8 * u0 + 4 * p0 + 2 * u1 + p1;
  endfunction

  // Path of the given rank among those ending in a state
  function automatic int path_into(int state, int rank);
    int count;
    int found;
    count = 0;
    found = 0;
    for (int path = 0; path < NUM_PATHS; path++) begin
      if (path_end(path) == state) begin
        if (count == rank) found = path;
        count++;
      end
    end
    return found;
  endfunction

  // Trellis distance d(x, y) bounds the metric difference of states x and y by
  // STEP_SPREAD * (d + 2) in every vector a recursion reaches from a settled start. It is the least
  // fixed point of d(x, y) = 1 + max over the sources s of y of min over the sources r of x of
  // d(r, s), where the sources are the predecessors forward and the successors backward.
  function automatic distance_t trellis_distance(bit backward);
    int source[2*NUM_STATES];
    int found;
    int nearest;
    int farthest;
    distance_t distance;
    distance_t previous;

    // List the two sources of every state
    for (int state = 0; state < NUM_STATES; state++) begin
      found = 0;
      for (int other = 0; other < NUM_STATES; other++) begin
        for (int u = 0; u < 2; u++) begin
          if (backward ? trellis_next(state, u) == other : trellis_next(other, u) == state) begin
            source[2*state+found] = other;
            found++;
          end
        end
      end
    end

    // Iterate from zero to the fixed point
    distance = '0;
    for (int round = 0; round < NUM_STATES; round++) begin
      previous = distance;
      for (int first = 0; first < NUM_STATES; first++) begin
        for (int second = 0; second < NUM_STATES; second++) begin
          farthest = 0;
          for (int own = 0; own < 2; own++) begin
            nearest = 3;
            for (int other = 0; other < 2; other++) begin
              if (int'(previous[source[2*first+other]][source[2*second+own]]) < nearest) begin
                nearest = int'(previous[source[2*first+other]][source[2*second+own]]);
              end
            end
            if (nearest > farthest) farthest = nearest;
          end
          distance[first][second] = first == second ? '0 : DISTANCE_W'(farthest + 1);
        end
      end
    end
    return distance;
  endfunction

  // Metric difference bound of a state pair
  function automatic int pair_spread(distance_t distance, int first, int second);
    if (first == second) return 0;
    return STEP_SPREAD * (int'(distance[first][second]) + 2);
  endfunction

endpackage
