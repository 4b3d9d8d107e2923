// Proof harness of the mismatch path from the comparator inputs to the error pin.
module flm_formal_detect
  import flm_pkg::*;
#(
  parameter int unsigned InjectW = 8
) (
  input logic clk_i,
  input logic rst_ni,

  input flm_mode_e                    mode_i,
  input flm_regcfg_t                  cfg_i,
  input axi_req_t                     main_axi_req_i,
  input tcm_req_t                     main_tcm_req_i,
  input retire_t                      main_retire_i,
  input core_stat_t                   main_stat_i,
  input logic        [    CAN_CH-1:0] main_can_tx_i,
  input axi_req_t                     chk_axi_req_i,
  input tcm_req_t                     chk_tcm_req_i,
  input retire_t                      chk_retire_i,
  input core_stat_t                   chk_stat_i,
  input logic        [    CAN_CH-1:0] chk_can_tx_i,
  input axi_req_t                     thd_axi_req_i,
  input tcm_req_t                     thd_tcm_req_i,
  input retire_t                      thd_retire_i,
  input core_stat_t                   thd_stat_i,
  input logic        [    CAN_CH-1:0] thd_can_tx_i,
  input logic        [NUM_SLICES-1:0] inject_valid_i,
  input logic        [   InjectW-1:0] inject_bit_i,
  input flm_pair_e                    inject_pair_i
);

  localparam int unsigned Latency = 3;  // divergence to error pin edge, cycles

  // Bits that a self-test injection may invert, per slice
  localparam int unsigned SliceBits[NUM_SLICES] = '{
      $bits(axi_ax_t) + 1,
      $bits(axi_ax_t) + 1,
      $bits(axi_w_t) + 1,
      2,
      $bits(tcm_req_t),
      $bits(retire_t),
      CAN_CH,
      $bits(core_stat_t)
  };

  // SELF-TEST INJECTION
  // At most one slice is injected per cycle, at a bit inside that slice, into one tree.
  logic [NUM_SLICES-1:0][InjectW-1:0] inject_bits;
  flm_pair_e [NUM_SLICES-1:0] inject_pairs;
  logic inject_ok;

  always_comb begin
    inject_ok = (inject_valid_i & (inject_valid_i - 1'b1)) == '0 &&
        inject_pair_i inside {PAIR_MAIN_CHK, PAIR_MAIN_THD, PAIR_CHK_THD};
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      inject_bits[s]  = inject_bit_i;
      inject_pairs[s] = inject_pair_i;
      if (inject_valid_i[s] && 32'(inject_bit_i) >= SliceBits[s]) begin
        inject_ok = 1'b0;
      end
    end
  end

  // DESIGN
  logic       [ NUM_PAIRS-1:0][NUM_SLICES-1:0] pair_masked;
  logic       [ NUM_PAIRS-1:0]                 pair_enable;
  logic                                        err;
  // Outputs outside these properties are left unread.
  // verilator lint_off UNUSEDSIGNAL
  logic       [ NUM_PAIRS-1:0][NUM_SLICES-1:0] pair_raw;
  logic       [NUM_SLICES-1:0]                 flag_raw;
  logic       [NUM_SLICES-1:0]                 flag_masked;
  logic                                        st_can;
  logic       [    CAN_CH-1:0]                 can_diff;
  logic       [    CAN_CH-1:0]                 can_diff_thd;
  logic                                        fatal_seen;
  logic                                        mismatch;
  logic                                        rb_start;
  logic                                        fatal;
  logic                                        fatal_next;
  flm_cause_e                                  cause;
  logic                                        rst_req;
  logic       [   NUM_IRQ-1:0]                 irq_event;
  logic                                        cnt_mismatch;
  logic                                        cnt_rollback;
  logic                                        cnt_torn;
  logic                                        cnt_corrected;
  logic                                        cnt_commit;
  logic                                        outvote;
  flm_odd_e                                    odd_half;
  logic                                        odd_out;
  logic                                        resync_req;
  logic                                        cnt_voted;
  // verilator lint_on UNUSEDSIGNAL

  flm_comparator u_cmp (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cmp_enable_i      (mode_i != MODE_SPLIT),
    .cmp_rearm_i       (1'b0),
    .main_dly_axi_req_i(main_axi_req_i),
    .main_dly_tcm_req_i(main_tcm_req_i),
    .main_dly_retire_i (main_retire_i),
    .main_dly_stat_i   (main_stat_i),
    .main_dly_can_tx_i (main_can_tx_i),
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
    .gd_mask_i         ('0),
    .cmp_inject_valid_i(inject_valid_i),
    .cmp_inject_bit_i  (inject_bits),
    .cmp_inject_pair_i (inject_pairs),
    .cmp_pair_raw_o    (pair_raw),
    .cmp_pair_masked_o (pair_masked),
    .cmp_flag_raw_o    (flag_raw),
    .cmp_flag_masked_o (flag_masked),
    .cmp_st_can_o      (st_can),
    .cmp_can_diff_o    (can_diff),
    .cmp_can_diff_thd_o(can_diff_thd)
  );

  flm_fault u_fault (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .mode_i               (mode_i),
    .cmp_enable_i         (mode_i != MODE_SPLIT),
    .cfg_i                (cfg_i),
    .cmp_pair_masked_i    (pair_masked),
    .gd_disagree_i        ('0),
    .gd_repeat_i          (1'b0),
    .log_ue_i             (1'b0),
    .log_ce_i             (1'b0),
    .rb_no_slot_i         (1'b0),
    .rb_repeat_i          (1'b0),
    .slot_ce_i            (1'b0),
    .slot_torn_i          (1'b0),
    .st_miss_i            (1'b0),
    .st_miss_repeat_i     (1'b0),
    .cb_ce_i              (1'b0),
    .cb_cmd_ce_i          (1'b0),
    .cb_ue_i              (1'b0),
    .cb_se_replay_i       (1'b0),
    .cb_bus_err_i         (1'b0),
    .reg_locked_wr_i      (1'b0),
    .cmp_rearm_i          (1'b0),
    .rb_done_i            (1'b0),
    .entry_done_i         (1'b0),
    .ckpt_commit_i        (1'b0),
    .mode_done_i          (1'b0),
    .resync_done_i        (1'b0),
    .cnt_corrected_clear_i(1'b0),
    .mismatch_o           (mismatch),
    .fatal_seen_o         (fatal_seen),
    .rb_start_o           (rb_start),
    .fatal_o              (fatal),
    .fatal_next_o         (fatal_next),
    .cause_o              (cause),
    .rst_req_o            (rst_req),
    .err_o                (err),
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

  // REFERENCE
  // The first divergence after reset is one event, and its pin edge is checked at its latency.
  // The proof starts from this declared value, which only the harness relies on.
  // verilator lint_off PROCASSINIT
  logic init_q = 1'b1;  // first cycle of the proof
  // verilator lint_on PROCASSINIT
  logic differ;
  logic first;
  logic seen_q;
  logic [Latency-1:0] seen_dly_q;  // some divergence by one, two and three cycles ago
  logic err_q;
  // Read only by the immediate form of the properties
  // verilator lint_off UNUSEDSIGNAL
  logic [Latency-1:0] first_q;  // first divergence one, two and three cycles ago
  // verilator lint_on UNUSEDSIGNAL
  flm_mode_e mode_q;
  flm_regcfg_t cfg_q;

  // A divergence on the bit that a self-test injects in that cycle cancels the injection in
  // its tree. The self-test reports that as a miss, so it is left out here, and every other
  // divergence of a compared pair must reach the pin. Voting compares all three pairs until
  // the first event.
  localparam int unsigned VecW = $bits(retire_t);  // widest slice

  typedef logic [NUM_SLICES-1:0][VecW-1:0] bundle_t;

  function automatic bundle_t slices(axi_req_t axi, tcm_req_t tcm, retire_t retire,
                                     core_stat_t stat, logic [CAN_CH-1:0] can);
    bundle_t vec;
    vec = '0;
    vec[SLICE_AW] = VecW'({axi.aw, axi.aw_valid});
    vec[SLICE_AR] = VecW'({axi.ar, axi.ar_valid});
    vec[SLICE_W] = VecW'({axi.w, axi.w_valid});
    vec[SLICE_READY] = VecW'({axi.b_ready, axi.r_ready});
    vec[SLICE_TCM] = VecW'(tcm);
    vec[SLICE_RETIRE] = VecW'(retire);
    vec[SLICE_CAN] = VecW'(can);
    vec[SLICE_CKPT] = VecW'(stat);
    return vec;
  endfunction

  bundle_t main_vec;
  bundle_t chk_vec;
  bundle_t thd_vec;
  bundle_t [NUM_PAIRS-1:0] inject_vec;
  logic [NUM_PAIRS-1:0] pair_differ;

  assign main_vec = slices(
      main_axi_req_i, main_tcm_req_i, main_retire_i, main_stat_i, main_can_tx_i
  );
  assign chk_vec = slices(chk_axi_req_i, chk_tcm_req_i, chk_retire_i, chk_stat_i, chk_can_tx_i);
  assign thd_vec = slices(thd_axi_req_i, thd_tcm_req_i, thd_retire_i, thd_stat_i, thd_can_tx_i);

  always_comb begin
    for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        inject_vec[p][s] = inject_valid_i[s] && inject_pair_i == flm_pair_e'(p) ?
            VecW'(1) << inject_bit_i : '0;
      end
    end
  end

  assign pair_differ[PAIR_MAIN_CHK] = ((main_vec ^ chk_vec) & ~inject_vec[PAIR_MAIN_CHK]) != '0;
  assign pair_differ[PAIR_MAIN_THD] = ((main_vec ^ thd_vec) & ~inject_vec[PAIR_MAIN_THD]) != '0;
  assign pair_differ[PAIR_CHK_THD] = ((chk_vec ^ thd_vec) & ~inject_vec[PAIR_CHK_THD]) != '0;
  assign differ = pair_differ[PAIR_MAIN_CHK] ||
      (mode_i == MODE_VOTING && (pair_differ[PAIR_MAIN_THD] || pair_differ[PAIR_CHK_THD]));
  assign first = differ && !seen_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    mode_q <= mode_i;
    cfg_q  <= cfg_i;
    err_q  <= err;
    if (!rst_ni) begin
      seen_q <= 1'b0;
      first_q <= '0;
      seen_dly_q <= '0;
    end else begin
      seen_q <= seen_q || differ;
      first_q <= {first_q[Latency-2:0], first};
      seen_dly_q <= {seen_dly_q[Latency-2:0], seen_q || differ};
    end
  end

  // ENVIRONMENT
  // One lockstep or voting mode from reset on, with a fixed configuration and self-test
  // injections at any time
  logic env_ok;

  assign env_ok = (init_q ? !rst_ni : rst_ni)
      && mode_i inside {MODE_FAIL_SILENT, MODE_ROLLBACK, MODE_VOTING}
      && inject_ok
      && (init_q || (mode_i == mode_q && cfg_i == cfg_q));

  // PROPERTIES
`ifdef FORMAL
  logic p_edge_at_latency;
  logic p_quiet_before;

  assign p_edge_at_latency = !first_q[Latency-1] || err != err_q;
  assign p_quiet_before = seen_dly_q[Latency-1] || !err;

  always @(posedge clk_i) begin
    assume (env_ok);
    if (!init_q && rst_ni) begin
      assert (p_edge_at_latency);
      assert (p_quiet_before);
      cover (first_q[Latency-1]);
    end
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); m_env :
  assume property (env_ok);

  a_edge_at_latency :
  assert property (first |-> ##Latency err != err_q);

  a_quiet_before :
  assert property (!seen_dly_q[Latency-1] |-> !err);
`endif

endmodule
