`verilator_config
public_flat_rw -module "lntl_afc" -var "*"
