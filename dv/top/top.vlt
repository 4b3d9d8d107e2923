`verilator_config
// The harness reads and flips RAM words through VPI.
public_flat_rw -module "flm_ram_1p" -var "mem"
public_flat_rw -module "flm_ram_1r1w" -var "mem"
