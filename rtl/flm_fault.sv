// Fault collection by severity, error pin pattern, FTTI timer and fatal latch.
module flm_fault
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg = FLM_CFG_DEFAULT
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  flm_mode_e                          mode_i,
  input  logic                               cmp_enable_i,
  // Only ftti of the register configuration are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input  flm_regcfg_t                        cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        [      NUM_SLICES-1:0] cmp_flag_masked_i,
  input  logic        [Cfg.can_channels-1:0] gd_disagree_i,
  input  logic                               gd_repeat_i,
  input  logic                               log_ue_i,
  input  logic                               log_ce_i,
  input  logic                               rb_no_slot_i,
  input  logic                               rb_repeat_i,
  input  logic                               slot_ce_i,
  input  logic                               slot_torn_i,
  input  logic                               st_miss_i,
  input  logic                               st_miss_repeat_i,
  input  logic                               cb_ce_i,
  input  logic                               cb_cmd_ce_i,
  input  logic                               cb_ue_i,
  input  logic                               cb_se_replay_i,
  input  logic                               cb_bus_err_i,
  input  logic                               reg_locked_wr_i,
  input  logic                               cmp_rearm_i,
  input  logic                               rb_done_i,
  input  logic                               entry_done_i,
  input  logic                               ckpt_commit_i,
  input  logic                               mode_done_i,
  input  logic                               cnt_corrected_clear_i,
  output logic                               mismatch_o,
  output logic                               fatal_seen_o,           // fatal fault seen this cycle
  output logic                               rb_start_o,
  output logic                               fatal_o,
  output logic                               fatal_next_o,           // fatal_o of the next cycle
  output flm_cause_e                         cause_o,
  output logic                               rst_req_o,
  output logic                               err_o,
  output logic        [         NUM_IRQ-1:0] irq_event_o,
  output logic                               cnt_mismatch_o,
  output logic                               cnt_rollback_o,
  output logic                               cnt_torn_o,
  output logic                               cnt_corrected_o,
  output logic                               cnt_commit_o
);

  localparam int unsigned RecovHalf = 8;  // recoverable pattern toggles every 8 cycles
  localparam int unsigned FatalHalf = 2;  // fatal pattern toggles every 2 cycles
  localparam int unsigned MinRun = 2 * RecovHalf;  // one recoverable period
  localparam int unsigned TickW = $clog2(RecovHalf);
  localparam int unsigned AgeW = $clog2(MinRun) + 1;

  typedef enum logic [1:0] {
    RB_IDLE  = 2'd0,  // no recovery under way
    RB_OPEN  = 2'd1,  // rollback started, differences belong to its event
    RB_ARMED = 2'd2   // comparator re-armed, any mismatch is fatal
  } rb_phase_e;

  typedef enum logic [1:0] {
    PAT_IDLE  = 2'd0,
    PAT_RECOV = 2'd1,
    PAT_FATAL = 2'd2
  } pattern_e;

  // EVENT DETECTION
  logic lockstep;
  logic cmp_event;
  logic gd_event;
  logic st_recov;
  logic st_fatal;
  logic recov_event;
  logic fatal_any;
  logic fatal_event;
  logic ftti_expired;
  flm_cause_e cause_d;
  rb_phase_e rb_phase_q;
  logic fatal_q;

  assign lockstep  = mode_i != MODE_SPLIT;
  assign cmp_event = cmp_enable_i && |cmp_flag_masked_i;
  // The guardian reports a disagreement of cycle D, and its repeat, in D+1. Both are delayed
  // by one more cycle so that the pin edge falls in D+3, together with the CAN slice.
  logic gd_disagree_q;
  logic gd_repeat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gd_disagree_q <= 1'b0;
      gd_repeat_q   <= 1'b0;
    end else begin
      gd_disagree_q <= |gd_disagree_i;
      gd_repeat_q   <= gd_repeat_i;
    end
  end

  assign gd_event = lockstep && gd_disagree_q;

  // The first self-test miss of a slice or channel is recovered in rollback mode. A second
  // miss of the same bit in a row, or any miss in fail-silent mode, is fatal.
  assign st_fatal = st_miss_i && (mode_i == MODE_FAIL_SILENT || st_miss_repeat_i);
  assign st_recov = st_miss_i && mode_i == MODE_ROLLBACK && !st_miss_repeat_i;

  assign recov_event = !fatal_q && mode_i == MODE_ROLLBACK && rb_phase_q == RB_IDLE &&
                       (cmp_event || gd_event || st_recov);

  logic can_failsilent;
  logic failsilent_mismatch;
  logic entry_mismatch;
  logic armed_mismatch;

  // A rollback started in the commit cycle of a change to fail-silent runs on in the new mode,
  // and its differences still belong to its own event until the re-arm.
  assign can_failsilent = mode_i == MODE_FAIL_SILENT && gd_event;
  assign failsilent_mismatch = mode_i == MODE_FAIL_SILENT && rb_phase_q == RB_IDLE && cmp_event;
  assign entry_mismatch = mode_i == MODE_SPLIT && cmp_event;  // restore of a lockstep entry
  assign armed_mismatch = rb_phase_q == RB_ARMED && cmp_event;

  always_comb begin
    cause_d = CAUSE_NONE;
    if (can_failsilent) cause_d = CAUSE_CAN_FAILSILENT;
    else if (failsilent_mismatch || entry_mismatch) cause_d = CAUSE_MISMATCH;
    else if (armed_mismatch) cause_d = CAUSE_RB_MISMATCH;
    else if (log_ue_i) cause_d = CAUSE_LOG_UE;
    else if (rb_no_slot_i) cause_d = CAUSE_NO_SLOT;
    else if (ftti_expired) cause_d = CAUSE_FTTI;
    else if (st_fatal) cause_d = CAUSE_SELFTEST;
    else if (gd_repeat_q) cause_d = CAUSE_CAN_REPEAT;
    else if (rb_repeat_i) cause_d = CAUSE_RB_REPEAT;
    else if (cb_ue_i) cause_d = CAUSE_CB_UE;
    else if (cb_se_replay_i) cause_d = CAUSE_SE_REPLAY;
  end

  assign fatal_any = cause_d != CAUSE_NONE;
  assign fatal_event = fatal_any && !fatal_q;

  assign mismatch_o = cmp_event;
  assign fatal_seen_o = fatal_any;
  assign rb_start_o = recov_event && !fatal_any;

  // ROLLBACK PHASE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_phase_q <= RB_IDLE;
    end else begin
      unique case (rb_phase_q)
        RB_IDLE:  if (rb_start_o) rb_phase_q <= RB_OPEN;
        RB_OPEN: begin
          if (rb_done_i) rb_phase_q <= RB_IDLE;
          else if (cmp_rearm_i) rb_phase_q <= RB_ARMED;
        end
        RB_ARMED: if (rb_done_i) rb_phase_q <= RB_IDLE;
        default:  rb_phase_q <= RB_IDLE;
      endcase
    end
  end

  // FTTI TIMER
  logic ftti_run_q;
  logic [31:0] ftti_left_q;
  logic ftti_zero_q;  // ftti_left_q is zero

  // The zero flag is registered because the compare feeds the rollback start.
  assign ftti_expired = ftti_run_q && !rb_done_i && ftti_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ftti_run_q  <= 1'b0;
      ftti_left_q <= '0;
      ftti_zero_q <= 1'b1;
    end else if (fatal_q || fatal_event) begin
      ftti_run_q <= 1'b0;
    end else if (rb_start_o) begin
      ftti_run_q  <= 1'b1;
      ftti_left_q <= (cfg_i.ftti == '0) ? '0 : cfg_i.ftti - 32'd1;
      ftti_zero_q <= cfg_i.ftti <= 32'd1;
    end else if (ftti_run_q) begin
      if (rb_done_i) begin
        ftti_run_q <= 1'b0;
      end else begin
        ftti_left_q <= ftti_left_q - 32'd1;
        ftti_zero_q <= ftti_left_q == 32'd1;
      end
    end
  end

  // FATAL LATCH
  flm_cause_e cause_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
      cause_q <= CAUSE_NONE;
    end else if (fatal_event) begin
      fatal_q <= 1'b1;
      cause_q <= cause_d;
    end
  end

  assign fatal_o      = fatal_q;
  assign fatal_next_o = fatal_q || fatal_event;
  assign rst_req_o    = fatal_q;
  assign cause_o      = cause_q;

  // ERROR PIN
  // Every event inverts the pin in the next cycle and restarts the pattern there, so the
  // path from the stage-2 flags to err_o is one OR tree and this register.
  pattern_e pattern_q;
  logic pin_q;
  logic [TickW-1:0] tick_q;
  logic [AgeW-1:0] age_q;
  logic recovered_q;
  logic aged;
  logic toggle;

  assign aged = age_q >= AgeW'(MinRun);

  always_comb begin
    toggle = 1'b0;
    unique case (pattern_q)
      PAT_RECOV: toggle = tick_q == TickW'(RecovHalf - 1);
      PAT_FATAL: toggle = tick_q[0] == 1'b1;
      default:   toggle = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_q <= PAT_IDLE;
      pin_q <= 1'b0;
      tick_q <= '0;
      age_q <= '0;
      recovered_q <= 1'b0;
    end else if (fatal_event) begin
      pattern_q <= PAT_FATAL;
      pin_q <= !pin_q;
      tick_q <= '0;
    end else if (rb_start_o) begin
      pattern_q <= PAT_RECOV;
      pin_q <= !pin_q;
      tick_q <= '0;
      age_q <= '0;
      recovered_q <= 1'b0;
    end else begin
      tick_q <= tick_q + TickW'(1);
      if (!aged) age_q <= age_q + AgeW'(1);
      if (rb_done_i) recovered_q <= 1'b1;
      if (toggle) pin_q <= !pin_q;

      // Stop at once on a low pin, or with the inversion that takes it low, so the last level
      // seen is always a full half period.
      if (pattern_q == PAT_RECOV && recovered_q && aged && (!pin_q || toggle)) begin
        pattern_q <= PAT_IDLE;
        pin_q <= 1'b0;
      end
    end
  end

  assign err_o = pin_q;

  // EVENTS AND COUNTERS
  logic [NUM_IRQ-1:0] irq_d;
  logic cnt_mismatch_q;
  logic cnt_rollback_q;
  logic cnt_torn_q;
  logic cnt_corrected_q;
  logic cnt_commit_q;

  // Log, slot, beat and command corrections can arrive in one cycle, while the counter takes
  // one increment per cycle, so the others wait in a backlog. Only the replay and the release
  // correct more than once in a row, so the backlog grows by at most the 128 beats and 32
  // commands of the commit buffer. A counter clear drops the backlog, which holds only
  // corrections of earlier cycles.
  localparam int unsigned BacklogW = 8;
  localparam int unsigned TotalW = BacklogW + 1;

  logic [BacklogW-1:0] corrected_pending_q;
  logic [  TotalW-1:0] corrected_total;

  assign corrected_total = (cnt_corrected_clear_i ? '0 : TotalW'(corrected_pending_q)) +
      TotalW'(log_ce_i) + TotalW'(slot_ce_i) + TotalW'(cb_ce_i) + TotalW'(cb_cmd_ce_i);

  always_comb begin
    irq_d = '0;
    irq_d[IRQ_RECOVERABLE] = rb_start_o;
    irq_d[IRQ_FATAL] = fatal_event;
    irq_d[IRQ_RB_DONE] = rb_done_i || entry_done_i;
    irq_d[IRQ_CORRECTED] = log_ce_i || slot_ce_i || cb_ce_i || cb_cmd_ce_i;
    irq_d[IRQ_TORN] = slot_torn_i;
    irq_d[IRQ_BUS_ERR] = cb_bus_err_i;
    irq_d[IRQ_LOCKED_WR] = reg_locked_wr_i;
    irq_d[IRQ_CAN] = gd_event;
    irq_d[IRQ_MODE_DONE] = mode_done_i;
    irq_d[IRQ_COMMIT] = ckpt_commit_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_mismatch_q <= 1'b0;
      cnt_rollback_q <= 1'b0;
      cnt_torn_q <= 1'b0;
      cnt_corrected_q <= 1'b0;
      corrected_pending_q <= '0;
      cnt_commit_q <= 1'b0;
    end else begin
      // A rollback started by a self-test miss alone is not a mismatch.
      cnt_mismatch_q <= (rb_start_o && (cmp_event || gd_event)) ||
                        (fatal_event && (cause_d == CAUSE_MISMATCH ||
                                         cause_d == CAUSE_RB_MISMATCH ||
                                         cause_d == CAUSE_CAN_FAILSILENT));
      cnt_rollback_q <= rb_start_o;
      cnt_torn_q <= slot_torn_i;
      cnt_corrected_q <= corrected_total != '0;
      corrected_pending_q <= (corrected_total == '0) ? '0 : BacklogW'(corrected_total - 1'b1);
      cnt_commit_q <= ckpt_commit_i;
    end
  end

  // Events go to the register file unregistered, so IRQ_STATUS and irq_o are set from E+1.
  assign irq_event_o = irq_d;
  assign cnt_mismatch_o = cnt_mismatch_q;
  assign cnt_rollback_o = cnt_rollback_q;
  assign cnt_torn_o = cnt_torn_q;
  assign cnt_corrected_o = cnt_corrected_q;
  assign cnt_commit_o = cnt_commit_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic fatal;  // fatal pattern on the pin
  logic steady;  // fatal pattern not restarted by a new fatal event

  assign fatal  = pattern_q == PAT_FATAL;
  assign steady = fatal && !fatal_event;

  a_event_edge :
  assert property (fatal_event || rb_start_o |=> err_o != $past(err_o));

  a_quiet_without_fault :
  assert property (pattern_q == PAT_IDLE |-> !err_o);

  a_fatal_pattern :
  assert property (fatal && $past(steady) && $past(fatal, 2) |-> err_o != $past(err_o, FatalHalf));

  a_pin_changes_on_schedule :
  assert property ($changed(err_o) |-> $past(toggle || rb_start_o || fatal_event));

  a_fatal_sticky :
  assert property (fatal_o |=> fatal_o && rst_req_o && pattern_q == PAT_FATAL);

  a_cause_set :
  assert property (fatal_o |-> cause_o != CAUSE_NONE);

  a_rb_start_rollback_mode :
  assert property (rb_start_o |-> mode_i == MODE_ROLLBACK && !fatal_o);

  a_no_flag_in_split :
  assert property (mode_i == MODE_SPLIT && !cmp_enable_i |-> !mismatch_o && !rb_start_o);

  a_compare_in_lockstep :
  assert property (lockstep |-> cmp_enable_i);

  a_phase_legal :
  assert property (rb_phase_q inside {RB_IDLE, RB_OPEN, RB_ARMED});

  a_pattern_legal :
  assert property (pattern_q inside {PAT_IDLE, PAT_RECOV, PAT_FATAL});

  a_one_reaction :
  assert property (!(rb_start_o && fatal_event));

  a_recoverable_miss_starts_rollback :
  assert property (st_recov && !fatal_q && rb_phase_q == RB_IDLE && !fatal_any |-> rb_start_o);

  a_fatal_miss_is_fatal :
  assert property (st_fatal && !fatal_q |-> fatal_event);

  a_backlog_kept :
  assert property (corrected_total <= TotalW'(1 << BacklogW));

  a_clear_drops_backlog :
  assert property (cnt_corrected_clear_i |=> corrected_pending_q <= BacklogW'(3));

  // COVER POINTS
  // Mismatch before the re-arm
  c_mismatch_before_rearm :
  cover property (rb_phase_q == RB_OPEN && cmp_event);

  // Mismatch after the re-arm
  c_mismatch_after_rearm :
  cover property (armed_mismatch && !fatal_q);

  // CAN disagreement in fail-silent
  c_can_failsilent :
  cover property (can_failsilent && !fatal_q);

  // Guardian and CAN slice together
  c_guardian_with_can_slice :
  cover property (gd_event && cmp_flag_masked_i[SLICE_CAN]);

  // Uncorrectable log entry
  c_log_ue :
  cover property (log_ue_i && cause_d == CAUSE_LOG_UE && !fatal_q);

  // Uncorrectable held beat or command
  c_cb_ue :
  cover property (cb_ue_i && cause_d == CAUSE_CB_UE && !fatal_q);

  // Counter clear with corrections waiting
  c_clear_with_backlog :
  cover property (cnt_corrected_clear_i && corrected_pending_q != '0);
`endif

endmodule
