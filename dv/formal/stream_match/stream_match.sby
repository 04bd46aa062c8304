[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top alf_stream_match_formal alf_pkg.sv alf_stream_match.sv alf_stream_match_props.sv alf_stream_match_formal.sv
prep -top alf_stream_match_formal

[files]
../../../rtl/common/alf_pkg.sv
../../../rtl/common/alf_stream_match.sv
alf_stream_match_props.sv
alf_stream_match_formal.sv
