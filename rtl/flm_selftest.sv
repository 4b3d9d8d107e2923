// Latent-fault self-test of the comparator slices and guardian detectors at each checkpoint.
module flm_selftest
  import flm_pkg::*;
#(
  parameter flm_cfg_t    Cfg        = FLM_CFG_DEFAULT,
  parameter type         axi_req_t  = flm_pkg::axi_req_t,
  parameter int unsigned InjectBitW = 8
) (
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  input  flm_mode_e                                        mode_i,
  input  logic                                             st_start_i,
  input  logic                                             ckpt_abort_i,
  input  logic                                             cmp_rearm_i,
  input  logic                                             mode_cmp_clear_i,
  input  logic      [      NUM_SLICES-1:0]                 cmp_flag_raw_i,
  input  logic                                             cmp_st_can_i,
  input  logic      [Cfg.can_channels-1:0]                 gd_st_detect_i,
  input  logic      [Cfg.can_channels-1:0]                 gd_st_raw_i,
  output logic      [      NUM_SLICES-1:0]                 cmp_inject_valid_o,
  output logic      [      NUM_SLICES-1:0][InjectBitW-1:0] cmp_inject_bit_o,
  output logic      [Cfg.can_channels-1:0]                 gd_inject_o,
  output logic                                             st_done_o,
  output logic                                             st_pass_o,
  output logic                                             st_miss_o
);

  localparam int unsigned Channels = Cfg.can_channels;
  localparam int unsigned Steps = NUM_SLICES + Channels;
  localparam int unsigned StepW = $clog2(Steps + 1);
  localparam int unsigned SliceLatency = 2;  // injection to stage-2 flag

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
  logic [NUM_SLICES-1:0] inject_q;
  logic [Channels-1:0] gd_inject_q;
  logic [SliceLatency-1:0][NUM_SLICES-1:0] slice_check_q;
  logic [Channels-1:0] gd_check_q;
  logic fail_q;
  logic done_q;
  logic pass_q;
  logic cancel;
  logic [NUM_SLICES-1:0] observed;
  logic [NUM_SLICES-1:0] slice_miss;
  logic [Channels-1:0] gd_miss;
  logic miss;
  logic pending;

  // The abort is taken a cycle late because it follows rb_start, which itself depends on
  // st_miss_o. A clear of the comparator stages cancels the outstanding checks at once.
  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) abort_q <= 1'b0;
    else abort_q <= ckpt_abort_i;
  end

  assign cancel = abort_q || cmp_rearm_i || mode_cmp_clear_i;

  // OBSERVATION
  // CAN observations are taken ahead of the channel mask and the guardian state, and they must
  // be the inverse of the uninjected compare, so a masked or unarmed channel still passes.
  always_comb begin
    observed = cmp_flag_raw_i;
    observed[SLICE_CAN] = cmp_st_can_i;
  end

  assign slice_miss = slice_check_q[SliceLatency-1] & ~observed;
  assign gd_miss = gd_check_q & ~(gd_st_detect_i ^ gd_st_raw_i);
  assign miss = !cancel && (|slice_miss || |gd_miss);
  assign pending = |slice_check_q || |gd_check_q || |inject_q || |gd_inject_q;

  // SEQUENCE
  logic [NUM_SLICES-1:0] slice_select;
  logic [  Channels-1:0] channel_select;

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) slice_select[s] = int'(step_q) == s;
    for (int c = 0; c < Channels; c++) channel_select[c] = int'(step_q) == NUM_SLICES + c;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      step_q <= '0;
      inject_q <= '0;
      gd_inject_q <= '0;
      slice_check_q <= '0;
      gd_check_q <= '0;
      fail_q <= 1'b0;
      done_q <= 1'b0;
      pass_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      inject_q <= '0;
      gd_inject_q <= '0;
      slice_check_q <= {slice_check_q[SliceLatency-2:0], inject_q};
      gd_check_q <= gd_inject_q;
      if (miss) fail_q <= 1'b1;

      unique case (state_q)
        ST_IDLE: begin
          if (st_start_i && mode_i == MODE_SPLIT) begin
            done_q <= 1'b1;
            pass_q <= 1'b1;
          end else if (st_start_i) begin
            state_q <= ST_INJECT;
            step_q  <= '0;
            fail_q  <= 1'b0;
          end
        end

        ST_INJECT: begin
          inject_q <= slice_select;
          gd_inject_q <= channel_select;
          step_q <= step_q + StepW'(1);
          if (int'(step_q) == Steps - 1) state_q <= ST_DRAIN;
        end

        ST_DRAIN: begin
          if (!pending) begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
            pass_q  <= !fail_q && !miss;
          end
        end

        default: state_q <= ST_IDLE;
      endcase

      if (cancel) begin
        state_q <= ST_IDLE;
        inject_q <= '0;
        gd_inject_q <= '0;
        slice_check_q <= '0;
        gd_check_q <= '0;
      end
    end
  end

  // BIT ROTATION
  // Each slice steps to its next bit after every injection, so every XOR gate is exercised
  // over successive checkpoints.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (inject_q[s]) begin
          if (int'(bit_q[s]) == slice_width(s) - 1) bit_q[s] <= '0;
          else bit_q[s] <= bit_q[s] + InjectBitW'(1);
        end
      end
    end
  end

  assign cmp_inject_valid_o = inject_q;
  assign cmp_inject_bit_o = bit_q;
  assign gd_inject_o = gd_inject_q;
  assign st_done_o = done_q;
  assign st_pass_o = pass_q;
  assign st_miss_o = miss;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_one_injection :
  assert property ($onehot0({inject_q, gd_inject_q}));

  a_state_legal :
  assert property (state_q inside {ST_IDLE, ST_INJECT, ST_DRAIN});

  a_done_pulse :
  assert property (st_done_o |=> !st_done_o);

  a_no_injection_in_split :
  assert property (mode_i == MODE_SPLIT && state_q == ST_IDLE |-> !pending);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_bit_range
    a_bit_in_slice :
    assert property (int'(bit_q[s]) < slice_width(s));
  end
`endif

endmodule
