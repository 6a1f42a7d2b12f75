`verilator_config

// Tests reach every bench through its ports only
public_flat_rw -module "blr_tb_top" -var "*"
public_flat_rw -module "blr_post_tb" -var "*"
public_flat_rw -module "blr_dma_tb" -var "*"
public_flat_rw -module "blr_fmt_tb" -var "*"
public_flat_rw -module "blr_ingest_tb" -var "*"
public_flat_rw -module "blr_spad_tb_top" -var "*"
