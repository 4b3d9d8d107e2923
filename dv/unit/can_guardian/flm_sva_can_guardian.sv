// Guardian properties of the formal proof, bound into every guardian channel.
module flm_sva_can_guardian
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg = FLM_CFG_DEFAULT
) (
  input logic clk_i,
  input logic rst_ni,

  // PORTS
  input flm_mode_e          mode_i,
  input logic               clear_i,
  input logic               fatal_i,
  input can_timing_t        timing_i,
  input logic        [31:0] ftti_i,
  input logic               main_tx_i,
  input logic               chk_tx_i,
  input logic               thd_tx_i,
  input logic               txd_i,

  // GUARDIAN STATE
  input logic in_flag_i,    // flag state, or a flag starting at an agreed edge
  input logic in_armed_i,
  input logic bit_start_i,  // counted boundary or agreed edge
  input logic detect_i      // the copies disagree while Armed
);

  localparam int unsigned Stagger = Cfg.stagger;
  localparam int unsigned FlagBits = 6;
  localparam int unsigned CountW = 4;

  // REFERENCE
  logic [Stagger-1:0] main_dly_q;
  logic               main_dly;
  logic               flag_q;
  logic [ CountW-1:0] flag_bits_q;
  logic               wait_flag_q;  // disagreement seen, no bit boundary yet

  assign main_dly = main_dly_q[Stagger-1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      main_dly_q <= '1;
      flag_q <= 1'b0;
      flag_bits_q <= '0;
      wait_flag_q <= 1'b0;
    end else begin
      main_dly_q <= {main_dly_q[Stagger-2:0], main_tx_i};
      flag_q <= in_flag_i;
      if (in_flag_i && !flag_q) begin
        flag_bits_q <= CountW'(1);
      end else if (in_flag_i && bit_start_i) begin
        flag_bits_q <= flag_bits_q + 1'b1;
      end
      if (detect_i) begin
        wait_flag_q <= 1'b1;
      end else if (bit_start_i) begin
        wait_flag_q <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  // The properties hold from reset while the mode stays in the lockstep or voting mode it had
  // then, the bit timing and FTTI stay as they were, and no lockstep entry or fatal fault
  // comes. The proof limits the bit timing to short bits, which the testbench does not.
  flm_mode_e mode_q;
  can_timing_t timing_q;
  logic [31:0] ftti_q;
  logic env_ok;
  bit env_held_q;  // environment held since reset
  logic window;

  logic voting;

  assign voting = mode_i == MODE_VOTING;
  assign env_ok = (mode_i == MODE_FAIL_SILENT || mode_i == MODE_ROLLBACK || voting)
      && mode_i == mode_q && timing_i == timing_q && ftti_i == ftti_q && !clear_i && !fatal_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q <= mode_i;
      timing_q <= timing_i;
      ftti_q <= ftti_i;
      env_held_q <= 1'b1;
    end else if (!env_ok) begin
      env_held_q <= 1'b0;
    end
  end

  assign window = env_held_q && env_ok;

  // WINDOW STATISTICS
  longint unsigned cycles;
  longint unsigned window_cycles;
  longint unsigned window_flags;

  initial begin
    cycles = 0;
    window_cycles = 0;
    window_flags = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycles <= cycles + 1;
      if (window) begin
        window_cycles <= window_cycles + 1;
        window_flags  <= window_flags + longint'(flag_q && !in_flag_i);
      end
    end
  end

  final begin
    $display("can_guardian: %m: formal properties checked in %0d of %0d cycles, %0d flags",
             window_cycles, cycles, window_flags);
    if (window_flags == 0) begin
      $error("can_guardian: %m: formal properties not exercised");
    end
  end

  // PROPERTIES
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !window); a_no_disagreeing_bit :
  assert property (!txd_i && main_dly != chk_tx_i |-> in_flag_i);

  a_no_disagreeing_third :
  assert property (!txd_i && voting && main_dly != thd_tx_i |-> in_flag_i);

  a_every_copy_dominant :
  assert property (!txd_i && !in_flag_i |-> !main_dly && !chk_tx_i && (!voting || !thd_tx_i));

  a_armed_gate :
  assert property (in_armed_i |-> txd_i == (main_dly | chk_tx_i | (voting & thd_tx_i)));

  a_flag_dominant :
  assert property (in_flag_i |-> !txd_i);

  a_flag_start :
  assert property (wait_flag_q && bit_start_i |-> in_flag_i);

  a_flag_on_boundary :
  assert property (in_flag_i && !flag_q |-> bit_start_i);

  a_flag_length :
  assert property (flag_q && !in_flag_i |-> flag_bits_q == CountW'(FlagBits) && bit_start_i);

  a_flag_bits_bound :
  assert property (in_flag_i |-> flag_bits_q <= CountW'(FlagBits));

endmodule

bind flm_can_guardian flm_sva_can_guardian #(
  .Cfg(Cfg)
) u_sva (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .mode_i     (mode_i),
  .clear_i    (clear_i),
  .fatal_i    (fatal_i),
  .timing_i   (timing_i),
  .ftti_i     (ftti_i),
  .main_tx_i  (main_tx_i),
  .chk_tx_i   (chk_tx_i),
  .thd_tx_i   (thd_tx_i),
  .txd_i      (txd_o),
  .in_flag_i  (state_q == ST_FLAG || flag_edge),
  .in_armed_i (state_q == ST_ARMED),
  .bit_start_i(bit_start || agreed_edge),
  .detect_i   (disagree)
);
