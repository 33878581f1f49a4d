`verilator_config
public_flat_rw -module "lntl_attn" -var "*"
public_flat_rw -module "fakeram7_256x256" -var "mem"
public_flat_rw -module "fakeram7_256x32" -var "mem"
