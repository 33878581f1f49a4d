`verilator_config
public_flat_rw -module "lntl_attn" -var "*"
public_flat_rw -module "fakeram7_256x256" -var "mem"
public_flat_rw -module "fakeram7_256x32" -var "mem"
public_flat_rw -module "lntl_seq" -var "*"
public_flat_rw -module "lntl_wmem" -var "scrub_ue"
public_flat_rw -module "lntl_wmem_scrub" -var "*"
public_flat_rw -module "lntl_kv_table" -var "*"
