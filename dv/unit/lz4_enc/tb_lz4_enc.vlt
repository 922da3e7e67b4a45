`verilator_config
public_flat_rd -module "bic_lz4_enc" -var "advance"
public_flat_rd -module "bic_lz4_enc_hash" -var "eligible"
public_flat_rd -module "bic_lz4_enc_hash" -var "winner"
