[tasks]
bit
llr

[options]
mode prove

[engines]
abc pdr

[script]
bit: read_slang -D SYNTHESIS --top alf_enc_match_formal alf_pkg.sv alf_enc_pkg.sv alf_enc_match.sv alf_match_progress_props.sv alf_enc_match_formal.sv
bit: prep -top alf_enc_match_formal
llr: read_slang -D SYNTHESIS --top alf_rr_match_formal alf_pkg.sv alf_front_pkg.sv alf_ram_1r1w.sv alf_rr_plan.sv alf_rr_match.sv alf_match_progress_props.sv alf_rr_match_formal.sv
llr: prep -top alf_rr_match_formal

[files]
../../../rtl/common/alf_pkg.sv
../../../rtl/enc/alf_enc_pkg.sv
../../../rtl/enc/alf_enc_match.sv
../../../rtl/common/alf_ram_1r1w.sv
../../../rtl/front/alf_front_pkg.sv
../../../rtl/front/alf_rr_plan.sv
../../../rtl/front/alf_rr_match.sv
alf_match_progress_props.sv
alf_enc_match_formal.sv
alf_rr_match_formal.sv
