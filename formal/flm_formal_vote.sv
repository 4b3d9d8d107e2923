// Proof harness of the odd-half decision from the three compare trees to the outvote.
module flm_formal_vote
  import flm_pkg::*;
#(
  parameter int unsigned InjectW = 8
) (
  input logic clk_i,
  input logic rst_ni,

  input flm_mode_e                    mode_i,
  input logic                         cmp_enable_i,
  input logic                         cmp_rearm_i,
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
  input logic        [    CAN_CH-1:0] gd_mask_i,
  input logic        [NUM_SLICES-1:0] inject_valid_i,
  input logic        [   InjectW-1:0] inject_bit_i,
  input flm_pair_e                    inject_pair_i,
  input logic        [    CAN_CH-1:0] gd_disagree_i,
  input logic                         st_miss_i,
  input logic                         st_miss_repeat_i,
  input logic                         rb_done_i,
  input logic                         resync_done_i
);

  localparam int unsigned VecW = $bits(retire_t);  // widest slice
  localparam int unsigned History = 2;  // divergence to stage-2 flag, cycles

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
  logic                                        outvote;
  flm_odd_e                                    odd_half;
  logic                                        odd_out;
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
  logic                                        err;
  logic       [   NUM_IRQ-1:0]                 irq_event;
  logic                                        cnt_mismatch;
  logic                                        cnt_rollback;
  logic                                        cnt_torn;
  logic                                        cnt_corrected;
  logic                                        cnt_commit;
  logic                                        resync_req;
  logic                                        cnt_voted;
  // verilator lint_on UNUSEDSIGNAL

  flm_comparator u_cmp (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cmp_enable_i      (cmp_enable_i),
    .cmp_rearm_i       (cmp_rearm_i),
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
    .gd_mask_i         (gd_mask_i),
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
    .cmp_enable_i         (cmp_enable_i),
    .cfg_i                (cfg_i),
    .cmp_pair_masked_i    (pair_masked),
    .gd_disagree_i        (gd_disagree_i),
    .gd_repeat_i          (1'b0),
    .log_ue_i             (1'b0),
    .log_ce_i             (1'b0),
    .rb_no_slot_i         (1'b0),
    .rb_repeat_i          (1'b0),
    .slot_ce_i            (1'b0),
    .slot_torn_i          (1'b0),
    .st_miss_i            (st_miss_i),
    .st_miss_repeat_i     (st_miss_repeat_i),
    .cb_ce_i              (1'b0),
    .cb_cmd_ce_i          (1'b0),
    .cb_ue_i              (1'b0),
    .cb_se_replay_i       (1'b0),
    .cb_bus_err_i         (1'b0),
    .reg_locked_wr_i      (1'b0),
    .cmp_rearm_i          (cmp_rearm_i),
    .rb_done_i            (rb_done_i),
    .entry_done_i         (1'b0),
    .ckpt_commit_i        (1'b0),
    .mode_done_i          (1'b0),
    .resync_done_i        (resync_done_i),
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

  // PAIR FLAGS AT THE DECISION
  logic [NUM_PAIRS-1:0] pair_flag;
  logic can_flag;
  logic checker_pattern;  // main-checker and checker-third set, main-third clear
  logic third_pattern;  // main-third and checker-third set, main-checker clear

  always_comb begin
    pair_flag = '0;
    can_flag  = 1'b0;
    for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (s == int'(SLICE_CAN)) can_flag |= pair_masked[p][s];
        else pair_flag[p] |= pair_masked[p][s];
      end
    end
  end

  assign checker_pattern = pair_flag == 3'b101;
  assign third_pattern   = pair_flag == 3'b110;

  // REFERENCE
  // Each pair's divergence outside the CAN slice, with the bit that the self-test inverts in
  // that tree left out, as the compare trees see it two cycles before the decision
  typedef logic [NUM_SLICES-1:0][VecW-1:0] bundle_t;

  bundle_t main_vec;
  bundle_t chk_vec;
  bundle_t thd_vec;
  bundle_t [NUM_PAIRS-1:0] inject_vec;
  logic [NUM_PAIRS-1:0] pair_differ;

  function automatic bundle_t slices(axi_req_t axi, tcm_req_t tcm, retire_t retire,
                                     core_stat_t stat);
    bundle_t vec;
    vec = '0;
    vec[SLICE_AW] = VecW'({axi.aw, axi.aw_valid});
    vec[SLICE_AR] = VecW'({axi.ar, axi.ar_valid});
    vec[SLICE_W] = VecW'({axi.w, axi.w_valid});
    vec[SLICE_READY] = VecW'({axi.b_ready, axi.r_ready});
    vec[SLICE_TCM] = VecW'(tcm);
    vec[SLICE_RETIRE] = VecW'(retire);
    vec[SLICE_CKPT] = VecW'(stat);
    return vec;
  endfunction

  assign main_vec = slices(main_axi_req_i, main_tcm_req_i, main_retire_i, main_stat_i);
  assign chk_vec  = slices(chk_axi_req_i, chk_tcm_req_i, chk_retire_i, chk_stat_i);
  assign thd_vec  = slices(thd_axi_req_i, thd_tcm_req_i, thd_retire_i, thd_stat_i);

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
  assign pair_differ[PAIR_CHK_THD]  = ((chk_vec ^ thd_vec) & ~inject_vec[PAIR_CHK_THD]) != '0;

  // The proof starts from this declared value, which only the harness relies on.
  // verilator lint_off PROCASSINIT
  logic init_q = 1'b1;  // first cycle of the proof
  // verilator lint_on PROCASSINIT

  // Read only by the immediate form of the properties
  // verilator lint_off UNUSEDSIGNAL
  logic [History-1:0][NUM_PAIRS-1:0] differ_q;  // pair divergence one and two cycles ago
  logic [History-1:0] live_q;  // out of reset one and two cycles ago
  logic outvote_q;
  logic checker_pattern_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    differ_q <= {differ_q[History-2:0], pair_differ};
    live_q <= {live_q[History-2:0], rst_ni};
    outvote_q <= rst_ni && outvote;
    checker_pattern_q <= checker_pattern;
  end

  // ENVIRONMENT
  // Every input is free after reset. The injection stays inside one slice and one tree.
  logic env_ok;

  assign env_ok = (init_q ? !rst_ni : 1'b1) && inject_ok;

  // PROPERTIES
  // An outvote needs exactly the two pairs of its half set outside the CAN slice, and no
  // CAN slice flag. The odd half's divergence from both others and the agreement of the
  // other two were on the compared outputs two cycles earlier.
`ifdef FORMAL
  logic p_outvote_pattern;
  logic p_outvote_checker_inputs;
  logic p_outvote_third_inputs;
  logic p_odd_half_named;
  logic p_pairs_legal;

  assign p_outvote_pattern = !outvote ||
      (mode_i == MODE_VOTING && !can_flag && (checker_pattern || third_pattern));
  assign p_outvote_checker_inputs = !(outvote && checker_pattern) || live_q[History-1] &&
      differ_q[History-1] == 3'b101;
  assign p_outvote_third_inputs = !(outvote && third_pattern) || live_q[History-1] &&
      differ_q[History-1] == 3'b110;
  assign p_odd_half_named = !outvote_q || odd_out && (checker_pattern_q ?
      odd_half == ODD_CHECKER && (mode_i != MODE_VOTING || pair_enable == 3'b010) :
      odd_half == ODD_THIRD && pair_enable == 3'b001);
  assign p_pairs_legal = pair_enable inside {3'b111, 3'b010, 3'b001};

  always @(posedge clk_i) begin
    assume (env_ok);
    if (!init_q && rst_ni) begin
      assert (p_outvote_pattern);
      assert (p_outvote_checker_inputs);
      assert (p_outvote_third_inputs);
      assert (p_odd_half_named);
      assert (p_pairs_legal);
      cover (outvote && checker_pattern);
      cover (outvote && third_pattern);
    end
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); m_env :
  assume property (env_ok);

  a_outvote_pattern :
  assert property (outvote |-> mode_i == MODE_VOTING && !can_flag &&
      (checker_pattern || third_pattern));

  a_outvote_checker_inputs :
  assert property (outvote && checker_pattern |-> $past(
      rst_ni, History
  ) && $past(
      pair_differ, History
  ) == 3'b101);

  a_outvote_third_inputs :
  assert property (outvote && third_pattern |-> $past(
      rst_ni, History
  ) && $past(
      pair_differ, History
  ) == 3'b110);

  a_odd_half_named :
  assert property (outvote |=> odd_out && ($past(
      checker_pattern
  ) ? odd_half == ODD_CHECKER && (mode_i != MODE_VOTING || pair_enable == 3'b010) :
      odd_half == ODD_THIRD && pair_enable == 3'b001));

  a_pairs_legal :
  assert property (pair_enable inside {3'b111, 3'b010, 3'b001});
`endif

endmodule
