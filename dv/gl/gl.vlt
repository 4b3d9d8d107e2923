`verilator_config
// The harness reads and flips the macro arrays of the checkpoint slots through VPI.
public_flat_rw -module "SRAM_1P_behavioral_bm_bist" -var "memory"
public_flat_rw -module "SRAM_2P_behavioral_bm_bist" -var "mem_arr"
