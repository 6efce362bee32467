[tasks]
sequence
progress
target
undo
replay
escalate
unwind
restore
cover
cover_limit

[options]
sequence: mode prove
progress: mode bmc
progress: depth 100
target: mode prove
undo: mode bmc
undo: depth 100
replay: mode bmc
replay: depth 100
escalate: mode bmc
escalate: depth 100
unwind: mode bmc
unwind: depth 100
restore: mode bmc
restore: depth 100
sequence: aigsmt none
progress: aigsmt none
target: aigsmt none
undo: aigsmt none
replay: aigsmt none
escalate: aigsmt none
unwind: aigsmt none
restore: aigsmt none
cover: mode cover
cover: depth 110
cover_limit: mode cover
cover_limit: depth 40

[engines]
sequence: abc pdr
progress: abc bmc3
target: abc pdr
undo: abc bmc3
replay: abc bmc3
escalate: abc bmc3
unwind: abc bmc3
restore: abc bmc3
cover: smtbmc yices
cover_limit: smtbmc yices

[script]
sequence: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=0 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
progress: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=7 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
undo: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=8 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
target: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=5 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
replay: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=6 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
escalate: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=1 -G LOG_ERRORS=1 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
unwind: read_slang -I . -D CW_FORMAL_FREE_DEPTH=4 -G PROOF=2 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
restore: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=3 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
cover: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=4 -G LOG_ERRORS=1 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
cover_limit: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=4 -G LOG_ERRORS=1 -G LIMIT=24 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
prep -top cw_recovery_formal
setundef -undriven -anyseq
opt_dff
dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE
opt_dff
opt_clean
opt -full
setundef -anyconst
restore: techmap
restore: opt -fast
restore: setundef -anyconst

[files]
cw_recovery_formal.sv
cw_ram_sp_flip.sv
../../rtl/recovery/cw_recovery.v
../../rtl/recovery/cw_ckpt.v
../../rtl/recovery/cw_ckpt_shadow.v
../../rtl/recovery/cw_ckpt_csr.v
../../rtl/recovery/cw_undo_log.v
../../rtl/recovery/cw_replay_log.v
../../rtl/recovery/cw_rb_ctl.v
../../rtl/common/cw_secded_enc.v
../../rtl/common/cw_secded_dec.v
../../rtl/include/cw_params.vh
../../rtl/include/cw_arch.vh
../../rtl/include/cw_tcm_defs.vh
../../rtl/include/cw_recovery.vh
