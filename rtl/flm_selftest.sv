// Latent-fault self-test of the comparator slices and guardian channels at each checkpoint.
module flm_selftest
  import flm_pkg::*;
#(
  parameter flm_cfg_t    Cfg        = FLM_CFG_DEFAULT,
  parameter type         axi_req_t  = flm_pkg::axi_req_t,
  parameter int unsigned InjectBitW = 8
) (
  input logic clk_i,
  input logic rst_ni,
  input flm_mode_e mode_i,
  input logic st_start_i,
  input logic st_commit_i,  // self-tested commit
  input logic ckpt_abort_i,
  input logic cmp_rearm_i,
  input logic [NUM_SLICES-1:0] cmp_flag_raw_i,
  input logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] cmp_pair_raw_i,
  input logic [NUM_PAIRS-1:0] pair_enable_i,
  input logic cmp_st_can_i,
  input logic [Cfg.can_channels-1:0] cmp_can_diff_i,
  input logic [Cfg.can_channels-1:0] cmp_can_diff_thd_i,
  input logic [Cfg.can_channels-1:0] gd_st_disagree_i,
  input logic [Cfg.can_channels-1:0] gd_st_compare_i,
  input logic [Cfg.can_channels-1:0] gd_st_compare_thd_i,
  input logic [Cfg.can_channels-1:0] gd_armed_i,
  input logic [Cfg.can_channels-1:0] gd_mask_i,
  output logic [NUM_SLICES-1:0] cmp_inject_valid_o,
  output logic [NUM_SLICES-1:0][InjectBitW-1:0] cmp_inject_bit_o,
  output flm_pair_e [NUM_SLICES-1:0] cmp_inject_pair_o,
  output logic [Cfg.can_channels-1:0] gd_inject_o,
  output logic [Cfg.can_channels-1:0] gd_inject_thd_o,
  output logic st_done_o,
  output logic st_pass_o,
  output logic st_miss_o,
  output logic st_miss_repeat_o  // miss of a flagged unit
);

  localparam int unsigned Channels = Cfg.can_channels;
  localparam int unsigned SliceLatency = 2;  // injection to stage-2 flag
  localparam int unsigned ChannelW = $clog2(Channels);

  // UNITS
  // The lockstep modes test the main-checker tree of every slice and the checker input of
  // every channel, in that order. Voting goes on with the main-third and checker-third trees
  // and the third inputs, so the lockstep units keep their numbers and their cycles.
  localparam int unsigned LockUnits = NUM_SLICES + Channels;
  localparam int unsigned ThirdBase = LockUnits + (NUM_PAIRS - 1) * NUM_SLICES;
  localparam int unsigned Units = ThirdBase + Channels;
  localparam int unsigned StepW = $clog2(Units + 1);

  function automatic bit unit_is_slice(int unsigned unit);
    return unit < NUM_SLICES || (unit >= LockUnits && unit < ThirdBase);
  endfunction

  function automatic int unsigned unit_slice(int unsigned unit);
    return unit < NUM_SLICES ? unit : (unit - LockUnits) % NUM_SLICES;
  endfunction

  function automatic int unsigned unit_pair(int unsigned unit);
    return unit < NUM_SLICES ? int'(PAIR_MAIN_CHK) : 1 + (unit - LockUnits) / NUM_SLICES;
  endfunction

  function automatic int unsigned unit_channel(int unsigned unit);
    return unit < ThirdBase ? unit - NUM_SLICES : unit - ThirdBase;
  endfunction

  // SLICE GEOMETRY
  // The probe variable only feeds $bits, so the AXI field widths follow the type parameter.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned slice_width(int unsigned slice);
    axi_req_t probe;
    case (slice)
      int'(SLICE_AW):     return $bits(probe.aw) + 1;
      int'(SLICE_AR):     return $bits(probe.ar) + 1;
      int'(SLICE_W):      return $bits(probe.w) + 1;
      int'(SLICE_READY):  return 2;
      int'(SLICE_TCM):    return $bits(tcm_req_t);
      int'(SLICE_RETIRE): return $bits(retire_t);
      int'(SLICE_CAN):    return Channels;
      default:            return $bits(core_stat_t);
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef enum logic [1:0] {
    ST_IDLE   = 2'd0,
    ST_INJECT = 2'd1,  // one injection per cycle
    ST_DRAIN  = 2'd2   // last checks outstanding
  } st_state_e;

  st_state_e state_q;
  logic [StepW-1:0] step_q;
  logic [NUM_SLICES-1:0][InjectBitW-1:0] bit_q;
  logic [Units-1:0] inject_q;  // unit injected in this cycle
  logic [SliceLatency-1:0][Units-1:0] check_q;  // units injected one and two cycles ago
  logic [Channels-1:0] gd_fail_q;
  logic [Channels-1:0] gd_armed_q;
  logic [SliceLatency-1:0] can_masked_q;  // CAN slice injected into a masked channel
  logic [NUM_PAIRS-1:0] can_expect_q;
  logic [Units-1:0] repeat_q;  // last check of the unit missed
  logic done_q;
  logic miss_q;
  logic voting;
  logic cancel;
  logic pending;

  assign voting = mode_i == MODE_VOTING;

  // CANCEL
  // The abort is taken a cycle late because it follows rb_start, which itself depends on
  // st_miss_o. A miss always ends the self-test in a rollback start or a fatal fault, so it
  // cancels the outstanding checks itself from the next cycle on.
  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
      miss_q  <= 1'b0;
    end else begin
      abort_q <= ckpt_abort_i;
      miss_q  <= st_miss_o;
    end
  end

  assign cancel = abort_q || miss_q || cmp_rearm_i;

  // INJECTION OUTPUTS
  // A tree that an outvote takes out in the cycle after its injection was chosen gets none.
  logic [Units-1:0] unit_enabled;

  always_comb begin
    cmp_inject_valid_o = '0;
    cmp_inject_pair_o = {NUM_SLICES{PAIR_MAIN_CHK}};
    gd_inject_o = '0;
    gd_inject_thd_o = '0;
    for (int unsigned u = 0; u < Units; u++) begin
      if (inject_q[u] && unit_enabled[u]) begin
        if (unit_is_slice(u)) begin
          cmp_inject_valid_o[unit_slice(u)] = 1'b1;
          cmp_inject_pair_o[unit_slice(u)]  = flm_pair_e'(unit_pair(u));
        end else if (u < ThirdBase) begin
          gd_inject_o[unit_channel(u)] = 1'b1;
        end else begin
          gd_inject_thd_o[unit_channel(u)] = 1'b1;
        end
      end
    end
  end

  // SLICE CHECKS
  // Voting reads the flag of the tree under test. A masked CAN channel is checked through the
  // probe ahead of the mask, against the guardian's compare of the same pair in the same
  // cycle, which for the checker-third pair is the XOR of its two compares.
  logic [ChannelW-1:0] can_channel;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] slice_observed;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] slice_expected;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] slice_fail;

  assign can_channel = bit_q[SLICE_CAN][ChannelW-1:0];

  always_comb begin
    slice_observed = voting ? cmp_pair_raw_i : {NUM_PAIRS{cmp_flag_raw_i}};
    slice_expected = '1;
    if (can_masked_q[SliceLatency-1]) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        slice_observed[p][SLICE_CAN] = cmp_st_can_i;
        slice_expected[p][SLICE_CAN] = can_expect_q[p];
      end
    end
  end

  assign slice_fail = slice_observed ^ slice_expected;

  // GUARDIAN CHECKS
  // An Armed channel shows the injection on either input in its disagreement register, any
  // other channel in its compare register, each as the compare of the injected input. Both
  // must hold the inverse of the comparator's own compare of the same pair.
  logic [Channels-1:0] gd_check;
  logic [Channels-1:0] gd_third;  // check of a third input
  logic [Channels-1:0] gd_observed;
  logic [Channels-1:0] gd_expected;
  logic [Channels-1:0] gd_fail;

  assign gd_third = check_q[0][ThirdBase+:Channels];
  assign gd_check = check_q[0][NUM_SLICES+:Channels] | gd_third;
  assign gd_observed = (gd_armed_q & gd_st_disagree_i) | (~gd_armed_q & gd_st_compare_i);
  assign gd_expected = ~((gd_third & cmp_can_diff_thd_i) | (~gd_third & cmp_can_diff_i));
  assign gd_fail = gd_check & (gd_observed ^ gd_expected);

  // OUTCOME
  // A tree that an outvote took out after its injection is not checked.
  logic [Units-1:0] unit_fail;
  logic [Units-1:0] checked;
  logic [Units-1:0] unit_miss;
  logic miss;

  for (genvar u = 0; u < Units; u++) begin : g_unit
    if (unit_is_slice(u)) begin : g_slice
      assign unit_enabled[u] = pair_enable_i[unit_pair(u)];
      assign unit_fail[u] = slice_fail[unit_pair(u)][unit_slice(u)];
    end else begin : g_channel
      assign unit_enabled[u] = 1'b1;
      assign unit_fail[u] = gd_fail_q[unit_channel(u)];
    end
  end

  assign checked = cancel ? '0 : check_q[SliceLatency-1] & unit_enabled;
  assign unit_miss = checked & unit_fail;
  assign miss = |unit_miss;
  assign pending = |check_q || |inject_q;

  // SEQUENCE
  // Trees of an odd half that is out of the compare keep their cycle with no injection.
  logic [Units-1:0] unit_select;
  logic [StepW-1:0] last_step;

  always_comb begin
    for (int u = 0; u < Units; u++) unit_select[u] = int'(step_q) == u;
  end

  assign last_step = voting ? StepW'(Units - 1) : StepW'(LockUnits - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      step_q <= '0;
      inject_q <= '0;
      check_q <= '0;
      can_masked_q <= '0;
      can_expect_q <= '0;
      gd_armed_q <= '0;
      gd_fail_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      inject_q <= '0;
      check_q <= {check_q[SliceLatency-2:0], inject_q};
      can_masked_q <= {
        can_masked_q[SliceLatency-2:0], cmp_inject_valid_o[SLICE_CAN] & gd_mask_i[can_channel]
      };
      can_expect_q[PAIR_MAIN_CHK] <= ~gd_st_compare_i[can_channel];
      can_expect_q[PAIR_MAIN_THD] <= ~gd_st_compare_thd_i[can_channel];
      can_expect_q[PAIR_CHK_THD] <= ~(gd_st_compare_i[can_channel] ^
                                      gd_st_compare_thd_i[can_channel]);
      gd_armed_q <= gd_armed_i;
      gd_fail_q <= gd_fail;

      unique case (state_q)
        ST_IDLE: begin
          if (st_start_i && mode_i == MODE_SPLIT) begin
            done_q <= 1'b1;
          end else if (st_start_i) begin
            state_q <= ST_INJECT;
            step_q  <= '0;
          end
        end

        ST_INJECT: begin
          inject_q <= unit_select & unit_enabled;
          step_q   <= step_q + StepW'(1);
          if (step_q == last_step) state_q <= ST_DRAIN;
        end

        ST_DRAIN: begin
          if (!pending) begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
          end
        end

        default: state_q <= ST_IDLE;
      endcase

      if (cancel) begin
        state_q <= ST_IDLE;
        done_q <= 1'b0;
        inject_q <= '0;
        check_q <= '0;
        can_masked_q <= '0;
      end
    end
  end

  // REPEAT FLAGS
  // A check that is made sets or clears the flag of its unit. Checks that a cancel left
  // undone keep the flag, so the next self-test repeats the bit with the flag still set. A
  // commit moves every bit on, so it clears the flags, among them those of trees that an
  // outvote took out before their check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repeat_q <= '0;
    end else if (st_commit_i) begin
      repeat_q <= '0;
    end else begin
      for (int u = 0; u < Units; u++) begin
        if (checked[u]) repeat_q[u] <= unit_miss[u];
      end
    end
  end

  // BIT ROTATION
  // Each slice steps to its next bit at every commit of a self-tested checkpoint, so every
  // XOR gate is exercised over time and an abandoned checkpoint repeats its bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_q <= '0;
    end else if (st_commit_i) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (int'(bit_q[s]) == slice_width(s) - 1) bit_q[s] <= '0;
        else bit_q[s] <= bit_q[s] + InjectBitW'(1);
      end
    end
  end

  assign cmp_inject_bit_o = bit_q;
  assign st_done_o = done_q;

  // A run ends at its first miss, so one that completes has passed every check.
  assign st_pass_o = done_q;
  assign st_miss_o = miss;
  assign st_miss_repeat_o = |(unit_miss & repeat_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_one_injection :
  assert property ($onehot0(inject_q));

  a_one_check :
  assert property ($onehot0(checked));

  a_state_legal :
  assert property (state_q inside {ST_IDLE, ST_INJECT, ST_DRAIN});

  a_done_pulse :
  assert property (st_done_o |=> !st_done_o);

  a_one_miss :
  assert property (st_miss_o |=> !st_miss_o);

  a_no_injection_in_split :
  assert property (mode_i == MODE_SPLIT && state_q == ST_IDLE |-> !pending);

  a_bits_held :
  assert property (!st_commit_i |=> $stable(bit_q));

  a_flags_clear_at_commit :
  assert property (st_commit_i |=> repeat_q == '0);

  a_repeat_is_miss :
  assert property (st_miss_repeat_o |-> st_miss_o);

  a_lockstep_units :
  assert property (!voting |-> inject_q[Units-1:LockUnits] == '0);

  for (genvar u = 0; u < Units; u++) begin : g_unit_checks
    a_check_latency :
    assert property (checked[u] |-> $past(inject_q[u], SliceLatency));

    if (unit_is_slice(u)) begin : g_slice
      localparam int unsigned Pair = unit_pair(u);

      a_no_injection_into_disabled_tree :
      assert property (inject_q[u] |-> $past(pair_enable_i[Pair]));
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_bit_range
    a_bit_in_slice :
    assert property (int'(bit_q[s]) < slice_width(s));
  end

  initial assert (Channels == 1 << ChannelW);

  // COVER POINTS
  // Voting self-test with an odd half out
  c_self_test_with_half_out :
  cover property (voting && state_q == ST_INJECT && pair_enable_i != '1);

  // Third input of a guardian checked
  c_third_input_checked :
  cover property (|checked[Units-1:ThirdBase]);

  // Check dropped by an outvote
  c_check_dropped :
  cover property (!cancel && |(check_q[SliceLatency-1] & ~unit_enabled));
`endif

endmodule
