`verilator_config

// Upset targets are reached by name through VPI, so they must stay writable.
public_flat_rw -module "lh_fft*" -var "*_q"
public_flat_rw -module "lh_of*" -var "*_q"
public_flat_rw -module "lh_fifo*" -var "*_q"
public_flat_rw -module "lh_ram_*_model" -var "*_q"
