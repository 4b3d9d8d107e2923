// Detection latency properties of the formal proof, bound into the unit testbench.
module flm_sva_detect
  import flm_pkg::*;
#(
  parameter flm_cfg_t    Cfg        = FLM_CFG_DEFAULT,
  parameter int unsigned InjectBitW = 8
) (
  input logic clk_i,
  input logic rst_ni,

  // COMPARED OUTPUTS
  input flm_mode_e                mode_i,
  input flm_regcfg_t              cfg_i,
  input axi_req_t                 main_axi_req_i,
  input tcm_req_t                 main_tcm_req_i,
  input retire_t                  main_retire_i,
  input core_stat_t               main_stat_i,
  input logic        [CAN_CH-1:0] main_can_tx_i,
  input axi_req_t                 chk_axi_req_i,
  input tcm_req_t                 chk_tcm_req_i,
  input retire_t                  chk_retire_i,
  input core_stat_t               chk_stat_i,
  input logic        [CAN_CH-1:0] chk_can_tx_i,
  input axi_req_t                 thd_axi_req_i,
  input tcm_req_t                 thd_tcm_req_i,
  input retire_t                  thd_retire_i,
  input core_stat_t               thd_stat_i,
  input logic        [CAN_CH-1:0] thd_can_tx_i,

  // SELF-TEST INJECTION
  input logic      [NUM_SLICES-1:0]                 inject_valid_i,
  input logic      [NUM_SLICES-1:0][InjectBitW-1:0] inject_bit_i,
  input flm_pair_e [NUM_SLICES-1:0]                 inject_pair_i,

  // INPUTS THAT THE PROOF TIES OFF
  input logic                        cmp_enable_i,
  input logic                        cmp_rearm_i,
  input logic [Cfg.can_channels-1:0] gd_mask_i,
  input logic [Cfg.can_channels-1:0] gd_disagree_i,
  input logic                        gd_repeat_i,
  input logic                        log_ue_i,
  input logic                        log_ce_i,
  input logic                        rb_no_slot_i,
  input logic                        rb_repeat_i,
  input logic                        slot_ce_i,
  input logic                        st_miss_i,
  input logic                        st_miss_repeat_i,
  input logic                        cb_ce_i,
  input logic                        cb_ue_i,
  input logic                        rb_done_i,
  input logic                        ckpt_commit_i,
  input logic                        mode_done_i,

  // ERROR PIN
  input logic err_i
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

  // REFERENCE
  logic               differ;
  logic               first;  // first divergence since reset
  logic               seen_q;
  logic [Latency-1:0] seen_dly_q;  // some divergence by one, two and three cycles ago
  logic               err_q;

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
        inject_vec[p][s] = inject_valid_i[s] && inject_pair_i[s] == flm_pair_e'(p) ?
            VecW'(1) << inject_bit_i[s] : '0;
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
    err_q <= err_i;
    if (!rst_ni) begin
      seen_q <= 1'b0;
      seen_dly_q <= '0;
    end else begin
      seen_q <= seen_q || differ;
      seen_dly_q <= {seen_dly_q[Latency-2:0], seen_q || differ};
    end
  end

  // ENVIRONMENT
  // The properties hold from reset while the mode and the configuration stay as they were
  // then, in a lockstep mode, with every input that the proof ties off at its tied value.
  logic inject_ok;
  logic tied_off;
  logic env_ok;
  bit env_held_q;  // environment held since reset
  logic window;
  flm_mode_e mode_q;
  flm_regcfg_t cfg_q;

  always_comb begin
    inject_ok = (inject_valid_i & (inject_valid_i - 1'b1)) == '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (inject_valid_i[s] && (32'(inject_bit_i[s]) >= SliceBits[s] ||
                                !(inject_pair_i[s] inside {PAIR_MAIN_CHK, PAIR_MAIN_THD, PAIR_CHK_THD}))) begin
        inject_ok = 1'b0;
      end
    end
  end

  assign tied_off = cmp_enable_i == (mode_i != MODE_SPLIT)
      && !cmp_rearm_i && gd_mask_i == '0 && gd_disagree_i == '0
      && !gd_repeat_i && !log_ue_i && !log_ce_i && !rb_no_slot_i && !rb_repeat_i && !slot_ce_i
      && !st_miss_i && !st_miss_repeat_i && !cb_ce_i && !cb_ue_i
      && !rb_done_i && !ckpt_commit_i && !mode_done_i;

  assign env_ok = mode_i inside {MODE_FAIL_SILENT, MODE_ROLLBACK, MODE_VOTING}
      && mode_i == mode_q && cfg_i == cfg_q && inject_ok && tied_off;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q <= mode_i;
      cfg_q <= cfg_i;
      env_held_q <= 1'b1;
    end else if (!env_ok) begin
      env_held_q <= 1'b0;
    end
  end

  assign window = env_held_q && env_ok;

  // WINDOW STATISTICS
  longint unsigned cycles;
  longint unsigned window_cycles;
  longint unsigned window_firsts;

  initial begin
    cycles = 0;
    window_cycles = 0;
    window_firsts = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycles <= cycles + 1;
      if (window) begin
        window_cycles <= window_cycles + 1;
        window_firsts <= window_firsts + longint'(first);
      end
    end
  end

  final begin
    $display("comparator: formal properties checked in %0d of %0d cycles, %0d first divergences",
             window_cycles, cycles, window_firsts);
    if (window_firsts == 0) begin
      $error("comparator: formal properties not exercised");
    end
  end

  // PROPERTIES
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !window); a_edge_at_latency :
  assert property (first |-> ##Latency err_i != err_q);

  a_quiet_before :
  assert property (!seen_dly_q[Latency-1] |-> !err_i);

endmodule

bind tb_comparator flm_sva_detect #(
  .Cfg       (Cfg),
  .InjectBitW(InjectBitW)
) u_sva_detect (
  .clk_i           (clk),
  .rst_ni          (rst_n),
  .mode_i          (mode),
  .cfg_i           (cfg),
  .main_axi_req_i  (main_dly_axi_req),
  .main_tcm_req_i  (main_dly_tcm_req),
  .main_retire_i   (main_dly_retire),
  .main_stat_i     (main_dly_stat),
  .main_can_tx_i   (main_dly_can_tx),
  .chk_axi_req_i   (chk_axi_req),
  .chk_tcm_req_i   (chk_tcm_req),
  .chk_retire_i    (chk_retire),
  .chk_stat_i      (chk_stat),
  .chk_can_tx_i    (chk_can_tx),
  .thd_axi_req_i   (u_comparator.thd_axi_req_i),
  .thd_tcm_req_i   (u_comparator.thd_tcm_req_i),
  .thd_retire_i    (u_comparator.thd_retire_i),
  .thd_stat_i      (u_comparator.thd_stat_i),
  .thd_can_tx_i    (u_comparator.thd_can_tx_i),
  .inject_valid_i  (inject_valid),
  .inject_bit_i    (inject_bit),
  .inject_pair_i   (u_comparator.cmp_inject_pair_i),
  .cmp_enable_i    (cmp_enable),
  .cmp_rearm_i     (cmp_rearm),
  .gd_mask_i       (gd_mask),
  .gd_disagree_i   (gd_disagree),
  .gd_repeat_i     (gd_repeat),
  .log_ue_i        (log_ue),
  .log_ce_i        (log_ce),
  .rb_no_slot_i    (rb_no_slot),
  .rb_repeat_i     (rb_repeat),
  .slot_ce_i       (slot_ce),
  .st_miss_i       (st_miss),
  .st_miss_repeat_i(st_miss_repeat),
  .cb_ce_i         (cb_ce),
  .cb_ue_i         (cb_ue),
  .rb_done_i       (rb_done),
  .ckpt_commit_i   (ckpt_commit),
  .mode_done_i     (mode_done),
  .err_i           (err)
);
