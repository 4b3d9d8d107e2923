// Unit testbench of the detection path from the lockstep shell and guardians to fault collection.
module tb_comparator;
  import flm_pkg::*;

  // Cycle and bit indices are plain integers, and a few status outputs of the design are
  // observed only in waveforms, so unused bits are waived for the testbench.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam flm_cfg_t Cfg = FLM_CFG_DEFAULT;
  localparam int unsigned Stagger = Cfg.stagger;
  localparam int unsigned InjectBitW = 8;
  localparam int unsigned PadW = 144;
  localparam int unsigned Hist = 8;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned RearmDelay = 10;
  localparam int unsigned Units = NUM_SLICES + CAN_CH;  // self-test units, slices first
  localparam int unsigned InjectDelay = 2;  // st_start to the first injection
  localparam int unsigned CheckDelay = 2;  // injection to the check seen by fault collection
  localparam int unsigned DoneBound = 4;  // last check to st_done
  localparam int unsigned MaxEpisodes = 48;  // recoveries that the guardian state sweep may take

  typedef logic [PadW-1:0] slice_vec_t;
  typedef slice_vec_t [NUM_SLICES-1:0] bundle_t;

  typedef enum int {
    M_IDLE,
    M_OPEN,
    M_ARMED,
    M_RS_OPEN,  // resynchronization from its commit to the re-arm
    M_RS_ARMED  // resynchronization from the re-arm to the release
  } model_phase_e;

  typedef enum int {
    P_IDLE,
    P_RECOV,
    P_FATAL
  } model_pattern_e;

  // CLOCK AND SCOREBOARD
  logic clk;
  logic rst_n;
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned errors = 0;
  int unsigned seed = 1;
  string case_name = "";
  string only = "";

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(input string what);
    errors++;
    if (errors < 40) $display("FAIL [%s] cycle %0d: %s", case_name, cycle, what);
  endfunction

  function automatic int unsigned width_of(input int unsigned slice);
    case (slice)
      int'(SLICE_AW):     return $bits(axi_ax_t) + 1;
      int'(SLICE_AR):     return $bits(axi_ax_t) + 1;
      int'(SLICE_W):      return $bits(axi_w_t) + 1;
      int'(SLICE_READY):  return 2;
      int'(SLICE_TCM):    return $bits(tcm_req_t);
      int'(SLICE_RETIRE): return $bits(retire_t);
      int'(SLICE_CAN):    return CAN_CH;
      default:            return $bits(core_stat_t);
    endcase
  endfunction

  function automatic slice_vec_t width_mask(input int unsigned slice);
    return (slice_vec_t'(1) << width_of(slice)) - slice_vec_t'(1);
  endfunction

  function automatic slice_vec_t random_slice(input int unsigned slice);
    slice_vec_t v;
    v = '0;
    for (int i = 0; i < PadW / 32 + 1; i++) v = {v[PadW-33:0], 32'($urandom)};
    return v & width_mask(slice);
  endfunction

  // A half in reset drives zeros, except the CAN TX of its controller copies, which stays
  // recessive because the copies are not reset with the half.
  function automatic slice_vec_t idle_slice(input int unsigned slice);
    return slice == int'(SLICE_CAN) ? width_mask(slice) : '0;
  endfunction

  // DUT SIGNALS
  flm_regcfg_t cfg;
  axi_req_t main_axi_req;
  tcm_req_t main_tcm_req;
  retire_t main_retire;
  core_stat_t main_stat;
  logic [CAN_CH-1:0] main_can_tx;
  axi_req_t chk_axi_req;
  tcm_req_t chk_tcm_req;
  retire_t chk_retire;
  core_stat_t chk_stat;
  logic [CAN_CH-1:0] chk_can_tx;

  axi_rsp_t main_axi_rsp;
  tcm_rsp_t main_tcm_rsp;
  core_ctrl_t main_ctrl;
  logic [IRQ_W-1:0] irq_sync;
  logic [CAN_CH-1:0] main_can_rx;
  logic [CAN_CH-1:0] gd_restart;
  can_reg_req_t main_can_reg;
  axi_rsp_t chk_axi_rsp_in;
  tcm_mem_rsp_t chk_tcm_mem_rsp;
  logic half_rst_req;
  logic irq_mask;

  // Guardian outputs toward the detection path. Tests of fault collection alone drive them
  // from the testbench, and the self-test cases take them from the guardians.
  bit gd_live;
  logic [CAN_CH-1:0] tb_gd_mask;
  logic [CAN_CH-1:0] tb_gd_disagree;
  logic tb_gd_repeat;
  logic [CAN_CH-1:0] gd_mask;
  logic [CAN_CH-1:0] gd_disagree;
  logic gd_repeat;
  logic [CAN_CH-1:0] gd_bus_idle;
  logic [CAN_CH-1:0] gd_armed;
  logic [CAN_CH-1:0] gd_st_disagree;
  logic [CAN_CH-1:0] gd_st_compare;
  logic [CAN_CH-1:0] gd_chk_flip;  // upset of the checker TX at the guardian input only
  logic [CAN_CH-1:0] guard_txd;
  logic [CAN_CH-1:0] guard_rxd;
  logic [CAN_CH-1:0] guard_disagree;
  logic guard_repeat;
  logic [CAN_CH-1:0] guard_mask;
  logic [CAN_CH-1:0] guard_bus_idle;
  logic [CAN_CH-1:0] guard_restart;

  logic log_ue;
  logic log_ce;
  logic slot_ce;
  logic cb_ce;
  logic cb_ue;
  logic corrected_clear;  // CNT_CORRECTED written in this cycle
  logic rb_no_slot;
  logic rb_repeat;
  logic cmp_rearm;
  logic rb_done;
  logic rb_active;
  logic ckpt_commit;
  logic restore_done;
  logic st_start;
  logic st_commit;

  flm_mode_e mode;
  logic split;
  logic main_rst_n;
  logic chk_rst_n;
  logic [IRQ_W-1:0] main_irq;
  can_ctl_t main_can_ctl;
  axi_rsp_t chk_axi_rsp;
  tcm_rsp_t chk_tcm_rsp;
  core_ctrl_t chk_ctrl;
  logic [IRQ_W-1:0] chk_irq;
  logic [CAN_CH-1:0] chk_can_rx;
  can_ctl_t chk_can_ctl;
  can_reg_req_t chk_can_reg;
  axi_req_t chk_axi_req_out;
  tcm_mem_req_t chk_tcm_mem_req;
  axi_req_t main_dly_axi_req;
  tcm_req_t main_dly_tcm_req;
  retire_t main_dly_retire;
  core_stat_t main_dly_stat;
  logic [CAN_CH-1:0] main_dly_can_tx;
  logic cmp_enable;
  logic [NUM_SLICES-1:0] inject_valid;
  logic [NUM_SLICES-1:0][InjectBitW-1:0] inject_bit;
  flm_pair_e [NUM_SLICES-1:0] inject_pair;
  logic [NUM_SLICES-1:0] flag_raw;
  logic [NUM_SLICES-1:0] flag_masked;
  logic st_can;
  logic [CAN_CH-1:0] can_diff_ref;
  logic [CAN_CH-1:0] can_diff_thd_ref;
  logic mismatch;
  logic fatal_seen;
  logic rb_start;
  logic fatal;
  flm_cause_e cause;
  logic rst_req;
  logic err;
  logic [NUM_IRQ-1:0] irq_event;
  logic [NUM_IRQ-1:0] irq_status_set;  // as the register file takes the events

  always @(posedge clk) irq_status_set <= irq_event;
  logic cnt_mismatch;
  logic cnt_rollback;
  logic cnt_torn;
  logic cnt_corrected;
  logic cnt_commit;
  logic mode_pending;
  logic mode_done;
  logic mode_ckpt_req;
  logic mode_ckpt_hold;
  logic mode_ckpt_main_only;
  logic restore_req;
  logic gd_clear;
  logic [CAN_CH-1:0] mode_can_reset;
  logic [CAN_CH-1:0] gd_inject;
  logic st_done;
  logic st_pass;
  logic st_miss;
  logic st_miss_repeat;

  // THIRD HALF AND VOTING
  axi_req_t thd_axi_req;
  tcm_req_t thd_tcm_req;
  retire_t thd_retire;
  core_stat_t thd_stat;
  logic [CAN_CH-1:0] thd_can_tx;
  logic thd_rst_n;
  logic thd_run;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] pair_raw;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] pair_masked;
  logic [NUM_PAIRS-1:0] pair_enable;
  logic outvote;
  flm_odd_e odd_half;
  logic odd_out;
  logic resync_req;
  logic resync_active;
  logic resync_done;
  logic cnt_voted;
  logic [NUM_SLICES-1:0] st_inject_valid;
  logic [NUM_SLICES-1:0][InjectBitW-1:0] st_inject_bit;
  flm_pair_e [NUM_SLICES-1:0] st_inject_pair;
  logic [CAN_CH-1:0] gd_inject_thd;

  // The voting cases drive the comparator's injection inputs themselves, so that each tree
  // can be hit in any cycle, and force single stage-2 flags to 0.
  bit inject_direct;
  logic [NUM_SLICES-1:0] tb_inject_valid;
  logic [NUM_SLICES-1:0][InjectBitW-1:0] tb_inject_bit;
  flm_pair_e [NUM_SLICES-1:0] tb_inject_pair;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] stuck;

  assign inject_valid = inject_direct ? tb_inject_valid : st_inject_valid;
  assign inject_bit = inject_direct ? tb_inject_bit : st_inject_bit;
  assign inject_pair = inject_direct ? tb_inject_pair : st_inject_pair;

  assign gd_mask = gd_live ? guard_mask : tb_gd_mask;
  assign gd_disagree = gd_live ? guard_disagree : tb_gd_disagree;
  assign gd_repeat = gd_live ? guard_repeat : tb_gd_repeat;

  // The guardians hear their own TXD while they drive the bus. Otherwise the bus is held
  // dominant, so they stay Held and never report.
  assign guard_rxd = gd_live ? guard_txd : '0;

  // DESIGN UNDER TEST
  // A synchronizer on the random CAN RX, for its own latency check across resets.
  flm_sync #(
    .Width     (CAN_CH),
    .ResetValue({CAN_CH{1'b1}})
  ) u_sync_probe (
    .clk_i (clk),
    .rst_ni(rst_n),
    .d_i   (main_can_rx),
    .q_o   ()
  );

  flm_lockstep_shell #(
    .Cfg(Cfg)
  ) u_shell (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .split_i           (split),
    .half_rst_req_i    (half_rst_req),
    .fatal_i           (fatal),
    .irq_mask_i        (irq_mask),
    .thd_run_i         (thd_run),
    .main_rst_no       (main_rst_n),
    .chk_rst_no        (chk_rst_n),
    .thd_rst_no        (thd_rst_n),
    .main_axi_rsp_i    (main_axi_rsp),
    .main_tcm_rsp_i    (main_tcm_rsp),
    .main_ctrl_i       (main_ctrl),
    .irq_sync_i        (irq_sync),
    .main_irq_o        (main_irq),
    .main_can_rx_i     (main_can_rx),
    .gd_restart_i      (gd_restart),
    .mode_can_reset_i  (mode_can_reset),
    .main_can_ctl_o    (main_can_ctl),
    .main_can_reg_req_i(main_can_reg),
    .chk_axi_rsp_o     (chk_axi_rsp),
    .chk_tcm_rsp_o     (chk_tcm_rsp),
    .chk_ctrl_o        (chk_ctrl),
    .chk_irq_o         (chk_irq),
    .chk_can_rx_o      (chk_can_rx),
    .chk_can_ctl_o     (chk_can_ctl),
    .chk_can_reg_o     (chk_can_reg),
    .chk_axi_req_i     (chk_axi_req),
    .chk_axi_req_o     (chk_axi_req_out),
    .chk_axi_rsp_i     (chk_axi_rsp_in),
    .chk_tcm_req_i     (chk_tcm_req),
    .chk_tcm_mem_req_o (chk_tcm_mem_req),
    .chk_tcm_mem_rsp_i (chk_tcm_mem_rsp),
    .main_axi_req_i    (main_axi_req),
    .main_tcm_req_i    (main_tcm_req),
    .main_retire_i     (main_retire),
    .main_stat_i       (main_stat),
    .main_can_tx_i     (main_can_tx),
    .main_dly_axi_req_o(main_dly_axi_req),
    .main_dly_tcm_req_o(main_dly_tcm_req),
    .main_dly_retire_o (main_dly_retire),
    .main_dly_stat_o   (main_dly_stat),
    .main_dly_can_tx_o (main_dly_can_tx)
  );

  flm_comparator #(
    .Cfg       (Cfg),
    .InjectBitW(InjectBitW)
  ) u_comparator (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .cmp_enable_i      (cmp_enable),
    .cmp_rearm_i       (cmp_rearm),
    .main_dly_axi_req_i(main_dly_axi_req),
    .main_dly_tcm_req_i(main_dly_tcm_req),
    .main_dly_retire_i (main_dly_retire),
    .main_dly_stat_i   (main_dly_stat),
    .main_dly_can_tx_i (main_dly_can_tx),
    .chk_axi_req_i     (chk_axi_req),
    .chk_tcm_req_i     (chk_tcm_req),
    .chk_retire_i      (chk_retire),
    .chk_stat_i        (chk_stat),
    .chk_can_tx_i      (chk_can_tx),
    .thd_axi_req_i     (thd_axi_req),
    .thd_tcm_req_i     (thd_tcm_req),
    .thd_retire_i      (thd_retire),
    .thd_stat_i        (thd_stat),
    .thd_can_tx_i      (thd_can_tx),
    .pair_enable_i     (pair_enable),
    .gd_mask_i         (gd_mask),
    .cmp_inject_valid_i(inject_valid),
    .cmp_inject_bit_i  (inject_bit),
    .cmp_inject_pair_i (inject_pair),
    .cmp_flag_raw_o    (flag_raw),
    .cmp_flag_masked_o (flag_masked),
    .cmp_pair_raw_o    (pair_raw),
    .cmp_pair_masked_o (pair_masked),
    .cmp_st_can_o      (st_can),
    .cmp_can_diff_o    (can_diff_ref),
    .cmp_can_diff_thd_o(can_diff_thd_ref)
  );

  flm_fault #(
    .Cfg(Cfg)
  ) u_fault (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .mode_i           (mode),
    .cmp_enable_i     (cmp_enable),
    .cfg_i            (cfg),
    .cmp_pair_masked_i(pair_masked),
    .gd_disagree_i    (gd_disagree),
    .gd_repeat_i      (gd_repeat),
    .log_ue_i         (log_ue),
    .log_ce_i         (log_ce),
    .rb_no_slot_i     (rb_no_slot),
    .rb_repeat_i      (rb_repeat),
    .slot_ce_i        (slot_ce),
    .slot_torn_i      (1'b0),
    .st_miss_i        (st_miss),
    .st_miss_repeat_i (st_miss_repeat),
    .cb_ce_i          (cb_ce),
    .cb_cmd_ce_i      (1'b0),
    .cb_ue_i          (cb_ue),
    .cb_se_replay_i   (1'b0),
    .cb_bus_err_i     (1'b0),
    .reg_locked_wr_i  (1'b0),
    .cmp_rearm_i      (cmp_rearm),
    .rb_done_i        (rb_done),
    .ckpt_commit_i    (ckpt_commit),
    .entry_done_i     (mode_done),
    .mode_done_i      (mode_done),
    .cnt_corrected_clear_i(corrected_clear),
    .resync_done_i    (resync_done),
    .mismatch_o       (mismatch),
    .fatal_seen_o     (fatal_seen),
    .rb_start_o       (rb_start),
    .fatal_o          (fatal),
    .fatal_next_o     (),
    .cause_o          (cause),
    .rst_req_o        (rst_req),
    .err_o            (err),
    .irq_event_o      (irq_event),
    .cnt_mismatch_o   (cnt_mismatch),
    .cnt_rollback_o   (cnt_rollback),
    .cnt_torn_o       (cnt_torn),
    .cnt_corrected_o  (cnt_corrected),
    .cnt_commit_o     (cnt_commit),
    .pair_enable_o    (pair_enable),
    .outvote_o        (outvote),
    .odd_half_o       (odd_half),
    .odd_out_o        (odd_out),
    .resync_req_o     (resync_req),
    .cnt_voted_o      (cnt_voted)
  );

  flm_mode_ctrl #(
    .Cfg(Cfg)
  ) u_mode_ctrl (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .cfg_i                (cfg),
    .fatal_i              (fatal),
    .rb_active_i          (rb_active),
    .ckpt_commit_i        (ckpt_commit),
    .restore_done_i       (restore_done),
    .cmp_rearm_i          (cmp_rearm),
    .gd_bus_idle_i        (gd_bus_idle),
    .rb_start_i           (rb_start),
    .rb_done_i            (rb_done),
    .ckpt_held_i          (1'b0),
    .main_reads_open_i    (1'b0),
    .record_wait_i        (1'b0),
    .resync_req_i         (resync_req),
    .mode_o               (mode),
    .split_o              (split),
    .mode_pending_o       (mode_pending),
    .mode_done_o          (mode_done),
    .mode_ckpt_req_o      (mode_ckpt_req),
    .mode_ckpt_hold_o     (mode_ckpt_hold),
    .mode_ckpt_main_only_o(mode_ckpt_main_only),
    .restore_req_o        (restore_req),
    .gd_clear_o           (gd_clear),
    .mode_can_reset_o     (mode_can_reset),
    .cmp_enable_o         (cmp_enable),
    .resync_active_o      (resync_active),
    .resync_done_o        (resync_done),
    .thd_run_o            (thd_run)
  );

  flm_selftest #(
    .Cfg       (Cfg),
    .InjectBitW(InjectBitW)
  ) u_selftest (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .mode_i            (mode),
    .st_start_i        (st_start),
    .st_commit_i       (st_commit),
    .ckpt_abort_i      (rb_start || fatal),
    .cmp_rearm_i       (cmp_rearm),
    .cmp_flag_raw_i    (flag_raw),
    .cmp_pair_raw_i    (pair_raw),
    .pair_enable_i     (pair_enable),
    .cmp_st_can_i      (st_can),
    .cmp_can_diff_i    (can_diff_ref),
    .cmp_can_diff_thd_i(can_diff_thd_ref),
    .gd_st_disagree_i  (gd_st_disagree),
    .gd_st_compare_i   (gd_st_compare),
    .gd_st_compare_thd_i(gd_st_compare),
    .gd_armed_i        (gd_armed),
    .gd_mask_i         (gd_mask),
    .cmp_inject_valid_o(st_inject_valid),
    .cmp_inject_bit_o  (st_inject_bit),
    .cmp_inject_pair_o (st_inject_pair),
    .gd_inject_o       (gd_inject),
    .gd_inject_thd_o   (gd_inject_thd),
    .st_done_o         (st_done),
    .st_pass_o         (st_pass),
    .st_miss_o         (st_miss),
    .st_miss_repeat_o  (st_miss_repeat)
  );

  flm_can_guardians #(
    .Cfg(Cfg)
  ) u_guardians (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .mode_i          (mode),
    .fatal_i         (fatal),
    .gd_clear_i      (gd_clear),
    .can_timing_i    (cfg.can_timing),
    .can_data_timing_i(cfg.can_timing),
    .ftti_i          (cfg.ftti),
    .gd_inject_i     (gd_inject),
    .main_can_tx_i   (main_can_tx),
    .chk_can_tx_i    (chk_can_tx ^ gd_chk_flip),
    .thd_can_tx_i    (thd_can_tx),
    .gd_inject_thd_i (gd_inject_thd),
    .can_rxd_i       (guard_rxd),
    .can_txd_o       (guard_txd),
    .gd_disagree_o   (guard_disagree),
    .gd_repeat_o     (guard_repeat),
    .gd_mask_o       (guard_mask),
    .gd_bus_idle_o   (guard_bus_idle),
    .gd_armed_o      (gd_armed),
    .gd_st_disagree_o(gd_st_disagree),
    .gd_st_compare_o (gd_st_compare),
    .gd_restart_o    (guard_restart)
  );

  // STUCK STAGE-2 FLAGS
  // The comparator's own assertions flag a stuck flag, which is the fault under test here, so
  // they are off while any flag is forced. Verilator ignores the scope and turns every
  // assertion off, the bound detection properties included.
  always @(stuck) begin
    if (stuck != '0) $assertoff(0, u_comparator);
    else $asserton(0, u_comparator);
  end

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_stuck_pair
    for (genvar sl = 0; sl < NUM_SLICES; sl++) begin : g_stuck_slice
      always @(stuck[p][sl]) begin
        if (stuck[p][sl]) begin
          force pair_raw[p][sl] = 1'b0;
          force pair_masked[p][sl] = 1'b0;
        end else begin
          release pair_raw[p][sl];
          release pair_masked[p][sl];
        end
      end
    end
  end

  // STIMULUS STATE
  bundle_t main_true[Hist];  // main outputs before any upset
  bundle_t main_drive[Hist];  // main outputs as driven
  bundle_t chk_drive[Hist];
  bundle_t thd_drive[Hist];
  bit div_hist[Hist];  // divergence compared in that cycle, injected bit left out
  bit clear_hist[Hist];
  logic [CAN_CH-1:0] mask_hist[Hist];
  logic [CAN_CH-1:0] gd_flip_hist[Hist];
  axi_rsp_t axi_rsp_hist[Hist];
  tcm_rsp_t tcm_rsp_hist[Hist];
  core_ctrl_t ctrl_hist[Hist];
  logic [IRQ_W-1:0] irq_hist[Hist];
  logic [CAN_CH-1:0] rx_hist[Hist];
  can_ctl_t can_ctl_hist[Hist];
  can_reg_req_t can_reg_hist[Hist];
  bundle_t main_flip;  // upsets applied in the next cycle only
  bundle_t chk_flip;
  bundle_t thd_flip;
  bundle_t chk_hold;  // upsets held until the half is reset or rolled back
  bundle_t thd_hold;
  bit thd_junk;  // the third half drives random values while in reset
  int half_rst_left;  // half reset of a voting restore, cycles left
  bit halves_halted;  // halted for a voting restore, every output 0
  bit split_random;  // checker runs its own program
  bit can_quiet;  // CAN copies stay recessive apart from upsets
  int unsigned since_reset;
  bit fatal_before;
  bit rb_begin;
  bit start_before;
  bit commit_before;
  bit mismatch_count_before;
  bit can_event_before;
  bit corrected_before;
  bit corrected_count_before;
  bit mode_done_before;
  bit gd_seen;  // guardian report as fault collection sees it
  bit gd_repeat_seen;

  // ENVIRONMENT MODELS
  int rb_done_delay;  // 0 leaves the rollback unfinished
  int rb_rearm_at;
  int rb_done_at;
  int commit_at;
  int commit_delay;  // mode checkpoint request to its commit
  bit commit_armed;
  bit commit_selftested;  // the mode checkpoint ran the self-test
  int restore_at;
  int unsigned rb_starts;
  int unsigned fatal_events;
  int unsigned mismatch_counts;
  int unsigned rollback_counts;
  int unsigned corrected_counts;
  int unsigned st_misses;
  int unsigned st_passes;
  int unsigned can_events;

  // REFERENCE MODEL
  flm_mode_e m_mode;
  model_phase_e m_phase;
  bit m_entry_armed;  // comparator re-armed in the restore of a lockstep entry
  model_pattern_e m_pattern;
  bit m_fatal;
  flm_cause_e m_cause;
  bit m_pin;
  int m_tick;
  int m_age;
  bit m_recovered;
  bit m_ftti_run;
  int m_ftti_left;
  int unsigned m_backlog;

  // VOTING MODEL
  // Expected tree flags are taken from the driven values of the three halves. The decision
  // combines each pair over every slice but the CAN slice.
  typedef logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] tree_flags_t;

  localparam logic [NUM_PAIRS-1:0] PairsAll = 3'b111;
  localparam logic [NUM_PAIRS-1:0] PairsLockstep = 3'b001;
  localparam logic [NUM_PAIRS-1:0] OddChecker = 3'b101;  // main-checker and checker-third
  localparam logic [NUM_PAIRS-1:0] OddThird = 3'b110;  // main-third and checker-third
  localparam int VoteUnits = 32;  // injections of a voting self-test
  localparam int unsigned VoteSelftestBound = 60;  // start to done of a voting self-test
  localparam int unsigned ResyncBound = 400;  // outvote to the release of its resynchronization

  tree_flags_t raw_hist[Hist];
  tree_flags_t masked_hist[Hist];
  tree_flags_t dc_hist[Hist];  // injection into a masked CAN channel
  logic [NUM_PAIRS-1:0] pen_hist[Hist];
  bit vote_checks;  // voting ports and tree flags checked every cycle
  logic [NUM_PAIRS-1:0] m_pairs;  // pairs that the decision takes
  flm_odd_e m_odd;  // last odd half
  bit m_odd_out;
  bit m_resync;
  bit outvote_before;
  int status_free_until;  // odd_out_o and resync_req_o not checked up to here
  int pen_free_until;  // pair_enable_o not checked up to here
  int odd_free_until;
  int mode_seen_at;
  flm_mode_e mode_prev;
  logic thd_rst_before;
  logic chk_rst_before;
  int unsigned outvotes;
  int unsigned voted_counts;
  int unsigned irq_voted_events;

  // Voting self-test
  bit vst_on;
  int vst_x;
  int vst_quiet_from;
  bit vst_disturbed;
  logic [NUM_PAIRS-1:0] vst_pairs;
  bit [VoteUnits-1:0] m_vrepeat;  // repeat flags of the targets from k = 12 on
  int unsigned vst_passes;

  // SELF-TEST MODEL
  // A run started in cycle X injects unit k in X+2+k and is checked in X+4+k. A rollback start
  // or fatal fault in cycle S ends it, and no check is made from S+1.
  bit st_on;
  int st_x;
  int st_quiet_from;  // injections of an ended run may show until this cycle
  int st_idle_from;  // first cycle in which a new start is taken
  bit st_wait_done;
  int st_done_by;
  int st_last;  // cycle of the last check of the run
  int unsigned m_p;  // self-tested commits since reset
  bit [Units-1:0] m_repeat;
  bit st_cancel_next;  // a start in the next cycle is not taken

  function automatic int slot(input int c);
    return int'(unsigned'(c) % Hist);
  endfunction

  function automatic void model_reset();
    m_phase = M_IDLE;
    m_entry_armed = 1'b0;
    m_pattern = P_IDLE;
    m_fatal = 1'b0;
    m_cause = CAUSE_NONE;
    m_pin = 1'b0;
    m_tick = 0;
    m_age = 0;
    m_recovered = 1'b0;
    m_ftti_run = 1'b0;
    m_ftti_left = 0;
    m_backlog = 0;
    st_on = 1'b0;
    st_quiet_from = 0;
    st_idle_from = 0;
    st_last = -1;
    st_wait_done = 1'b0;
    st_cancel_next = 1'b0;
    m_p = 0;
    m_repeat = '0;
    m_pairs = PairsAll;
    m_odd = ODD_NONE;
    m_odd_out = 1'b0;
    m_resync = 1'b0;
    outvote_before = 1'b0;
    status_free_until = 0;
    pen_free_until = 0;
    odd_free_until = 0;
    thd_rst_before = 1'b0;
    chk_rst_before = 1'b0;
    vst_on = 1'b0;
    vst_disturbed = 1'b0;
    m_vrepeat = '0;
    vst_quiet_from = 0;
    mode_prev = MODE_FAIL_SILENT;
    mode_seen_at = 0;
  endfunction

  // Whether the check of unit u, injected in cycle t, misses. A slice misses when the
  // divergence of its own bits cancels the injection. A masked CAN channel and every guardian
  // channel are compared by the two units, which differ only by an upset at a guardian input.
  function automatic bit unit_misses(input int unsigned u, input int t);
    slice_vec_t x;
    int unsigned b;
    if (u >= NUM_SLICES) return gd_flip_hist[slot(t)][u-NUM_SLICES];
    b = m_p % width_of(u);
    x = main_drive[slot(t - Stagger)][u] ^ chk_drive[slot(t)][u];
    if (u == int'(SLICE_CAN)) begin
      if (mask_hist[slot(t)][b]) return gd_flip_hist[slot(t)][b];
      x[CAN_CH-1:0] &= ~mask_hist[slot(t)];
    end
    x[b] = ~x[b];
    return x == '0;
  endfunction

  // Pin pattern, phases, FTTI and counters as the specification states them, evaluated for the
  // cycle just driven. Returns the expected rb_start of this cycle. In voting, odd names the
  // half that the flags outvote, and outv is set when that outvote is taken.
  function automatic bit model_cycle(input bit cand_cmp, input bit cand_gd, input bit miss,
                                     input bit miss_repeat, input flm_odd_e odd,
                                     output bit any_fatal, output bit new_fatal, output bit outv);
    flm_cause_e c;
    bit start;
    bit ftti_exp;
    bit recov;
    bit toggle;
    bit [15:0] causes;
    flm_cause_e priority_order[10] = '{
        CAUSE_CAN_FAILSILENT,
        CAUSE_MISMATCH,
        CAUSE_RB_MISMATCH,
        CAUSE_LOG_UE,
        CAUSE_NO_SLOT,
        CAUSE_FTTI,
        CAUSE_SELFTEST,
        CAUSE_CAN_REPEAT,
        CAUSE_RB_REPEAT,
        CAUSE_CB_UE
    };

    // Several fatal causes in one cycle report the first of the specification's priority list.
    ftti_exp = m_ftti_run && !rb_done && !resync_done && m_ftti_left == 0;
    causes = '0;
    causes[CAUSE_MISMATCH] = (m_mode == MODE_FAIL_SILENT && m_phase == M_IDLE && cand_cmp) ||
        (m_mode == MODE_SPLIT && cand_cmp);
    causes[CAUSE_RB_MISMATCH] = (m_phase == M_ARMED || m_phase == M_RS_ARMED) && cand_cmp;
    causes[CAUSE_LOG_UE] = log_ue;
    causes[CAUSE_NO_SLOT] = rb_no_slot;
    causes[CAUSE_FTTI] = ftti_exp;
    causes[CAUSE_SELFTEST] = miss && (m_mode == MODE_FAIL_SILENT || miss_repeat);
    causes[CAUSE_CAN_REPEAT] = gd_repeat_seen;
    causes[CAUSE_RB_REPEAT] = rb_repeat;
    causes[CAUSE_CAN_FAILSILENT] = m_mode == MODE_FAIL_SILENT && cand_gd;
    causes[CAUSE_CB_UE] = cb_ue;
    c = CAUSE_NONE;
    foreach (priority_order[k]) begin
      if (c == CAUSE_NONE && causes[priority_order[k]]) c = priority_order[k];
    end

    // The first miss of a unit is recoverable in rollback mode, like a mismatch.
    recov = !m_fatal && (m_mode == MODE_ROLLBACK || m_mode == MODE_VOTING) && m_phase == M_IDLE &&
        (cand_cmp || cand_gd || (miss && !miss_repeat));
    start = recov && c == CAUSE_NONE && odd == ODD_NONE;
    outv = recov && c == CAUSE_NONE && odd != ODD_NONE;
    any_fatal = c != CAUSE_NONE;
    new_fatal = any_fatal && !m_fatal;

    // counters of the next cycle
    mismatch_count_before = (start && (cand_cmp || cand_gd)) || outv ||
        (new_fatal && c inside {CAUSE_MISMATCH, CAUSE_RB_MISMATCH, CAUSE_CAN_FAILSILENT});
    can_event_before = cand_gd;
    begin
      int unsigned total;
      total = (corrected_clear ? 0 : m_backlog) + 32'(log_ce) + 32'(slot_ce) + 32'(cb_ce);
      corrected_before = log_ce || slot_ce || cb_ce;
      corrected_count_before = total != 0;
      m_backlog = total != 0 ? total - 1 : 0;
    end

    // phase
    case (m_phase)
      M_IDLE:  if (start) m_phase = M_OPEN;
      M_OPEN: begin
        if (rb_done) m_phase = M_IDLE;
        else if (cmp_rearm) m_phase = M_ARMED;
      end
      M_RS_OPEN: begin
        if (resync_done) m_phase = M_IDLE;
        else if (cmp_rearm) m_phase = M_RS_ARMED;
      end
      M_RS_ARMED: if (resync_done) m_phase = M_IDLE;
      default: if (rb_done) m_phase = M_IDLE;
    endcase

    // ftti
    if (m_fatal || c != CAUSE_NONE) m_ftti_run = 1'b0;
    else if (start || outv) begin
      m_ftti_run  = 1'b1;
      m_ftti_left = cfg.ftti == 0 ? 0 : int'(cfg.ftti) - 1;
    end else if (m_ftti_run) begin
      if (rb_done || resync_done) m_ftti_run = 1'b0;
      else m_ftti_left--;
    end

    // pin
    toggle = (m_pattern == P_RECOV && m_tick == 7) || (m_pattern == P_FATAL && m_tick % 2 == 1);
    if (new_fatal) begin
      m_fatal = 1'b1;
      m_cause = c;
      m_pattern = P_FATAL;
      m_pin = !m_pin;
      m_tick = 0;
      fatal_events++;
    end else if (start || outv) begin
      m_pattern = P_RECOV;
      m_pin = !m_pin;
      m_tick = 0;
      m_age = 0;
      m_recovered = 1'b0;
    end else if (m_pattern == P_RECOV && m_recovered && m_age >= 16 && (!m_pin || toggle)) begin
      // The pattern ends at once on a low pin, or with the inversion that takes it low.
      m_pattern = P_IDLE;
      m_pin = 1'b0;
    end else begin
      m_tick = (m_tick + 1) % 8;
      if (toggle) m_pin = !m_pin;
      if (rb_done || resync_done) m_recovered = 1'b1;
      if (m_age < 16) m_age++;
    end
    return start;
  endfunction

  function automatic void history_reset();
    for (int i = 0; i < Hist; i++) begin
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        main_true[i][sl]  = idle_slice(sl);
        main_drive[i][sl] = idle_slice(sl);
        chk_drive[i][sl]  = idle_slice(sl);
        thd_drive[i][sl]  = idle_slice(sl);
      end
      raw_hist[i] = '0;
      masked_hist[i] = '0;
      dc_hist[i] = '0;
      pen_hist[i] = PairsLockstep;
      div_hist[i] = 1'b0;
      clear_hist[i] = 1'b1;
      mask_hist[i] = '0;
      gd_flip_hist[i] = '0;
    end
  endfunction

  // CYCLE STEP
  // Tasks are inlined at every call site, so step() only hands the cycle to one process and
  // the large cycle body is compiled once.
  bit   step_go = 1'b0;
  event step_done;

  task automatic step();
    step_go = 1'b1;
    @(step_done);
  endtask

  initial begin
    forever begin
      wait (step_go);
      step_go = 1'b0;
      cycle_step();
      ->step_done;
    end
  end

  // The self-test model for the cycle just driven: the injections it must show, the check that
  // fault collection sees and the run's end. Returns the expected miss and repeat miss.
  task automatic selftest_model(output bit miss, output bit miss_repeat, output int unit);
    int c;
    int k;
    logic [NUM_SLICES-1:0] exp_valid;
    logic [CAN_CH-1:0] exp_gd;
    c = int'(cycle);
    miss = 1'b0;
    miss_repeat = 1'b0;
    unit = -1;

    // A compare clear cancels the run before any check of this cycle.
    if (st_on && cmp_rearm) begin
      st_on = 1'b0;
      st_quiet_from = c + 1;
      st_idle_from = c + 1;
    end

    // injections
    exp_valid = '0;
    exp_gd = '0;
    if (st_on || c < st_quiet_from) begin
      k = c - st_x - int'(InjectDelay);
      if (k >= 0 && k < NUM_SLICES) exp_valid[k] = 1'b1;
      else if (k >= NUM_SLICES && k < Units) exp_gd[k-NUM_SLICES] = 1'b1;
    end
    if (inject_valid !== exp_valid || gd_inject !== exp_gd) begin
      fail($sformatf("injection %b/%b, expected %b/%b", inject_valid, gd_inject, exp_valid,
                     exp_gd));
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (int'(inject_bit[s]) != int'(m_p % width_of(s))) begin
        fail($sformatf("slice %0d injects bit %0d, expected %0d", s, inject_bit[s],
                       m_p % width_of(s)));
      end
    end

    // check seen by fault collection
    if (st_on) begin
      k = c - st_x - int'(InjectDelay + CheckDelay);
      if (k >= 0 && k < Units) begin
        unit = k;
        miss = unit_misses(k, c - int'(CheckDelay));
        miss_repeat = miss && m_repeat[k];
        m_repeat[k] = miss;
        if (k == Units - 1) begin
          st_on = 1'b0;
          st_last = c;
          st_wait_done = 1'b1;
          st_done_by = c + int'(DoneBound);
          st_quiet_from = c;
          st_idle_from = st_done_by + 1;
        end
      end
    end
  endtask

  // VOTING MODEL TASKS
  // Flags of the three trees for the values compared in the cycle being closed
  function automatic void tree_record(input int s);
    for (int sl = 0; sl < NUM_SLICES; sl++) begin
      slice_vec_t m;
      slice_vec_t c;
      slice_vec_t t;
      m = main_drive[slot(cycle-Stagger)][sl];
      c = chk_drive[s][sl];
      t = thd_drive[s][sl];
      for (int p = 0; p < NUM_PAIRS; p++) begin
        slice_vec_t x;
        slice_vec_t raw;
        if (p == int'(PAIR_MAIN_CHK)) x = m ^ c;
        else if (p == int'(PAIR_MAIN_THD)) x = m ^ t;
        else x = c ^ t;
        if (sl == int'(SLICE_CAN)) x[CAN_CH-1:0] &= ~gd_mask;
        raw = x;
        dc_hist[s][p][sl] = 1'b0;
        if (inject_valid[sl] && int'(inject_pair[sl]) == p) begin
          slice_vec_t channel;
          raw[inject_bit[sl]] = ~raw[inject_bit[sl]];
          x[inject_bit[sl]] = 1'b0;
          // A masked CAN channel is checked ahead of the mask, which this model leaves out.
          channel = slice_vec_t'(gd_mask) >> inject_bit[sl];
          if (sl == int'(SLICE_CAN) && channel[0]) dc_hist[s][p][sl] = 1'b1;
        end
        raw_hist[s][p][sl] = rst_n && raw != '0;
        masked_hist[s][p][sl] = rst_n && x != '0;
      end
    end
    pen_hist[s] = pair_enable;
  endfunction

  // Stage-2 flags of the cycle being closed, from the compare two cycles earlier, before the
  // pair enables are applied
  function automatic tree_flags_t exp_flags(input bit masked);
    tree_flags_t f;
    int a;
    int b;
    a = slot(cycle - 2);
    b = slot(cycle - 1);
    f = masked ? masked_hist[a] : raw_hist[a];
    if (clear_hist[a] || clear_hist[b]) f = '0;
    return f & ~stuck;
  endfunction

  // Odd-half decision over the pairs that the model holds in the compare
  task automatic vote_decide(output bit any, output flm_odd_e odd);
    tree_flags_t f;
    logic [NUM_PAIRS-1:0] pattern;
    bit can_flag;
    f = exp_flags(1'b1);
    pattern = '0;
    can_flag = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (!m_pairs[p]) continue;
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        if (!f[p][sl]) continue;
        if (sl == int'(SLICE_CAN)) can_flag = 1'b1;
        else pattern[p] = 1'b1;
      end
    end
    any = pattern != '0 || can_flag;
    odd = ODD_NONE;
    if (m_pairs == PairsAll && !can_flag) begin
      if (pattern == OddChecker) odd = ODD_CHECKER;
      else if (pattern == OddThird) odd = ODD_THIRD;
    end
  endtask

  // Rollback and outvote of the cycle, and the model state that they move. The decision is
  // taken in E and acts from E+1.
  task automatic vote_outputs(input bit exp_start, input bit outv, input flm_odd_e odd);
    int c;
    c = int'(cycle);
    if (rb_start !== exp_start) fail($sformatf("rb_start %0b, model %0b", rb_start, exp_start));
    if (outvote !== outv) begin
      fail($sformatf("outvote_o %0b, model %0b (%s)", outvote, outv, odd.name()));
    end
    if (outvote === 1'b1) outvotes++;
    outvote_before = outv;

    if (outv) begin
      m_odd = odd;
      m_odd_out = 1'b1;
      m_resync = 1'b1;
      m_pairs = odd == ODD_CHECKER ? 3'b010 : 3'b001;
      status_free_until = c;
      odd_free_until = c;
      pen_free_until = c;
    end

    // A rollback clears the status from S+1 and compares all three pairs again from its
    // re-arm. Before the re-arm every flag belongs to the rollback, so the enables are free.
    if (exp_start) begin
      m_odd_out = 1'b0;
      m_resync = 1'b0;
      if (status_free_until < c) status_free_until = c;
      pen_free_until = c + int'(ResyncBound);
    end
    // From its commit the resynchronization owns every difference, up to its re-arm.
    if (ckpt_commit && m_resync && m_phase == M_IDLE && !exp_start) m_phase = M_RS_OPEN;
    if (cmp_rearm && (m_phase == M_ARMED || m_phase == M_RS_ARMED)) begin
      m_pairs = PairsAll;
      pen_free_until = c + 1;
    end

    if (resync_done) begin
      if (!m_resync) fail("resync_done without a resynchronization");
      m_pairs = PairsAll;
      m_odd_out = 1'b0;
      m_resync = 1'b0;
      status_free_until = c + 1;
      pen_free_until = c + 1;
    end
  endtask

  // Voting ports every cycle: pair enables, status, the third half's reset and the trees
  task automatic vote_port_checks();
    int c;
    c = int'(cycle);
    if (mode != mode_prev) begin
      mode_prev = mode;
      mode_seen_at = c;
      if (mode == MODE_VOTING) m_pairs = PairsAll;
    end

    if (since_reset >= 4 && !m_fatal) begin
      if (m_mode != MODE_VOTING && outvote !== 1'b0) fail("outvote outside voting");
      if (c > status_free_until) begin
        if (odd_out !== m_odd_out) fail($sformatf("odd_out_o %b, model %b", odd_out, m_odd_out));
        if (resync_req !== m_resync) begin
          fail($sformatf("resync_req_o %b, model %b", resync_req, m_resync));
        end
      end
      if (c > odd_free_until && odd_half !== m_odd) begin
        fail($sformatf("odd_half_o %s, model %s", odd_half.name(), m_odd.name()));
      end

      // pair enables
      if (mode == MODE_VOTING) begin
        if (c > pen_free_until && c > mode_seen_at + 2 && pair_enable !== m_pairs) begin
          fail($sformatf("pair_enable_o %b, model %b", pair_enable, m_pairs));
        end
      end else if (cfg.mode_req != MODE_VOTING && c > mode_seen_at + 2 &&
                   pair_enable !== PairsLockstep) begin
        fail($sformatf("pair_enable_o %b outside voting", pair_enable));
      end

      // The third half leaves reset with the checker, and only for voting.
      if (mode == MODE_VOTING) begin
        if (thd_rst_n !== chk_rst_n) begin
          fail($sformatf("third half reset %b, checker reset %b", thd_rst_n, chk_rst_n));
        end
      end else if (cfg.mode_req == MODE_VOTING) begin
        if ((thd_rst_n && !chk_rst_n) || (thd_rst_n && !thd_rst_before && chk_rst_before)) begin
          fail("third half leaves reset apart from the checker");
        end
      end else if (thd_rst_n !== 1'b0) begin
        fail("third half out of reset outside voting");
      end

      tree_checks();
    end
    thd_rst_before = thd_rst_n;
    chk_rst_before = chk_rst_n;
  endtask

  // Each tree's stage-2 flags against the model while its enable has not changed
  task automatic tree_checks();
    tree_flags_t er;
    tree_flags_t em;
    int a;
    int b;
    bit all_stable;
    a = slot(cycle - 2);
    b = slot(cycle - 1);
    er = exp_flags(1'b0);
    em = exp_flags(1'b1);
    all_stable = stuck == '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (pen_hist[a][p] !== pen_hist[b][p] || pen_hist[b][p] !== pair_enable[p]) begin
        all_stable = 1'b0;
        continue;
      end
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        bit exp_raw;
        bit exp_masked;
        if (dc_hist[a][p][sl]) begin
          all_stable = 1'b0;
          continue;
        end
        exp_raw = er[p][sl] && pen_hist[a][p];
        exp_masked = em[p][sl] && pen_hist[a][p];
        if (pair_raw[p][sl] !== exp_raw || pair_masked[p][sl] !== exp_masked) begin
          fail($sformatf("tree %s slice %0d raw %b masked %b, expected %b %b",
                         flm_pair_e'(p), sl, pair_raw[p][sl], pair_masked[p][sl], exp_raw,
                         exp_masked));
        end
      end
    end
    if (all_stable) begin
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        bit any_raw;
        bit any_masked;
        any_raw = 1'b0;
        any_masked = 1'b0;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          any_raw |= er[p][sl] && pen_hist[a][p];
          any_masked |= em[p][sl] && pen_hist[a][p];
        end
        if (flag_raw[sl] !== any_raw || flag_masked[sl] !== any_masked) begin
          fail($sformatf("slice %0d flags %b %b, not the OR of the trees", sl, flag_raw[sl],
                         flag_masked[sl]));
        end
      end
    end
  endtask

  // The check of voting injection k that fault collection sees in the cycle being closed. A
  // slice misses when its own tree's raw flag is missing, a guardian checker input when the
  // checker TX was upset at that guardian. The first twelve targets share the repeat flags of
  // the lockstep modes.
  task automatic vote_selftest_check(output bit miss, output bit miss_repeat);
    int t;
    int k;
    int sl;
    flm_pair_e p;
    miss = 1'b0;
    miss_repeat = 1'b0;
    if (!vst_on || vst_disturbed) return;
    t = int'(cycle) - int'(CheckDelay);
    k = t - vst_x - int'(InjectDelay);
    if (k < 0 || k >= VoteUnits) return;
    if (k >= 28) return;
    if (k >= 8 && k < 12) begin
      miss = gd_flip_hist[slot(t)][k-8];
    end else begin
      sl = k < 8 ? k : (k < 20 ? k - 12 : k - 20);
      p = k < 8 ? PAIR_MAIN_CHK : (k < 20 ? PAIR_MAIN_THD : PAIR_CHK_THD);
      if (!vst_pairs[p] || dc_hist[slot(t)][p][sl]) return;
      miss = !raw_hist[slot(t)][p][sl];
    end
    if (k < int'(Units)) begin
      miss_repeat = miss && m_repeat[k];
      m_repeat[k] = miss;
    end else begin
      miss_repeat = miss && m_vrepeat[k];
      m_vrepeat[k] = miss;
    end
  endtask

  // Voting self-test in X+2+k: the main-checker trees, the guardians' checker inputs, the
  // main-third trees, the checker-third trees and the guardians' third inputs. The trees of an
  // odd half that is out stay empty. The run goes on through an outvote.
  task automatic vote_selftest_step();
    int c;
    int k;
    int last;
    logic [NUM_SLICES-1:0] exp_valid;
    flm_pair_e exp_pair;
    logic [CAN_CH-1:0] exp_gd;
    logic [CAN_CH-1:0] exp_gd_thd;
    c = int'(cycle);
    last = vst_x + int'(InjectDelay + CheckDelay) + VoteUnits - 1;

    // injections
    exp_valid = '0;
    exp_pair = PAIR_MAIN_CHK;
    exp_gd = '0;
    exp_gd_thd = '0;
    if (vst_on) begin
      k = c - vst_x - int'(InjectDelay);
      if (k >= 0 && k < 8) exp_pair = PAIR_MAIN_CHK;
      else if (k >= 12 && k < 20) exp_pair = PAIR_MAIN_THD;
      else if (k >= 20 && k < 28) exp_pair = PAIR_CHK_THD;
      if (k >= 0 && k < 8 && vst_pairs[exp_pair]) exp_valid[k] = 1'b1;
      if (k >= 12 && k < 20 && vst_pairs[exp_pair]) exp_valid[k-12] = 1'b1;
      if (k >= 20 && k < 28 && vst_pairs[exp_pair]) exp_valid[k-20] = 1'b1;
      if (k >= 8 && k < 12) exp_gd[k-8] = 1'b1;
      if (k >= 28 && k < 32) exp_gd_thd[k-28] = 1'b1;
    end
    // A run ended by a decision may still inject for two cycles, so it is not judged.
    if (!inject_direct && !vst_disturbed && (vst_on || c >= vst_quiet_from)) begin
      if (st_inject_valid !== exp_valid || gd_inject !== exp_gd || gd_inject_thd !== exp_gd_thd)
      begin
        fail($sformatf("voting injection %b/%b/%b, expected %b/%b/%b", st_inject_valid, gd_inject,
                       gd_inject_thd, exp_valid, exp_gd, exp_gd_thd));
      end
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        if (!exp_valid[sl]) continue;
        if (st_inject_pair[sl] !== exp_pair) begin
          fail($sformatf("slice %0d injected into %s, expected %s", sl, st_inject_pair[sl].name(),
                         exp_pair.name()));
        end
        if (int'(st_inject_bit[sl]) != int'(m_p % width_of(sl))) begin
          fail($sformatf("slice %0d injects bit %0d, expected %0d", sl, st_inject_bit[sl],
                         m_p % width_of(sl)));
        end
      end
    end
    if (vst_on && (rb_start || fatal)) vst_disturbed = 1'b1;

    // completion
    if (st_done) begin
      if (!vst_on) fail("self-test done without a run");
      else if (!vst_disturbed) begin
        if (c < last) fail("voting self-test done before its last check");
        else if (!st_pass) fail("voting self-test did not pass");
        else begin
          vst_passes++;
          st_passes++;
        end
      end
      vst_on = 1'b0;
      vst_quiet_from = c;
    end else if (vst_on && c >= last + int'(DoneBound)) begin
      if (!vst_disturbed) fail("voting self-test not done after its last check");
      vst_on = 1'b0;
      vst_quiet_from = c + 3;
    end
    if (!vst_on && c >= vst_quiet_from) vst_disturbed = 1'b0;

    // An outvote in the run leaves the odd half's trees out from E+1, injections and checks.
    if (vst_on) vst_pairs = m_pairs;

    // start
    if (st_start && !vst_on && c >= vst_quiet_from && !cmp_rearm && !m_fatal && !rb_start &&
        !outvote) begin
      vst_on = 1'b1;
      vst_x = c;
      vst_disturbed = 1'b0;
      vst_pairs = m_pairs;
    end
  endtask

  // A step first closes the current cycle, whose inputs are final by then: the combinational
  // outputs are checked, the model advances and the history is recorded. It then moves to the
  // falling edge of the next cycle, checks the registered outputs and drives the new inputs.
  // A test changes inputs between steps, so they apply to the cycle that the step closes.
  task automatic cycle_step();
    bundle_t mv;
    bundle_t tv;
    bundle_t cv;
    bundle_t hv;
    bit cand_cmp;
    bit cand_gd;
    flm_odd_e odd;
    bit outv;
    bit exp_start;
    bit exp_miss;
    bit exp_repeat;
    bit any_fatal;
    bit new_fatal;
    int unit;
    int s;
    #1;
    s = slot(cycle);

    // divergence compared in this cycle, without the injected bit
    begin
      bit d;
      d = 1'b0;
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        slice_vec_t x;
        x = main_drive[slot(cycle-Stagger)][sl] ^ chk_drive[s][sl];
        if (sl == int'(SLICE_CAN)) x[CAN_CH-1:0] &= ~gd_mask;
        if (inject_valid[sl]) x[inject_bit[sl]] = 1'b0;
        if (x != '0) d = 1'b1;
      end
      div_hist[s] = d && rst_n;
    end
    tree_record(s);
    clear_hist[s] = cmp_rearm || !cmp_enable;
    mask_hist[s] = gd_mask;
    gd_flip_hist[s] = gd_chk_flip;
    axi_rsp_hist[s] = main_axi_rsp;
    tcm_rsp_hist[s] = main_tcm_rsp;
    ctrl_hist[s] = main_ctrl;
    irq_hist[s] = main_irq;
    rx_hist[s] = main_can_rx;
    can_ctl_hist[s] = main_can_ctl;
    can_reg_hist[s] = main_can_reg;

    // The commit count follows the commit by one cycle from the first cycle after reset.
    if (rst_n && cnt_commit !== commit_before) fail("commit count");

    // status bits and counters follow the fault by one cycle
    if (rst_n && since_reset > 1) begin
      if (irq_status_set[IRQ_RECOVERABLE] !== start_before || cnt_rollback !== start_before) begin
        fail("rollback event or count");
      end
      if (irq_status_set[IRQ_FATAL] !== (m_fatal && !fatal_before)) fail("fatal event");
      if (irq_status_set[IRQ_MODE_DONE] !== mode_done_before) fail("mode change event");
      if (cnt_mismatch !== mismatch_count_before) fail("mismatch count");
      if (vote_checks) begin
        if (irq_status_set[IRQ_VOTED] !== outvote_before || cnt_voted !== outvote_before) begin
          fail("outvote event or count");
        end
        if (cnt_voted) voted_counts++;
        if (irq_status_set[IRQ_VOTED]) irq_voted_events++;
      end
      if (irq_status_set[IRQ_CAN] !== can_event_before) fail("CAN event");
      if (irq_status_set[IRQ_CORRECTED] !== corrected_before) fail("correction event");
      if (cnt_corrected !== corrected_count_before) fail("correction count");
      if (cnt_mismatch) mismatch_counts++;
      if (cnt_rollback) rollback_counts++;
      if (cnt_corrected) corrected_counts++;
      if (irq_status_set[IRQ_CAN]) can_events++;
    end
    mode_done_before = mode_done;

    // combinational outputs and the model
    fatal_before = m_fatal && rst_n;
    if (rst_n) begin
      cand_gd = gd_seen && m_mode != MODE_SPLIT;
      if (m_mode == MODE_VOTING) begin
        // The voting self-test is checked apart, with halves that agree.
        vote_decide(cand_cmp, odd);
        vote_selftest_check(exp_miss, exp_repeat);
        if (cand_gd || exp_miss) odd = ODD_NONE;
        unit = -1;
      end else begin
        cand_cmp = div_hist[slot(cycle-2)] && !clear_hist[slot(cycle-2)] &&
            !clear_hist[slot(cycle-1)] && (m_mode != MODE_SPLIT || m_entry_armed);
        odd = ODD_NONE;
        if (mismatch !== cand_cmp) fail($sformatf("mismatch %0b, model %0b", mismatch, cand_cmp));
        selftest_model(exp_miss, exp_repeat, unit);
      end
      // After a fatal fault a check has no effect at the ports, so it is not compared.
      if (!m_fatal && (st_miss !== exp_miss || st_miss_repeat !== exp_repeat)) begin
        fail($sformatf("st_miss %0b repeat %0b, model %0b %0b (unit %0d)", st_miss,
                       st_miss_repeat, exp_miss, exp_repeat, unit));
      end
      if (st_miss) st_misses++;
      exp_start = model_cycle(cand_cmp, cand_gd, exp_miss, exp_repeat, odd, any_fatal, new_fatal,
                              outv);
      start_before = exp_start;
      commit_before = ckpt_commit;
      if (m_mode == MODE_VOTING) vote_outputs(exp_start, outv, odd);
      else begin
        outvote_before = 1'b0;
        if (rb_start !== exp_start) fail($sformatf("rb_start %0b, model %0b", rb_start, exp_start));
      end
      if (!fatal_before && fatal_seen !== any_fatal) fail("fatal fault seen");
      if (st_on && (exp_start || new_fatal)) begin
        // The run ends here. Injections already under way may show for a cycle or two.
        st_on = 1'b0;
        st_quiet_from = cycle + ((exp_start || exp_miss) ? 2 : 3);
        st_idle_from = st_quiet_from;
      end else if (st_wait_done && int'(cycle) == st_last && (exp_start || new_fatal)) begin
        // The last check is made, and the run still ends without a pass.
        st_wait_done = 1'b0;
        st_idle_from = int'(cycle) + 2;
      end

      // run completion and a new start
      if (m_mode == MODE_VOTING) vote_selftest_step();
      else if (st_done) begin
        if (!st_wait_done) fail("self-test done without a run");
        else if (!st_pass) fail("self-test done without pass");
        else st_passes++;
        st_wait_done = 1'b0;
        st_idle_from = int'(cycle);
      end else if (st_wait_done && int'(cycle) >= st_done_by) begin
        fail("self-test not done after its last check");
        st_wait_done = 1'b0;
      end
      // A start is not taken while an abort, a miss or a compare clear cancels the self-test,
      // nor in the cycle of a rollback start or a fatal fault.
      if (m_mode != MODE_VOTING && st_start && !st_on && !st_wait_done &&
          int'(cycle) >= st_idle_from && !st_cancel_next && !cmp_rearm && !m_fatal && !exp_start &&
          !new_fatal) begin
        if (m_mode == MODE_SPLIT) begin
          st_wait_done = 1'b1;
          st_last = -1;
          st_done_by = int'(cycle) + 1;
        end else begin
          st_on = 1'b1;
          st_x  = int'(cycle);
        end
      end
      if (st_commit) m_p++;
      st_cancel_next = exp_start || m_fatal || exp_miss;

      if (rb_start) begin
        rb_starts++;
        rb_begin = 1'b1;
        rb_rearm_at = int'(cycle) + RearmDelay;
        rb_done_at = rb_done_delay > 0 ? int'(cycle) + rb_done_delay : -1;
      end
      check_shell();
      if (vote_checks) vote_port_checks();
      since_reset++;
    end else begin
      // The reset clears both delay lines and the compare stages.
      model_reset();
      since_reset   = 0;
      start_before  = 1'b0;
      commit_before = 1'b0;
      history_reset();
    end
    // Fault collection takes the guardian's report one cycle after the guardian raises it.
    gd_seen = rst_n && |gd_disagree;
    gd_repeat_seen = rst_n && gd_repeat;

    // next cycle
    @(negedge clk);
    cycle++;
    s = slot(cycle);

    // registered outputs
    if (rst_n) begin
      if (err !== m_pin) fail($sformatf("err_o %0b, model %0b", err, m_pin));
      if (fatal !== m_fatal) fail($sformatf("fatal %0b, model %0b", fatal, m_fatal));
      if (rst_req !== m_fatal) fail("rst_req_o differs from the fatal state");
      if (cause !== m_cause) fail($sformatf("cause %s, model %s", cause.name(), m_cause.name()));
      if (fatal_before && (main_rst_n || chk_rst_n))
        fail("halves out of reset after a fatal fault");
    end

    // environment models
    rb_done = 1'b0;
    cmp_rearm = 1'b0;
    ckpt_commit = 1'b0;
    st_commit = 1'b0;
    restore_done = 1'b0;
    gd_chk_flip = '0;
    if (half_rst_left > 0) begin
      half_rst_left--;
      half_rst_req = half_rst_left > 0;
    end
    // A voting restore resets all three halves, which the environment asks for here.
    if (restore_req && (mode == MODE_VOTING || cfg.mode_req == MODE_VOTING)) begin
      half_rst_left = 2;
      half_rst_req  = 1'b1;
    end
    if (rb_begin || half_rst_req) begin
      chk_hold = '0;
      thd_hold = '0;
    end
    if (rb_begin) rb_active = 1'b1;
    rb_begin = 1'b0;
    if (int'(cycle) == rb_rearm_at) cmp_rearm = 1'b1;
    if (int'(cycle) == rb_done_at) begin
      rb_done   = 1'b1;
      rb_active = 1'b0;
    end
    if (mode_ckpt_req && !commit_armed) begin
      commit_armed = 1'b1;
      commit_at = int'(cycle) + commit_delay;
    end
    if (commit_armed && int'(cycle) == commit_at) begin
      ckpt_commit = 1'b1;
      st_commit = commit_selftested;
    end
    // The halves stay halted from a voting checkpoint's commit to their release. They drive 0
    // there, so the reset of the restore does not differ from the values of the halted halves.
    if (mode_done || resync_done || !rst_n) halves_halted = 1'b0;
    if (ckpt_commit && (mode == MODE_VOTING || cfg.mode_req == MODE_VOTING)) halves_halted = 1'b1;
    if (!mode_ckpt_req) commit_armed = 1'b0;
    // The restore of a lockstep entry re-arms the comparator once both halves have been reset.
    if (restore_req) begin
      restore_at  = int'(cycle) + 6;
      rb_rearm_at = int'(cycle) + 3;
    end
    if (int'(cycle) == restore_at) restore_done = 1'b1;
    if (m_mode == MODE_SPLIT && cmp_rearm) m_entry_armed = 1'b1;
    if (m_mode != MODE_SPLIT) m_entry_armed = 1'b0;

    // compared outputs of both halves
    for (int sl = 0; sl < NUM_SLICES; sl++) begin
      if (!main_rst_n || halves_halted) tv[sl] = idle_slice(sl);
      else if (can_quiet && sl == int'(SLICE_CAN)) tv[sl] = width_mask(sl);
      else tv[sl] = random_slice(sl);
      mv[sl] = main_rst_n ? tv[sl] ^ main_flip[sl] : idle_slice(sl);
      if (!chk_rst_n) cv[sl] = idle_slice(sl);
      else if (split_random) cv[sl] = random_slice(sl);
      else cv[sl] = main_true[slot(cycle-Stagger)][sl] ^ chk_flip[sl] ^ chk_hold[sl];
      if (thd_rst_n) hv[sl] = main_true[slot(cycle-Stagger)][sl] ^ thd_flip[sl] ^ thd_hold[sl];
      else if (thd_junk) hv[sl] = random_slice(sl);
      else hv[sl] = idle_slice(sl);
    end
    main_flip = '0;
    chk_flip = '0;
    thd_flip = '0;
    main_true[s] = tv;
    main_drive[s] = mv;
    chk_drive[s] = cv;
    thd_drive[s] = hv;
    drive_outputs(mv, cv, hv);

    // inputs of the main half
    main_axi_rsp = axi_rsp_t'({$urandom, $urandom, $urandom, $urandom});
    main_tcm_rsp = tcm_rsp_t'({$urandom, $urandom, $urandom});
    main_ctrl = core_ctrl_t'({$urandom, $urandom, $urandom, $urandom});
    irq_sync = IRQ_W'($urandom);
    main_can_rx = CAN_CH'($urandom);
    gd_restart = CAN_CH'($urandom);
    main_can_reg = can_reg_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    chk_axi_rsp_in = axi_rsp_t'({$urandom, $urandom, $urandom, $urandom});
    chk_tcm_mem_rsp = tcm_mem_rsp_t'({$urandom, $urandom});
  endtask

  task automatic drive_outputs(input bundle_t mv, input bundle_t cv, input bundle_t hv);
    main_axi_req.aw = axi_ax_t'(mv[SLICE_AW] >> 1);
    main_axi_req.aw_valid = mv[SLICE_AW][0];
    main_axi_req.ar = axi_ax_t'(mv[SLICE_AR] >> 1);
    main_axi_req.ar_valid = mv[SLICE_AR][0];
    main_axi_req.w = axi_w_t'(mv[SLICE_W] >> 1);
    main_axi_req.w_valid = mv[SLICE_W][0];
    main_axi_req.b_ready = mv[SLICE_READY][1];
    main_axi_req.r_ready = mv[SLICE_READY][0];
    main_tcm_req = tcm_req_t'(mv[SLICE_TCM]);
    main_retire = retire_t'(mv[SLICE_RETIRE]);
    main_can_tx = CAN_CH'(mv[SLICE_CAN]);
    main_stat = core_stat_t'(mv[SLICE_CKPT]);
    chk_axi_req.aw = axi_ax_t'(cv[SLICE_AW] >> 1);
    chk_axi_req.aw_valid = cv[SLICE_AW][0];
    chk_axi_req.ar = axi_ax_t'(cv[SLICE_AR] >> 1);
    chk_axi_req.ar_valid = cv[SLICE_AR][0];
    chk_axi_req.w = axi_w_t'(cv[SLICE_W] >> 1);
    chk_axi_req.w_valid = cv[SLICE_W][0];
    chk_axi_req.b_ready = cv[SLICE_READY][1];
    chk_axi_req.r_ready = cv[SLICE_READY][0];
    chk_tcm_req = tcm_req_t'(cv[SLICE_TCM]);
    chk_retire = retire_t'(cv[SLICE_RETIRE]);
    chk_can_tx = CAN_CH'(cv[SLICE_CAN]);
    chk_stat = core_stat_t'(cv[SLICE_CKPT]);
    thd_axi_req.aw = axi_ax_t'(hv[SLICE_AW] >> 1);
    thd_axi_req.aw_valid = hv[SLICE_AW][0];
    thd_axi_req.ar = axi_ax_t'(hv[SLICE_AR] >> 1);
    thd_axi_req.ar_valid = hv[SLICE_AR][0];
    thd_axi_req.w = axi_w_t'(hv[SLICE_W] >> 1);
    thd_axi_req.w_valid = hv[SLICE_W][0];
    thd_axi_req.b_ready = hv[SLICE_READY][1];
    thd_axi_req.r_ready = hv[SLICE_READY][0];
    thd_tcm_req = tcm_req_t'(hv[SLICE_TCM]);
    thd_retire = retire_t'(hv[SLICE_RETIRE]);
    thd_can_tx = CAN_CH'(hv[SLICE_CAN]);
    thd_stat = core_stat_t'(hv[SLICE_CKPT]);
  endtask

  // Delay-line alignment: every checker input equals the main input Stagger cycles earlier.
  task automatic check_shell();
    int p;
    p = slot(cycle - Stagger);
    if (main_irq !== (irq_mask ? '0 : irq_sync)) fail("main interrupts not masked");
    if (since_reset <= Stagger + 1) return;
    if (chk_ctrl !== ctrl_hist[p]) fail("checker control misaligned");
    if (chk_irq !== irq_hist[p]) fail("checker interrupts misaligned");
    if (chk_can_rx !== rx_hist[p]) fail("checker CAN RX misaligned");
    if (chk_can_ctl !== can_ctl_hist[p]) fail("checker CAN control misaligned");
    if (chk_can_reg !== can_reg_hist[p]) fail("checker CAN register port misaligned");
    if (main_can_ctl.reset !== mode_can_reset || main_can_ctl.restart !== gd_restart) begin
      fail("main CAN control");
    end
    if (mode != MODE_SPLIT) begin
      if (chk_axi_rsp !== axi_rsp_hist[p]) fail("checker AXI response misaligned");
      if (chk_tcm_rsp !== tcm_rsp_hist[p]) fail("checker TCM response misaligned");
      if (chk_axi_req_out !== '0 || chk_tcm_mem_req !== '0) fail("checker ports not idle");
    end else begin
      if (chk_axi_rsp !== chk_axi_rsp_in || chk_axi_req_out !== chk_axi_req) begin
        fail("split AXI routing");
      end
      if (chk_tcm_rsp.ready !== 1'b1 || chk_tcm_rsp.rdata !== chk_tcm_mem_rsp.rdata) begin
        fail("split TCM routing");
      end
    end
    if (main_dly_retire !== retire_t'(main_drive[p][SLICE_RETIRE])) fail("output delay line");
  endtask

  // CASE HELPERS
  task automatic begin_case(input string name);
    case_name = name;
    errors = 0;
  endtask

  task automatic end_case();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", case_name);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", case_name, errors);
    end
  endtask

  task automatic run(input int n);
    repeat (n) step();
  endtask

  // Step until the next step closes cycle c.
  task automatic run_until(input int c);
    while (int'(cycle) < c) step();
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    cfg = '0;
    cfg.ftti = FTTI_RESET;
    cfg.entry_timeout = 32'd200;
    cfg.mode_req = MODE_FAIL_SILENT;
    gd_live = 1'b0;
    can_quiet = 1'b0;
    vote_checks = 1'b0;
    inject_direct = 1'b0;
    tb_inject_valid = '0;
    tb_inject_bit = '0;
    tb_inject_pair = {NUM_SLICES{PAIR_MAIN_CHK}};
    stuck = '0;
    thd_flip = '0;
    chk_hold = '0;
    thd_hold = '0;
    thd_junk = 1'b0;
    half_rst_left = 0;
    halves_halted = 1'b0;
    outvotes = 0;
    voted_counts = 0;
    irq_voted_events = 0;
    vst_passes = 0;
    tb_gd_mask = '0;
    tb_gd_disagree = '0;
    tb_gd_repeat = 1'b0;
    gd_chk_flip = '0;
    gd_bus_idle = '1;
    log_ue = 1'b0;
    log_ce = 1'b0;
    slot_ce = 1'b0;
    cb_ce = 1'b0;
    corrected_clear = 1'b0;
    cb_ue = 1'b0;
    rb_no_slot = 1'b0;
    rb_repeat = 1'b0;
    rb_active = 1'b0;
    rb_begin = 1'b0;
    rb_rearm_at = -1;
    rb_done_at = -1;
    rb_done_delay = 60;
    commit_armed = 1'b0;
    commit_at = -1;
    commit_delay = 3;
    commit_selftested = 1'b0;
    restore_at = -1;
    st_start = 1'b0;
    st_commit = 1'b0;
    half_rst_req = 1'b0;
    irq_mask = 1'b0;
    split_random = 1'b0;
    m_mode = MODE_FAIL_SILENT;
    rb_starts = 0;
    mismatch_counts = 0;
    rollback_counts = 0;
    fatal_events = 0;
    corrected_counts = 0;
    st_misses = 0;
    st_passes = 0;
    can_events = 0;
    run(2);
    rst_n = 1'b1;
    run(4);
  endtask

  // Request a mode change through the configuration pulse and follow it to the end.
  task automatic set_mode(input flm_mode_e target);
    int n;
    cfg.mode_req = target;
    cfg.mode_req_pulse = 1'b1;
    step();
    cfg.mode_req_pulse = 1'b0;
    n = 0;
    while (!mode_done && n < 2000) begin
      step();
      n++;
    end
    m_mode = mode;
    if (mode == MODE_VOTING) m_pairs = PairsAll;
    if (mode != target) fail($sformatf("mode %s after request for %s", mode.name(), target.name()));
    if (target == MODE_SPLIT) split_random = 1'b1;
    run(3);
  endtask

  task automatic enter(input flm_mode_e target);
    do_reset();
    if (target != MODE_FAIL_SILENT) set_mode(target);
  endtask

  // Apply one upset, then check the pin and the model over the following cycles.
  task automatic upset(input int unsigned slice, input int unsigned bitpos, input bit main_side);
    if (main_side) main_flip[slice][bitpos] = 1'b1;
    else chk_flip[slice][bitpos] = 1'b1;
  endtask

  // Checker-side upset of one bit in cycle t.
  task automatic diverge_at(input int t, input int unsigned slice, input int unsigned bitpos);
    run_until(t - 1);
    upset(slice, bitpos, 1'b0);
  endtask

  // The checker's TX of one channel differs in cycle d, the guardian reports it in d+1 and
  // masks the channel from d+1, as the real guardian does.
  task automatic can_disagree(input int unsigned ch, output int unsigned d);
    chk_flip[SLICE_CAN][ch] = 1'b1;
    d = cycle + 1;
    step();
    step();
    tb_gd_disagree[ch] = 1'b1;
    tb_gd_mask[ch] = 1'b1;
    step();
    tb_gd_disagree[ch] = 1'b0;
  endtask

  // Watch for the forced pin edge at exactly D+3 of a divergence compared in cycle d.
  task automatic expect_edge(input int unsigned d);
    logic pin_before;
    while (cycle < d + 2) step();
    pin_before = err;
    step();  // cycle d + 3
    if (err === pin_before) fail($sformatf("no pin edge at D+3 (D=%0d)", d));
  endtask

  // SELF-TEST HELPERS
  // Start a self-test in the cycle that the next step closes, and return that cycle.
  task automatic start_selftest(output int x);
    st_start = 1'b1;
    x = int'(cycle);
    step();
    st_start = 1'b0;
  endtask

  function automatic int inject_cycle(input int x, input int unsigned unit);
    return x + int'(InjectDelay) + int'(unit);
  endfunction

  // A whole self-test, and the commit of its checkpoint if asked for and the self-test passed.
  task automatic selftest_run(input bit commit);
    int x;
    int n;
    bit pass;
    start_selftest(x);
    n = 0;
    while (!st_done && n < 40) begin
      step();
      n++;
    end
    pass = st_done && st_pass;
    if (!pass) fail("self-test did not pass");
    step();
    if (commit && pass) begin
      st_commit = 1'b1;
      step();
    end
  endtask

  // A self-test whose check of one slice misses, because the checker diverges on the injected
  // bit in the injection cycle. Returns the injection cycle.
  task automatic selftest_miss(input int unsigned slice, output int t);
    int x;
    start_selftest(x);
    t = inject_cycle(x, slice);
    diverge_at(t, slice, m_p % width_of(slice));
    step();
  endtask

  task automatic wait_release();
    int n;
    run(5);
    n = 0;
    while ((rb_active || rb_begin) && n < 2000) begin
      step();
      n++;
    end
    run(30);
  endtask

  // TESTS
  task automatic test_every_group();
    for (int md = 0; md < 2; md++) begin
      flm_mode_e target;
      target = md == 0 ? MODE_FAIL_SILENT : MODE_ROLLBACK;
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        for (int g = 0; g * 16 < int'(width_of(sl)); g++) begin
          for (int side = 0; side < 2; side++) begin
            int unsigned lo;
            int unsigned hi;
            int unsigned d;
            begin_case($sformatf("group %s s%0d g%0d side%0d", target.name(), sl, g, side));
            enter(target);
            run(3);
            lo = g * 16;
            hi = (g * 16 + 15 < int'(width_of(sl))) ? g * 16 + 15 : width_of(sl) - 1;
            upset(sl, lo + $urandom_range(0, hi - lo), side == 0);
            d = side == 0 ? cycle + 1 + Stagger : cycle + 1;
            expect_edge(d);
            if (target == MODE_ROLLBACK && rb_starts == 0) fail("no rollback started");
            if (target == MODE_FAIL_SILENT && cause != CAUSE_MISMATCH) fail("no fatal mismatch");
            run(100);
            end_case();
          end
        end
      end
    end
  endtask

  task automatic test_multi_bit();
    for (int sl = 0; sl < NUM_SLICES; sl++) begin
      int unsigned w;
      int unsigned d;
      w = width_of(sl);
      begin_case($sformatf("multi-bit slice %0d", sl));
      enter(MODE_ROLLBACK);
      rb_starts = 0;
      upset(sl, 0, 1'b0);
      upset(sl, w - 1, 1'b0);
      if (w > 2) upset(sl, w / 2, 1'b1);
      d = cycle + 1;
      expect_edge(d);
      run(120);
      if (rb_starts != 1) fail($sformatf("%0d rollbacks for one event", rb_starts));
      if (err !== 1'b0) fail("pattern did not end after recovery");
      end_case();
    end
  endtask

  task automatic test_split_quiet();
    begin_case("split never flags");
    enter(MODE_SPLIT);
    for (int i = 0; i < 300; i++) begin
      upset($urandom_range(0, NUM_SLICES - 1), 0, 1'b0);
      if (i % 40 == 3) st_start = 1'b1;
      step();
      st_start = 1'b0;
      if (err !== 1'b0 || rb_start || mismatch || st_miss) fail("fault in split mode");
    end
    end_case();

    begin_case("split to lockstep entry");
    cfg.entry_timeout = 32'd1000;
    split_random = 1'b0;
    set_mode(MODE_ROLLBACK);
    run(5);
    upset(int'(SLICE_RETIRE), 3, 1'b0);
    expect_edge(cycle + 1);
    run(80);
    end_case();
  endtask

  // Divergence in an injection cycle: on another bit of the injected group, in another group,
  // and on the injected bit itself, which cancels the injection and is a miss.
  task automatic test_inject_collision();
    for (int md = 0; md < 2; md++) begin
      flm_mode_e target;
      target = md == 0 ? MODE_FAIL_SILENT : MODE_ROLLBACK;
      for (int where = 0; where < 3; where++) begin
        for (int sl = 0; sl < NUM_SLICES; sl++) begin
          int unsigned b;
          int unsigned w;
          int unsigned victim;
          int x;
          int t;
          w = width_of(sl);
          if (where == 1 && w <= 16) continue;
          begin_case($sformatf("inject collision %s where%0d slice%0d", target.name(), where, sl));
          enter(target);
          start_selftest(x);
          t = inject_cycle(x, sl);
          b = m_p % w;
          if (where == 0) victim = (b % 16 == 15 || b == w - 1) ? b - 1 : b + 1;
          else if (where == 1) victim = (b + 16) % w;
          else victim = b;
          diverge_at(t, sl, victim);
          step();
          if (!inject_valid[sl] || inject_bit[sl] != InjectBitW'(b)) begin
            fail("injection not in the expected cycle");
          end
          expect_edge(t);
          run(80);
          if (where == 2) begin
            if (st_misses != 1) fail($sformatf("%0d misses", st_misses));
            if (mismatch_counts != 0) fail("miss counted as a mismatch");
            if (target == MODE_ROLLBACK && (rb_starts != 1 || fatal)) begin
              fail("first miss in rollback mode not recoverable");
            end
            if (target == MODE_FAIL_SILENT && cause != CAUSE_SELFTEST) begin
              fail("miss in fail-silent mode not fatal");
            end
          end else begin
            if (st_misses != 0) fail("miss on a mismatch of another bit");
            if (mismatch_counts != 1) fail("mismatch not counted once");
            if (target == MODE_ROLLBACK && rb_starts != 1) fail("no rollback");
            if (target == MODE_FAIL_SILENT && cause != CAUSE_MISMATCH) fail("no fatal mismatch");
          end
          end_case();
        end
      end
    end
  endtask

  // The injected bit is the number of self-tested commits modulo the slice width. An abandoned
  // checkpoint repeats its bits.
  task automatic test_selftest_rotation();
    bit [PadW-1:0] seen[NUM_SLICES];
    int unsigned runs;
    int unsigned commits;
    begin_case("self-test bit rotation");
    enter(MODE_ROLLBACK);
    for (int sl = 0; sl < NUM_SLICES; sl++) seen[sl] = '0;
    runs = 0;
    commits = 0;
    while (commits < $bits(retire_t) + 3 && runs < 400) begin
      int x;
      int n;
      bit commit;
      commit = runs % 5 != 3;
      start_selftest(x);
      n = 0;
      while (!st_done && n < 40) begin
        for (int sl = 0; sl < NUM_SLICES; sl++) begin
          if (inject_valid[sl]) begin
            if (int'(inject_bit[sl]) != int'(commits % width_of(sl))) begin
              fail("rotation skipped a bit");
            end
            seen[sl][inject_bit[sl]] = 1'b1;
          end
        end
        step();
        n++;
      end
      if (!st_done || !st_pass) fail("self-test failed without a fault");
      step();
      if (commit) begin
        st_commit = 1'b1;
        step();
        commits++;
      end
      runs++;
      run(2);
    end
    for (int sl = 0; sl < NUM_SLICES; sl++) begin
      if (seen[sl] != width_mask(sl)) fail($sformatf("slice %0d: not every bit injected", sl));
    end
    if (err !== 1'b0 || rb_starts != 0) fail("self-test disturbed the pin");
    end_case();
  endtask

  task automatic test_masked_can_selftest();
    begin_case("self-test with a masked CAN channel");
    enter(MODE_ROLLBACK);
    tb_gd_mask[1] = 1'b1;
    step();
    for (int i = 0; i < 40; i++) begin
      chk_flip[SLICE_CAN][1] = 1'b1;
      if (i == 5) st_start = 1'b1;
      step();
      st_start = 1'b0;
      if (st_done && !st_pass) fail("masked CAN channel failed the self-test");
    end
    if (err !== 1'b0 || rb_starts != 0) fail("masked channel reached the pin");
    end_case();

    begin_case("self-test with every CAN channel masked");
    enter(MODE_ROLLBACK);
    tb_gd_mask = '1;
    step();
    for (int i = 0; i < 120; i++) begin
      chk_flip[SLICE_CAN] = width_mask(int'(SLICE_CAN));
      if (i % 30 == 5) st_start = 1'b1;
      step();
      st_start = 1'b0;
      if (flag_raw[SLICE_CAN] || flag_masked[SLICE_CAN]) fail("masked CAN injection flagged");
      if (st_done && !st_pass) fail("masked CAN channels failed the self-test");
    end
    if (err !== 1'b0 || rb_starts != 0 || st_passes != 4) fail("masked channels reached the pin");
    end_case();

    begin_case("CAN mask from the cycle after the disagreement");
    enter(MODE_ROLLBACK);
    rb_starts = 0;
    for (int i = 0; i < 30; i++) begin
      chk_flip[SLICE_CAN][2] = 1'b1;
      step();
      if (i == 1) tb_gd_mask[2] = 1'b1;
      if (i == 2 && !flag_raw[SLICE_CAN]) fail("first disagreeing cycle not flagged");
      if (i > 2 && flag_raw[SLICE_CAN]) fail("masked CAN bit flagged");
    end
    if (rb_starts != 1) fail("CAN disagreement did not start one rollback");
    end_case();

    // The CAN slice check follows the mask of the injection cycle T: a mask raised in T, and
    // a mask whose last cycle is T, with the copies agreeing or differing while masked.
    for (int kind = 0; kind < 4; kind++) begin
      int x;
      int t;
      int unsigned ch;
      bit rises;
      bit differ;
      rises  = kind < 2;
      differ = kind % 2 == 1;
      begin_case($sformatf("CAN slice check with the mask %s in T, copies %s", rises ? "raised" :
                           "last", differ ? "differing" : "agreeing"));
      enter(MODE_ROLLBACK);
      ch = m_p % CAN_CH;
      start_selftest(x);
      t = inject_cycle(x, int'(SLICE_CAN));
      if (rises) begin
        run_until(t - 1);
        if (differ) chk_flip[SLICE_CAN][ch] = 1'b1;
        step();
        tb_gd_mask[ch] = 1'b1;
        if (differ) chk_flip[SLICE_CAN][ch] = 1'b1;
        step();
        if (differ) chk_flip[SLICE_CAN][ch] = 1'b1;
        step();
      end else begin
        run_until(t - 4);
        tb_gd_mask[ch] = 1'b1;
        while (int'(cycle) < t) begin
          if (differ) chk_flip[SLICE_CAN][ch] = 1'b1;
          step();
        end
        step();
        tb_gd_mask[ch] = 1'b0;
      end
      run(40);
      if (st_misses != 0 || st_passes != 1 || rb_starts != 0 || err !== 1'b0) begin
        fail("CAN slice check taken with the wrong mask");
      end
      end_case();
    end
  endtask

  task automatic test_second_event();
    int unsigned d;
    begin_case("mismatch after re-arm is fatal");
    enter(MODE_ROLLBACK);
    rb_done_delay = 200;
    upset(int'(SLICE_TCM), 7, 1'b0);
    expect_edge(cycle + 1);
    run(RearmDelay + 4);
    upset(int'(SLICE_AW), 9, 1'b1);
    d = cycle + 1 + Stagger;
    expect_edge(d);
    if (cause != CAUSE_RB_MISMATCH) fail("escalation cause");
    run(20);
    end_case();

    begin_case("new recoverable event during a running pattern");
    enter(MODE_ROLLBACK);
    rb_done_delay = RearmDelay + 1;
    upset(int'(SLICE_W), 3, 1'b0);
    expect_edge(cycle + 1);
    run(RearmDelay);
    upset(int'(SLICE_W), 40, 1'b0);
    expect_edge(cycle + 1);
    run(100);
    if (err !== 1'b0) fail("pin did not return to 0");
    end_case();

    // The release is seen in a cycle where the pin is low and an inversion is due, so the
    // pattern must end there and the pin stay low.
    begin_case("recoverable pattern ends on a low pin");
    enter(MODE_ROLLBACK);
    rb_done_delay = 31;
    upset(int'(SLICE_TCM), 2, 1'b0);
    run(70);
    if (err !== 1'b0) fail("pin high after the pattern ended");
    end_case();

    begin_case("recoverable pattern ends with the inversion to low");
    enter(MODE_ROLLBACK);
    rb_done_delay = 23;
    upset(int'(SLICE_TCM), 2, 1'b0);
    run(70);
    if (err !== 1'b0) fail("pin high after the pattern ended");
    end_case();

    begin_case("differences before the re-arm belong to the event");
    enter(MODE_ROLLBACK);
    rb_starts = 0;
    upset(int'(SLICE_AR), 2, 1'b0);
    step();
    upset(int'(SLICE_AR), 5, 1'b0);
    step();
    upset(int'(SLICE_CKPT), 5, 1'b0);
    run(RearmDelay - 4);
    run(100);
    if (rb_starts != 1 || fatal) fail("one event expected");
    end_case();
  endtask

  task automatic test_fatal_sources();
    int unsigned d;
    begin_case("FTTI expiry");
    enter(MODE_ROLLBACK);
    cfg.ftti = 32'd40;
    rb_done_delay = 0;
    upset(int'(SLICE_RETIRE), 100, 1'b0);
    run(60);
    if (cause != CAUSE_FTTI) fail("FTTI expiry not fatal");
    end_case();

    begin_case("rollback repeat limit");
    enter(MODE_ROLLBACK);
    run(3);
    rb_repeat = 1'b1;
    step();
    rb_repeat = 1'b0;
    run(20);
    if (cause != CAUSE_RB_REPEAT) fail("rb_repeat not fatal");
    end_case();

    begin_case("guardian disagreement, fail-silent");
    enter(MODE_FAIL_SILENT);
    run(3);
    can_disagree(0, d);
    expect_edge(d);
    run(20);
    if (cause != CAUSE_CAN_FAILSILENT) fail("CAN fail-silent cause");
    end_case();

    begin_case("guardian disagreement, rollback");
    enter(MODE_ROLLBACK);
    rb_starts = 0;
    run(3);
    can_disagree(3, d);
    expect_edge(d);
    run(100);
    if (rb_starts != 1 || fatal) fail("CAN disagreement not recoverable");
    end_case();

    begin_case("guardian report alone, rollback");
    enter(MODE_ROLLBACK);
    rb_starts = 0;
    tb_gd_disagree[2] = 1'b1;
    d = cycle;
    step();
    tb_gd_disagree[2] = 1'b0;
    expect_edge(d - 1);
    run(100);
    if (rb_starts != 1 || fatal) fail("guardian report not recoverable");
    end_case();

    begin_case("log, slot and guardian repeat faults");
    enter(MODE_ROLLBACK);
    log_ue = 1'b1;
    step();
    log_ue = 1'b0;
    rb_no_slot = 1'b1;
    step();
    rb_no_slot = 1'b0;
    run(10);
    if (cause != CAUSE_LOG_UE) fail("first cause not kept");
    end_case();

    begin_case("guardian repeat");
    enter(MODE_ROLLBACK);
    tb_gd_repeat = 1'b1;
    step();
    tb_gd_repeat = 1'b0;
    run(10);
    if (cause != CAUSE_CAN_REPEAT) fail("gd_repeat cause");
    end_case();

    begin_case("uncorrectable held beat");
    enter(MODE_ROLLBACK);
    run(3);
    cb_ue = 1'b1;
    step();
    cb_ue = 1'b0;
    run(10);
    if (cause != CAUSE_CB_UE || rb_starts != 0) fail("uncorrectable beat not fatal");
    end_case();

    begin_case("uncorrectable held beat and a recoverable mismatch in one cycle");
    enter(MODE_ROLLBACK);
    upset(int'(SLICE_TCM), 4, 1'b0);
    d = cycle + 1;
    run_until(d + 2);
    cb_ue = 1'b1;
    step();
    cb_ue = 1'b0;
    run(20);
    if (cause != CAUSE_CB_UE || rb_starts != 0 || mismatch_counts != 0 ||
        rollback_counts != 0) begin
      fail("uncorrectable beat and mismatch not one fatal event");
    end
    end_case();

    begin_case("uncorrectable held beat after a fatal fault");
    enter(MODE_FAIL_SILENT);
    log_ue = 1'b1;
    step();
    log_ue = 1'b0;
    run(5);
    cb_ue = 1'b1;
    step();
    cb_ue = 1'b0;
    run(10);
    if (cause != CAUSE_LOG_UE || fatal_events != 1) fail("new event after the fatal fault");
    end_case();

    begin_case("uncorrectable held beat and the other causes in one cycle");
    enter(MODE_ROLLBACK);
    cb_ue = 1'b1;
    rb_repeat = 1'b1;
    step();
    cb_ue = 1'b0;
    rb_repeat = 1'b0;
    run(10);
    if (cause != CAUSE_RB_REPEAT) fail("CAUSE_CB_UE not last in the order");
    end_case();
  endtask

  // Corrections that arrive together are counted in consecutive cycles, and none is lost.
  task automatic test_corrections();
    begin_case("log, slot and beat corrections in one cycle");
    enter(MODE_ROLLBACK);
    log_ce = 1'b1;
    slot_ce = 1'b1;
    cb_ce = 1'b1;
    step();
    log_ce = 1'b0;
    slot_ce = 1'b0;
    cb_ce = 1'b0;
    run(8);
    if (corrected_counts != 3) fail($sformatf("%0d corrections counted", corrected_counts));
    end_case();

    begin_case("replay and beat release correcting together");
    enter(MODE_ROLLBACK);
    for (int i = 0; i < 200; i++) begin
      log_ce  = i < 130;
      cb_ce   = i >= 40;
      slot_ce = i % 60 == 7;
      step();
    end
    log_ce  = 1'b0;
    cb_ce   = 1'b0;
    slot_ce = 1'b0;
    run(300);
    if (corrected_counts != 130 + 160 + 4) begin
      fail($sformatf("%0d corrections counted", corrected_counts));
    end
    end_case();

    // A CNT_CORRECTED write in cycle C drops the waiting corrections, which are all from
    // before C, and keeps the corrections of C itself. The register file drops the increment
    // shown in C, so only the increments from C+1 on count after the clear.
    begin_case("counter clear with corrections waiting");
    enter(MODE_ROLLBACK);
    log_ce  = 1'b1;
    slot_ce = 1'b1;
    cb_ce   = 1'b1;
    run(10);
    log_ce  = 1'b0;
    slot_ce = 1'b0;
    cb_ce   = 1'b0;
    step();
    begin
      int unsigned at_clear;
      log_ce = 1'b1;
      cb_ce = 1'b1;
      corrected_clear = 1'b1;
      step();
      log_ce = 1'b0;
      cb_ce = 1'b0;
      corrected_clear = 1'b0;
      at_clear = corrected_counts;
      run(40);
      if (corrected_counts - at_clear != 2) begin
        fail($sformatf("%0d corrections counted after the clear, expected the 2 of its cycle",
                       corrected_counts - at_clear));
      end
    end
    end_case();

    begin_case("counter clear with nothing waiting");
    enter(MODE_ROLLBACK);
    begin
      int unsigned at_clear;
      corrected_clear = 1'b1;
      step();
      corrected_clear = 1'b0;
      at_clear = corrected_counts;
      run(10);
      if (corrected_counts != at_clear) fail("a clear alone counted a correction");
    end
    end_case();
  endtask

  // Self-test misses in rollback mode: the first miss of a unit is recoverable, a second miss
  // of the same bit in a row is fatal, and a passing check of the unit clears its flag.
  task automatic test_selftest_misses();
    int t;
    int x;
    begin_case("second miss of one bit in a row is fatal");
    enter(MODE_ROLLBACK);
    rb_done_delay = 40;
    selftest_miss(int'(SLICE_RETIRE), t);
    expect_edge(t);
    if (rb_starts != 1 || fatal) fail("first miss not recoverable");
    wait_release();
    selftest_miss(int'(SLICE_RETIRE), t);
    expect_edge(t);
    run(10);
    if (rb_starts != 1 || cause != CAUSE_SELFTEST || rollback_counts != 1) begin
      fail("second miss not fatal");
    end
    end_case();

    begin_case("a passing check clears the repeat flag");
    enter(MODE_ROLLBACK);
    rb_done_delay = 40;
    selftest_miss(int'(SLICE_TCM), t);
    wait_release();
    selftest_run(1'b0);
    selftest_miss(int'(SLICE_TCM), t);
    expect_edge(t);
    wait_release();
    if (rb_starts != 2 || fatal) fail("miss after a pass not recoverable");
    end_case();

    begin_case("rotation holds across an abandoned checkpoint and steps at a commit");
    enter(MODE_ROLLBACK);
    rb_done_delay = 40;
    selftest_run(1'b1);
    selftest_miss(int'(SLICE_W), t);
    wait_release();
    if (m_p != 1) fail("commit count");
    selftest_run(1'b1);
    selftest_miss(int'(SLICE_W), t);
    wait_release();
    if (rb_starts != 2 || fatal || m_p != 2) fail("flag not cleared by the committed self-test");
    end_case();

    begin_case("rollback before the repeated bit is checked keeps the flag");
    enter(MODE_ROLLBACK);
    rb_done_delay = 40;
    selftest_miss(int'(SLICE_RETIRE), t);
    wait_release();
    start_selftest(x);
    diverge_at(inject_cycle(x, int'(SLICE_AW)), int'(SLICE_CKPT), 3);
    run(20);
    if (rb_starts != 2 || fatal) fail("mismatch did not roll back");
    wait_release();
    selftest_miss(int'(SLICE_RETIRE), t);
    run(10);
    if (rb_starts != 2 || cause != CAUSE_SELFTEST) fail("repeated bit not fatal");
    end_case();

    begin_case("guardian channel miss and its repeat");
    enter(MODE_ROLLBACK);
    rb_done_delay = 40;
    start_selftest(x);
    t = inject_cycle(x, NUM_SLICES + 2);
    run_until(t);
    gd_chk_flip[2] = 1'b1;
    step();
    expect_edge(t);
    if (rb_starts != 1 || fatal || mismatch_counts != 0) fail("first channel miss");
    wait_release();
    start_selftest(x);
    t = inject_cycle(x, NUM_SLICES + 2);
    run_until(t);
    gd_chk_flip[2] = 1'b1;
    step();
    expect_edge(t);
    run(5);
    if (rb_starts != 1 || cause != CAUSE_SELFTEST) fail("second channel miss not fatal");
    end_case();

    begin_case("first miss and a mismatch in one cycle, then the second miss with one");
    enter(MODE_ROLLBACK);
    rb_done_delay = 40;
    start_selftest(x);
    t = inject_cycle(x, int'(SLICE_RETIRE));
    diverge_at(t, int'(SLICE_RETIRE), m_p % width_of(int'(SLICE_RETIRE)));
    upset(int'(SLICE_AW), 5, 1'b0);
    step();
    expect_edge(t);
    run(3);
    if (rb_starts != 1 || mismatch_counts != 1 || rollback_counts != 1 || st_misses != 1) begin
      fail("one event expected");
    end
    wait_release();
    start_selftest(x);
    t = inject_cycle(x, int'(SLICE_RETIRE));
    diverge_at(t, int'(SLICE_RETIRE), m_p % width_of(int'(SLICE_RETIRE)));
    upset(int'(SLICE_TCM), 9, 1'b0);
    step();
    expect_edge(t);
    run(5);
    if (cause != CAUSE_SELFTEST || rb_starts != 1 || mismatch_counts != 1 ||
        rollback_counts != 1) begin
      fail("second miss with a mismatch not one fatal event");
    end
    end_case();

    begin_case("first miss and an uncorrectable log entry in one cycle");
    enter(MODE_ROLLBACK);
    selftest_miss(int'(SLICE_READY), t);
    run_until(t + int'(CheckDelay));
    log_ue = 1'b1;
    step();
    log_ue = 1'b0;
    run(5);
    if (cause != CAUSE_LOG_UE || rb_starts != 0) fail("miss and log error not one fatal event");
    end_case();

    begin_case("miss in fail-silent mode and a rollback repeat in one cycle");
    enter(MODE_FAIL_SILENT);
    selftest_miss(int'(SLICE_CKPT), t);
    run_until(t + int'(CheckDelay));
    rb_repeat = 1'b1;
    step();
    rb_repeat = 1'b0;
    run(5);
    if (cause != CAUSE_SELFTEST) fail("cause order");
    end_case();

    begin_case("first miss and an uncorrectable held beat in one cycle");
    enter(MODE_ROLLBACK);
    selftest_miss(int'(SLICE_AR), t);
    run_until(t + int'(CheckDelay));
    cb_ue = 1'b1;
    step();
    cb_ue = 1'b0;
    run(5);
    if (cause != CAUSE_CB_UE || rb_starts != 0) fail("miss and beat error not one fatal event");
    end_case();

    begin_case("first miss at the rollback limit");
    enter(MODE_ROLLBACK);
    selftest_miss(int'(SLICE_TCM), t);
    expect_edge(t);
    rb_repeat = 1'b1;
    begin
      logic pin_before;
      pin_before = err;
      step();
      rb_repeat = 1'b0;
      if (err === pin_before) fail("no fatal edge in T+4");
    end
    run(5);
    if (cause != CAUSE_RB_REPEAT || rb_starts != 1) fail("escalation at the limit");
    end_case();

    begin_case("miss during a mode-change checkpoint");
    enter(MODE_ROLLBACK);
    rb_done_delay = 40;
    commit_delay = 60;
    commit_selftested = 1'b1;
    cfg.mode_req = MODE_FAIL_SILENT;
    cfg.mode_req_pulse = 1'b1;
    step();
    cfg.mode_req_pulse = 1'b0;
    run_until(int'(cycle) + 5);
    if (!mode_ckpt_req) fail("no mode-change checkpoint");
    selftest_miss(int'(SLICE_W), t);
    expect_edge(t);
    if (rb_starts != 1 || fatal || mode != MODE_ROLLBACK) fail("miss not handled in rollback mode");
    wait_release();
    if (!mode_ckpt_req) fail("mode-change checkpoint not requested again");
    selftest_run(1'b0);
    while (!mode_done && int'(cycle) < t + 400) step();
    m_mode = mode;
    if (mode != MODE_FAIL_SILENT || m_p != 1 || fatal) fail("mode change not served afterwards");
    run(5);
    end_case();
  endtask

  // Self-test through the guardians' own registers, with the CAN copies quiet and the guardians
  // on the bus. One case puts a real disagreement in a channel's injection cycle, the other
  // runs self-tests while every channel goes through its recovery.
  function automatic int guardian_state(input int unsigned ch);
    case (ch)
      0:       return int'(u_guardians.g_channel[0].u_guardian.state_q);
      1:       return int'(u_guardians.g_channel[1].u_guardian.state_q);
      2:       return int'(u_guardians.g_channel[2].u_guardian.state_q);
      default: return int'(u_guardians.g_channel[3].u_guardian.state_q);
    endcase
  endfunction

  task automatic guardians_live();
    int n;
    enter(MODE_ROLLBACK);
    gd_live = 1'b1;
    can_quiet = 1'b1;
    rb_done_delay = 12;
    cfg.ftti = 32'd300;
    for (int ch = 0; ch < CAN_CH; ch++) begin
      cfg.can_timing[ch] = '{brp: 8'd3, prop: 4'd6, phase1: 4'd3, phase2: 4'd3, sjw: 2'd0};
    end
    n = 0;
    while (gd_armed != '1 && n < 4000) begin
      step();
      n++;
    end
    if (gd_armed != '1) fail("guardians not armed on a quiet bus");
  endtask

  // Self-tests alone, with every guardian armed on a quiet bus
  // A rollback start in the cycle of a self-test start, and one in the cycle of its last check
  task automatic test_selftest_rollback_edges();
    int d;
    int x;
    int last;
    int injections;
    int dones;

    begin_case("self-test start in the cycle of a rollback start");
    enter(MODE_ROLLBACK);
    rb_done_delay = 40;
    run(3);
    d = int'(cycle) + 2;
    diverge_at(d, int'(SLICE_TCM), 0);
    run_until(d + 2);
    if (rb_starts != 0) fail("rollback start before the self-test start");
    start_selftest(x);
    if (rb_starts != 1) fail("rollback start not in the cycle of the self-test start");
    injections = 0;
    dones = 0;
    for (int i = 0; i < 24; i++) begin
      if (inject_valid != '0 || gd_inject != '0) injections++;
      if (st_done) dones++;
      step();
    end
    if (injections != 0 || dones != 0) fail("self-test ran after the rollback start");
    wait_release();
    selftest_run(1'b1);
    if (fatal || rb_starts != 1 || m_p != 1) fail("next self-test did not pass and commit");
    end_case();

    begin_case("rollback start in the cycle of the last self-test check");
    enter(MODE_ROLLBACK);
    rb_done_delay = 40;
    run(3);
    start_selftest(x);
    last = x + int'(InjectDelay + CheckDelay + Units) - 1;
    diverge_at(last - 2, int'(SLICE_TCM), 0);
    run_until(last);
    if (rb_starts != 0) fail("rollback start before the last check");
    step();
    if (rb_starts != 1 || st_misses != 0) fail("rollback start not in the cycle of the last check");
    dones = 0;
    for (int i = 0; i < 12; i++) begin
      if (st_done) dones++;
      step();
    end
    if (dones != 0) fail("self-test ended by a rollback start gave a done");
    wait_release();
    selftest_run(1'b1);
    if (fatal || rb_starts != 1 || m_p != 1) fail("next self-test did not pass and commit");
    end_case();
  endtask

  task automatic test_guardian_armed();
    begin_case("guardian self-test, every channel armed");
    guardians_live();
    for (int r = 0; r < 6; r++) selftest_run(r % 2 == 0);
    $display("self-tests with armed guardians: %0d passed, %0d misses", st_passes, st_misses);
    if (st_passes != 6 || st_misses != 0 || err !== 1'b0 || rb_starts != 0 || can_events != 0) begin
      fail("self-test disturbed an armed guardian");
    end
    end_case();
  endtask

  task automatic test_guardian_selftest();
    int x;
    int t;
    int runs;
    int seen[8];
    int episodes;
    bit covered;

    begin_case("disagreement in a guardian channel's injection cycle");
    guardians_live();
    start_selftest(x);
    t = inject_cycle(x, NUM_SLICES + 1);
    diverge_at(t, int'(SLICE_CAN), 1);
    step();
    if (gd_inject != 4'b0010) fail("channel 1 not injected in the disagreement cycle");
    expect_edge(t);
    run(20);
    if (st_misses != 0 || rb_starts != 1 || mismatch_counts != 1 || can_events != 1 || fatal) begin
      fail("disagreement in the injection cycle not handled as any other");
    end
    end_case();

    // An upset at the guardian's own checker input in its injection cycle is both a guardian
    // disagreement and a miss. The repeat of that miss, with the channel recovering, is fatal.
    begin_case("first guardian miss with its disagreement in one cycle, then the repeat");
    guardians_live();
    start_selftest(x);
    t = inject_cycle(x, NUM_SLICES + 2);
    run_until(t);
    gd_chk_flip[2] = 1'b1;
    step();
    expect_edge(t);
    run(3);
    if (st_misses != 1 || rb_starts != 1 || mismatch_counts != 1 || rollback_counts != 1 ||
        can_events != 1 || fatal) begin
      fail("miss and guardian disagreement not one recoverable event");
    end
    wait_release();
    if (gd_armed[2]) fail("channel 2 not recovering");
    start_selftest(x);
    t = inject_cycle(x, NUM_SLICES + 2);
    run_until(t);
    gd_chk_flip[2] = 1'b1;
    step();
    expect_edge(t);
    run(3);
    if (cause != CAUSE_SELFTEST || rb_starts != 1 || can_events != 1) fail("repeat not fatal");
    end_case();

    // Every channel disagrees for a few cycles just after a bit boundary, and self-tests run
    // back to back from the rollback release until the channels are armed again.
    begin_case("guardian self-test in every channel state");
    guardians_live();
    for (int st = 0; st < 8; st++) seen[st] = 0;
    episodes = 0;
    runs = 0;
    covered = 1'b0;
    while (!covered && episodes < MaxEpisodes) begin
      int n;
      int length;
      n = 0;
      while (!u_guardians.g_channel[0].u_guardian.bit_start && n < 200) begin
        step();
        n++;
      end
      length = 1 + $urandom_range(0, 30);
      for (int i = 0; i < length; i++) begin
        chk_flip[SLICE_CAN] = width_mask(int'(SLICE_CAN));
        step();
      end
      n = 0;
      while ((!rb_active || rb_begin) && n < 20) begin
        step();
        n++;
      end
      while (rb_active && n < 200) begin
        step();
        n++;
      end
      while (gd_armed != '1 && n < 8000) begin
        st_start = 1'b1;
        x = int'(cycle);
        step();
        st_start = 1'b0;
        for (int k = 0; k < 20 && !st_done; k++) begin
          for (int ch = 0; ch < CAN_CH; ch++) if (gd_inject[ch]) seen[guardian_state(ch)]++;
          step();
        end
        runs++;
        run($urandom_range(0, 6));
        n++;
      end
      run(int'(cfg.ftti) + 20);
      episodes++;
      covered = seen[1] > 0 && seen[2] > 0 && seen[3] > 0 && seen[4] > 0 && seen[5] > 0 &&
          seen[6] > 0;
    end
    $display("guardian injections by state after %0d episodes and %0d self-tests:", episodes, runs);
    $display("  armed %0d, blocked %0d, flag %0d, delimiter %0d, held %0d, restart %0d", seen[1],
             seen[2], seen[3], seen[4], seen[5], seen[6]);
    if (!covered) fail("a guardian state never saw an injection");
    if (st_misses != 0 || fatal || rb_starts != episodes) fail("self-test disturbed a recovery");
    end_case();
  endtask

  task automatic test_reset_mid_pattern();
    begin_case("reset in a recoverable pattern");
    enter(MODE_ROLLBACK);
    upset(int'(SLICE_AW), 1, 1'b0);
    run(12);
    rst_n = 1'b0;
    #1;
    if (err !== 1'b0 || main_rst_n !== 1'b0 || chk_rst_n !== 1'b0) fail("reset not immediate");
    run(2);
    rst_n = 1'b1;
    run(30);
    if (err !== 1'b0) fail("pin after reset");
    end_case();

    begin_case("reset in a fatal pattern");
    enter(MODE_FAIL_SILENT);
    upset(int'(SLICE_READY), 1, 1'b1);
    run(15);
    rst_n = 1'b0;
    run(2);
    rst_n = 1'b1;
    run(4);
    if (fatal || err || !main_rst_n || !chk_rst_n) fail("state after reset");
    upset(int'(SLICE_READY), 0, 1'b0);
    expect_edge(cycle + 1);
    end_case();

    begin_case("reset clears the repeat flags and the rotation");
    enter(MODE_ROLLBACK);
    rb_done_delay = 40;
    selftest_run(1'b1);
    begin
      int t;
      selftest_miss(int'(SLICE_AW), t);
      run(20);
      rst_n = 1'b0;
      rb_active = 1'b0;
      rb_rearm_at = -1;
      rb_done_at = -1;
      m_mode = MODE_FAIL_SILENT;
      run(2);
      rst_n = 1'b1;
      run(4);
      set_mode(MODE_ROLLBACK);
      selftest_miss(int'(SLICE_AW), t);
      expect_edge(t);
      run(5);
    end
    if (fatal || rb_starts != 2) fail("flag or rotation survived the reset");
    end_case();
  endtask

  // A reset that spans a single clock edge. The delay-line and synchronizer checks must wait
  // for STAGGER edges with the reset released, not look at the reset STAGGER edges back.
  task automatic test_one_edge_reset();
    begin_case("reset across a single clock edge");
    enter(MODE_FAIL_SILENT);
    run(10);
    rst_n = 1'b0;
    step();
    rst_n = 1'b1;
    run(4);
    if (fatal || err || !main_rst_n || !chk_rst_n) fail("state after a one-edge reset");
    upset(int'(SLICE_READY), 0, 1'b0);
    expect_edge(cycle + 1);
    run(10);
    end_case();
  endtask

  task automatic test_half_reset();
    int unsigned r;
    // Both halves enter reset together, so the main's delayed outputs differ from the checker's
    // zeros for two cycles. The compare is off in split mode, which keeps this case quiet.
    begin_case("half reset stagger");
    enter(MODE_SPLIT);
    half_rst_req = 1'b1;
    step();
    step();
    if (main_rst_n || chk_rst_n) fail("half resets not asserted together");
    run(4);
    half_rst_req = 1'b0;
    r = cycle;
    while (cycle < r + Stagger + 1) begin
      step();
      if (main_rst_n !== (cycle >= r + 1)) fail("main release");
      if (chk_rst_n !== (cycle >= r + 1 + Stagger)) fail("checker release");
    end
    end_case();

    // A request of a single cycle must still hold the checker until Stagger cycles after the
    // main's release.
    begin_case("one-cycle half reset");
    enter(MODE_SPLIT);
    half_rst_req = 1'b1;
    step();
    half_rst_req = 1'b0;
    r = cycle;
    while (cycle < r + Stagger + 1) begin
      step();
      if (main_rst_n !== (cycle >= r + 1)) fail("main release after a one-cycle request");
      if (chk_rst_n !== (cycle >= r + 1 + Stagger)) fail("checker release after a one-cycle request");
    end
    end_case();
  endtask

  task automatic test_irq_mask();
    begin_case("interrupt masked ahead of the delay line");
    enter(MODE_ROLLBACK);
    for (int i = 0; i < 50; i++) begin
      irq_mask = (i / 7) % 2 == 1;
      step();
    end
    irq_mask = 1'b0;
    end_case();
  endtask

  task automatic test_entry_timeout();
    int unsigned t0;
    bit restore_seen;
    begin_case("lockstep entry bounded by the timeout");
    enter(MODE_SPLIT);
    gd_bus_idle = '0;
    gd_bus_idle[0] = 1'b1;
    cfg.entry_timeout = 32'd50;
    split_random = 1'b0;
    cfg.mode_req = MODE_FAIL_SILENT;
    cfg.mode_req_pulse = 1'b1;
    step();
    cfg.mode_req_pulse = 1'b0;
    while (!ckpt_commit) step();
    if (!mode_ckpt_main_only) fail("checkpoint out of split not main-only");
    t0 = cycle;
    while (!restore_req && cycle < t0 + 200) step();
    if (cycle - t0 < 50 || cycle - t0 > 53) fail($sformatf("entry waited %0d cycles", cycle - t0));
    if (mode_can_reset != '1) fail("CAN copies not reset");
    restore_seen = 1'b0;
    while (!mode_done && cycle < t0 + 300) begin
      if (cmp_rearm) restore_seen = 1'b1;
      step();
    end
    if (!restore_seen) fail("comparator not cleared in the restore of the entry");
    if (!gd_clear || mode != MODE_FAIL_SILENT) fail("entry release");
    m_mode = MODE_FAIL_SILENT;
    run(4);
    upset(int'(SLICE_CKPT), 0, 1'b0);
    expect_edge(cycle + 1);
    end_case();

    begin_case("lockstep entry at bus idle");
    enter(MODE_SPLIT);
    split_random = 1'b0;
    gd_bus_idle = '0;
    cfg.mode_req = MODE_ROLLBACK;
    cfg.mode_req_pulse = 1'b1;
    step();
    cfg.mode_req_pulse = 1'b0;
    while (!ckpt_commit) step();
    run(20);
    if (restore_req || mode != MODE_SPLIT) fail("entry did not wait for bus idle");
    gd_bus_idle = '1;
    t0 = cycle;
    while (!restore_req && cycle < t0 + 10) step();
    if (cycle - t0 > 3) fail("entry late after bus idle");
    restore_seen = 1'b0;
    while (!mode_done && cycle < t0 + 100) begin
      if (restore_done) restore_seen = 1'b1;
      step();
    end
    if (!restore_seen) fail("lockstep entry released before the restore was done");
    m_mode = mode;
    run(5);
    end_case();

    begin_case("mode change waits for a rollback");
    enter(MODE_ROLLBACK);
    rb_done_delay = 80;
    upset(int'(SLICE_TCM), 1, 1'b0);
    run(4);
    cfg.mode_req = MODE_FAIL_SILENT;
    cfg.mode_req_pulse = 1'b1;
    step();
    cfg.mode_req_pulse = 1'b0;
    while (rb_active) begin
      if (mode_ckpt_req) fail("mode checkpoint during a rollback");
      step();
    end
    while (!mode_done) step();
    m_mode = mode;
    if (mode != MODE_FAIL_SILENT) fail("mode after rollback");
    run(40);
    end_case();

    begin_case("mode write during a mode change");
    enter(MODE_ROLLBACK);
    cfg.mode_req = MODE_FAIL_SILENT;
    cfg.mode_req_pulse = 1'b1;
    step();
    cfg.mode_req_pulse = 1'b0;
    while (!mode_ckpt_req) step();
    run(3);
    cfg.mode_req = MODE_SPLIT;
    cfg.mode_req_pulse = 1'b1;
    step();
    cfg.mode_req_pulse = 1'b0;
    while (!mode_done) begin
      if (!mode_pending) fail("change not pending before its commit");
      step();
    end
    m_mode = mode;
    if (mode != MODE_FAIL_SILENT) fail("first change did not reach its target");
    step();
    if (!mode_pending) fail("later MODE write not pending after the first change");
    while (!mode_done) step();
    m_mode = mode;
    if (mode != MODE_SPLIT) fail("later MODE write not served");
    step();
    if (mode_pending) fail("change still pending after the later target");
    run(10);
    end_case();
  endtask

  task automatic test_random();
    begin_case("random upsets, rollback mode");
    enter(MODE_ROLLBACK);
    rb_done_delay = 40;
    for (int i = 0; i < 6000; i++) begin
      if ($urandom_range(0, 99) == 0) begin
        int unsigned sl;
        sl = $urandom_range(0, NUM_SLICES - 1);
        upset(sl, $urandom_range(0, width_of(sl) - 1), $urandom_range(0, 1) == 1);
      end
      if ($urandom_range(0, 499) == 0) gd_chk_flip[$urandom_range(0, CAN_CH - 1)] = 1'b1;
      if ($urandom_range(0, 99) == 0 && !rb_active) st_start = 1'b1;
      if (st_done && st_pass && $urandom_range(0, 1) == 1) st_commit = 1'b1;
      step();
      st_start = 1'b0;
      if (fatal) begin
        enter(MODE_ROLLBACK);
        rb_done_delay = 40;
      end
    end
    end_case();
  endtask

  // VOTING HELPERS
  localparam int HalfMain = 0;
  localparam int HalfChecker = 1;
  localparam int HalfThird = 2;

  function automatic string half_name(input int half);
    case (half)
      HalfMain:    return "main";
      HalfChecker: return "checker";
      default:     return "third";
    endcase
  endfunction

  function automatic int unsigned random_voted_slice();
    int unsigned sl;
    do sl = $urandom_range(0, NUM_SLICES - 1); while (sl == int'(SLICE_CAN));
    return sl;
  endfunction

  function automatic int unsigned random_bit(input int unsigned slice);
    return $urandom_range(0, width_of(slice) - 1);
  endfunction

  task automatic enter_voting();
    do_reset();
    vote_checks = 1'b1;
    set_mode(MODE_VOTING);
  endtask

  // Upset of one bit of a half, compared in cycle d
  task automatic vote_upset(input int half, input int unsigned slice, input int unsigned bitpos,
                            output int d);
    case (half)
      HalfMain:    main_flip[slice][bitpos] = 1'b1;
      HalfChecker: chk_flip[slice][bitpos] = 1'b1;
      default:     thd_flip[slice][bitpos] = 1'b1;
    endcase
    d = int'(cycle) + 1 + (half == HalfMain ? int'(Stagger) : 0);
  endtask

  // The trees of a slice in cycle d+2, for a difference of one half compared in d
  task automatic expect_trees(input int d, input int half, input int unsigned slice);
    logic [NUM_PAIRS-1:0] trees;
    case (half)
      HalfMain:    trees = 3'b011;
      HalfChecker: trees = 3'b101;
      default:     trees = 3'b110;
    endcase
    run_until(d + 2);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (pair_masked[p][slice] !== trees[p] || pair_raw[p][slice] !== trees[p]) begin
        fail($sformatf("tree %s of slice %0d is %b in D+2, expected %b", flm_pair_e'(p), slice,
                       pair_masked[p][slice], trees[p]));
      end
    end
  endtask

  // Wait out the event and its rollback or resynchronization, then check how it was decided.
  task automatic vote_settle(input int unsigned exp_outvotes, input int unsigned exp_rollbacks,
                             input flm_odd_e exp_odd);
    int n;
    run(30);
    n = 0;
    while ((rb_active || rb_begin || m_resync || resync_active) && n < int'(ResyncBound)) begin
      step();
      n++;
    end
    run(40);
    if (outvotes != exp_outvotes || rb_starts != exp_rollbacks) begin
      fail($sformatf("%0d outvotes and %0d rollbacks, expected %0d and %0d", outvotes, rb_starts,
                     exp_outvotes, exp_rollbacks));
    end
    if (voted_counts != exp_outvotes || irq_voted_events != exp_outvotes) begin
      fail($sformatf("%0d voted counts and %0d IRQ_VOTED events for %0d outvotes", voted_counts,
                     irq_voted_events, exp_outvotes));
    end
    if (fatal) fail("fatal fault");
    if (m_odd_out || m_resync) fail("resynchronization not finished");
    if (odd_half !== exp_odd) fail($sformatf("odd half %s, expected %s", odd_half.name(),
                                             exp_odd.name()));
    if (pair_enable !== PairsAll) fail("not every pair back in the compare");
    if (err !== 1'b0) fail("pin pattern did not end");
  endtask

  // A tree injection by the testbench in the cycle that the next step closes
  task automatic inject_tree(input int unsigned slice, input flm_pair_e pair,
                             input int unsigned bitpos);
    tb_inject_valid = '0;
    tb_inject_valid[slice] = 1'b1;
    tb_inject_bit[slice] = InjectBitW'(bitpos);
    tb_inject_pair[slice] = pair;
    step();
    tb_inject_valid = '0;
  endtask

  task automatic vote_selftest_run(input bit commit);
    int x;
    int n;
    bit pass;
    start_selftest(x);
    n = 0;
    while (!st_done && n < int'(VoteSelftestBound)) begin
      step();
      n++;
    end
    pass = st_done && st_pass;
    if (!pass) fail("voting self-test did not pass");
    step();
    if (commit && pass) begin
      st_commit = 1'b1;
      step();
    end
  endtask

  // VOTING TESTS
  // A difference of one bit of each 16-bit group of each slice, in each half
  task automatic test_vote_latency();
    for (int half = 0; half < 3; half++) begin
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        for (int g = 0; g * int'(GROUP_W) < int'(width_of(sl)); g++) begin
          int unsigned lo;
          int unsigned hi;
          int d;
          begin_case($sformatf("vote latency %s s%0d g%0d", half_name(half), sl, g));
          enter_voting();
          run(3);
          lo = g * GROUP_W;
          hi = lo + GROUP_W - 1 < width_of(sl) ? lo + GROUP_W - 1 : width_of(sl) - 1;
          vote_upset(half, sl, lo + $urandom_range(0, hi - lo), d);
          expect_trees(d, half, sl);
          expect_edge(d);
          if (half == HalfMain || sl == int'(SLICE_CAN)) vote_settle(0, 1, ODD_NONE);
          else vote_settle(1, 0, half == HalfChecker ? ODD_CHECKER : ODD_THIRD);
          end_case();
        end
      end
    end
  endtask

  // Every pattern of the three combined pair flags, and the CAN slice
  task automatic test_vote_decision_table();
    int d;
    int d2;
    int unsigned sl;
    int unsigned sl2;
    int unsigned b;

    for (int later = 0; later < 2; later++) begin
      begin_case($sformatf("vote checker odd, then a %s fault", later == 0 ? "main" : "third"));
      enter_voting();
      commit_delay = 120;
      sl = random_voted_slice();
      vote_upset(HalfChecker, sl, random_bit(sl), d);
      expect_edge(d);
      chk_hold[sl][random_bit(sl)] = 1'b1;
      run(20);
      if (outvotes != 1 || rb_starts != 0) fail("checker not outvoted");
      if (pair_enable !== 3'b010) fail("checker trees still in the compare");
      sl2 = random_voted_slice();
      vote_upset(later == 0 ? HalfMain : HalfThird, sl2, random_bit(sl2), d2);
      expect_edge(d2);
      vote_settle(1, 1, ODD_CHECKER);
      end_case();

      begin_case($sformatf("vote third odd, then a %s fault", later == 0 ? "main" : "checker"));
      enter_voting();
      commit_delay = 120;
      sl = random_voted_slice();
      vote_upset(HalfThird, sl, random_bit(sl), d);
      expect_edge(d);
      thd_hold[sl][random_bit(sl)] = 1'b1;
      run(20);
      if (outvotes != 1 || rb_starts != 0) fail("third not outvoted");
      if (pair_enable !== 3'b001) fail("third trees still in the compare");
      sl2 = random_voted_slice();
      vote_upset(later == 0 ? HalfMain : HalfChecker, sl2, random_bit(sl2), d2);
      expect_edge(d2);
      vote_settle(1, 1, ODD_THIRD);
      end_case();
    end

    begin_case("vote main fault, both main pairs");
    enter_voting();
    sl = random_voted_slice();
    vote_upset(HalfMain, sl, random_bit(sl), d);
    expect_edge(d);
    vote_settle(0, 1, ODD_NONE);
    end_case();

    begin_case("vote all three pairs in one slice");
    enter_voting();
    sl = random_voted_slice();
    b = random_bit(sl);
    vote_upset(HalfChecker, sl, b, d);
    vote_upset(HalfThird, sl, (b + 1) % width_of(sl), d);
    expect_edge(d);
    vote_settle(0, 1, ODD_NONE);
    end_case();

    // Single pairs need a stuck tree, because a difference of one half always sets two pairs.
    begin_case("vote main-checker pair alone");
    enter_voting();
    sl = random_voted_slice();
    stuck[PAIR_MAIN_THD][sl] = 1'b1;
    vote_upset(HalfMain, sl, random_bit(sl), d);
    expect_edge(d);
    vote_settle(0, 1, ODD_NONE);
    end_case();

    begin_case("vote main-third pair alone");
    enter_voting();
    sl = random_voted_slice();
    stuck[PAIR_MAIN_CHK][sl] = 1'b1;
    vote_upset(HalfMain, sl, random_bit(sl), d);
    expect_edge(d);
    vote_settle(0, 1, ODD_NONE);
    end_case();

    for (int half = HalfChecker; half <= HalfThird; half++) begin
      begin_case($sformatf("vote checker-third pair alone, %s fault", half_name(half)));
      enter_voting();
      sl = random_voted_slice();
      if (half == HalfChecker) stuck[PAIR_MAIN_CHK][sl] = 1'b1;
      else stuck[PAIR_MAIN_THD][sl] = 1'b1;
      vote_upset(half, sl, random_bit(sl), d);
      expect_edge(d);
      vote_settle(0, 1, ODD_NONE);
      end_case();
    end

    // An odd pattern formed by two slices still names the odd half.
    for (int half = HalfChecker; half <= HalfThird; half++) begin
      begin_case($sformatf("vote %s odd over two slices", half_name(half)));
      enter_voting();
      sl = random_voted_slice();
      do sl2 = random_voted_slice(); while (sl2 == sl);
      if (half == HalfChecker) begin
        stuck[PAIR_CHK_THD][sl] = 1'b1;
        stuck[PAIR_MAIN_CHK][sl2] = 1'b1;
      end else begin
        stuck[PAIR_CHK_THD][sl] = 1'b1;
        stuck[PAIR_MAIN_THD][sl2] = 1'b1;
      end
      vote_upset(half, sl, random_bit(sl), d);
      vote_upset(half, sl2, random_bit(sl2), d);
      expect_edge(d);
      vote_settle(1, 0, half == HalfChecker ? ODD_CHECKER : ODD_THIRD);
      end_case();
    end

    for (int half = HalfChecker; half <= HalfThird; half++) begin
      begin_case($sformatf("vote CAN slice, %s fault", half_name(half)));
      enter_voting();
      vote_upset(half, int'(SLICE_CAN), $urandom_range(0, CAN_CH - 1), d);
      expect_edge(d);
      vote_settle(0, 1, ODD_NONE);
      end_case();

      begin_case($sformatf("vote CAN slice with an odd %s in another slice", half_name(half)));
      enter_voting();
      sl = random_voted_slice();
      vote_upset(half, int'(SLICE_CAN), $urandom_range(0, CAN_CH - 1), d);
      vote_upset(half, sl, random_bit(sl), d);
      expect_edge(d);
      vote_settle(0, 1, ODD_NONE);
      end_case();
    end

    begin_case("vote guardian report with an odd checker in another slice");
    enter_voting();
    sl = random_voted_slice();
    chk_flip[sl][random_bit(sl)] = 1'b1;
    can_disagree(1, d);
    expect_edge(d);
    vote_settle(0, 1, ODD_NONE);
    end_case();

    begin_case("vote outvote, resynchronization and a second outvote");
    enter_voting();
    sl = random_voted_slice();
    vote_upset(HalfChecker, sl, random_bit(sl), d);
    expect_edge(d);
    vote_settle(1, 0, ODD_CHECKER);
    sl = random_voted_slice();
    vote_upset(HalfThird, sl, random_bit(sl), d);
    expect_edge(d);
    vote_settle(2, 0, ODD_THIRD);
    end_case();

    begin_case("vote odd checker diverging until its reset");
    enter_voting();
    sl = random_voted_slice();
    b = random_bit(sl);
    chk_hold[sl][b] = 1'b1;
    d = int'(cycle) + 1;
    expect_edge(d);
    vote_settle(1, 0, ODD_CHECKER);
    end_case();

    begin_case("vote two-cycle difference of the third");
    enter_voting();
    sl = random_voted_slice();
    b = random_bit(sl);
    vote_upset(HalfThird, sl, b, d);
    step();
    thd_flip[sl][b] = 1'b1;
    expect_edge(d);
    vote_settle(1, 0, ODD_THIRD);
    end_case();

    // The remaining pair differs in the compare right after the odd checker's.
    begin_case("vote main fault in the compare after an odd checker");
    enter_voting();
    sl = random_voted_slice();
    sl2 = random_voted_slice();
    vote_upset(HalfMain, sl2, random_bit(sl2), d2);
    step();
    vote_upset(HalfChecker, sl, random_bit(sl), d);
    if (d2 != d + 1) fail("upsets not in consecutive compares");
    expect_edge(d);
    expect_edge(d2);
    vote_settle(1, 1, ODD_CHECKER);
    end_case();
  endtask

  // One tree's stage-2 flag stuck at 0 and a fault of the main in that slice
  task automatic test_vote_stuck_tree_main_fault();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        int d;
        if (sl == int'(SLICE_CAN)) continue;
        begin_case($sformatf("vote_stuck_tree_main_fault %s s%0d", flm_pair_e'(p), sl));
        enter_voting();
        stuck[p][sl] = 1'b1;
        run(3);
        vote_upset(HalfMain, sl, random_bit(sl), d);
        expect_edge(d);
        vote_settle(0, 1, ODD_NONE);
        stuck = '0;
        end_case();
      end
    end
  endtask

  // Faults of the checker and the third half in two slices in one cycle
  task automatic test_vote_two_slices_unit();
    for (int a = 0; a < NUM_SLICES; a++) begin
      for (int b = 0; b < NUM_SLICES; b++) begin
        int d;
        int unsigned bit_a;
        int unsigned bit_b;
        if (a == int'(SLICE_CAN) || b == int'(SLICE_CAN)) continue;
        begin_case($sformatf("vote_two_slices_unit checker s%0d third s%0d", a, b));
        enter_voting();
        run(3);
        bit_a = random_bit(a);
        bit_b = random_bit(b);
        if (a == b && bit_a == bit_b) bit_b = (bit_a + 1) % width_of(b);
        vote_upset(HalfChecker, a, bit_a, d);
        vote_upset(HalfThird, b, bit_b, d);
        expect_edge(d);
        vote_settle(0, 1, ODD_NONE);
        end_case();
      end
    end
  endtask

  // Injections into single trees, alone and together with a real difference
  task automatic test_vote_inject_trees();
    int d;
    int unsigned sl;
    int unsigned sl2;
    int unsigned b;

    begin_case("vote injection into every tree");
    enter_voting();
    inject_direct = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        int t;
        t = int'(cycle);
        inject_tree(s, flm_pair_e'(p), random_bit(s));
        run_until(t + 2);
        for (int q = 0; q < NUM_PAIRS; q++) begin
          if (pair_raw[q][s] !== (q == p) || pair_masked[q][s] !== 1'b0) begin
            fail($sformatf("injection into %s of slice %0d shows in %s", flm_pair_e'(p), s,
                           flm_pair_e'(q)));
          end
        end
        run(2);
      end
    end
    run(20);
    if (outvotes != 0 || rb_starts != 0 || err !== 1'b0) fail("injection reached the decision");
    end_case();

    begin_case("vote injection into main-checker, odd third in another slice");
    enter_voting();
    inject_direct = 1'b1;
    sl = random_voted_slice();
    do sl2 = random_voted_slice(); while (sl2 == sl);
    vote_upset(HalfThird, sl2, random_bit(sl2), d);
    step();
    inject_tree(sl, PAIR_MAIN_CHK, random_bit(sl));
    expect_edge(d);
    vote_settle(1, 0, ODD_THIRD);
    end_case();

    begin_case("vote injection into main-third, odd checker in the same slice");
    enter_voting();
    inject_direct = 1'b1;
    sl = random_voted_slice();
    b = random_bit(sl);
    vote_upset(HalfChecker, sl, (b + 1) % width_of(sl), d);
    step();
    inject_tree(sl, PAIR_MAIN_THD, b);
    expect_edge(d);
    vote_settle(1, 0, ODD_CHECKER);
    end_case();

    begin_case("vote injection into checker-third, main fault");
    enter_voting();
    inject_direct = 1'b1;
    sl = random_voted_slice();
    vote_upset(HalfMain, sl, random_bit(sl), d);
    run_until(d);
    inject_tree(sl, PAIR_CHK_THD, random_bit(sl));
    expect_edge(d);
    vote_settle(0, 1, ODD_NONE);
    end_case();

    // The injected bit is masked in its own tree only, so the other trees still see it.
    begin_case("vote injection into main-checker, odd third on the injected bit");
    enter_voting();
    inject_direct = 1'b1;
    sl = random_voted_slice();
    b = random_bit(sl);
    vote_upset(HalfThird, sl, b, d);
    step();
    inject_tree(sl, PAIR_MAIN_CHK, b);
    expect_edge(d);
    vote_settle(1, 0, ODD_THIRD);
    end_case();

    begin_case("vote injection into checker-third, odd checker on the injected bit");
    enter_voting();
    inject_direct = 1'b1;
    sl = random_voted_slice();
    b = random_bit(sl);
    vote_upset(HalfChecker, sl, b, d);
    step();
    inject_tree(sl, PAIR_CHK_THD, b);
    expect_edge(d);
    vote_settle(0, 1, ODD_NONE);
    end_case();
  endtask

  // The self-test in voting, with all three halves and with an odd half out of the compare
  task automatic test_vote_selftest();
    int d;
    int x;
    int t;
    int unsigned sl;

    begin_case("vote self-test of every tree");
    enter_voting();
    for (int r = 0; r < 4; r++) vote_selftest_run(r != 2);
    run(10);
    if (vst_passes != 4 || st_misses != 0 || err !== 1'b0 || rb_starts != 0 || outvotes != 0) begin
      fail("voting self-test disturbed the decision");
    end
    end_case();

    // The third half diverges on the injected bit of its main-third tree, which cancels the
    // injection. The checker-third pair alone is set, and the miss rolls back.
    begin_case("vote self-test miss on a cancelled injection");
    enter_voting();
    start_selftest(x);
    sl = random_voted_slice();
    t = x + int'(InjectDelay) + 12 + int'(sl);
    run_until(t - 1);
    vote_upset(HalfThird, sl, m_p % width_of(sl), d);
    if (d != t) fail("upset not in the injection cycle");
    expect_edge(t);
    vote_settle(0, 1, ODD_NONE);
    if (st_misses != 1) fail($sformatf("%0d misses", st_misses));
    end_case();

    // An outvote on another bit in an injection cycle is decided on the masked flags, and the
    // self-test finishes without the odd half's trees. The resynchronization waits for it.
    begin_case("vote outvote in a self-test injection cycle");
    enter_voting();
    commit_delay = 60;
    start_selftest(x);
    sl = random_voted_slice();
    t = x + int'(InjectDelay) + int'(sl);
    run_until(t - 1);
    vote_upset(HalfChecker, sl, (m_p + 1) % width_of(sl), d);
    expect_edge(t);
    vote_settle(1, 0, ODD_CHECKER);
    if (st_misses != 0 || vst_passes != 1) fail("self-test did not pass through the outvote");
    end_case();

    for (int half = HalfChecker; half <= HalfThird; half++) begin
      begin_case($sformatf("vote self-test with the %s out", half_name(half)));
      enter_voting();
      commit_delay = 150;
      sl = random_voted_slice();
      vote_upset(half, sl, random_bit(sl), d);
      expect_edge(d);
      run(10);
      vote_selftest_run(1'b0);
      vote_settle(1, 0, half == HalfChecker ? ODD_CHECKER : ODD_THIRD);
      vote_selftest_run(1'b1);
      if (vst_passes != 2 || st_misses != 0) fail("self-test around the outvote");
      end_case();
    end
  endtask

  // The voting ports and the third half in the lockstep modes, and on leaving voting
  task automatic test_vote_lockstep_ports();
    for (int md = 0; md < 2; md++) begin
      flm_mode_e target;
      target = md == 0 ? MODE_FAIL_SILENT : MODE_ROLLBACK;
      begin_case($sformatf("vote ports in %s with a third half in reset", target.name()));
      enter(target);
      vote_checks = 1'b1;
      thd_junk = 1'b1;
      rb_done_delay = 40;
      for (int i = 0; i < 1500; i++) begin
        if ($urandom_range(0, 149) == 0) begin
          int unsigned sl;
          sl = $urandom_range(0, NUM_SLICES - 1);
          upset(sl, random_bit(sl), $urandom_range(0, 1) == 1);
        end
        step();
        if (fatal) begin
          enter(target);
          vote_checks = 1'b1;
          thd_junk = 1'b1;
          rb_done_delay = 40;
        end
      end
      end_case();
    end

    for (int md = 0; md < 2; md++) begin
      flm_mode_e target;
      int d;
      target = md == 0 ? MODE_FAIL_SILENT : MODE_ROLLBACK;
      begin_case($sformatf("vote left for %s", target.name()));
      enter_voting();
      set_mode(target);
      run(10);
      if (thd_rst_n !== 1'b0 || pair_enable !== PairsLockstep) fail("third half not out");
      thd_junk = 1'b1;
      run(10);
      upset(int'(SLICE_RETIRE), random_bit(int'(SLICE_RETIRE)), 1'b0);
      d = int'(cycle) + 1;
      expect_edge(d);
      run(80);
      if (outvotes != 0) fail("outvote outside voting");
      end_case();
    end
  endtask

  // The FTTI timer from an outvote to the release of its resynchronization
  task automatic test_vote_ftti();
    int d;
    int unsigned sl;

    begin_case("vote resynchronization past FTTI");
    enter_voting();
    cfg.ftti = 32'd400;
    commit_delay = 600;
    sl = random_voted_slice();
    vote_upset(HalfChecker, sl, random_bit(sl), d);
    expect_edge(d);
    run(420);
    if (cause != CAUSE_FTTI || rb_starts != 0 || outvotes != 1) fail("overrun not fatal");
    end_case();

    begin_case("vote rollback during an outvote restarts FTTI");
    enter_voting();
    cfg.ftti = 32'd400;
    commit_delay = 600;
    rb_done_delay = 300;
    sl = random_voted_slice();
    vote_upset(HalfChecker, sl, random_bit(sl), d);
    expect_edge(d);
    run(200);
    sl = random_voted_slice();
    vote_upset(HalfMain, sl, random_bit(sl), d);
    expect_edge(d);
    vote_settle(1, 1, ODD_CHECKER);
    end_case();
  endtask

  // Random upsets of any half while voting is quiet, and now and then of two halves
  task automatic test_vote_random();
    int quiet_at;
    begin_case("vote random upsets");
    enter_voting();
    rb_done_delay = 40;
    quiet_at = 0;
    for (int i = 0; i < 8000; i++) begin
      bit quiet;
      quiet = !rb_active && !rb_begin && !m_resync && !resync_active && !vst_on;
      if (!quiet) quiet_at = int'(cycle) + 20;
      if (quiet && int'(cycle) > quiet_at && $urandom_range(0, 59) == 0) begin
        int d;
        int unsigned sl;
        sl = $urandom_range(0, NUM_SLICES - 1);
        vote_upset($urandom_range(0, 2), sl, random_bit(sl), d);
        if ($urandom_range(0, 3) == 0) begin
          sl = $urandom_range(0, NUM_SLICES - 1);
          vote_upset($urandom_range(0, 2), sl, random_bit(sl), d);
        end
      end else if (quiet && int'(cycle) > quiet_at && $urandom_range(0, 299) == 0) begin
        st_start = 1'b1;
      end
      if (st_done && st_pass && $urandom_range(0, 1) == 1) st_commit = 1'b1;
      step();
      st_start = 1'b0;
      if (fatal) begin
        enter_voting();
        rb_done_delay = 40;
      end
    end
    $display("voting random: %0d outvotes, %0d rollbacks, %0d self-tests", outvotes, rb_starts,
             vst_passes);
    end_case();
  endtask

  // MAIN
  // +only= takes one test, or the group lockstep or voting.
  function automatic bit selected(input string name, input bit voting);
    return only == "" || only == name || only == (voting ? "voting" : "lockstep");
  endfunction

  task automatic run_tests();
    if (selected("every_group", 1'b0)) test_every_group();
    if (selected("multi_bit", 1'b0)) test_multi_bit();
    if (selected("split_quiet", 1'b0)) test_split_quiet();
    if (selected("inject_collision", 1'b0)) test_inject_collision();
    if (selected("selftest_rotation", 1'b0)) test_selftest_rotation();
    if (selected("masked_can_selftest", 1'b0)) test_masked_can_selftest();
    if (selected("second_event", 1'b0)) test_second_event();
    if (selected("fatal_sources", 1'b0)) test_fatal_sources();
    if (selected("corrections", 1'b0)) test_corrections();
    if (selected("selftest_misses", 1'b0)) test_selftest_misses();
    if (selected("selftest_rollback_edges", 1'b0)) test_selftest_rollback_edges();
    if (selected("guardian_armed", 1'b0)) test_guardian_armed();
    if (selected("guardian_selftest", 1'b0)) test_guardian_selftest();
    if (selected("reset_mid_pattern", 1'b0)) test_reset_mid_pattern();
    if (selected("one_edge_reset", 1'b0)) test_one_edge_reset();
    if (selected("half_reset", 1'b0)) test_half_reset();
    if (selected("irq_mask", 1'b0)) test_irq_mask();
    if (selected("entry_timeout", 1'b0)) test_entry_timeout();
    if (selected("random", 1'b0)) test_random();
    if (selected("vote_latency", 1'b1)) test_vote_latency();
    if (selected("vote_decision_table", 1'b1)) test_vote_decision_table();
    if (selected("vote_stuck_tree_main_fault", 1'b1)) test_vote_stuck_tree_main_fault();
    if (selected("vote_two_slices_unit", 1'b1)) test_vote_two_slices_unit();
    if (selected("vote_inject_trees", 1'b1)) test_vote_inject_trees();
    if (selected("vote_selftest", 1'b1)) test_vote_selftest();
    if (selected("vote_lockstep_ports", 1'b1)) test_vote_lockstep_ports();
    if (selected("vote_ftti", 1'b1)) test_vote_ftti();
    if (selected("vote_random", 1'b1)) test_vote_random();
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    if ($value$plusargs("only=%s", only)) $display("only %s", only);
    void'($urandom(seed));
    main_flip = '0;
    chk_flip = '0;
    thd_flip = '0;
    chk_hold = '0;
    thd_hold = '0;
    stuck = '0;
    gd_chk_flip = '0;
    gd_live = 1'b0;
    gd_seen = 1'b0;
    gd_repeat_seen = 1'b0;
    history_reset();
    model_reset();
    rb_starts = 0;
    fatal_events = 0;

    // Start released so that the first reset is a real falling edge for every flop.
    rst_n = 1'b1;
    #2;
    do_reset();

    run_tests();

    $display("comparator: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "comparator unit test failed");
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $display("comparator: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
