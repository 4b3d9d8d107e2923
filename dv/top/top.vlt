`verilator_config
// The harness reads and flips RAM words and the held command words through VPI.
public_flat_rw -module "flm_ram_1p" -var "mem"
public_flat_rw -module "flm_ram_1r1w" -var "mem"
public_flat_rw -module "flm_cb_cmd" -var "cmd_word_q"
public_flat_rw -module "flm_cb_cmd" -var "page_par_q"
// The page rule tests flip the per-entry flags that decide whether a write holds a page.
public_flat_rw -module "flm_cb_write" -var "error_burst_q"
public_flat_rw -module "flm_cb_write" -var "split_q"
public_flat_rw -module "flm_cb_write" -var "split_n_q"
public_flat_rw -module "flm_cb_done" -var "done_q"
public_flat_rw -module "flm_cb_done" -var "done_n_q"
public_flat_rw -module "flm_cb_release" -var "rel_bad_q"
// The self-test tests read the stage-2 slice flags and the guardian disagreement registers.
public_flat_rd -module "flm_comparator" -var "raw_q"
public_flat_rd -module "flm_can_guardian" -var "disagree_q"
