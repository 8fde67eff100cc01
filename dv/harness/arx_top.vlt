`verilator_config

public_flat_rd -module "arx_top" -var "ffe_y"
public_flat_rd -module "arx_top" -var "ffe_valid"
public_flat_rd -module "arx_top" -var "slicer_dec"
public_flat_rd -module "arx_top" -var "slicer_err"
public_flat_rd -module "arx_top" -var "retime_y"
public_flat_rd -module "arx_top" -var "final_dec"
public_flat_rd -module "arx_top" -var "seq_state"
public_flat_rd -module "arx_top" -var "cdr_freq"
public_flat_rd -module "arx_top" -var "ingress_offset"
public_flat_rd -module "arx_top" -var "ingress_gain"
public_flat_rd -module "arx_top" -var "ingress_gain_tail"
public_flat_rd -module "arx_top" -var "table_version"
public_flat_rd -module "arx_top" -var "adapt_commit"
public_flat_rd -module "arx_top" -var "adapt_coef"
public_flat_rd -module "arx_top" -var "adapt_level"
public_flat_rd -module "arx_top" -var "adapt_rho"
public_flat_rd -module "arx_top" -var "adapt_blind"
public_flat_rd -module "arx_top" -var "cdr_ted"
public_flat_rd -module "arx_top" -var "cdr_ted_update"
public_flat_rd -module "arx_top" -var "slicer_trans"
public_flat_rd -module "arx_top" -var "ingress_sat_count"
public_flat_rd -module "arx_top" -var "slicer_err_sum"
public_flat_rd -module "arx_top" -var "scale_outer"
public_flat_rd -module "arx_top" -var "gain_steps"
public_flat_rd -module "arx_cdr" -var "rate_reg"
public_flat_rd -module "arx_cdr" -var "rate_valid_reg"
public_flat_rd -module "arx_cdr" -var "residual_reg"
