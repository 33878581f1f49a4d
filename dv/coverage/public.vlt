`verilator_config
public_flat_rw -module "lntl_attn" -var "*"
public_flat_rw -module "fakeram7_256x256" -var "mem"
public_flat_rw -module "fakeram7_256x32" -var "mem"
public_flat_rw -module "lntl_seq" -var "*"
public_flat_rw -module "lntl_wmem" -var "scrub_ue"
public_flat_rw -module "lntl_wmem_scrub" -var "*"
public_flat_rw -module "lntl_kv_table" -var "*"
public_flat_rw -module "fakeram7_256x256" -var "ce_in"
public_flat_rw -module "fakeram7_256x256" -var "we_in"
public_flat_rw -module "fakeram7_256x256" -var "addr_in"
public_flat_rw -module "lntl_post" -var "*"
public_flat_rw -module "lntl_post_norm" -var "abort_i"
public_flat_rw -module "lntl_post_mask" -var "*"
public_flat_rw -module "lntl_kvpage" -var "pass_active_q"
public_flat_rw -module "lntl_kvpage" -var "pass_layer_q"
public_flat_rw -module "lntl_kv_repair" -var "*"
public_flat_rw -module "lntl_wmem_stream" -var "*"
public_flat_rw -module "lntl_csr" -var "count_q"
public_flat_rw -module "lntl_csr_log" -var "lost_q"
