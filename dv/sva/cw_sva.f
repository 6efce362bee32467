dv/sva/cw_core_chk.sv
dv/sva/cw_core_leaf_chk.sv
dv/sva/cw_tcm_chk.sv
dv/sva/cw_gate_chk.sv
dv/sva/cw_gate_formal_chk.sv
dv/sva/cw_axi_chk.sv
dv/sva/cw_apb_chk.sv
dv/sva/cw_fault_chk.sv
dv/sva/cw_wdg_chk.sv
dv/sva/cw_gate_rec_chk.sv
dv/sva/cw_gate_rec_code_chk.sv
dv/sva/cw_bus_bind.sv
dv/sva/cw_lockstep_chk.sv
dv/sva/cw_top_chk.sv
dv/sva/cw_ckpt_chk.sv
dv/sva/cw_undo_log_chk.sv
dv/sva/cw_replay_log_chk.sv
dv/sva/cw_rb_ctl_chk.sv
dv/sva/cw_recovery_chk.sv
dv/sva/cw_recovery_formal_chk.sv
dv/sva/cw_cover_chk.sv
