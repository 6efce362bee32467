`verilator_config
// handles for the smoke test's alarm injection
public_flat_rw -module "cw_skew" -var "skew_stage_q"
public_flat_rw -module "cw_dcls_top" -var "cmp_alarm"
public_flat_rw -module "cw_dcls_top" -var "main_dev_req_valid"
