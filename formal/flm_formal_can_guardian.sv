// Proof harness of one CAN guardian in a lockstep or voting mode at short bit times of both sets.
module flm_formal_can_guardian
  import flm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input flm_mode_e          mode_i,
  input can_timing_t        timing_i,
  input can_timing_t        data_timing_i,
  input logic        [31:0] ftti_i,
  input logic               inject_i,
  input logic               inject_thd_i,
  input logic               main_tx_i,
  input logic               chk_tx_i,
  input logic               thd_tx_i,
  input logic               rxd_i
);

  localparam int unsigned Stagger = FLM_CFG_DEFAULT.stagger;
  localparam int unsigned FlagBits = 6;
  localparam int unsigned CountW = 4;

  // DESIGN
  // Status outputs outside these properties are left unread.
  logic txd;
  // verilator lint_off UNUSEDSIGNAL
  logic disagree;
  logic repeat_fault;
  logic mask;
  logic bus_idle;
  logic armed;
  logic st_disagree;
  logic st_compare;
  logic st_compare_thd;
  logic restart;
  // verilator lint_on UNUSEDSIGNAL

  flm_can_guardian u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .mode_i          (mode_i),
    .clear_i         (1'b0),
    .fatal_i         (1'b0),
    .timing_i        (timing_i),
    .data_timing_i   (data_timing_i),
    .ftti_i          (ftti_i),
    .inject_i        (inject_i),
    .inject_thd_i    (inject_thd_i),
    .main_tx_i       (main_tx_i),
    .chk_tx_i        (chk_tx_i),
    .thd_tx_i        (thd_tx_i),
    .rxd_i           (rxd_i),
    .txd_o           (txd),
    .disagree_o      (disagree),
    .repeat_o        (repeat_fault),
    .mask_o          (mask),
    .bus_idle_o      (bus_idle),
    .armed_o         (armed),
    .st_disagree_o   (st_disagree),
    .st_compare_o    (st_compare),
    .st_compare_thd_o(st_compare_thd),
    .restart_o       (restart)
  );

  // OBSERVED STATE
  // The flag state and the bit boundaries are read inside the guardian, because the flag is
  // defined in its own bit timing. A bit starts at a counted boundary or at an agreed edge of
  // the copies, and a flag that waits in Blocked can start at either.
  logic in_flag;
  logic flag_state;
  logic in_armed;
  logic in_silent;
  logic bit_start;
  logic detect;
  logic data_set;

  assign flag_state = u_dut.state_q == 3'd3;
  assign in_flag = flag_state || u_dut.flag_edge;
  assign in_armed = u_dut.state_q == 3'd1;
  assign in_silent = u_dut.state_q == 3'd7;
  assign bit_start = u_dut.bit_start || u_dut.agreed_edge;
  assign detect = u_dut.disagree;
  assign data_set = u_dut.data_set;

  // REFERENCE
  // The proof starts from this declared value, which only the harness relies on.
  // verilator lint_off PROCASSINIT
  logic init_q = 1'b1;  // first cycle of the proof
  // verilator lint_on PROCASSINIT
  logic [Stagger-1:0] main_dly_q;
  logic main_dly;
  logic flag_q;
  logic flag_state_q;
  logic [CountW-1:0] flag_bits_q;
  logic wait_flag_q;  // disagreement seen, no bit boundary yet
  logic silent_q;
  flm_mode_e mode_q;
  can_timing_t timing_q;
  can_timing_t data_timing_q;
  logic [31:0] ftti_q;

  assign main_dly = main_dly_q[Stagger-1];

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    mode_q <= mode_i;
    timing_q <= timing_i;
    data_timing_q <= data_timing_i;
    ftti_q <= ftti_i;
    if (!rst_ni) begin
      main_dly_q <= '1;
      flag_q <= 1'b0;
      flag_state_q <= 1'b0;
      flag_bits_q <= '0;
      wait_flag_q <= 1'b0;
      silent_q <= 1'b0;
    end else begin
      main_dly_q <= {main_dly_q[Stagger-2:0], main_tx_i};
      flag_q <= in_flag;
      flag_state_q <= flag_state;
      silent_q <= in_silent;
      if (in_flag && !flag_q) begin
        flag_bits_q <= CountW'(1);
      end else if (in_flag && bit_start) begin
        flag_bits_q <= flag_bits_q + 1'b1;
      end
      if (detect) begin
        wait_flag_q <= 1'b1;
      end else if (bit_start) begin
        wait_flag_q <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  // The mode moves freely between the lockstep modes and voting, so the third copy is taken up
  // and dropped in any state. Both bit timings are constant and short, so a whole flag and
  // delimiter fit in the proof. The RX and every TX input are free, so the frame tracker sees
  // every bit sequence and either set can be in use at a disagreement.
  logic env_ok;
  logic voting;

  assign voting = mode_i == MODE_VOTING;
  assign env_ok = (init_q ? !rst_ni : rst_ni)
      && (mode_i == MODE_FAIL_SILENT || mode_i == MODE_ROLLBACK || voting)
      && (init_q || (timing_i == timing_q && data_timing_i == data_timing_q && ftti_i == ftti_q))
      && timing_i.brp <= 8'd1
      && timing_i.prop <= 4'd1
      && timing_i.phase1 <= 4'd1
      && timing_i.phase2 <= 4'd1
      && data_timing_i.brp <= 8'd1
      && data_timing_i.prop <= 4'd1
      && data_timing_i.phase1 <= 4'd1
      && data_timing_i.phase2 <= 4'd1;

  // PROPERTIES
`ifdef FORMAL
  logic p_no_disagreeing_bit;
  logic p_no_disagreeing_third;
  logic p_every_copy_dominant;
  logic p_armed_gate;
  logic p_flag_dominant;
  logic p_flag_start;
  logic p_flag_on_boundary;
  logic p_flag_length;
  logic p_flag_bits_bound;
  logic p_flag_nominal;
  logic p_silent_kept;

  assign p_no_disagreeing_bit = txd || main_dly == chk_tx_i || in_flag;
  assign p_no_disagreeing_third = txd || !voting || main_dly == thd_tx_i || in_flag;
  assign p_every_copy_dominant = txd || in_flag ||
      (!main_dly && !chk_tx_i && (!voting || !thd_tx_i));
  assign p_armed_gate = !in_armed || txd == (main_dly | chk_tx_i | (voting & thd_tx_i));
  assign p_flag_dominant = !in_flag || !txd;
  assign p_flag_start = !(wait_flag_q && bit_start) || in_flag;
  assign p_flag_on_boundary = !(in_flag && !flag_q) || bit_start;
  assign p_flag_length = !(flag_q && !in_flag) || (flag_bits_q == CountW'(FlagBits) && bit_start);
  assign p_flag_bits_bound = !in_flag || flag_bits_q <= CountW'(FlagBits);
  assign p_flag_nominal = !(flag_state && !flag_state_q) || !data_set;
  assign p_silent_kept = !silent_q || (in_silent && txd);

  always @(posedge clk_i) begin
    assume (env_ok);
`ifdef FORMAL_COVER
    // The shortest bit time reaches a whole flag within the cover depth.
    assume (timing_i == '0);
    assume (data_timing_i == '0);
`endif
    if (!init_q && rst_ni) begin
      assert (p_no_disagreeing_bit);
      assert (p_no_disagreeing_third);
      assert (p_every_copy_dominant);
      assert (p_armed_gate);
      assert (p_flag_dominant);
      assert (p_flag_start);
      assert (p_flag_on_boundary);
      assert (p_flag_length);
      assert (p_flag_bits_bound);
      assert (p_flag_nominal);
      assert (p_silent_kept);
      cover (detect);
      cover (flag_q && !in_flag);
      cover (detect && voting && main_dly == chk_tx_i);
      cover (mode_q == MODE_VOTING && !voting && in_armed && main_dly != thd_tx_i && !txd);
    end
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); m_env :
  assume property (env_ok);

  a_no_disagreeing_bit :
  assert property (!txd && main_dly != chk_tx_i |-> in_flag);

  a_no_disagreeing_third :
  assert property (!txd && voting && main_dly != thd_tx_i |-> in_flag);

  a_every_copy_dominant :
  assert property (!txd && !in_flag |-> !main_dly && !chk_tx_i && (!voting || !thd_tx_i));

  a_armed_gate :
  assert property (in_armed |-> txd == (main_dly | chk_tx_i | (voting & thd_tx_i)));

  a_flag_dominant :
  assert property (in_flag |-> !txd);

  a_flag_start :
  assert property (wait_flag_q && bit_start |-> in_flag);

  a_flag_on_boundary :
  assert property (in_flag && !flag_q |-> bit_start);

  a_flag_length :
  assert property (flag_q && !in_flag |-> flag_bits_q == CountW'(FlagBits) && bit_start);

  a_flag_bits_bound :
  assert property (in_flag |-> flag_bits_q <= CountW'(FlagBits));

  a_flag_nominal :
  assert property (flag_state && !flag_state_q |-> !data_set);

  a_silent_kept :
  assert property (silent_q |-> in_silent && txd);

  c_exit_third_dropped :
  cover property (mode_q == MODE_VOTING && !voting && in_armed && main_dly != thd_tx_i && !txd);
`endif

endmodule
