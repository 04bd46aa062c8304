[tasks]
forward_0
forward_1
forward_2
forward_3
forward_4
forward_5
forward_6
forward_7
backward_0
backward_1
backward_2
backward_3
backward_4
backward_5
backward_6
backward_7
duo_forward_0
duo_forward_1
duo_forward_2
duo_forward_3
duo_forward_4
duo_forward_5
duo_forward_6
duo_forward_7
duo_backward_0
duo_backward_1
duo_backward_2
duo_backward_3
duo_backward_4
duo_backward_5
duo_backward_6
duo_backward_7

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
forward_0: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=0 -G GROUP=0 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
forward_1: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=0 -G GROUP=1 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
forward_2: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=0 -G GROUP=2 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
forward_3: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=0 -G GROUP=3 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
forward_4: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=0 -G GROUP=4 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
forward_5: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=0 -G GROUP=5 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
forward_6: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=0 -G GROUP=6 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
forward_7: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=0 -G GROUP=7 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
backward_0: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=0 -G GROUP=0 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
backward_1: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=0 -G GROUP=1 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
backward_2: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=0 -G GROUP=2 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
backward_3: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=0 -G GROUP=3 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
backward_4: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=0 -G GROUP=4 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
backward_5: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=0 -G GROUP=5 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
backward_6: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=0 -G GROUP=6 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
backward_7: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=0 -G GROUP=7 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_forward_0: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=1 -G GROUP=0 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_forward_1: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=1 -G GROUP=1 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_forward_2: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=1 -G GROUP=2 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_forward_3: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=1 -G GROUP=3 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_forward_4: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=1 -G GROUP=4 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_forward_5: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=1 -G GROUP=5 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_forward_6: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=1 -G GROUP=6 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_forward_7: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=0 -G DUO=1 -G GROUP=7 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_backward_0: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=1 -G GROUP=0 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_backward_1: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=1 -G GROUP=1 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_backward_2: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=1 -G GROUP=2 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_backward_3: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=1 -G GROUP=3 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_backward_4: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=1 -G GROUP=4 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_backward_5: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=1 -G GROUP=5 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_backward_6: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=1 -G GROUP=6 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
duo_backward_7: read_slang --unroll-limit=100000 -D FORMAL --top alf_acs_spread_formal -G BACKWARD=1 -G DUO=1 -G GROUP=7 alf_pkg.sv alf_lane_pkg.sv alf_branch_r4.sv alf_acs_r4.sv alf_acs_spread_formal.sv
prep -top alf_acs_spread_formal

[files]
../../../rtl/common/alf_pkg.sv
../../../rtl/lane/alf_lane_pkg.sv
../../../rtl/lane/alf_branch_r4.sv
../../../rtl/lane/alf_acs_r4.sv
alf_acs_spread_formal.sv
