[tasks]
progress
late

[options]
mode prove
late: depth 3

[engines]
progress: abc pdr
late: smtbmc yices

[script]
read_slang -D SYNTHESIS --top alf_stream_match_formal alf_pkg.sv alf_stream_match.sv alf_stream_match_props.sv alf_stream_match_formal.sv
hierarchy -top alf_stream_match_formal
# Progress counts an excused late beat as a beat of the head's packet, so it holds whatever the
# kept entries hold, and its task leaves them free
progress: cutpoint w:u_dut.late_valid w:u_dut.late_user w:u_dut.late_some w:u_dut.late_long w:u_dut.late_rest w:u_dut.late_more w:u_dut.late_left
progress: chformal -remove c:*a_excused_bound c:*a_rest_kept c:*a_packet_left c:*a_kept_failures c:*a_kept_on_failure c:*a_no_duplicate c:*a_removed_on_match c:*a_late_not_outstanding c:*a_owner_kept
late: chformal -remove c:*a_progress c:*a_answer_open
prep -top alf_stream_match_formal

[files]
../../../rtl/common/alf_pkg.sv
../../../rtl/common/alf_stream_match.sv
alf_stream_match_props.sv
alf_stream_match_formal.sv
