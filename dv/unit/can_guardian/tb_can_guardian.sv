// Unit testbench of the CAN bus guardians with controller copies, other nodes and transceivers.
// Monitors count with blocking assignments, and bus lines start from declared values
// because they sit outside every reset. Unread counters of the copies stay unconnected.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off PINCONNECTEMPTY
// verilator lint_off UNUSEDSIGNAL
module tb_can_guardian;
  import flm_pkg::*;

  localparam flm_cfg_t Cfg = FLM_CFG_DEFAULT;
  localparam int NumCh = Cfg.can_channels;
  localparam int Stagger = Cfg.stagger;
  localparam longint Watchdog = 64'd6_000_000;
  localparam int MaxReports = 20;

  // CHANNEL SETUP
  // prescaler, jump width and the four delays in clocks: our transmit, our receive,
  // other node transmit, other node receive
  localparam int Brp[4] = '{4, 9, 39, 4};
  localparam int Sjw[4] = '{0, 1, 3, 1};
  localparam int TxDelay[4] = '{3, 5, 8, 2};
  localparam int RxDelay[4] = '{3, 4, 8, 2};
  localparam int OtherTxDelay[4] = '{2, 3, 2, 6};
  localparam int OtherRxDelay[4] = '{4, 6, 2, 7};

  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  flm_mode_e mode;
  logic gd_clear;
  logic fatal;
  logic [31:0] ftti;
  can_timing_t [NumCh-1:0] timing;
  can_timing_t [NumCh-1:0] data_timing;
  logic [NumCh-1:0] inject;
  logic [NumCh-1:0] main_tx;
  logic [NumCh-1:0] chk_tx;
  logic [NumCh-1:0] thd_tx;
  logic [NumCh-1:0] inject_thd;
  logic [NumCh-1:0] rxd_sync;
  logic [NumCh-1:0] txd;
  logic [NumCh-1:0] disagree;
  logic repeat_any;
  logic [NumCh-1:0] mask;
  logic [NumCh-1:0] bus_idle;
  logic [NumCh-1:0] armed;
  logic [NumCh-1:0] st_disagree;
  logic [NumCh-1:0] st_compare;
  logic [NumCh-1:0] restart;

  flm_can_guardians #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .mode_i           (mode),
    .fatal_i          (fatal),
    .gd_clear_i       (gd_clear),
    .can_timing_i     (timing),
    .can_data_timing_i(data_timing),
    .ftti_i           (ftti),
    .gd_inject_i      (inject),
    .gd_inject_thd_i  (inject_thd),
    .main_can_tx_i    (main_tx),
    .chk_can_tx_i     (chk_tx),
    .thd_can_tx_i     (thd_tx),
    .can_rxd_i        (rxd_sync),
    .can_txd_o        (txd),
    .gd_disagree_o    (disagree),
    .gd_repeat_o      (repeat_any),
    .gd_mask_o        (mask),
    .gd_bus_idle_o    (bus_idle),
    .gd_armed_o       (armed),
    .gd_st_disagree_o (st_disagree),
    .gd_st_compare_o  (st_compare),
    .gd_restart_o     (restart)
  );

  // TEST CONTROLS
  logic [NumCh-1:0] send_main;
  logic [NumCh-1:0] send_other;
  logic [NumCh-1:0] flip_main;
  logic [NumCh-1:0] flip_chk;
  logic [NumCh-1:0] flip_thd;
  int flip_bit[NumCh];
  logic [10:0] frame_id[NumCh];
  logic [3:0] frame_dlc[NumCh];
  logic [63:0] frame_data[NumCh];
  logic [NumCh-1:0] stuck_dominant;
  logic [NumCh-1:0] glitch_on;
  logic [NumCh-1:0] noise_on;
  logic [NumCh-1:0] chk_dominant;  // checker copy's TX forced dominant
  logic [NumCh-1:0] copy_rst_n;
  logic random_inject;
  logic [NumCh-1:0] inject_force;  // injection in the next cycle
  int ack_shift[NumCh];  // clocks the other node's ACK is moved
  logic [NumCh-1:0] main_sending;
  logic [NumCh-1:0] main_last_intermission;  // first clock of the main copy's last intermission bit
  logic [NumCh-1:0] ack_cases;  // flags of the ACK cases are measured against the main copy

  // RESULTS
  int passed = 0;
  int failed = 0;
  int reports = 0;
  int mismatches[NumCh];
  int delay_edges[NumCh];
  int delay_bad[NumCh];
  int invariant_bad[NumCh];
  int injections[NumCh];
  int inject_bad[NumCh];
  int injections_hidden[NumCh];  // copies differ and the channel is not armed
  int injections_on_disagreement[NumCh];  // copies differ and the channel is armed
  int injections_in_state[8];  // every channel, by reference state
  int restarts[NumCh];
  int repeats_seen;
  int flags_measured[NumCh];
  int flags_tx_timed[NumCh];  // flags checked against the transmitting copy's own bit starts
  int flag_bad[NumCh];
  int flag_length_bad[NumCh];  // flags not exactly six bit times long
  int natural_ack[NumCh] = '{default: -1};  // ACK on the main copy's RX, clocks into its ACK slot
  int ack_flags[NumCh];
  int ack_flag_bad[NumCh];
  longint ack_offset_min[NumCh] = '{default: 1 << 30};
  longint ack_offset_max[NumCh] = '{default: -(1 << 30)};
  int reset_tx_bad[NumCh];  // a copy's TX dominant while it is held in reset
  int vote_gate_bad[NumCh];  // TXD dominant in voting while a copy is recessive, outside a flag
  int vote_dominant[NumCh];  // cycles of TXD dominant in voting outside a flag
  longint flag_delay[NumCh];  // last flag, clocks from the disagreement to its start
  longint fatal_cycle;
  longint silent_boundary[NumCh] = '{default: -1};
  longint last_dominant[NumCh] = '{default: -1};
  int sent_main[NumCh];
  int received_main[NumCh];
  int errors_main[NumCh];
  int sent_other[NumCh];
  int received_other[NumCh];
  logic [10:0] other_last_id[NumCh];
  logic [63:0] other_last_data[NumCh];
  int ref_state[NumCh];
  logic [NumCh-1:0] ref_bit_start;
  logic [NumCh-1:0] ref_repeat;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s (cycle %0d)", what, cycle);
    end
  endtask

  function automatic int kbit(int c);
    return 80_000 / ((Brp[c] + 1) * 16);
  endfunction

  for (genvar c = 0; c < NumCh; c++) begin : g_ch
    // TRANSCEIVERS AND BUS
    logic [15:0] txd_line = '1;
    logic [15:0] other_line = '1;
    logic [15:0] rx_line = '1;
    logic [15:0] other_rx_line = '1;
    logic [1:0] sync_line = '1;
    logic bus;
    logic other_tx;
    logic chk_node_tx;
    logic noise = 1'b0;
    int glitch = 0;

    assign bus = txd_line[TxDelay[c]-1] & other_line[OtherTxDelay[c]-1] & ~stuck_dominant[c] &
        (glitch == 0);

    // short dominant disturbances at random phases move the guardian's bit timing
    always @(posedge clk) begin
      if (glitch > 0) glitch <= glitch - 1;
      else if (glitch_on[c] && $urandom_range(299) == 0) glitch <= 2;
    end

    always @(posedge clk) begin
      txd_line <= {txd_line[14:0], txd[c]};
      other_line <= {other_line[14:0], other_tx};
      rx_line <= {rx_line[14:0], bus};
      other_rx_line <= {other_rx_line[14:0], bus};
      sync_line <= {sync_line[0], rx_line[RxDelay[c]-1]};
      if ($urandom_range(199) == 0) noise <= ~noise;
    end

    assign rxd_sync[c] = sync_line[1];

    // COPY INPUTS, THE CHECKER STAGGER CYCLES LATE
    logic main_rst_n;
    logic [Stagger-1:0] rst_line;
    logic [Stagger-1:0] rx_line_chk;
    logic [Stagger-1:0] restart_line;
    logic [Stagger-1:0] send_line;
    logic [Stagger-1:0] flip_line;
    logic [Stagger-1:0] flip_thd_line;
    logic thd_node_tx;
    logic [10:0] id_line[Stagger];
    logic [3:0] dlc_line[Stagger];
    logic [63:0] data_line[Stagger];

    assign main_rst_n = rst_n & copy_rst_n[c];

    always @(posedge clk or negedge main_rst_n) begin
      if (!main_rst_n) begin
        rst_line <= '0;
      end else begin
        rst_line <= {rst_line[Stagger-2:0], 1'b1};
      end
    end

    always @(posedge clk) begin
      rx_line_chk <= {rx_line_chk[Stagger-2:0], rxd_sync[c]};
      restart_line <= {restart_line[Stagger-2:0], restart[c]};
      send_line <= {send_line[Stagger-2:0], send_main[c]};
      flip_line <= {flip_line[Stagger-2:0], flip_chk[c]};
      flip_thd_line <= {flip_thd_line[Stagger-2:0], flip_thd[c]};
      id_line[0] <= frame_id[c];
      dlc_line[0] <= frame_dlc[c];
      data_line[0] <= frame_data[c];
      for (int i = 1; i < Stagger; i++) begin
        id_line[i]   <= id_line[i-1];
        dlc_line[i]  <= dlc_line[i-1];
        data_line[i] <= data_line[i-1];
      end
    end

    tb_can_node u_main (
      .clk_i      (clk),
      .rst_ni     (main_rst_n),
      .restart_i  (restart[c]),
      .timing_i   (timing[c]),
      .rx_i       (rxd_sync[c]),
      .send_i     (send_main[c]),
      .id_i       (frame_id[c]),
      .dlc_i      (frame_dlc[c]),
      .data_i     (frame_data[c]),
      .flip_i     (flip_main[c]),
      .flip_bit_i (flip_bit[c]),
      .ack_shift_i(0),
      .tx_o       (main_tx[c]),
      .idle_o     (),
      .sent_o     (sent_main[c]),
      .received_o (received_main[c]),
      .errors_o   (errors_main[c]),
      .last_id_o  (),
      .last_data_o()
    );

    tb_can_node u_chk (
      .clk_i      (clk),
      .rst_ni     (rst_line[Stagger-1]),
      .restart_i  (restart_line[Stagger-1]),
      .timing_i   (timing[c]),
      .rx_i       (rx_line_chk[Stagger-1]),
      .send_i     (send_line[Stagger-1]),
      .id_i       (id_line[Stagger-1]),
      .dlc_i      (dlc_line[Stagger-1]),
      .data_i     (data_line[Stagger-1]),
      .flip_i     (flip_line[Stagger-1]),
      .flip_bit_i (flip_bit[c]),
      .ack_shift_i(0),
      .tx_o       (chk_node_tx),
      .idle_o     (),
      .sent_o     (),
      .received_o (),
      .errors_o   (),
      .last_id_o  (),
      .last_data_o()
    );

    // the third half's copy takes exactly the checker's inputs
    tb_can_node u_thd (
      .clk_i      (clk),
      .rst_ni     (rst_line[Stagger-1]),
      .restart_i  (restart_line[Stagger-1]),
      .timing_i   (timing[c]),
      .rx_i       (rx_line_chk[Stagger-1]),
      .send_i     (send_line[Stagger-1]),
      .id_i       (id_line[Stagger-1]),
      .dlc_i      (dlc_line[Stagger-1]),
      .data_i     (data_line[Stagger-1]),
      .flip_i     (flip_thd_line[Stagger-1]),
      .flip_bit_i (flip_bit[c]),
      .ack_shift_i(0),
      .tx_o       (thd_node_tx),
      .idle_o     (),
      .sent_o     (),
      .received_o (),
      .errors_o   (),
      .last_id_o  (),
      .last_data_o()
    );

    assign thd_tx[c] = thd_node_tx;

    // split mode lets the checker copy run its own program
    assign chk_tx[c] = (chk_node_tx ^ (noise_on[c] & noise)) & ~chk_dominant[c];

    tb_can_node u_other (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .restart_i  (1'b0),
      .timing_i   (timing[c]),
      .rx_i       (other_rx_line[OtherRxDelay[c]-1]),
      .send_i     (send_other[c]),
      .id_i       (11'h5A3 - 11'(c)),
      .dlc_i      (4'd3),
      .data_i     (64'hC0FF_EE00_0000_0000 + 64'(c)),
      .flip_i     (1'b0),
      .flip_bit_i (0),
      .ack_shift_i(ack_shift[c]),
      .tx_o       (other_tx),
      .idle_o     (),
      .sent_o     (sent_other[c]),
      .received_o (received_other[c]),
      .errors_o   (),
      .last_id_o  (other_last_id[c]),
      .last_data_o(other_last_data[c])
    );

    // REFERENCE
    logic ref_txd;
    logic ref_disagree;
    logic ref_mask;
    logic ref_bus_idle;
    logic ref_armed;
    logic ref_st_disagree;
    logic ref_st_compare;
    logic ref_restart;

    tb_can_guardian_ref #(
      .Stagger(Stagger)
    ) u_ref (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .mode_i            (mode),
      .clear_i           (gd_clear),
      .fatal_i           (fatal),
      .timing_i          (timing[c]),
      .data_timing_i     (data_timing[c]),
      .ftti_i            (ftti),
      .inject_i          (inject[c]),
      .main_tx_i         (main_tx[c]),
      .chk_tx_i          (chk_tx[c]),
      .thd_tx_i          (thd_tx[c]),
      .rxd_i             (rxd_sync[c]),
      .txd_o             (ref_txd),
      .disagree_o        (ref_disagree),
      .repeat_o          (ref_repeat[c]),
      .mask_o            (ref_mask),
      .bus_idle_o        (ref_bus_idle),
      .armed_o           (ref_armed),
      .st_disagree_o     (ref_st_disagree),
      .st_compare_o      (ref_st_compare),
      .restart_o         (ref_restart),
      .bit_start_o       (ref_bit_start[c]),
      .state_o           (ref_state[c]),
      .data_set_o        (),
      .own_frame_o       (),
      .to_data_o         (),
      .to_nominal_crc_o  (),
      .to_nominal_error_o(),
      .to_nominal_flag_o (),
      .to_nominal_entry_o(),
      .losses_o          (),
      .frame_starts_o    (),
      .starts_after_ten_o(),
      .joins_o           ()
    );

    // SYNCHRONIZATION EVENTS
    int hard_syncs = 0;
    int jumps_restart = 0;
    int jumps_lengthen = 0;
    int jumps_shorten = 0;

    always @(negedge clk) begin
      if (rst_n) begin
        if (u_dut.g_channel[c].u_guardian.u_bittiming.hard_sync) hard_syncs++;
        else if (u_dut.g_channel[c].u_guardian.u_bittiming.restart) jumps_restart++;
        if (u_dut.g_channel[c].u_guardian.u_bittiming.lengthen) jumps_lengthen++;
        if (u_dut.g_channel[c].u_guardian.u_bittiming.shorten) jumps_shorten++;
      end
    end

    // CYCLE CHECKS
    logic [2:0] main_history = '1;
    logic inject_prev = 1'b0;
    logic main_delayed;
    logic armed_prev = 1'b0;
    logic lockstep_armed_prev = 1'b0;
    logic copies_differ_prev = 1'b0;
    int state_prev = 0;

    assign main_delayed = main_history[1];

    always @(negedge clk) begin
      if (rst_n) begin
        // the self-test compares are left out in voting, which injects into no channel here
        if (txd[c] !== ref_txd || disagree[c] !== ref_disagree || mask[c] !== ref_mask ||
            bus_idle[c] !== ref_bus_idle || armed[c] !== ref_armed ||
            (mode != MODE_VOTING && (st_disagree[c] !== ref_st_disagree || st_compare[c] !== ref_st_compare)) ||
            restart[c] !== ref_restart) begin
          mismatches[c]++;
          if (reports < MaxReports) begin
            reports++;
            $display(
                "MISMATCH ch%0d cycle %0d state %0d: txd %b/%b dis %b/%b mask %b/%b idle %b/%b", c,
                cycle, ref_state[c], txd[c], ref_txd, disagree[c], ref_disagree, mask[c], ref_mask,
                bus_idle[c], ref_bus_idle);
            $display("  armed %b/%b st disagree %b/%b compare %b/%b restart %b/%b", armed[c],
                     ref_armed, st_disagree[c], ref_st_disagree, st_compare[c], ref_st_compare,
                     restart[c], ref_restart);
          end
        end

        // exactly two clocks of transmit delay on every driven bit
        if (ref_state[c] == 0 || (ref_state[c] == 1 && main_delayed == chk_tx[c] &&
                                  (mode != MODE_VOTING || main_delayed == thd_tx[c]))) begin
          if (txd[c] !== main_delayed) delay_bad[c]++;
          else if (!txd[c] && main_history[2]) delay_edges[c]++;
        end

        // no disagreeing bit on TXD outside an error flag
        if (ref_state[c] != 0 && ref_state[c] != 3 && main_delayed != chk_tx[c] && !txd[c]) begin
          invariant_bad[c]++;
        end

        // in voting TXD is dominant only while all three copies are, outside a flag
        if (mode == MODE_VOTING && ref_state[c] != 3 && !txd[c]) begin
          vote_dominant[c]++;
          if (main_delayed || chk_tx[c] || thd_tx[c]) vote_gate_bad[c]++;
        end

        // Self-test check one cycle after the injection. An Armed channel shows it in the
        // disagreement register, any other in the compare register, and either holds the
        // inverse of the copies' own compare of the injection cycle.
        if (inject_prev) begin
          injections[c]++;
          injections_in_state[state_prev]++;
          if ((lockstep_armed_prev ? st_disagree[c] : st_compare[c]) !== !copies_differ_prev) begin
            inject_bad[c]++;
          end
          if (copies_differ_prev && !lockstep_armed_prev) injections_hidden[c]++;
          if (copies_differ_prev && lockstep_armed_prev) injections_on_disagreement[c]++;
        end

        if (restart[c]) restarts[c]++;
      end
      main_history <= {main_history[1:0], main_tx[c]};
      inject_prev <= inject[c] & rst_n;
      lockstep_armed_prev <= armed[c] && mode != MODE_SPLIT;
      copies_differ_prev <= main_delayed ^ chk_tx[c];
      state_prev <= ref_state[c];
    end

    // FAIL-SILENT MEASUREMENT
    always @(negedge clk) begin
      if (rst_n && fatal) begin
        if (silent_boundary[c] < 0 && ref_bit_start[c]) silent_boundary[c] = cycle;
        if (!txd[c]) last_dominant[c] = cycle;
      end
    end

    // TRANSMITTER TIMING
    // Bit starts of the main copy, moved by STAGGER to the TXD pin, and whether the
    // disagreement came while it transmitted
    logic [Stagger-1:0] main_start_line = '0;
    logic tx_timed = 1'b0;
    longint tx_boundary = -1;

    always @(negedge clk) begin
      main_start_line <= {main_start_line[Stagger-2:0], u_main.clock_in_bit == 0};
      if (disagree[c]) begin
        tx_timed = u_main.transmitter;
        tx_boundary = main_start_line[Stagger-1] ? cycle : -1;
      end else if (tx_boundary < 0 && main_start_line[Stagger-1]) begin
        tx_boundary = cycle;
      end
    end

    assign main_sending[c] = u_main.transmitter;
    assign main_last_intermission[c] = int'(u_main.state) == 5 && u_main.recessive_run == 2 &&
        u_main.clock_in_bit == 0;

    // ACK ON THE MAIN COPY'S RX
    // clocks from the first clock of the main copy's ACK slot to the receivers' ACK
    longint ack_slot_start = -1;
    logic rx_was = 1'b1;

    always @(negedge clk) begin
      // the node counts a bit from its sample point, so its ACK slot starts at the next bit start
      if (rst_n && u_main.transmitter && u_main.bit_index == u_main.ack_slot) begin
        if (ack_slot_start < 0 && u_main.clock_in_bit == 0) ack_slot_start = cycle;
        if (ack_slot_start >= 0 && rx_was && !rxd_sync[c] && ack_shift[c] == 0 && natural_ack[c] < 0)
          natural_ack[c] = int'(cycle - ack_slot_start);
      end else begin
        ack_slot_start = -1;
      end
      rx_was = rxd_sync[c];
    end

    // COPIES IN RESET
    always @(negedge clk) begin
      if (!main_rst_n && main_tx[c] !== 1'b1) reset_tx_bad[c]++;
      if (!rst_line[Stagger-1] && chk_node_tx !== 1'b1) reset_tx_bad[c]++;
      if (!rst_line[Stagger-1] && thd_node_tx !== 1'b1) reset_tx_bad[c]++;
    end

    // FLAG MEASUREMENT
    bit active = 0;
    bit ack_pending = 0;
    longint disagree_at;
    longint first_boundary;
    longint seventh_boundary;
    longint first_dominant;
    longint delimiter_end;
    longint restart_at;
    longint last_bus_dominant;
    real held_bits;
    int boundaries;
    int dominant_clocks;
    bit shape_ok;

    always @(negedge clk) begin
      if (!rst_n) begin
        active = 0;
      end else begin
        if (disagree[c]) begin
          active = 1;
          ack_pending = ack_cases[c];
          disagree_at = cycle - 1;
          first_boundary = -1;
          seventh_boundary = -1;
          first_dominant = -1;
          delimiter_end = -1;
          restart_at = -1;
          boundaries = 0;
          dominant_clocks = 0;
          shape_ok = 1;
        end
        if (active) begin
          if (ref_bit_start[c]) begin
            boundaries++;
            if (boundaries == 1) first_boundary = cycle;
            if (boundaries == 7) seventh_boundary = cycle;
            if (boundaries == 15) delimiter_end = cycle;
          end
          if (!txd[c]) begin
            dominant_clocks++;
            if (first_dominant < 0) first_dominant = cycle;
          end
          // ACK cases: the flag at the main copy's next bit start, once both are known
          if (ack_pending && first_dominant >= 0 && tx_boundary >= 0) begin
            longint offset;
            ack_pending = 0;
            offset = first_dominant - tx_boundary;
            ack_flags[c]++;
            if (offset != 0) ack_flag_bad[c]++;
            if (offset < ack_offset_min[c]) ack_offset_min[c] = offset;
            if (offset > ack_offset_max[c]) ack_offset_max[c] = offset;
            $display("ch%0d %0d kbit/s ACK case: disagreement %0d, main copy's next bit start %0d, flag from %0d (offset %0d)",
                     c, kbit(c), disagree_at, tx_boundary, first_dominant, offset);
          end
          if (boundaries <= 14 && txd[c] != !(boundaries >= 1 && boundaries <= 6)) shape_ok = 0;
          if (!rxd_sync[c]) last_bus_dominant = cycle;
          if (restart[c]) restart_at = cycle;
          if (boundaries == 15 && (ref_state[c] == 7 || ref_state[c] == 0)) begin
            active = 0;
            flags_measured[c]++;
            flag_delay[c] = first_dominant - disagree_at;
            if (dominant_clocks != 6 * (Brp[c] + 1) * 16) flag_length_bad[c]++;
            if (!(shape_ok && first_dominant == first_boundary)) flag_bad[c]++;
            if (tx_timed) begin
              flags_tx_timed[c]++;
              if (first_dominant != tx_boundary) flag_bad[c]++;
            end
            $display(
                "ch%0d %0d kbit/s: disagreement %0d, bit boundary %0d (transmitter %0d), flag from %0d (%0d clocks later), %0d dominant clocks over 6 bits, delimiter to %0d, then silent",
                c, kbit(c), disagree_at, first_boundary, tx_boundary, first_dominant,
                first_dominant - first_boundary, dominant_clocks, delimiter_end);
          end else if (armed[c] && !armed_prev && boundaries >= 15) begin
            active = 0;
            flags_measured[c]++;
            flag_delay[c] = first_dominant - disagree_at;
            if (dominant_clocks != 6 * (Brp[c] + 1) * 16) flag_length_bad[c]++;
            // bus idle comes at the eleventh recessive sample point, 75 % into that bit
            held_bits = real'(restart_at - last_bus_dominant) / real'((Brp[c] + 1) * 16);
            if (!(shape_ok && first_dominant == first_boundary && restart_at > delimiter_end &&
                  held_bits > 10.0 && held_bits < 11.0))
              flag_bad[c]++;
            if (tx_timed) begin
              flags_tx_timed[c]++;
              if (first_dominant != tx_boundary) flag_bad[c]++;
            end
            $display(
                "ch%0d %0d kbit/s: disagreement %0d, bit boundary %0d (transmitter %0d), flag from %0d (%0d clocks later), %0d dominant clocks over 6 bits (%0d per bit), delimiter to %0d, restart %0d (%.2f bit times after the last dominant RXD), re-armed %0d",
                c, kbit(c), disagree_at, first_boundary, tx_boundary, first_dominant,
                first_dominant - first_boundary, dominant_clocks,
                (seventh_boundary - first_boundary) / 6, delimiter_end, restart_at, held_bits,
                cycle);
          end else if (gd_clear) begin
            active = 0;
          end
        end
      end
      armed_prev <= armed[c];
    end
  end

  int disagreements[NumCh] = '{default: 0};

  always @(negedge clk) begin
    for (int c = 0; c < NumCh; c++) if (rst_n && disagree[c]) disagreements[c]++;
    if (rst_n && repeat_any) repeats_seen++;
    if (rst_n && repeat_any !== |ref_repeat) begin
      mismatches[0]++;
      $display("MISMATCH repeat %b/%b at cycle %0d", repeat_any, |ref_repeat, cycle);
    end
  end

  // SELF-TEST INJECTION
  // Short states get injections more often, so that every state sees some.
  always @(posedge clk) begin
    for (int c = 0; c < NumCh; c++) begin
      int odds;
      odds = (ref_state[c] == 2 || ref_state[c] == 6) ? 1 : 299;
      inject[c] <= inject_force[c] || (random_inject && ($urandom_range(odds) == 0));
    end
  end

  // FAULT COLLECTION STAND-IN
  // A disagreement in fail-silent mode becomes fatal three cycles later.
  logic [2:0] fatal_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_line <= '0;
      fatal <= 1'b0;
    end else begin
      fatal_line <= {fatal_line[1:0], (mode == MODE_FAIL_SILENT) && (|disagree)};
      if (fatal_line[2]) begin
        fatal <= 1'b1;
        fatal_cycle = cycle;
      end
    end
  end

  // SEQUENCE HELPERS
  task automatic tick(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic send(input int c, input logic [10:0] id, input int flip_in_main,
                      input int flip_in_chk);
    @(posedge clk);
    frame_id[c]   <= id;
    frame_dlc[c]  <= 4'(1 + (int'(id) % 8));
    frame_data[c] <= {id, 53'h1D_2C3B_4A59_6877} ^ {16'(c), 48'h0};
    send_main[c]  <= 1'b1;
    flip_main[c]  <= flip_in_main != -2;
    flip_chk[c]   <= flip_in_chk != -2;
    flip_bit[c]   <= (flip_in_main != -2) ? flip_in_main : flip_in_chk;
    @(posedge clk);
    send_main[c] <= 1'b0;
    flip_main[c] <= 1'b0;
    flip_chk[c]  <= 1'b0;
  endtask

  // a frame from every copy, with one bit inverted in copy 0 (main), 1 (checker) or 2 (third)
  task automatic send_upset(input int c, input logic [10:0] id, input int copy, input int bit_index);
    @(posedge clk);
    frame_id[c]   <= id;
    frame_dlc[c]  <= 4'(1 + (int'(id) % 8));
    frame_data[c] <= {id, 53'h1D_2C3B_4A59_6877} ^ {16'(c), 48'h0};
    send_main[c]  <= 1'b1;
    flip_main[c]  <= copy == 0;
    flip_chk[c]   <= copy == 1;
    flip_thd[c]   <= copy == 2;
    flip_bit[c]   <= bit_index;
    @(posedge clk);
    send_main[c] <= 1'b0;
    flip_main[c] <= 1'b0;
    flip_chk[c]  <= 1'b0;
    flip_thd[c]  <= 1'b0;
  endtask

  task automatic send_from_other(input int c);
    @(posedge clk);
    send_other[c] <= 1'b1;
    @(posedge clk);
    send_other[c] <= 1'b0;
  endtask

  task automatic wait_armed(input logic [NumCh-1:0] which, input string what);
    longint start;
    start = cycle;
    while ((armed & which) != which && cycle - start < 400_000) @(posedge clk);
    check((armed & which) == which, what);
  endtask

  // wait for a disagreement on every listed channel, then for its re-arm
  task automatic wait_recovered(input logic [NumCh-1:0] which, input string what);
    longint start;
    int base[NumCh];
    logic [NumCh-1:0] seen;
    start = cycle;
    base  = disagreements;
    seen  = '0;
    while ((seen & which) != which && cycle - start < 400_000) begin
      @(posedge clk);
      for (int c = 0; c < NumCh; c++) seen[c] = disagreements[c] > base[c];
    end
    check((seen & which) == which, {what, ": disagreement seen"});
    tick(2);
    wait_armed(which, what);
  endtask

  task automatic wait_frames(input int c, input int main_sent, input int other_received);
    longint start;
    start = cycle;
    while ((sent_main[c] < main_sent || received_other[c] < other_received) &&
           cycle - start < 400_000) begin
      @(posedge clk);
    end
  endtask

  // one clean frame from the main copy and one from the other node, per channel
  task automatic clean_traffic(input logic [NumCh-1:0] which, input string what);
    int sent_before[NumCh];
    int received_before[NumCh];
    int main_received_before[NumCh];
    int errors_before[NumCh];
    int other_sent_before[NumCh];
    for (int c = 0; c < NumCh; c++) begin
      sent_before[c] = sent_main[c];
      received_before[c] = received_other[c];
      main_received_before[c] = received_main[c];
      errors_before[c] = errors_main[c];
    end
    for (int c = 0; c < NumCh; c++) begin
      if (which[c]) send(c, 11'(12'h100 + 12'(17 * c) + 12'(passed)), -2, -2);
    end
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      wait_frames(c, sent_before[c] + 1, received_before[c] + 1);
      check(
          other_last_id[c] == frame_id[c] && other_last_data[c] == (frame_data[c] &
            ~(64'hFFFF_FFFF_FFFF_FFFF >> (8 * int'(frame_dlc[c])))),
          $sformatf("%s: identifier and data received on ch%0d", what, c));
      other_sent_before[c] = sent_other[c];
    end
    for (int c = 0; c < NumCh; c++) begin
      if (which[c]) send_from_other(c);
    end
    tick(10);
    for (int c = 0; c < NumCh; c++) begin
      longint start;
      start = cycle;
      if (!which[c]) continue;
      while ((received_main[c] < main_received_before[c] + 1 ||
              sent_other[c] < other_sent_before[c] + 1) && cycle - start < 400_000) begin
        @(posedge clk);
      end
      check(
          sent_main[c] == sent_before[c] + 1 && received_other[c] == received_before[c] + 1 &&
                sent_other[c] == other_sent_before[c] + 1 &&
                received_main[c] == main_received_before[c] + 1 &&
                errors_main[c] == errors_before[c],
          $sformatf(
          "%s: clean frames on ch%0d (sent %0d/%0d, received %0d/%0d and %0d/%0d, errors %0d/%0d)",
          what,
          c,
          sent_main[c],
          sent_before[c],
          received_other[c],
          received_before[c],
          received_main[c],
          main_received_before[c],
          errors_main[c],
          errors_before[c]
          ));
    end
  endtask

  task automatic wait_bits(input int c, input int n);
    tick(n * (Brp[c] + 1) * 16);
  endtask

  // ACK RESYNCHRONIZATION
  // The other node's ACK reaches the main copy's RX one quantum past the jump width late,
  // or early by the jump width and one clock, or by as much as the delimiter's phase
  // segment 2 allows, so the copies move their bits by the jump width. A copy then
  // inverts the ACK delimiter, each EOF bit or an intermission bit. Last, the checker
  // copy is dominant for a quarter bit in the middle of the last intermission bit, and
  // the copies' next SOF follows as an agreed edge.
  task automatic ack_sequence(input int c);
    int tq;
    int jump;
    int bit_length;
    int offset;
    int flags_seen;
    tq = Brp[c] + 1;
    jump = Sjw[c] + 1;
    bit_length = 16 * tq;
    check(natural_ack[c] > 0, $sformatf("ACK measured on ch%0d (%0d clocks)", c, natural_ack[c]));
    for (int late = 1; late >= 0; late--) begin
      offset = (late != 0) ? (jump + 1) * tq : -((jump < 4) ? jump * tq + 1 : 4 * tq - 1);
      ack_shift[c] = offset - natural_ack[c];
      for (int k = 1; k <= 11; k++) begin
        send(c, 11'(12'h300 + 12'(16 * c) + 12'(k)), (k % 2 == 1) ? 1000 + k : -2, (k % 2 == 1) ? -2 : 1000 + k);
        wait_recovered(NumCh'(1) << c, $sformatf("ch%0d ACK at %0d, bit %0d after the ACK slot", c, offset, k));
      end
      send(c, 11'h3F0 - 11'(c), -2, -2);
      while (!main_sending[c]) @(posedge clk);
      send(c, 11'h3E0 - 11'(c), -2, -2);
      while (!main_last_intermission[c]) @(posedge clk);
      flags_seen = disagreements[c];
      tick(bit_length / 2 + Stagger);
      chk_dominant[c] <= 1'b1;
      tick(bit_length / 4);
      chk_dominant[c] <= 1'b0;
      while (disagreements[c] == flags_seen && cycle < Watchdog) @(posedge clk);
      tick(2);
      wait_armed(NumCh'(1) << c, $sformatf("ch%0d ACK at %0d, pulse before the next SOF", c, offset));
    end
    ack_shift[c] = 0;
  endtask

  // TEST SEQUENCE
  initial begin
    int seed;
    int received_before;
    int flags_before_silent;
    logic [NumCh-1:0] all;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    all = '1;
    rst_n = 1'b0;
    mode = MODE_ROLLBACK;
    gd_clear = 1'b0;
    ftti = 32'd6000;
    for (int c = 0; c < NumCh; c++) begin
      timing[c] = '{brp: 8'(Brp[c]), prop: 4'd6, phase1: 4'd3, phase2: 4'd3, sjw: 2'(Sjw[c])};
      data_timing[c] = CAN_TIMING_RESET;
      flip_bit[c] = 0;
      frame_id[c] = '0;
      frame_dlc[c] = '0;
      frame_data[c] = '0;
    end
    send_main = '0;
    send_other = '0;
    flip_main = '0;
    flip_chk = '0;
    stuck_dominant = '0;
    glitch_on = '0;
    noise_on = '0;
    chk_dominant = '0;
    copy_rst_n = '1;
    random_inject = 1'b1;
    inject_force = '0;
    ack_cases = '0;
    for (int c = 0; c < NumCh; c++) ack_shift[c] = 0;
    flip_thd = '0;
    inject_thd = '0;
    tick(5);
    rst_n <= 1'b1;

    // first cycle after reset: recessive and not armed
    @(negedge clk);
    check(txd == '1 && armed == '0 && bus_idle == '0, "recessive and held after reset");

    // RE-ARM AFTER RESET AND CLEAN TRAFFIC
    wait_armed(all, "armed at bus idle after reset");
    clean_traffic(all, "rollback mode");

    // FLIPPED BITS AT THE THREE RATES
    send(0, 11'h123, -2, 7);
    send(1, 11'h2F0, 20, -2);
    send(2, 11'h011, -2, 33);
    wait_recovered(4'b0111, "re-armed after the flag at 1000, 500 and 125 kbit/s");
    check(restarts[0] == 1 && restarts[1] == 1 && restarts[2] == 1, "one restart pulse per flag");
    check(flags_measured[0] == 1 && flags_measured[1] == 1 && flags_measured[2] == 1,
          "one flag measured per rate");
    check(flags_tx_timed[0] == 1 && flags_tx_timed[1] == 1 && flags_tx_timed[2] == 1,
          "flag at the transmitting copy's next bit start at each rate");
    tick(10);
    clean_traffic(4'b0111, "next frame after re-arm");

    // DISAGREEMENT ON THE LAST BIT OF END OF FRAME
    received_before = received_other[3];
    send(3, 11'h3C5, -2, -1);
    wait_recovered(4'b1000, "re-armed after a disagreement on the last end-of-frame bit");
    check(received_other[3] == received_before + 1, "frame with a disagreeing last bit is valid");
    check(flags_measured[3] == 1 && restarts[3] == 1, "flag after the end of frame");
    check(flags_tx_timed[3] == 1, "flag at the transmitting copy's first intermission bit");
    clean_traffic(4'b1000, "frame after the end-of-frame flag");

    // SECOND DISAGREEMENT WITHIN THE FTTI
    send(0, 11'h222, 3, -2);
    wait_recovered(4'b0001, "re-armed after the first of two disagreements");
    check(repeats_seen == 0, "no repeat outside the window");
    send(0, 11'h224, -2, 5);
    wait_recovered(4'b0001, "re-armed after the repeat");
    check(repeats_seen == 1, "second disagreement within the FTTI is reported as a repeat");
    tick(7000);
    send(0, 11'h226, -2, 9);
    wait_recovered(4'b0001, "re-armed after a disagreement past the window");
    check(repeats_seen == 1, "disagreement after the FTTI window is not a repeat");
    clean_traffic(all, "traffic after the repeat test");

    // CHECKER COPY ALONE DOMINANT ON AN IDLE BUS
    // One clock on channels 0 and 2 and one bit time, as a start of frame, on channels 1 and 3.
    // Nothing synchronizes the timing to the checker copy, so the flag starts within one bit.
    tick(7000);
    begin
      longint start;
      int flags_before[NumCh];
      int restarts_before[NumCh];
      int disagreements_before[NumCh];
      flags_before = flags_measured;
      restarts_before = restarts;
      start = cycle;
      while ((bus_idle != all || armed != all) && cycle - start < 20_000) @(posedge clk);
      check(bus_idle == all && armed == all, "bus idle and armed before the checker-only bits");
      disagreements_before = disagreements;
      // every channel is injected in the cycle of its disagreement
      @(negedge clk);
      inject_force = all;
      @(posedge clk);
      chk_dominant <= all;
      @(negedge clk);
      inject_force = '0;
      @(posedge clk);
      chk_dominant <= 4'b1010;
      wait_bits(3, 1);
      @(posedge clk);
      chk_dominant[3] <= 1'b0;
      wait_bits(3, 1);
      @(posedge clk);
      chk_dominant[1] <= 1'b0;
      wait_armed(all, "re-armed after the checker copy alone was dominant");
      for (int c = 0; c < NumCh; c++) begin
        check(disagreements[c] == disagreements_before[c] + 1, $sformatf(
              "one disagreement for the checker-only bits on ch%0d", c));
        check(flags_measured[c] == flags_before[c] + 1 && restarts[c] == restarts_before[c] + 1,
              $sformatf("one flag and one restart after the checker-only bits on ch%0d", c));
        check(flag_delay[c] > 0 && flag_delay[c] <= longint'(Brp[c] + 1) * 16, $sformatf(
              "checker-only flag on ch%0d within one bit of the disagreement (%0d clocks)",
              c,
              flag_delay[c]
              ));
      end
      check(flag_length_bad.sum() == 0, "checker-only flags last exactly six bit times");
    end
    clean_traffic(all, "traffic after the checker-only flags");

    // BIT TIMING UNDER BUS DISTURBANCES
    @(posedge clk);
    glitch_on <= 4'b1010;
    for (int i = 0; i < 3; i++) begin
      send_from_other(1);
      send_from_other(3);
      wait_bits(1, 150);
    end
    @(posedge clk);
    glitch_on <= '0;
    wait_bits(1, 60);
    wait_armed(all, "armed after the disturbances");
    clean_traffic(all, "traffic after the disturbances");

    // SPLIT MODE
    @(posedge clk);
    mode <= MODE_SPLIT;
    noise_on <= '1;
    tick(10);
    check(armed == '0, "split mode is not armed");
    clean_traffic(4'b0011, "split mode");

    // LOCKSTEP ENTRY WITH A FRAME ON THE BUS AND A STUCK BUS
    send_from_other(0);
    send_from_other(2);
    @(posedge clk);
    stuck_dominant[3] <= 1'b1;
    wait_bits(0, 20);
    check(bus_idle[1] && !bus_idle[0] && !bus_idle[2] && !bus_idle[3],
          "bus busy on channels 0, 2 and 3 before entry");
    @(posedge clk);
    mode <= MODE_ROLLBACK;
    gd_clear <= 1'b1;
    copy_rst_n <= '0;
    noise_on[1] <= 1'b0;
    @(posedge clk);
    gd_clear   <= 1'b0;
    copy_rst_n <= '1;
    @(negedge clk);
    check(armed == 4'b0010, "idle channel armed at once, busy channels held");
    // the copies keep disagreeing while held, and none of it may reach TXD
    wait_bits(0, 30);
    check(armed[3] == 1'b0 && txd[3] == 1'b1, "stuck bus stays held");
    @(posedge clk);
    noise_on <= '0;
    wait_armed(4'b0101, "held channels armed at bus idle after entry");
    @(posedge clk);
    stuck_dominant[3] <= 1'b0;
    wait_armed(all, "stuck channel armed after it recovers");
    tick(10);
    clean_traffic(all, "traffic after lockstep entry");

    // FAIL-SILENT
    @(posedge clk);
    mode <= MODE_FAIL_SILENT;
    flags_before_silent = flags_measured[1];
    send(1, 11'h1AA, -2, 25);
    send(0, 11'h0F0, -2, -2);
    send(2, 11'h0F1, -2, -2);
    send(3, 11'h0F2, -2, -2);
    received_before = received_other[0];
    wait_bits(2, 60);
    check(fatal, "disagreement in fail-silent mode raised the fatal stand-in");
    check(flags_measured[1] == flags_before_silent + 1,
          "fail-silent channel finished its flag and delimiter");
    for (int c = 0; c < NumCh; c++) send(c, 11'h055, -2, -2);
    send_from_other(0);
    wait_bits(2, 200);
    check(txd == '1 && armed == '0, "all channels recessive after the fatal fault");
    for (int c = 0; c < NumCh; c++) begin
      $display("ch%0d fail-silent: fatal at %0d, next bit boundary %0d, last dominant TXD %0d", c,
               fatal_cycle, silent_boundary[c], last_dominant[c]);
      if (c != 1) begin
        check(silent_boundary[c] > fatal_cycle && last_dominant[c] < silent_boundary[c], $sformatf(
              "ch%0d silent from the first bit boundary after the fatal fault", c));
      end
    end

    // RESET IN MID-TRAFFIC
    @(posedge clk);
    rst_n <= 1'b0;
    tick(3);
    rst_n <= 1'b1;
    @(negedge clk);
    check(txd == '1 && armed == '0 && mask == '0 && restart == '0,
          "first cycle after reset is quiet");
    @(posedge clk);
    mode <= MODE_ROLLBACK;
    wait_armed(all, "armed after reset in mid-traffic");
    clean_traffic(all, "traffic after reset");

    // ACK RESYNCHRONIZATION AT THE THREE RATES
    ack_cases = 4'b0111;
    fork
      ack_sequence(0);
      ack_sequence(1);
      ack_sequence(2);
    join
    ack_cases = '0;
    for (int c = 0; c < 3; c++) begin
      $display("ch%0d %0d kbit/s: %0d flags after a moved ACK, offsets %0d to %0d from the main copy's next bit start",
               c, kbit(c), ack_flags[c], ack_offset_min[c], ack_offset_max[c]);
      check(ack_flags[c] == 24 && ack_flag_bad[c] == 0, $sformatf(
            "ch%0d flags after a moved ACK at the main copy's next bit start (%0d of 24, %0d off)",
            c, ack_flags[c], ack_flag_bad[c]));
    end
    clean_traffic(all, "traffic after the ACK cases");

    // VOTING
    // The entry resets every copy at bus idle and clears the channels, which then
    // compare three copies. An upset in the transmit path of each copy in turn is a
    // disagreement with its flag at the next bit boundary, and the exit leaves two.
    random_inject = 1'b0;
    begin
      longint start;
      int flags_before[NumCh];
      start = cycle;
      while (bus_idle != all && cycle - start < 20_000) @(posedge clk);
      check(bus_idle == all, "bus idle before the entry into voting");
      @(posedge clk);
      mode <= MODE_VOTING;
      gd_clear <= 1'b1;
      copy_rst_n <= '0;
      @(posedge clk);
      gd_clear   <= 1'b0;
      copy_rst_n <= '1;
      @(negedge clk);
      check(armed == all, "every channel armed at the entry into voting");
      clean_traffic(all, "voting");
      for (int copy = 0; copy < 3; copy++) begin
        flags_before = flags_measured;
        for (int c = 0; c < 3; c++) send_upset(c, 11'(12'h500 + 12'(16 * copy) + 12'(c)), copy, 12 + 3 * copy);
        wait_recovered(3'b111, $sformatf("voting, upset of copy %0d", copy));
        for (int c = 0; c < 3; c++)
          check(flags_measured[c] == flags_before[c] + 1, $sformatf(
                "voting: one flag for the upset of copy %0d on ch%0d", copy, c));
      end
      clean_traffic(all, "voting after the upsets");
      @(posedge clk);
      mode <= MODE_ROLLBACK;
      tick(10);
      clean_traffic(all, "rollback after voting");
      for (int c = 0; c < NumCh; c++) begin
        $display("ch%0d voting: %0d cycles of TXD dominant outside a flag, %0d with a recessive copy", c,
                 vote_dominant[c], vote_gate_bad[c]);
        check(vote_gate_bad[c] == 0 && vote_dominant[c] > 0, $sformatf(
              "TXD dominant in voting only while all three copies are on ch%0d", c));
      end
    end
    random_inject = 1'b1;

    // SUMMARY
    for (int c = 0; c < NumCh; c++) begin
      $display("ch%0d %0d kbit/s: %0d TXD edges with exactly 2 clocks of delay, %0d late", c, kbit(
               c), delay_edges[c], delay_bad[c]);
      check(delay_bad[c] == 0 && delay_edges[c] > 50, $sformatf("transmit delay on ch%0d", c));
      check(mismatches[c] == 0, $sformatf("cycle-exact match with the reference on ch%0d", c));
      check(invariant_bad[c] == 0, $sformatf("no disagreeing dominant bit on ch%0d", c));
      check(
          injections[c] > 10 && inject_bad[c] == 0 && injections_hidden[c] > 0 &&
                injections_on_disagreement[c] > 0,
          $sformatf(
          "self-test check on ch%0d (%0d injections, %0d unarmed and differing, %0d on a disagreement)",
          c,
          injections[c],
          injections_hidden[c],
          injections_on_disagreement[c]
          ));
      check(flag_bad[c] == 0, $sformatf("flag timing and shape on ch%0d", c));
      check(flag_length_bad[c] == 0, $sformatf("every flag six bit times long on ch%0d", c));
      check(reset_tx_bad[c] == 0, $sformatf("copies recessive while held in reset on ch%0d", c));
    end
    $display("self-test injections by state: split %0d, armed %0d, blocked %0d, flag %0d,",
             injections_in_state[0], injections_in_state[1], injections_in_state[2],
             injections_in_state[3]);
    $display("  delimiter %0d, held %0d, restart %0d, silent %0d", injections_in_state[4],
             injections_in_state[5], injections_in_state[6], injections_in_state[7]);
    for (int st = 0; st < 8; st++) begin
      check(injections_in_state[st] > 0, $sformatf("self-test injections in state %0d", st));
    end
    begin
      int restarts_total;
      int lengthens_total;
      int shortens_total;
      restarts_total = g_ch[0].jumps_restart + g_ch[1].jumps_restart + g_ch[2].jumps_restart +
          g_ch[3].jumps_restart;
      lengthens_total = g_ch[0].jumps_lengthen + g_ch[1].jumps_lengthen +
          g_ch[2].jumps_lengthen + g_ch[3].jumps_lengthen;
      shortens_total = g_ch[0].jumps_shorten + g_ch[1].jumps_shorten + g_ch[2].jumps_shorten +
          g_ch[3].jumps_shorten;
      $display("resynchronizations: %0d within the jump width, %0d lengthened, %0d shortened",
               restarts_total, lengthens_total, shortens_total);
      check(restarts_total > 0 && lengthens_total > 0 && shortens_total > 0,
            "every kind of resynchronization exercised");
    end
    $display("can_guardian: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "can_guardian failed");
    $finish;
  end

  initial begin
    wait (cycle == Watchdog);
    $display("FAIL watchdog at cycle %0d", cycle);
    $display("can_guardian: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "can_guardian watchdog");
  end

endmodule
