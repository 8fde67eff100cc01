`verilator_config

// observation points of the harness, gathered into vectors by observe.py
public_flat_rd -module "arx_top" -var "ffe_y"
public_flat_rd -module "arx_top" -var "ffe_valid"
public_flat_rd -module "arx_top" -var "slicer_dec"
public_flat_rd -module "arx_top" -var "retime_y"
public_flat_rd -module "arx_top" -var "final_dec"
public_flat_rd -module "arx_top" -var "seq_state"
public_flat_rd -module "arx_top" -var "cdr_freq"
