// Bus guardian of one CAN and CAN FD channel between the controller copies and the transceiver.
module flm_can_guardian
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg = FLM_CFG_DEFAULT
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  flm_mode_e          mode_i,
  input  logic               clear_i,           // lockstep entry
  input  logic               fatal_i,
  input  can_timing_t        timing_i,
  input  can_timing_t        data_timing_i,
  input  logic        [31:0] ftti_i,
  input  logic               inject_i,          // self-test, inverts the checker TX at its compare
  input  logic               inject_thd_i,      // self-test, inverts the third TX at its compare
  input  logic               main_tx_i,
  input  logic               chk_tx_i,
  input  logic               thd_tx_i,          // compared in voting only
  input  logic               rxd_i,             // synchronized RXD
  output logic               txd_o,
  output logic               disagree_o,
  output logic               repeat_o,
  output logic               mask_o,
  output logic               bus_idle_o,
  output logic               armed_o,
  output logic               st_disagree_o,
  output logic               st_compare_o,      // injected input, else main and checker
  output logic               st_compare_thd_o,
  output logic               restart_o          // protocol restart of the main copy
);

  localparam int unsigned Stagger = Cfg.stagger;
  localparam int unsigned FlagBits = 6;
  localparam int unsigned DelimBits = 8;
  localparam int unsigned BitCountW = 3;
  localparam int unsigned WaitW = $clog2(Stagger + 3);
  localparam int unsigned RestartWait = Stagger + 1;  // checker copy restarted and recessive

  typedef enum logic [2:0] {
    ST_SPLIT   = 3'd0,
    ST_ARMED   = 3'd1,
    ST_BLOCKED = 3'd2,
    ST_FLAG    = 3'd3,
    ST_DELIM   = 3'd4,
    ST_HELD    = 3'd5,
    ST_RESTART = 3'd6,
    ST_SILENT  = 3'd7
  } state_e;

  state_e state_q;
  state_e state_d;
  logic [BitCountW-1:0] bits_q;
  logic [BitCountW-1:0] bits_d;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] wait_d;
  logic recover_q;  // disagreed and not yet re-armed
  logic recover_d;
  logic [31:0] window_q;  // repeat window from the last disagreement
  logic [31:0] window_d;
  logic [Stagger:0] main_dly_q;  // one more than the delay, for the previous bit
  logic [Stagger-1:0] rx_dly_q;  // RXD as the checker copy sees it
  logic pass_q;  // TXD follows the main copy
  logic gate_q;  // TXD also needs the checker copy
  logic [1:0] chk_table_q;  // next TXD for each checker TX
  logic [1:0] chk_table_d;
  logic [1:0] thd_table_q;  // next recessive TXD for each third TX, in voting
  logic [1:0] thd_table_d;
  logic txd_q;
  logic disagree_q;  // main and checker compare while Armed, self-test injection included
  logic disagree_thd_q;  // main and third compare while Armed, self-test injection included
  logic inject_armed_q;  // injections into an Armed compare
  logic inject_thd_armed_q;
  logic compare_q;  // compare of the injected input ahead of the state gating
  logic compare_thd_q;  // main and third compare ahead of the state gating
  logic repeat_q;
  logic restart_q;
  logic chk_last_q;
  logic thd_last_q;

  // MAIN COPY DELAY
  logic main_dly;
  logic main_dly_next;
  logic main_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_dly_q <= '1;
      rx_dly_q   <= '1;
      chk_last_q <= 1'b1;
      thd_last_q <= 1'b1;
    end else begin
      main_dly_q <= {main_dly_q[Stagger-1:0], main_tx_i};
      rx_dly_q   <= {rx_dly_q[Stagger-2:0], rxd_i};
      chk_last_q <= chk_tx_i;
      thd_last_q <= thd_tx_i;
    end
  end

  assign main_dly = main_dly_q[Stagger-1];
  assign main_dly_next = main_dly_q[Stagger-2];
  assign main_last = main_dly_q[Stagger];

  // COMPARE
  // The delayed main TX has a compare with the checker TX and, in voting, one with the third
  // TX. A self-test injection inverts its input at its own compare and goes through that
  // compare's disagreement register. The state machine, the repeat check and the report take
  // it out again with a known value, so they follow the copies alone.
  logic voting;  // third copy compared, gated and in the agreed edges
  logic inject_thd;
  logic differ_chk;
  logic differ_thd;
  logic differ;  // compare of the injected input
  logic lockstep;
  logic armed;
  logic detect_chk;
  logic detect_thd;
  logic inject_armed;
  logic inject_thd_armed;
  logic disagree;  // copies disagree while Armed

  assign voting = mode_i == MODE_VOTING;
  assign inject_thd = inject_thd_i & voting;
  assign differ_chk = main_dly ^ (chk_tx_i ^ inject_i);
  assign differ_thd = voting & (main_dly ^ (thd_tx_i ^ inject_thd));
  assign lockstep = mode_i != MODE_SPLIT;
  assign armed = (state_q == ST_ARMED) & lockstep;
  assign detect_chk = armed & differ_chk;
  assign detect_thd = armed & differ_thd;
  assign inject_armed = armed & inject_i;
  assign inject_thd_armed = armed & inject_thd;
  assign disagree = (detect_chk ^ inject_armed) | (detect_thd ^ inject_thd_armed);

  assign differ = inject_thd ? differ_thd : differ_chk;

  // BIT TIMING
  // The bit timing is that of the transmitting copies as seen at TXD. It receives RXD late by
  // STAGGER, as the checker copy does, and hard-synchronizes on its own start of frame or
  // error flag one clock ahead, so that a bit boundary is the first clock of a bit on TXD.
  logic rx_dly;
  logic bit_start;
  logic bit_start_next;
  logic sample;
  logic sof;
  logic agreed_edge;
  logic own_frame;
  logic own_frame_next;
  logic data_set;
  logic bus_idle;
  logic tx_sof;
  logic tx_edge;
  logic flag_start;
  logic entry_clear;
  logic lost;
  logic to_data;
  logic to_nominal;
  logic arbitration;
  logic follow;
  logic join_frame;

  assign rx_dly = rx_dly_q[Stagger-1];
  assign tx_sof = pass_q & main_dly & ~main_dly_next;
  assign flag_start = (state_d == ST_FLAG) & (state_q != ST_FLAG);

  // Agreed edges take the copies' raw TX, so a self-test injection never moves the timing.
  // Only while TXD passes the copies, or a flag waits for their next boundary, do their
  // edges and the RXD of an own frame time the channel. From the flag on the copies may go on
  // sending, and their edges must neither stretch the flag and delimiter nor move the timing
  // of the wait for idle.
  assign follow = (state_q == ST_SPLIT) | (state_q == ST_ARMED) | (state_q == ST_BLOCKED);
  logic chk_edge;
  logic thd_edge;

  assign chk_edge = (chk_tx_i ^ chk_last_q) & (main_dly == chk_tx_i);
  assign thd_edge = (thd_tx_i ^ thd_last_q) & (main_dly == thd_tx_i);
  assign tx_edge = (main_dly ^ main_last) &
      ((state_q == ST_SPLIT) | (chk_edge & (thd_edge | ~voting))) & follow;

  flm_can_bittiming u_bittiming (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .timing_i        (timing_i),
    .data_timing_i   (data_timing_i),
    .rx_i            (rx_dly),
    .tx_dominant_i   (~txd_q),
    .tx_sof_i        (tx_sof),
    .tx_edge_i       (tx_edge),
    .follow_i        (follow),
    .join_i          (join_frame),
    .tx_flag_i       (flag_start),
    .lost_i          (lost),
    .to_data_i       (to_data),
    .to_nominal_i    (to_nominal),
    .nominal_i       (entry_clear),
    .bit_start_o     (bit_start),
    .bit_start_next_o(bit_start_next),
    .sample_o        (sample),
    .sof_o           (sof),
    .edge_o          (agreed_edge),
    .own_frame_o     (own_frame),
    .own_frame_next_o(own_frame_next),
    .data_set_o      (data_set),
    .bus_idle_o      (bus_idle)
  );

  // FRAME TRACKER
  // Through an own frame the tracker reads TXD, so a bit on which the copies disagree is
  // taken recessive. From a lost arbitration bit on it reads the bus.
  logic track_bit;
  logic hold;
  logic stop;
  logic tracker_error;
  logic in_frame;
  can_field_e field;

  // Copies that saw another node's start of frame in the third bit of intermission start
  // their own frame at its first identifier bit without sending a start of frame. Their
  // first agreed edge in the arbitration field makes the frame theirs from then on.
  assign join_frame = pass_q & ~own_frame & in_frame & arbitration;
  assign lost = arbitration & main_dly & ~rx_dly;
  assign track_bit = (own_frame & ~lost) ? txd_o : rx_dly;
  assign hold = disagree | (state_q == ST_BLOCKED);
  assign stop = flag_start | entry_clear;

  flm_can_tracker u_tracker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (sof),
    .stop_i       (stop),
    .sample_i     (sample),
    .bit_i        (track_bit),
    .hold_i       (hold),
    .data_set_i   (data_set),
    .to_data_o    (to_data),
    .to_nominal_o (to_nominal),
    .error_o      (tracker_error),
    .arbitration_o(arbitration),
    .in_frame_o   (in_frame),
    .field_o      (field)
  );

  // STATE
  // An entry from Split also ends the frame for the tracker and leaves the data set, so it
  // is not limited to the lockstep states.
  logic flag_edge;  // the flag starts at an agreed edge in this clock

  assign entry_clear = clear_i & lockstep & ~fatal_i & (state_q != ST_SILENT);
  assign flag_edge   = (state_q == ST_BLOCKED) & agreed_edge;

  always_comb begin
    state_d = state_q;
    bits_d = bits_q;
    wait_d = wait_q;
    recover_d = recover_q;
    window_d = (window_q != '0) ? window_q - 32'd1 : window_q;

    unique case (state_q)
      ST_SPLIT: begin
        recover_d = 1'b0;
        window_d  = '0;
        if (fatal_i) begin
          if (bit_start_next) begin
            state_d = ST_SILENT;
          end
        end else if (lockstep) begin
          state_d = bus_idle ? ST_ARMED : ST_HELD;
        end
      end

      ST_ARMED: begin
        if (disagree) begin
          state_d = bit_start_next ? ST_FLAG : ST_BLOCKED;
          bits_d = '0;
          recover_d = 1'b1;
          window_d = ftti_i;
        end else if (fatal_i) begin
          if (bit_start_next) begin
            state_d = ST_SILENT;
          end
        end else if (!lockstep) begin
          state_d = ST_SPLIT;
        end
      end

      ST_BLOCKED: begin
        if (bit_start_next || flag_edge) begin
          state_d = ST_FLAG;
        end
      end

      ST_FLAG: begin
        if (bit_start_next) begin
          bits_d = bits_q + BitCountW'(1);
          if (bits_q == BitCountW'(FlagBits - 1)) begin
            state_d = ST_DELIM;
            bits_d  = '0;
          end
        end
      end

      ST_DELIM: begin
        if (bit_start_next) begin
          bits_d = bits_q + BitCountW'(1);
          if (bits_q == BitCountW'(DelimBits - 1)) begin
            bits_d = '0;
            if (fatal_i || mode_i == MODE_FAIL_SILENT) begin
              state_d = ST_SILENT;
            end else if (!lockstep) begin
              state_d = ST_SPLIT;
            end else begin
              state_d = ST_HELD;
            end
          end
        end
      end

      ST_HELD: begin
        if (fatal_i) begin
          state_d = ST_SILENT;
        end else if (!lockstep) begin
          state_d = ST_SPLIT;
        end else if (bus_idle) begin
          state_d = recover_q ? ST_RESTART : ST_ARMED;
          wait_d  = '0;
        end
      end

      ST_RESTART: begin
        wait_d = wait_q + WaitW'(1);
        if (fatal_i) begin
          state_d = ST_SILENT;
        end else if (!lockstep) begin
          state_d = ST_SPLIT;
        end else if (wait_q == WaitW'(RestartWait)) begin
          state_d   = ST_ARMED;
          recover_d = 1'b0;
        end
      end

      ST_SILENT: begin
        state_d = ST_SILENT;
      end

      default: begin
        state_d = ST_SILENT;
      end
    endcase

    // Lockstep entry drops the flag sequence because both controller copies are reset with it.
    if (entry_clear) begin
      state_d = bus_idle ? ST_ARMED : ST_HELD;
      bits_d = '0;
      recover_d = 1'b0;
      window_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_HELD;
      bits_q <= '0;
      wait_q <= '0;
      recover_q <= 1'b0;
      window_q <= '0;
      pass_q <= 1'b0;
      gate_q <= 1'b0;
      chk_table_q <= '1;
      thd_table_q <= '0;
      txd_q <= 1'b1;
      disagree_q <= 1'b0;
      disagree_thd_q <= 1'b0;
      inject_armed_q <= 1'b0;
      inject_thd_armed_q <= 1'b0;
      compare_q <= 1'b0;
      compare_thd_q <= 1'b0;
      repeat_q <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      state_q <= state_d;
      bits_q <= bits_d;
      wait_q <= wait_d;
      recover_q <= recover_d;
      window_q <= window_d;
      pass_q <= state_d == ST_SPLIT || state_d == ST_ARMED;
      gate_q <= state_d == ST_ARMED;
      chk_table_q <= chk_table_d;
      thd_table_q <= thd_table_d;
      txd_q <= txd_o;
      disagree_q <= detect_chk;
      disagree_thd_q <= detect_thd;
      inject_armed_q <= inject_armed;
      inject_thd_armed_q <= inject_thd_armed;
      compare_q <= differ;
      compare_thd_q <= differ_thd;
      // The window holds FTTI+1-k in cycle D+k, so a value above one means k < FTTI.
      repeat_q <= disagree && window_q[31:1] != '0;
      restart_q <= state_q == ST_HELD && state_d == ST_RESTART;
    end
  end

  // TXD GATE
  // TXD is prepared a clock ahead for each value of the checker TX, and the third copy's part
  // for each of its values. That part is enabled by the mode of the clock itself, because the
  // mode can change at the edge after the tables were loaded. TXD is recessive where either
  // table says so, so the checker and third TX each pass a 2:1 mux and the OR to the pin. A
  // flag that waits in Blocked starts at an agreed edge of the next clock, which the delayed
  // main TX announces and the other copies complete.
  logic edge_next;
  logic thd_agrees;  // third TX equal to the delayed main TX, ahead of an agreed edge
  logic thd_recessive;

  assign edge_next  = (main_dly_next ^ main_dly) & (chk_tx_i == main_dly) & own_frame_next;
  assign thd_agrees = thd_tx_i == main_dly;

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      unique case (state_d)
        ST_SPLIT: begin
          chk_table_d[index] = main_dly_next;
          thd_table_d[index] = 1'b0;
        end
        ST_ARMED: begin
          chk_table_d[index] = main_dly_next | index[0];
          thd_table_d[index] = index[0];
        end
        ST_BLOCKED: begin
          chk_table_d[index] = ~edge_next | (index[0] != main_dly_next);
          thd_table_d[index] = ~thd_agrees | (index[0] != main_dly_next);
        end
        ST_FLAG: begin
          chk_table_d[index] = 1'b0;
          thd_table_d[index] = 1'b0;
        end
        default: begin
          chk_table_d[index] = 1'b1;
          thd_table_d[index] = 1'b0;
        end
      endcase
    end
  end

  assign thd_recessive = voting & thd_table_q[thd_tx_i];
  assign txd_o = chk_table_q[chk_tx_i] | thd_recessive;

  assign disagree_o = (disagree_q ^ inject_armed_q) | (disagree_thd_q ^ inject_thd_armed_q);
  assign repeat_o = repeat_q;
  assign mask_o = recover_q;
  assign bus_idle_o = bus_idle;
  assign armed_o = gate_q;
  assign st_disagree_o = inject_thd_armed_q ? disagree_thd_q : disagree_q;
  assign st_compare_o = compare_q;
  assign st_compare_thd_o = compare_thd_q;
  assign restart_o = restart_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  logic copies_disagree;  // the copies' own compare

  assign copies_disagree = (main_dly ^ chk_tx_i) | (voting & (main_dly ^ thd_tx_i));

  a_no_disagreeing_bit :
  assert property (state_q != ST_SPLIT && state_q != ST_FLAG && copies_disagree |-> txd_o);

  a_every_copy_dominant :
  assert property (!txd_o && state_q != ST_SPLIT && state_q != ST_FLAG && !flag_edge |->
      !main_dly && !chk_tx_i && (!voting || !thd_tx_i));

  a_third_ignored :
  assert property (!voting |-> !differ_thd && !detect_thd && !inject_thd_armed);

  a_dominant_states :
  assert property (!txd_o |-> state_q == ST_SPLIT || state_q == ST_ARMED || state_q == ST_FLAG ||
      flag_edge);

  a_flag_on_boundary :
  assert property (state_q != ST_FLAG ##1 state_q == ST_FLAG |-> bit_start || $past(flag_edge));

  a_blocked_flag_at_edge :
  assert property (state_q == ST_BLOCKED |-> txd_o == !flag_edge);

  a_txd_gate :
  assert property (txd_o == ((state_q == ST_FLAG || flag_edge) ? 1'b0 :
      (state_q == ST_SPLIT) ? main_dly :
      (state_q == ST_ARMED) ? main_dly | chk_tx_i | (voting & thd_tx_i) : 1'b1));

  a_disagree_pulse :
  assert property (disagree_o |=> !disagree_o);

  a_repeat_with_disagree :
  assert property (repeat_o |-> disagree_o);

  a_restart_pulse :
  assert property (restart_o |=> !restart_o);

  a_mask_not_armed :
  assert property (mask_o |-> !armed_o);

  a_silent_until_reset :
  assert property (state_q == ST_SILENT |=> state_q == ST_SILENT);

  a_recessive_when_silent :
  assert property (state_q == ST_SILENT |-> txd_o);

  a_stagger :
  assert property (pass_q && $past(pass_q) && !gate_q |-> txd_o == $past(main_tx_i, Stagger));

  a_sample_inside_bit :
  assert property (sample |-> !bit_start);

  a_report_without_injection :
  assert property ($past(rst_ni) |-> disagree_o == $past(armed & copies_disagree));

  a_state_without_injection :
  assert property (disagree == (armed & copies_disagree));

  a_compare_registered :
  assert property ($past(rst_ni) |-> compare_q == $past(differ));

  a_third_compare_registered :
  assert property ($past(rst_ni) |-> compare_thd_q == $past(differ_thd));

  a_injected_compare :
  assert property ($past(rst_ni) && $past(inject_thd_armed) |-> st_disagree_o == $past(differ_thd));

  a_one_injection :
  assert property (!(inject_i && inject_thd));

  a_disagree_register_armed :
  assert property (disagree_q || disagree_thd_q |-> $past(armed));

  a_data_set_in_frame :
  assert property (data_set |-> in_frame);

  a_flag_nominal :
  assert property (state_q == ST_FLAG || state_q == ST_DELIM |-> !data_set);

  a_no_error_from_disagreement :
  assert property (hold |-> !tracker_error);

  a_stop_ends_frame :
  assert property (stop |=> !in_frame && !data_set);

  a_own_frame_reads_txd :
  assert property (sample && own_frame && !lost |-> track_bit == txd_o);

  // COVER POINTS
  // Lockstep entry with a frame on the bus
  c_entry_held :
  cover property (state_q == ST_SPLIT && state_d == ST_HELD);

  // Parameter set switches
  c_to_data_at_brs :
  cover property (sample && to_data && field == CAN_FIELD_BRS);

  c_to_nominal_at_crc_delimiter :
  cover property (sample && to_nominal && !tracker_error && field == CAN_FIELD_CRC_DELIMITER);

  c_to_nominal_at_error :
  cover property (sample && to_nominal && tracker_error);

  c_to_nominal_at_flag :
  cover property (flag_start && data_set);

  // Flag at an agreed edge before the counted boundary
  c_flag_at_edge :
  cover property (flag_edge);

  c_flag_at_edge_in_data_phase :
  cover property (flag_edge && data_set);

  // Disagreement of each copy against the other two in voting
  c_voting_main_differs :
  cover property (armed && voting && main_dly != chk_tx_i && chk_tx_i == thd_tx_i);

  c_voting_checker_differs :
  cover property (armed && voting && chk_tx_i != main_dly && main_dly == thd_tx_i);

  c_voting_third_differs :
  cover property (armed && voting && thd_tx_i != main_dly && main_dly == chk_tx_i);

  c_voting_inject_third :
  cover property (inject_thd_armed);

  c_voting_flag_at_edge :
  cover property (flag_edge && voting);

  // Third copy dropped and taken up with a frame on the bus
  c_voting_exit_third_differs :
  cover property ($past(voting) && !voting && armed && thd_tx_i != main_dly);

  c_voting_entry_armed :
  cover property (!$past(voting) && voting && armed && !txd_o);

  // Disagreement in each field of a frame
  for (genvar f = int'(CAN_FIELD_SOF); f <= int'(CAN_FIELD_TAIL); f++) begin : g_field_cover
    c_disagree_in_field :
    cover property (disagree && field == can_field_e'(f));
  end

  // Disagreement on a bit that a lost arbitration hands to the bus
  c_disagree_after_loss :
  cover property (disagree && !own_frame && in_frame && field > CAN_FIELD_ARBITRATION);
`endif

endmodule
