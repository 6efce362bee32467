[tasks]
prove
no_rollback
progress
report
cover
cover_progress

[options]
prove: mode prove
no_rollback: mode prove
progress: mode prove
report: mode prove
cover: mode cover
cover: depth 24
cover_progress: mode cover
cover_progress: depth 24

[engines]
# -l cancels the anytime schedule that sby adds, whose slices are wall-clock time, so the
# search no longer changes with the load
prove: abc pdr -l
no_rollback: abc pdr -l
progress: abc pdr -l
report: abc pdr -l
cover: smtbmc yices
cover_progress: smtbmc yices

[script]
prove: read_slang -I . -G PROOF=0 -G CORE_HOLDS=0 cw_gate_formal.sv cw_gate.v cw_gate_rec.v cw_secded_enc.v cw_secded_dec.v --top cw_gate_formal
no_rollback: read_slang -I . -D CW_NO_ROLLBACK -G PROOF=0 -G CORE_HOLDS=0 cw_gate_formal.sv cw_gate.v cw_gate_rec.v cw_secded_enc.v cw_secded_dec.v --top cw_gate_formal
progress: read_slang -I . -G PROOF=1 cw_gate_formal.sv cw_gate.v cw_gate_rec.v cw_secded_enc.v cw_secded_dec.v --top cw_gate_formal
report: read_slang -I . -G PROOF=2 cw_gate_formal.sv cw_gate.v cw_gate_rec.v cw_secded_enc.v cw_secded_dec.v --top cw_gate_formal
cover: read_slang -I . -G PROOF=0 cw_gate_formal.sv cw_gate.v cw_gate_rec.v cw_secded_enc.v cw_secded_dec.v --top cw_gate_formal
cover_progress: read_slang -I . -G PROOF=1 cw_gate_formal.sv cw_gate.v cw_gate_rec.v cw_secded_enc.v cw_secded_dec.v --top cw_gate_formal
prep -top cw_gate_formal

[files]
cw_gate_formal.sv
../../rtl/bus/cw_gate.v
../../rtl/bus/cw_gate_rec.v
../../rtl/common/cw_secded_enc.v
../../rtl/common/cw_secded_dec.v
../../rtl/include/cw_params.vh
../../rtl/include/cw_regmap.vh
../../rtl/include/cw_tcm_defs.vh
