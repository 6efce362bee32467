`verilator_config
// handles for the smoke test's alarm injection
public_flat_rw -module "cw_skew" -var "skew_stage_q"
public_flat_rw -module "cw_dcls_top" -var "cmp_alarm"
public_flat_rw -module "cw_dcls_top" -var "main_dev_req_valid"
public_flat_rw -module "cw_dcls_top" -var "main_ctl_halt"
public_flat_rw -module "cw_bus_regs" -var "gate_mst_req_valid"
public_flat_rw -module "cw_bus_regs" -var "gate_reg_req_valid"
// nets held stuck to show that no single one lets a store out
forceable -module "cw_dcls_top" -var "cmp_alarm"
forceable -module "cw_lockstep_pair" -var "cmp_pass_commit"
forceable -module "cw_lockstep_pair" -var "cmp_pass_drop"
