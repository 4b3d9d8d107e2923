// Two-stage compare of the halves' outputs, one XOR tree per pair of halves.
module flm_comparator
  import flm_pkg::*;
#(
  parameter flm_cfg_t    Cfg        = FLM_CFG_DEFAULT,
  parameter type         axi_req_t  = flm_pkg::axi_req_t,
  parameter int unsigned InjectBitW = 8
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic                                        cmp_enable_i,
  input  logic                                        cmp_rearm_i,
  input  axi_req_t                                    main_dly_axi_req_i,
  input  tcm_req_t                                    main_dly_tcm_req_i,
  input  retire_t                                     main_dly_retire_i,
  input  core_stat_t                                  main_dly_stat_i,
  input  logic       [    CAN_CH-1:0]                 main_dly_can_tx_i,
  input  axi_req_t                                    chk_axi_req_i,
  input  tcm_req_t                                    chk_tcm_req_i,
  input  retire_t                                     chk_retire_i,
  input  core_stat_t                                  chk_stat_i,
  input  logic       [    CAN_CH-1:0]                 chk_can_tx_i,
  input  axi_req_t                                    thd_axi_req_i,
  input  tcm_req_t                                    thd_tcm_req_i,
  input  retire_t                                     thd_retire_i,
  input  core_stat_t                                  thd_stat_i,
  input  logic       [    CAN_CH-1:0]                 thd_can_tx_i,
  input  logic       [ NUM_PAIRS-1:0]                 pair_enable_i,
  input  logic       [    CAN_CH-1:0]                 gd_mask_i,
  input  logic       [NUM_SLICES-1:0]                 cmp_inject_valid_i,
  input  logic       [NUM_SLICES-1:0][InjectBitW-1:0] cmp_inject_bit_i,
  input  flm_pair_e  [NUM_SLICES-1:0]                 cmp_inject_pair_i,
  output logic       [ NUM_PAIRS-1:0][NUM_SLICES-1:0] cmp_pair_raw_o,
  output logic       [ NUM_PAIRS-1:0][NUM_SLICES-1:0] cmp_pair_masked_o,
  output logic       [NUM_SLICES-1:0]                 cmp_flag_raw_o,
  output logic       [NUM_SLICES-1:0]                 cmp_flag_masked_o,
  output logic                                        cmp_st_can_o,
  output logic       [    CAN_CH-1:0]                 cmp_can_diff_o,
  output logic       [    CAN_CH-1:0]                 cmp_can_diff_thd_o
);

  // SLICE GEOMETRY
  localparam int unsigned AwW = $bits(chk_axi_req_i.aw) + 1;
  localparam int unsigned ArW = $bits(chk_axi_req_i.ar) + 1;
  localparam int unsigned WW = $bits(chk_axi_req_i.w) + 1;
  localparam int unsigned ReadyW = 2;
  localparam int unsigned TcmW = $bits(tcm_req_t);
  localparam int unsigned RetireW = $bits(retire_t);
  localparam int unsigned CanW = Cfg.can_channels;
  localparam int unsigned CkptW = $bits(core_stat_t);

  localparam int unsigned MaxW = RetireW;  // widest slice
  localparam int unsigned Groups = (MaxW + GROUP_W - 1) / GROUP_W;
  localparam int unsigned PadW = Groups * GROUP_W;

  function automatic int unsigned slice_width(int unsigned slice);
    case (slice)
      int'(SLICE_AW):     return AwW;
      int'(SLICE_AR):     return ArW;
      int'(SLICE_W):      return WW;
      int'(SLICE_READY):  return ReadyW;
      int'(SLICE_TCM):    return TcmW;
      int'(SLICE_RETIRE): return RetireW;
      int'(SLICE_CAN):    return CanW;
      default:            return CkptW;
    endcase
  endfunction

  // SLICE VECTORS
  logic [NUM_SLICES-1:0][PadW-1:0] main_vec;
  logic [NUM_SLICES-1:0][PadW-1:0] chk_vec;
  logic [NUM_SLICES-1:0][PadW-1:0] thd_vec;

  function automatic logic [NUM_SLICES-1:0][PadW-1:0] slices(
      axi_req_t axi, tcm_req_t tcm, retire_t retire, core_stat_t stat, logic [CAN_CH-1:0] can);
    logic [NUM_SLICES-1:0][PadW-1:0] vec;
    vec = '0;
    vec[SLICE_AW][AwW-1:0] = {axi.aw, axi.aw_valid};
    vec[SLICE_AR][ArW-1:0] = {axi.ar, axi.ar_valid};
    vec[SLICE_W][WW-1:0] = {axi.w, axi.w_valid};
    vec[SLICE_READY][ReadyW-1:0] = {axi.b_ready, axi.r_ready};
    vec[SLICE_TCM][TcmW-1:0] = tcm;
    vec[SLICE_RETIRE][RetireW-1:0] = retire;
    vec[SLICE_CAN][CanW-1:0] = can;
    vec[SLICE_CKPT][CkptW-1:0] = stat;
    return vec;
  endfunction

  assign main_vec = slices(
      main_dly_axi_req_i, main_dly_tcm_req_i, main_dly_retire_i, main_dly_stat_i, main_dly_can_tx_i
  );
  assign chk_vec = slices(chk_axi_req_i, chk_tcm_req_i, chk_retire_i, chk_stat_i, chk_can_tx_i);
  assign thd_vec = slices(thd_axi_req_i, thd_tcm_req_i, thd_retire_i, thd_stat_i, thd_can_tx_i);

  // PAIR OPERANDS
  // The second operand of a pair is the checker or the third half, never the main.
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0][PadW-1:0] first_vec;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0][PadW-1:0] second_vec;

  always_comb begin
    first_vec[PAIR_MAIN_CHK]  = main_vec;
    second_vec[PAIR_MAIN_CHK] = chk_vec;
    first_vec[PAIR_MAIN_THD]  = main_vec;
    second_vec[PAIR_MAIN_THD] = thd_vec;
    first_vec[PAIR_CHK_THD]   = chk_vec;
    second_vec[PAIR_CHK_THD]  = thd_vec;
  end

  // INJECTION DECODE
  logic [NUM_SLICES-1:0][PadW-1:0] inject_vec;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0][PadW-1:0] pair_flip;
  logic [NUM_SLICES-1:0][PadW-1:0] flip;  // main-checker tree

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_flip
    assign inject_vec[s] = cmp_inject_valid_i[s] ? (PadW'(1) << cmp_inject_bit_i[s]) : '0;
    for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
      assign pair_flip[p][s] = (cmp_inject_pair_i[s] == flm_pair_e'(p)) ? inject_vec[s] : '0;
    end
  end

  assign flip = pair_flip[PAIR_MAIN_CHK];

  // COMPARE
  // The injection inverts the second operand's bit ahead of the XOR of one tree, so the
  // self-test exercises the gate itself. A masked CAN channel is dropped from every tree from
  // the cycle its mask is asserted, injection included. The guardian raises the mask one cycle
  // after the disagreement, so its first cycle is flagged.
  logic [NUM_SLICES-1:0][PadW-1:0] diff;  // main-checker tree
  logic [NUM_SLICES-1:0][PadW-1:0] main_thd_diff;
  logic [NUM_SLICES-1:0][PadW-1:0] chk_thd_diff;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0][PadW-1:0] tree_diff;
  logic [NUM_PAIRS-1:0][CAN_CH-1:0] can_compare;  // with the injection, ahead of the mask

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_can_compare
    assign can_compare[p] = first_vec[p][SLICE_CAN][CanW-1:0] ^
        second_vec[p][SLICE_CAN][CanW-1:0] ^ pair_flip[p][SLICE_CAN][CanW-1:0];
  end

  always_comb begin
    diff = main_vec ^ (chk_vec ^ flip);
    diff[SLICE_CAN][CanW-1:0] = can_compare[PAIR_MAIN_CHK] & ~gd_mask_i;
  end

  always_comb begin
    main_thd_diff = main_vec ^ (thd_vec ^ pair_flip[PAIR_MAIN_THD]);
    main_thd_diff[SLICE_CAN][CanW-1:0] = can_compare[PAIR_MAIN_THD] & ~gd_mask_i;
  end

  always_comb begin
    chk_thd_diff = chk_vec ^ (thd_vec ^ pair_flip[PAIR_CHK_THD]);
    chk_thd_diff[SLICE_CAN][CanW-1:0] = can_compare[PAIR_CHK_THD] & ~gd_mask_i;
  end

  always_comb begin
    tree_diff[PAIR_MAIN_CHK] = diff;
    tree_diff[PAIR_MAIN_THD] = main_thd_diff;
    tree_diff[PAIR_CHK_THD]  = chk_thd_diff;
  end

  // STAGE 1
  logic [NUM_PAIRS-1:0] clear;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0][Groups-1:0] raw_group_d;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0][Groups-1:0] raw_group_q;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0][Groups-1:0] masked_group_d;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0][Groups-1:0] masked_group_q;
  logic can_probe_d;  // injected CAN channel after the XOR, ahead of the mask
  logic can_probe_q;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_stage1
    assign clear[p] = cmp_rearm_i | !cmp_enable_i | !pair_enable_i[p];

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
      for (genvar g = 0; g < Groups; g++) begin : g_group
        if (g * GROUP_W < slice_width(s)) begin : g_used
          assign raw_group_d[p][s][g] = |tree_diff[p][s][g*GROUP_W+:GROUP_W];
          assign masked_group_d[p][s][g] =
              |(tree_diff[p][s][g*GROUP_W+:GROUP_W] & ~pair_flip[p][s][g*GROUP_W+:GROUP_W]);
        end else begin : g_unused
          assign raw_group_d[p][s][g] = 1'b0;
          assign masked_group_d[p][s][g] = 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raw_group_q[p] <= '0;
        masked_group_q[p] <= '0;
      end else if (clear[p]) begin
        raw_group_q[p] <= '0;
        masked_group_q[p] <= '0;
      end else begin
        raw_group_q[p] <= raw_group_d[p];
        masked_group_q[p] <= masked_group_d[p];
      end
    end
  end

  // Only the tree that takes the injection has a flip, so the probe ORs the trees.
  always_comb begin
    can_probe_d = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      can_probe_d |= |(can_compare[p] & pair_flip[p][SLICE_CAN][CanW-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      can_probe_q <= 1'b0;
    end else if (clear[PAIR_MAIN_CHK] && clear[PAIR_MAIN_THD] && clear[PAIR_CHK_THD]) begin
      can_probe_q <= 1'b0;
    end else begin
      can_probe_q <= can_probe_d;
    end
  end

  // CAN REFERENCE
  // The copies' own CAN differences of the main with the checker and with the third half,
  // without mask, tree enable or injection, are the expected values of the guardian self-test
  // checks on the checker and third inputs.
  logic [CAN_CH-1:0] can_diff_d;
  logic [CAN_CH-1:0] can_diff_thd_d;
  logic [CAN_CH-1:0] can_diff_q;
  logic [CAN_CH-1:0] can_diff_thd_q;

  assign can_diff_d = main_dly_can_tx_i ^ chk_can_tx_i;
  assign can_diff_thd_d = main_dly_can_tx_i ^ thd_can_tx_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      can_diff_q <= '0;
      can_diff_thd_q <= '0;
    end else begin
      can_diff_q <= can_diff_d;
      can_diff_thd_q <= can_diff_thd_d;
    end
  end

  // STAGE 2
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] raw_d;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] masked_d;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] raw_q;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] masked_q;
  logic st_can_q;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_stage2
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
      assign raw_d[p][s] = |raw_group_q[p][s];
      assign masked_d[p][s] = |masked_group_q[p][s];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raw_q[p] <= '0;
        masked_q[p] <= '0;
      end else if (clear[p]) begin
        raw_q[p] <= '0;
        masked_q[p] <= '0;
      end else begin
        raw_q[p] <= raw_d[p];
        masked_q[p] <= masked_d[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_can_q <= 1'b0;
    end else if (clear[PAIR_MAIN_CHK] && clear[PAIR_MAIN_THD] && clear[PAIR_CHK_THD]) begin
      st_can_q <= 1'b0;
    end else begin
      st_can_q <= can_probe_q;
    end
  end

  // OUTPUTS
  // A tree reads 0 from the cycle its pair is disabled, while its registers clear behind it,
  // so the flags of an outvoted half never reach fault collection again.
  always_comb begin
    cmp_flag_raw_o = '0;
    cmp_flag_masked_o = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      cmp_pair_raw_o[p] = pair_enable_i[p] ? raw_q[p] : '0;
      cmp_pair_masked_o[p] = pair_enable_i[p] ? masked_q[p] : '0;
      cmp_flag_raw_o |= cmp_pair_raw_o[p];
      cmp_flag_masked_o |= cmp_pair_masked_o[p];
    end
  end

  assign cmp_st_can_o = st_can_q;
  assign cmp_can_diff_o = can_diff_q;
  assign cmp_can_diff_thd_o = can_diff_thd_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Flags of the cycle from the uninjected difference, the masked one without the injected bit
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0][PadW-1:0] plain_diff;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0][PadW-1:0] flip_open;  // outside the masked channels
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] raw_now;
  logic [NUM_PAIRS-1:0][NUM_SLICES-1:0] masked_now;
  logic [NUM_PAIRS-1:0] advance;  // stage registers of the tree load their inputs
  logic can_probe_now;
  logic any_clear;

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      plain_diff[p] = first_vec[p] ^ second_vec[p];
      plain_diff[p][SLICE_CAN][CanW-1:0] = plain_diff[p][SLICE_CAN][CanW-1:0] & ~gd_mask_i;
      flip_open[p] = pair_flip[p];
      flip_open[p][SLICE_CAN][CanW-1:0] = pair_flip[p][SLICE_CAN][CanW-1:0] & ~gd_mask_i;
      for (int s = 0; s < NUM_SLICES; s++) begin
        raw_now[p][s] = |(plain_diff[p][s] ^ flip_open[p][s]);
        masked_now[p][s] = |(plain_diff[p][s] & ~pair_flip[p][s]);
      end
      advance[p] = rst_ni && !clear[p];
    end

    can_probe_now = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      can_probe_now |= |(((first_vec[p][SLICE_CAN][CanW-1:0] ^ second_vec[p][SLICE_CAN][CanW-1:0])
          & pair_flip[p][SLICE_CAN][CanW-1:0]) ^ pair_flip[p][SLICE_CAN][CanW-1:0]);
    end
  end

  assign any_clear = &clear;

  initial begin
    assert (MaxW >= AwW && MaxW >= ArW && MaxW >= WW && MaxW >= TcmW && MaxW >= CkptW);
    assert (CanW == CAN_CH);
    assert ((1 << InjectBitW) >= MaxW);
  end

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair_checks
    a_flag_two_cycles :
    assert property ($past(
        advance[p], 2
    ) && !$past(
        clear[p]
    ) && pair_enable_i[p] |-> cmp_pair_raw_o[p] == $past(
        raw_now[p], 2
    ) && cmp_pair_masked_o[p] == $past(
        masked_now[p], 2
    ));

    a_disabled_tree_reads_zero :
    assert property (!pair_enable_i[p] |-> cmp_pair_raw_o[p] == '0 && cmp_pair_masked_o[p] == '0);

    a_clear_empties :
    assert property (clear[p] |=> raw_q[p] == '0 && masked_q[p] == '0);

    a_masked_within_raw :
    assert property ((cmp_pair_masked_o[p] & ~cmp_pair_raw_o[p]) == '0);
  end

  a_flags_are_tree_union :
  assert property (cmp_flag_raw_o == (cmp_pair_raw_o[0] | cmp_pair_raw_o[1] | cmp_pair_raw_o[2])
      && cmp_flag_masked_o ==
      (cmp_pair_masked_o[0] | cmp_pair_masked_o[1] | cmp_pair_masked_o[2]));

  a_can_reference :
  assert property ($past(
      rst_ni
  ) |-> cmp_can_diff_o == $past(
      can_diff_d
  ) && cmp_can_diff_thd_o == $past(
      can_diff_thd_d
  ));

  a_masked_channel_probe :
  assert property ($past(
      rst_ni && !any_clear, 2
  ) && !$past(
      any_clear
  ) |-> cmp_st_can_o == $past(
      can_probe_now, 2
  ));

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_inject_range
    a_inject_in_slice :
    assert property (cmp_inject_valid_i[s] |-> int'(cmp_inject_bit_i[s]) < slice_width(s));

    a_inject_pair_legal :
    assert property (cmp_inject_valid_i[s] |-> cmp_inject_pair_i[s] inside
        {PAIR_MAIN_CHK, PAIR_MAIN_THD, PAIR_CHK_THD});
  end

  // COVER POINTS
  logic [NUM_PAIRS-1:0] inject_tree;  // an injection into the tree in this cycle

  always_comb begin
    inject_tree = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (cmp_inject_valid_i[s]) inject_tree[cmp_inject_pair_i[s]] = 1'b1;
    end
  end

  // Injection into each enabled tree
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_tree_covers
    c_inject_tree :
    cover property (inject_tree[p] && pair_enable_i[p]);
  end
`endif

endmodule
