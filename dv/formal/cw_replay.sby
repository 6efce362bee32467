[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 32

[engines]
# -l cancels the anytime schedule of sby, as in cw_gate.sby
prove: abc pdr -l
cover: smtbmc yices

[script]
read_slang -I . cw_replay_formal.sv cw_replay_log.v cw_ram_sp.v cw_secded_enc.v cw_secded_dec.v --top cw_replay_formal
prep -top cw_replay_formal

[files]
cw_replay_formal.sv
../../rtl/recovery/cw_replay_log.v
../../rtl/common/cw_ram_sp.v
../../rtl/common/cw_secded_enc.v
../../rtl/common/cw_secded_dec.v
../../rtl/include/cw_params.vh
../../rtl/include/cw_arch.vh
../../rtl/include/cw_tcm_defs.vh
../../rtl/include/cw_recovery.vh
