[tasks]
sequence
target
restore
undo
unwind
replay
replay_log
replay_kept
progress
escalate
limit
cover
cover_limit
cover_replay

[options]
sequence: mode prove
sequence: depth 4
target: mode prove
target: depth 4
restore: mode prove
restore: depth 4
undo: mode prove
undo: depth 4
unwind: mode prove
unwind: depth 4
replay: mode prove
replay_log: mode prove
replay_log: depth 4
replay_kept: mode prove
replay_kept: depth 4
replay: depth 4
progress: mode prove
progress: depth 4
escalate: mode prove
escalate: depth 4
limit: mode prove
limit: depth 4
cover: mode cover
cover: depth 40
cover_limit: mode cover
cover_limit: depth 40
cover_replay: mode cover
cover_replay: depth 32

[engines]
sequence: smtbmc yices
target: smtbmc yices
restore: smtbmc yices
undo: smtbmc yices
unwind: smtbmc yices
replay: smtbmc yices
replay_log: smtbmc yices
replay_kept: smtbmc yices
progress: smtbmc yices
escalate: smtbmc yices
limit: smtbmc yices
cover: smtbmc yices
cover_limit: smtbmc yices
cover_replay: smtbmc yices

[script]
sequence: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=0 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
target: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=5 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
restore: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=3 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
undo: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=8 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
unwind: read_slang -I . -D CW_FORMAL_FREE_DEPTH=4 -D CW_FORMAL_UNDO_KEPT -G PROOF=2 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
replay: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=6 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
replay_log: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=10 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
replay_kept: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=11 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
progress: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=7 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
escalate: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=1 -G LOG_ERRORS=1 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
limit: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=7 -G LIMIT=24 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
cover: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=4 -G LOG_ERRORS=1 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
cover_limit: read_slang -I . -D CW_FORMAL_FREE_RAM -G PROOF=4 -G LOG_ERRORS=1 -G LIMIT=24 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
cover_replay: read_slang -I . -D CW_FORMAL_FREE_DEPTH=8 -G PROOF=9 -G LOG_ERRORS=1 cw_recovery_formal.sv cw_recovery.v cw_ckpt.v cw_ckpt_shadow.v cw_ckpt_csr.v cw_undo_log.v cw_replay_log.v cw_rb_ctl.v cw_ram_sp_flip.sv cw_secded_enc.v cw_secded_dec.v --top cw_recovery_formal
prep -top cw_recovery_formal
setundef -undriven -anyseq
opt_dff
dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE
opt_dff
opt_clean
opt -full
setundef -anyconst
techmap
opt -fast
setundef -anyconst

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
../../rtl/include/cw_regmap.vh
