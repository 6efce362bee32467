[tasks]
record_stored
record_code
record
record_progress
secded
cover_record

[options]
record_stored: mode prove
record_code: mode prove
record_code: depth 2
record: mode prove
record_progress: mode prove
secded: mode prove
cover_record: mode cover
cover_record: depth 30

[engines]
# -l cancels the anytime schedule of sby, as in cw_gate.sby
record_stored: abc pdr -l
record_code: smtbmc yices
record: abc pdr -l
record_progress: abc pdr -l
secded: abc pdr -l
cover_record: smtbmc yices

[script]
record_stored: read_slang -I . -G PROOF=3 -G RECORD_PART=0 -G CORE_HOLDS=0 cw_gate_formal.sv cw_gate.v cw_gate_rec.v cw_secded_enc.v cw_secded_dec.v --top cw_gate_formal
record_code: read_slang -I . -G PROOF=3 -G RECORD_PART=2 -G CORE_HOLDS=0 cw_gate_formal.sv cw_gate.v cw_gate_rec.v cw_secded_enc.v cw_secded_dec.v --top cw_gate_formal
record: read_slang -I . -G PROOF=3 -G CORE_HOLDS=0 cw_gate_formal.sv cw_gate.v cw_gate_rec.v cw_secded_enc.v cw_secded_dec.v --top cw_gate_formal
record_progress: read_slang -I . -G PROOF=3 -G RECORD_PART=3 cw_gate_formal.sv cw_gate.v cw_gate_rec.v cw_secded_enc.v cw_secded_dec.v --top cw_gate_formal
secded: read_slang -I . -G PROOF=4 cw_gate_formal.sv cw_gate.v cw_gate_rec.v cw_secded_enc.v cw_secded_dec.v --top cw_gate_formal
cover_record: read_slang -I . -G PROOF=3 -G FAULTS=1 cw_gate_formal.sv cw_gate.v cw_gate_rec.v cw_secded_enc.v cw_secded_dec.v --top cw_gate_formal
prep -top cw_gate_formal
record_progress: cutpoint c:$driver$u_gate.g_record.u_rec.*
cover_record: tcl cw_gate_faults.tcl

[files]
cw_gate_formal.sv
cw_gate_faults.tcl
../../rtl/bus/cw_gate.v
../../rtl/bus/cw_gate_rec.v
../../rtl/common/cw_secded_enc.v
../../rtl/common/cw_secded_dec.v
../../rtl/include/cw_params.vh
../../rtl/include/cw_regmap.vh
../../rtl/include/cw_tcm_defs.vh
