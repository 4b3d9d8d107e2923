// Fulmar-DCLS dual-core lockstep and rollback subsystem.
module flm_top
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg       = FLM_CFG_DEFAULT,
  parameter type      axi_req_t = flm_pkg::axi_req_t,
  parameter type      axi_rsp_t = flm_pkg::axi_rsp_t,
  parameter type      apb_req_t = flm_pkg::apb_req_t,
  parameter type      apb_rsp_t = flm_pkg::apb_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  // MAIN HALF
  output logic                   main_rst_no,
  input  axi_req_t               main_axi_req_i,
  output axi_rsp_t               main_axi_rsp_o,
  input  tcm_req_t               main_tcm_req_i,
  output tcm_rsp_t               main_tcm_rsp_o,
  input  retire_t                main_retire_i,
  input  core_stat_t             main_stat_i,
  output core_ctrl_t             main_ctrl_o,
  output logic       [IRQ_W-1:0] main_irq_o,

  // CHECKER HALF
  output logic                   chk_rst_no,
  input  axi_req_t               chk_axi_req_i,
  output axi_rsp_t               chk_axi_rsp_o,
  input  tcm_req_t               chk_tcm_req_i,
  output tcm_rsp_t               chk_tcm_rsp_o,
  input  retire_t                chk_retire_i,
  input  core_stat_t             chk_stat_i,
  output core_ctrl_t             chk_ctrl_o,
  output logic       [IRQ_W-1:0] chk_irq_o,

  // THIRD HALF
  // It takes the checker's outputs at the system level and runs in voting mode only. Its
  // outputs go to the comparator alone.
  output logic       thd_rst_no,
  input  axi_req_t   thd_axi_req_i,
  input  tcm_req_t   thd_tcm_req_i,
  input  retire_t    thd_retire_i,
  input  core_stat_t thd_stat_i,

  // CAN CONTROLLER COPIES
  input  logic         [CAN_CH-1:0] main_can_tx_i,
  output logic         [CAN_CH-1:0] main_can_rx_o,
  output can_ctl_t                  main_can_ctl_o,
  output can_reg_req_t              main_can_reg_o,
  input  can_reg_rsp_t              main_can_reg_i,
  input  logic         [CAN_CH-1:0] chk_can_tx_i,
  output logic         [CAN_CH-1:0] chk_can_rx_o,
  output can_ctl_t                  chk_can_ctl_o,
  output can_reg_req_t              chk_can_reg_o,
  input  logic         [CAN_CH-1:0] thd_can_tx_i,

  // SYSTEM AXI4 MASTERS
  output axi_req_t axi_req_o,
  input  axi_rsp_t axi_rsp_i,
  output axi_req_t chk_axi_req_o,  // split mode only
  input  axi_rsp_t chk_axi_rsp_i,

  // TCM MACROS
  output tcm_mem_req_t tcm_mem_req_o,
  input  tcm_mem_rsp_t tcm_mem_rsp_i,
  output tcm_mem_req_t chk_tcm_mem_req_o,  // split mode only
  input  tcm_mem_rsp_t chk_tcm_mem_rsp_i,

  // CAN TRANSCEIVERS
  output logic [CAN_CH-1:0] can_txd_o,
  input  logic [CAN_CH-1:0] can_rxd_i,

  // EXTERNAL INTERRUPTS
  input logic [IRQ_W-1:0] irq_i,

  // APB4
  input  apb_req_t apb_req_i,
  output apb_rsp_t apb_rsp_o,

  // SAFETY OUTPUTS
  output logic err_o,
  output logic irq_o,
  output logic rst_req_o
);

  // RESET AND INPUT SYNCHRONIZERS
  logic rst_n;
  logic [CAN_CH-1:0] rxd_sync;
  logic [IRQ_W-1:0] irq_sync;

  flm_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  flm_sync #(
    .Width     (CAN_CH),
    .ResetValue({CAN_CH{1'b1}})
  ) u_sync_rxd (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .d_i   (can_rxd_i),
    .q_o   (rxd_sync)
  );

  flm_sync #(
    .Width     (IRQ_W),
    .ResetValue('0)
  ) u_sync_irq (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .d_i   (irq_i),
    .q_o   (irq_sync)
  );

  // INTERNAL NETS
  flm_regcfg_t cfg;
  flm_regstat_t stat;
  flm_mode_e mode;
  logic split;
  logic reg_locked_wr;
  logic cnt_corrected_clear;

  axi_req_t main_dly_axi_req;
  tcm_req_t main_dly_tcm_req;
  retire_t main_dly_retire;
  core_stat_t main_dly_stat;
  logic [CAN_CH-1:0] main_dly_can_tx;
  core_ctrl_t main_ctrl;
  logic [CAN_CH-1:0] mode_can_reset;

  logic [NUM_SLICES-1:0] cmp_flag_raw;
  logic cmp_st_can;
  logic [CAN_CH-1:0] cmp_can_diff;
  logic [CAN_CH-1:0] cmp_can_diff_thd;
  logic [NUM_SLICES-1:0] cmp_inject_valid;
  logic [NUM_SLICES-1:0][7:0] cmp_inject_bit;
  flm_pair_e [NUM_SLICES-1:0] cmp_inject_pair;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] cmp_pair_raw;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] cmp_pair_masked;
  logic [NUM_PAIRS-1:0] pair_enable;
  logic cmp_enable;
  logic cmp_rearm;

  logic outvote;
  flm_odd_e odd_half;
  logic odd_out;
  logic cnt_voted;
  logic [CAN_CH-1:0] gd_inject_thd;

  logic mismatch;
  logic fatal_seen;
  logic rb_start;
  logic fatal;
  logic fatal_next;
  flm_cause_e cause;

  logic mode_pending;
  logic mode_done;
  logic mode_ckpt_req;
  logic mode_ckpt_hold;
  logic mode_ckpt_main_only;
  logic restore_req;
  logic restore_done;
  logic gd_clear;
  logic resync_req;
  logic main_reads_open;
  logic mode_ckpt_commit;
  logic resync_active;
  logic resync_done;
  logic ckpt_busy;
  logic thd_run;

  logic [CAN_CH-1:0] gd_inject;
  logic st_start;
  logic st_done;
  logic st_pass;
  logic st_miss;
  logic st_miss_repeat;
  logic st_commit;

  logic tap_hold;
  logic tap_idle;
  logic log_enable;
  logic [SEQ_W-1:0] log_seq;
  logic log_full;
  logic log_full_next;
  logic seq_take;
  logic append_valid;
  log_entry_t append_entry;
  logic replay_wr_valid;
  logic [TCM_AW-1:0] replay_wr_addr;
  logic [DATA_W-1:0] replay_wr_data;
  logic [SEQ_W-1:0] log_mark;
  logic log_high_water;
  logic replay_req;
  logic [SEQ_W-1:0] replay_mark;
  logic replay_done;
  logic replay_busy;
  logic log_ue;
  logic log_ce;
  tcm_rsp_t main_tcm_rsp;

  logic snap_req;
  logic ckpt_ready;
  logic ckpt_hold;
  logic ckpt_hold_next;
  logic ckpt_commit;
  logic [CKPT_SEQ_W-1:0] ckpt_commit_seq;
  logic ckpt_abort;
  logic [1:0] slot_valid;
  logic newest_slot;
  logic committed;
  logic [CKPT_SEQ_W-1:0] committed_seq;
  logic [SEQ_W-1:0] committed_mark;
  logic [1:0][CKPT_SEQ_W-1:0] slot_seq;
  logic ckpt_slot_torn;
  logic slot_wr_en;
  logic slot_wr_slot;
  logic [SLOT_AW-1:0] slot_wr_addr;
  logic [DATA_W-1:0] slot_wr_data;
  logic slot_init_done;
  slot_status_t [1:0] slot_status;
  logic slot_busy;
  logic slot_scan_req;
  logic slot_scan_slot;
  logic slot_scan_done;
  logic slot_ce;
  logic slot_stream_valid;
  logic [DATA_W-1:0] slot_stream_data;
  logic slot_stream_last;
  logic slot_stream_ready;

  logic half_rst_req;
  logic rb_halt;
  logic rb_halt_next;
  logic halt_q;
  logic rb_active;
  logic rb_done;
  logic [CKPT_SEQ_W-1:0] rb_restored_seq;
  logic rb_no_slot;
  logic rb_repeat;
  logic rb_slot_torn;
  logic restore_valid;
  logic [DATA_W-1:0] restore_data;
  logic restore_last;

  axi_rsp_t main_axi_rsp;
  flm_mode_e cb_mode;
  logic cb_ckpt_req;
  logic cb_bus_err;
  logic cb_ce;
  logic cb_cmd_ce;
  logic cb_ue;
  logic cb_se_replay;
  logic irq_mask;

  logic [CAN_CH-1:0] gd_disagree;
  logic gd_repeat;
  logic [CAN_CH-1:0] gd_mask;
  logic [CAN_CH-1:0] gd_bus_idle;
  logic [CAN_CH-1:0] gd_armed;
  logic [CAN_CH-1:0] gd_st_disagree;
  logic [CAN_CH-1:0] gd_st_compare;
  logic [CAN_CH-1:0] gd_st_compare_thd;
  logic [CAN_CH-1:0] gd_restart;

  logic [NUM_IRQ-1:0] irq_event;
  logic cnt_mismatch;
  logic cnt_rollback;
  logic cnt_torn;
  logic cnt_corrected;
  logic cnt_commit;

  // APB4 REGISTERS
  flm_regs #(
    .Cfg      (Cfg),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_regs (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .apb_req_i            (apb_req_i),
    .apb_rsp_o            (apb_rsp_o),
    .cfg_o                (cfg),
    .stat_i               (stat),
    .irq_o                (irq_o),
    .reg_locked_wr_o      (reg_locked_wr),
    .cnt_corrected_clear_o(cnt_corrected_clear)
  );

  always_comb begin
    stat = '0;
    stat.mode = mode;
    stat.mode_pending = mode_pending;
    stat.rb_active = rb_active;
    stat.fatal = fatal;
    stat.cause = cause;
    stat.slot_valid = slot_valid;
    stat.newest_slot = newest_slot;
    stat.slot0_seq = slot_seq[0];
    stat.slot1_seq = slot_seq[1];
    stat.can_armed = gd_armed;
    stat.irq_event = irq_event;
    stat.cnt_mismatch = cnt_mismatch;
    stat.cnt_rollback = cnt_rollback;
    stat.cnt_torn = cnt_torn;
    stat.cnt_corrected = cnt_corrected;
    stat.cnt_commit = cnt_commit;
    stat.cnt_voted = cnt_voted;
    stat.odd_half = odd_half;
    stat.odd_out = odd_out;
    stat.resync_active = resync_req | resync_active;
  end

  // CORE CONTROL
  // The halt register takes the decision of the next cycle, so halt keeps its cycle.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      halt_q <= 1'b0;
    end else begin
      halt_q <= ckpt_hold_next | rb_halt_next | fatal_next;
    end
  end

  // LOCKSTEP SHELL
  always_comb begin
    main_ctrl = '0;
    main_ctrl.halt = halt_q;
    main_ctrl.snap_req = snap_req;
    main_ctrl.ckpt_ready = ckpt_ready;
    main_ctrl.restore_valid = restore_valid;
    main_ctrl.restore_last = restore_last;
    main_ctrl.restore_data = restore_data;
  end

  assign main_ctrl_o = main_ctrl;
  assign main_axi_rsp_o = main_axi_rsp;
  assign main_tcm_rsp_o = main_tcm_rsp;
  assign main_can_rx_o = rxd_sync;

  // MAIN READS OPEN
  // AR handshakes of the main less its last R beats. A rollback discards the responses of
  // the reads open at its start, so the count restarts with every half reset.
  localparam int unsigned ReadCountW = 8;
  logic [ReadCountW-1:0] main_reads_q;
  logic main_ar_take;
  logic main_r_last;

  assign main_ar_take = main_axi_req_i.ar_valid && main_axi_rsp.ar_ready;
  assign main_r_last  = main_axi_rsp.r_valid && main_axi_req_i.r_ready && main_axi_rsp.r.last;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      main_reads_q <= '0;
    end else if (!main_rst_no) begin
      main_reads_q <= '0;
    end else begin
      main_reads_q <= main_reads_q + ReadCountW'(main_ar_take) - ReadCountW'(main_r_last);
    end
  end

  assign main_reads_open = main_reads_q != '0;

  flm_lockstep_shell #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_shell (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .split_i           (split),
    .half_rst_req_i    (half_rst_req),
    .fatal_i           (fatal),
    .irq_mask_i        (irq_mask),
    .thd_run_i         (thd_run),
    .main_rst_no       (main_rst_no),
    .chk_rst_no        (chk_rst_no),
    .thd_rst_no        (thd_rst_no),
    .main_axi_rsp_i    (main_axi_rsp),
    .main_tcm_rsp_i    (main_tcm_rsp),
    .main_ctrl_i       (main_ctrl),
    .irq_sync_i        (irq_sync),
    .main_irq_o        (main_irq_o),
    .main_can_rx_i     (rxd_sync),
    .gd_restart_i      (gd_restart),
    .mode_can_reset_i  (mode_can_reset),
    .main_can_ctl_o    (main_can_ctl_o),
    .main_can_reg_req_i(main_can_reg_o),
    .chk_axi_rsp_o     (chk_axi_rsp_o),
    .chk_tcm_rsp_o     (chk_tcm_rsp_o),
    .chk_ctrl_o        (chk_ctrl_o),
    .chk_irq_o         (chk_irq_o),
    .chk_can_rx_o      (chk_can_rx_o),
    .chk_can_ctl_o     (chk_can_ctl_o),
    .chk_can_reg_o     (chk_can_reg_o),
    .chk_axi_req_i     (chk_axi_req_i),
    .chk_axi_req_o     (chk_axi_req_o),
    .chk_axi_rsp_i     (chk_axi_rsp_i),
    .chk_tcm_req_i     (chk_tcm_req_i),
    .chk_tcm_mem_req_o (chk_tcm_mem_req_o),
    .chk_tcm_mem_rsp_i (chk_tcm_mem_rsp_i),
    .main_axi_req_i    (main_axi_req_i),
    .main_tcm_req_i    (main_tcm_req_i),
    .main_retire_i     (main_retire_i),
    .main_stat_i       (main_stat_i),
    .main_can_tx_i     (main_can_tx_i),
    .main_dly_axi_req_o(main_dly_axi_req),
    .main_dly_tcm_req_o(main_dly_tcm_req),
    .main_dly_retire_o (main_dly_retire),
    .main_dly_stat_o   (main_dly_stat),
    .main_dly_can_tx_o (main_dly_can_tx)
  );

  // COMPARATOR
  flm_comparator #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t)
  ) u_comparator (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .cmp_enable_i      (cmp_enable),
    .cmp_rearm_i       (cmp_rearm),
    .main_dly_axi_req_i(main_dly_axi_req),
    .main_dly_tcm_req_i(main_dly_tcm_req),
    .main_dly_retire_i (main_dly_retire),
    .main_dly_stat_i   (main_dly_stat),
    .main_dly_can_tx_i (main_dly_can_tx),
    .chk_axi_req_i     (chk_axi_req_i),
    .chk_tcm_req_i     (chk_tcm_req_i),
    .chk_retire_i      (chk_retire_i),
    .chk_stat_i        (chk_stat_i),
    .chk_can_tx_i      (chk_can_tx_i),
    .thd_axi_req_i     (thd_axi_req_i),
    .thd_tcm_req_i     (thd_tcm_req_i),
    .thd_retire_i      (thd_retire_i),
    .thd_stat_i        (thd_stat_i),
    .thd_can_tx_i      (thd_can_tx_i),
    .pair_enable_i     (pair_enable),
    .gd_mask_i         (gd_mask),
    .cmp_inject_valid_i(cmp_inject_valid),
    .cmp_inject_bit_i  (cmp_inject_bit),
    .cmp_inject_pair_i (cmp_inject_pair),
    .cmp_pair_raw_o    (cmp_pair_raw),
    .cmp_pair_masked_o (cmp_pair_masked),
    .cmp_flag_raw_o    (cmp_flag_raw),
    .cmp_flag_masked_o (),
    .cmp_st_can_o      (cmp_st_can),
    .cmp_can_diff_o    (cmp_can_diff),
    .cmp_can_diff_thd_o(cmp_can_diff_thd)
  );

  // SELF-TEST
  flm_selftest #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t)
  ) u_selftest (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .mode_i             (mode),
    .st_start_i         (st_start),
    .st_commit_i        (st_commit),
    .ckpt_abort_i       (ckpt_abort),
    .cmp_rearm_i        (cmp_rearm),
    .cmp_flag_raw_i     (cmp_flag_raw),
    .cmp_pair_raw_i     (cmp_pair_raw),
    .pair_enable_i      (pair_enable),
    .cmp_st_can_i       (cmp_st_can),
    .cmp_can_diff_i     (cmp_can_diff),
    .cmp_can_diff_thd_i (cmp_can_diff_thd),
    .gd_st_disagree_i   (gd_st_disagree),
    .gd_st_compare_i    (gd_st_compare),
    .gd_st_compare_thd_i(gd_st_compare_thd),
    .gd_armed_i         (gd_armed),
    .gd_mask_i          (gd_mask),
    .cmp_inject_valid_o (cmp_inject_valid),
    .cmp_inject_bit_o   (cmp_inject_bit),
    .cmp_inject_pair_o  (cmp_inject_pair),
    .gd_inject_o        (gd_inject),
    .gd_inject_thd_o    (gd_inject_thd),
    .st_done_o          (st_done),
    .st_pass_o          (st_pass),
    .st_miss_o          (st_miss),
    .st_miss_repeat_o   (st_miss_repeat)
  );

  // FAULT COLLECTION
  flm_fault #(
    .Cfg(Cfg)
  ) u_fault (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .mode_i               (mode),
    .cmp_enable_i         (cmp_enable),
    .cfg_i                (cfg),
    .cmp_pair_masked_i    (cmp_pair_masked),
    .gd_disagree_i        (gd_disagree),
    .gd_repeat_i          (gd_repeat),
    .log_ue_i             (log_ue),
    .log_ce_i             (log_ce),
    .rb_no_slot_i         (rb_no_slot),
    .rb_repeat_i          (rb_repeat),
    .slot_ce_i            (slot_ce),
    .slot_torn_i          (ckpt_slot_torn | rb_slot_torn),
    .st_miss_i            (st_miss),
    .st_miss_repeat_i     (st_miss_repeat),
    .cb_ce_i              (cb_ce),
    .cb_cmd_ce_i          (cb_cmd_ce),
    .cb_ue_i              (cb_ue),
    .cb_se_replay_i       (cb_se_replay),
    .cb_bus_err_i         (cb_bus_err),
    .reg_locked_wr_i      (reg_locked_wr),
    .cmp_rearm_i          (cmp_rearm),
    .rb_done_i            (rb_done),
    .entry_done_i         (restore_done),
    .ckpt_commit_i        (ckpt_commit),
    .mode_done_i          (mode_done),
    .resync_done_i        (resync_done),
    .cnt_corrected_clear_i(cnt_corrected_clear),
    .mismatch_o           (mismatch),
    .fatal_seen_o         (fatal_seen),
    .rb_start_o           (rb_start),
    .fatal_o              (fatal),
    .fatal_next_o         (fatal_next),
    .cause_o              (cause),
    .rst_req_o            (rst_req_o),
    .err_o                (err_o),
    .irq_event_o          (irq_event),
    .cnt_mismatch_o       (cnt_mismatch),
    .cnt_rollback_o       (cnt_rollback),
    .cnt_torn_o           (cnt_torn),
    .cnt_corrected_o      (cnt_corrected),
    .cnt_commit_o         (cnt_commit),
    .pair_enable_o        (pair_enable),
    .outvote_o            (outvote),
    .odd_half_o           (odd_half),
    .odd_out_o            (odd_out),
    .resync_req_o         (resync_req),
    .cnt_voted_o          (cnt_voted)
  );

  // MODE CONTROLLER
  // Only a held checkpoint's commit closes a mode change or resynchronization.
  assign mode_ckpt_commit = ckpt_commit && ckpt_hold;

  flm_mode_ctrl #(
    .Cfg(Cfg)
  ) u_mode_ctrl (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .cfg_i                (cfg),
    .fatal_i              (fatal),
    .rb_start_i           (rb_start),
    .rb_active_i          (rb_active),
    .rb_done_i            (rb_done),
    .ckpt_commit_i        (mode_ckpt_commit),
    .ckpt_held_i          (ckpt_hold),
    .restore_done_i       (restore_done),
    .cmp_rearm_i          (cmp_rearm),
    .gd_bus_idle_i        (gd_bus_idle),
    .main_reads_open_i    (main_reads_open),
    .record_wait_i        (irq_mask),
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

  // TCM WRITE TAP AND UNDO LOG
  // The tap's ready is a flop, so it is held by the rollback and fatal terms of the next
  // cycle, the same terms that set the halt register.
  assign tap_hold   = rb_halt_next | fatal_next;
  assign log_enable = mode != MODE_SPLIT;

  flm_tcm_tap #(
    .Cfg(Cfg)
  ) u_tap (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .main_tcm_req_i   (main_tcm_req_i),
    .main_tcm_rsp_o   (main_tcm_rsp),
    .tcm_mem_req_o    (tcm_mem_req_o),
    .tcm_mem_rsp_i    (tcm_mem_rsp_i),
    .tap_hold_i       (tap_hold),
    .tap_discard_i    (rb_start),
    .log_enable_i     (log_enable),
    .tap_idle_o       (tap_idle),
    .log_seq_i        (log_seq),
    .log_full_i       (log_full),
    .log_full_next_i  (log_full_next),
    .replay_busy_i    (replay_busy),
    .seq_take_o       (seq_take),
    .append_valid_o   (append_valid),
    .append_entry_o   (append_entry),
    .replay_wr_valid_i(replay_wr_valid),
    .replay_wr_addr_i (replay_wr_addr),
    .replay_wr_data_i (replay_wr_data)
  );

  flm_undo_log #(
    .Cfg(Cfg)
  ) u_log (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .log_enable_i     (log_enable),
    .seq_take_i       (seq_take),
    .log_seq_o        (log_seq),
    .log_full_o       (log_full),
    .log_full_next_o  (log_full_next),
    .append_valid_i   (append_valid),
    .append_entry_i   (append_entry),
    .tap_idle_i       (tap_idle),
    .replay_wr_valid_o(replay_wr_valid),
    .replay_wr_addr_o (replay_wr_addr),
    .replay_wr_data_o (replay_wr_data),
    .log_snap_i       (main_stat_i.snap_ack),
    .ckpt_commit_i    (ckpt_commit),
    .log_mark_o       (log_mark),
    .log_high_water_o (log_high_water),
    .replay_req_i     (replay_req),
    .replay_mark_i    (replay_mark),
    .replay_done_o    (replay_done),
    .replay_busy_o    (replay_busy),
    .log_ue_o         (log_ue),
    .log_ce_o         (log_ce)
  );

  // CHECKPOINTS
  flm_ckpt_ctrl #(
    .Cfg(Cfg)
  ) u_ckpt (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .mode_i               (mode),
    .cfg_i                (cfg),
    .log_high_water_i     (log_high_water),
    .cb_ckpt_req_i        (cb_ckpt_req),
    .mode_ckpt_req_i      (mode_ckpt_req),
    .mode_ckpt_main_only_i(mode_ckpt_main_only),
    .mode_ckpt_hold_i     (mode_ckpt_hold),
    .main_stat_i          (main_stat_i),
    .snap_req_o           (snap_req),
    .ckpt_ready_o         (ckpt_ready),
    .ckpt_hold_o          (ckpt_hold),
    .ckpt_hold_next_o     (ckpt_hold_next),
    .log_mark_i           (log_mark),
    .st_start_o           (st_start),
    .st_done_i            (st_done),
    .st_pass_i            (st_pass),
    .st_commit_o          (st_commit),
    .rb_start_i           (rb_start),
    .rb_active_i          (rb_active),
    .fatal_i              (fatal),
    .ckpt_busy_o          (ckpt_busy),
    .ckpt_commit_o        (ckpt_commit),
    .ckpt_commit_seq_o    (ckpt_commit_seq),
    .ckpt_abort_o         (ckpt_abort),
    .slot_valid_o         (slot_valid),
    .newest_slot_o        (newest_slot),
    .committed_o          (committed),
    .committed_seq_o      (committed_seq),
    .committed_mark_o     (committed_mark),
    .slot_seq_o           (slot_seq),
    .slot_torn_o          (ckpt_slot_torn),
    .wr_en_o              (slot_wr_en),
    .wr_slot_o            (slot_wr_slot),
    .wr_addr_o            (slot_wr_addr),
    .wr_data_o            (slot_wr_data),
    .init_done_i          (slot_init_done),
    .status_i             (slot_status)
  );

  flm_slot_store #(
    .Cfg(Cfg)
  ) u_slots (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .wr_en_i       (slot_wr_en),
    .wr_slot_i     (slot_wr_slot),
    .wr_addr_i     (slot_wr_addr),
    .wr_data_i     (slot_wr_data),
    .scan_req_i    (slot_scan_req),
    .scan_slot_i   (slot_scan_slot),
    .busy_o        (slot_busy),
    .init_done_o   (slot_init_done),
    .scan_done_o   (slot_scan_done),
    .status_o      (slot_status),
    .slot_ce_o     (slot_ce),
    .stream_valid_o(slot_stream_valid),
    .stream_data_o (slot_stream_data),
    .stream_last_o (slot_stream_last),
    .stream_ready_i(slot_stream_ready)
  );

  // ROLLBACK ENGINE
  flm_rollback #(
    .Cfg(Cfg)
  ) u_rollback (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .rb_start_i       (rb_start),
    .restore_req_i    (restore_req),
    .fatal_i          (fatal),
    .tap_idle_i       (tap_idle),
    .half_rst_req_o   (half_rst_req),
    .rb_halt_o        (rb_halt),
    .rb_halt_next_o   (rb_halt_next),
    .cmp_rearm_o      (cmp_rearm),
    .rb_active_o      (rb_active),
    .replay_req_o     (replay_req),
    .replay_mark_o    (replay_mark),
    .replay_done_i    (replay_done),
    .log_ue_i         (log_ue),
    .scan_req_o       (slot_scan_req),
    .scan_slot_o      (slot_scan_slot),
    .store_busy_i     (slot_busy),
    .scan_done_i      (slot_scan_done),
    .status_i         (slot_status),
    .stream_valid_i   (slot_stream_valid),
    .stream_data_i    (slot_stream_data),
    .stream_last_i    (slot_stream_last),
    .stream_ready_o   (slot_stream_ready),
    .restore_valid_o  (restore_valid),
    .restore_data_o   (restore_data),
    .restore_last_o   (restore_last),
    .restore_ready_i  (main_stat_i.restore_ready),
    .committed_i      (committed),
    .committed_slot_i (newest_slot),
    .committed_seq_i  (committed_seq),
    .committed_mark_i (committed_mark),
    .ckpt_commit_i    (ckpt_commit),
    .rb_done_o        (rb_done),
    .rb_restored_seq_o(rb_restored_seq),
    .restore_done_o   (restore_done),
    .rb_no_slot_o     (rb_no_slot),
    .rb_repeat_o      (rb_repeat),
    .rb_slot_torn_o   (rb_slot_torn)
  );

  // OUTPUT COMMIT BUFFER
  // Voting holds, releases and drops writes and side-effecting reads as rollback mode does.
  assign cb_mode = mode == MODE_VOTING ? MODE_ROLLBACK : mode;

  flm_commit_buf #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_commit_buf (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .mode_i           (cb_mode),
    .cfg_i            (cfg),
    .snap_req_i       (main_ctrl_o.snap_req),
    .halt_i           (main_ctrl_o.halt),
    .log_snap_i       (main_stat_i.snap_ack),
    .ckpt_commit_i    (ckpt_commit),
    .ckpt_commit_seq_i(ckpt_commit_seq),
    .rb_start_i       (rb_start),
    .rb_done_i        (rb_done),
    .rb_restored_seq_i(rb_restored_seq),
    .fatal_i          (fatal),
    .fatal_seen_i     (fatal_seen),
    .mismatch_i       (mismatch),
    .half_rst_next_i  (half_rst_req | fatal),
    .main_axi_req_i   (main_axi_req_i),
    .main_axi_rsp_o   (main_axi_rsp),
    .axi_req_o        (axi_req_o),
    .axi_rsp_i        (axi_rsp_i),
    .main_can_reg_o   (main_can_reg_o),
    .main_can_reg_i   (main_can_reg_i),
    .cb_ckpt_req_o    (cb_ckpt_req),
    .cb_bus_err_o     (cb_bus_err),
    .cb_ce_o          (cb_ce),
    .cb_cmd_ce_o      (cb_cmd_ce),
    .cb_ue_o          (cb_ue),
    .cb_se_replay_o   (cb_se_replay),
    .irq_mask_o       (irq_mask)
  );

  // CAN GUARDIANS
  flm_can_guardians #(
    .Cfg(Cfg)
  ) u_guardians (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .mode_i             (mode),
    .fatal_i            (fatal),
    .gd_clear_i         (gd_clear),
    .can_timing_i       (cfg.can_timing),
    .can_data_timing_i  (cfg.can_data_timing),
    .ftti_i             (cfg.ftti),
    .gd_inject_i        (gd_inject),
    .gd_inject_thd_i    (gd_inject_thd),
    .main_can_tx_i      (main_can_tx_i),
    .chk_can_tx_i       (chk_can_tx_i),
    .thd_can_tx_i       (thd_can_tx_i),
    .can_rxd_i          (rxd_sync),
    .can_txd_o          (can_txd_o),
    .gd_disagree_o      (gd_disagree),
    .gd_repeat_o        (gd_repeat),
    .gd_mask_o          (gd_mask),
    .gd_bus_idle_o      (gd_bus_idle),
    .gd_armed_o         (gd_armed),
    .gd_st_disagree_o   (gd_st_disagree),
    .gd_st_compare_o    (gd_st_compare),
    .gd_st_compare_thd_o(gd_st_compare_thd),
    .gd_restart_o       (gd_restart)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_n); a_halt_register :
  assert property (halt_q == (ckpt_hold | rb_halt | fatal));

  a_main_reads_bounded :
  assert property (main_ar_take && !main_r_last |-> main_reads_q != '1);

  a_main_reads_answered :
  assert property (main_r_last |-> main_reads_q != '0 || main_ar_take);

  // COVER POINTS
  // Commit and mismatch in one cycle
  c_commit_with_mismatch :
  cover property (ckpt_commit && mismatch);

  // Rollback before the snap_ack
  c_rollback_before_snap_ack :
  cover property (rb_start && snap_req);

  // Rollback in the stream after the snap_ack
  c_rollback_after_snap_ack :
  cover property (rb_start && ckpt_ready);

  // Outvote while a checkpoint runs
  c_outvote_in_checkpoint :
  cover property (outvote && ckpt_busy);

  // Resynchronization pending at the commit of a running checkpoint
  c_resync_after_running_checkpoint :
  cover property (ckpt_commit && !ckpt_hold && resync_active);

  // High-water snapshot with a store presented
  c_high_water_store :
  cover property (snap_req && log_high_water && main_tcm_req_i.valid && main_tcm_req_i.write);
`endif

endmodule
