[tasks]
forward_lemmas
forward_spread
forward_candidates
forward_metric
backward_lemmas
backward_spread
backward_candidates
backward_metric

[options]
mode bmc
depth 4

[engines]
smtbmc bitwuzla

[script]
forward_lemmas: read_slang --unroll-limit=200000 -D FORMAL --top alf_acs_r4_formal -G BACKWARD=0 -G CHECK=0 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_r4_formal.sv
forward_spread: read_slang --unroll-limit=200000 -D FORMAL --top alf_acs_r4_formal -G BACKWARD=0 -G CHECK=1 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_r4_formal.sv
forward_candidates: read_slang --unroll-limit=200000 -D FORMAL --top alf_acs_r4_formal -G BACKWARD=0 -G CHECK=2 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_r4_formal.sv
forward_metric: read_slang --unroll-limit=200000 -D FORMAL --top alf_acs_r4_formal -G BACKWARD=0 -G CHECK=3 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_r4_formal.sv
backward_lemmas: read_slang --unroll-limit=200000 -D FORMAL --top alf_acs_r4_formal -G BACKWARD=1 -G CHECK=0 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_r4_formal.sv
backward_spread: read_slang --unroll-limit=200000 -D FORMAL --top alf_acs_r4_formal -G BACKWARD=1 -G CHECK=1 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_r4_formal.sv
backward_candidates: read_slang --unroll-limit=200000 -D FORMAL --top alf_acs_r4_formal -G BACKWARD=1 -G CHECK=2 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_r4_formal.sv
backward_metric: read_slang --unroll-limit=200000 -D FORMAL --top alf_acs_r4_formal -G BACKWARD=1 -G CHECK=3 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_r4_formal.sv
prep -top alf_acs_r4_formal

[files]
rtl/common/alf_pkg.sv
rtl/lane/alf_lane_pkg.sv
rtl/lane/alf_branch_r4.sv
rtl/lane/alf_acs_r4.sv
dv/unit/lane/formal/alf_acs_r4_formal.sv
