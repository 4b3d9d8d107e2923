// Unit testbench of the CAN bus guardians in the CAN FD data phase.
// Monitors count with blocking assignments, and bus lines start from declared values
// because they sit outside every reset. Unread outputs of the nodes stay unconnected.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off PINCONNECTEMPTY
// verilator lint_off UNUSEDSIGNAL
module tb_can_fd;
  import flm_pkg::*;
  import tb_can_frame_pkg::*;

  localparam flm_cfg_t Cfg = FLM_CFG_DEFAULT;
  localparam int NumCh = Cfg.can_channels;
  localparam int Stagger = Cfg.stagger;
  localparam longint Watchdog = 64'd4_000_000;
  localparam int MaxReports = 20;
  localparam int LineDepth = 16;

  // CHANNEL SETUP
  // Rate pairs 500k/2M, 1M/5M, 1M/8M and 1M/8M. The loop from TXD to the synchronizer
  // is 14 clocks (7 each way), longer than a data bit at 5 and 8 Mbit/s.
  localparam int NominalBrp[4] = '{9, 4, 4, 4};
  localparam can_timing_t Data2M = '{
      brp: 8'd1,
      prop: 4'd9,
      phase1: 4'd4,
      phase2: 4'd3,
      sjw: 2'd3
  };
  localparam can_timing_t Data5M = '{
      brp: 8'd0,
      prop: 4'd6,
      phase1: 4'd3,
      phase2: 4'd3,
      sjw: 2'd3
  };
  localparam can_timing_t Data8M = '{
      brp: 8'd0,
      prop: 4'd2,
      phase1: 4'd2,
      phase2: 4'd2,
      sjw: 2'd1
  };
  localparam int TxDelay = 7;
  localparam int RxDelay = 7;
  localparam int OtherTxDelay = 3;
  localparam int OtherRxDelay = 4;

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
    .gd_inject_thd_i  ('0),
    .main_can_tx_i    (main_tx),
    .chk_can_tx_i     (chk_tx),
    .thd_can_tx_i     ('1),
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
  typedef struct packed {
    logic [28:0] id;
    logic ide;
    logic fdf;
    logic brs;
    logic rtr;
    logic [3:0] dlc;
    logic [511:0] data;
  } request_t;

  logic [NumCh-1:0] send_main;
  logic [NumCh-1:0] send_other;
  logic [NumCh-1:0] other_early;
  logic [NumCh-1:0] flip_main;
  logic [NumCh-1:0] flip_chk;
  logic [NumCh-1:0] flip_other;
  int flip_kind[NumCh];
  int flip_bit[NumCh];
  request_t main_request[NumCh];
  request_t other_request[NumCh];
  can_timing_t node_data_timing[NumCh];
  logic [NumCh-1:0] noise_on;
  logic [NumCh-1:0] copy_rst_n;
  logic random_inject;
  logic [NumCh-1:0] inject_force;
  int error_flag_at[NumCh];  // bit of the watched node at which another node's flag starts
  logic [NumCh-1:0] error_flag_by_other;  // watch node W rather than the main copy

  // RESULTS
  int passed = 0;
  int failed = 0;
  int reports = 0;
  int mismatches[NumCh];
  int delay_edges[NumCh];
  int delay_edges_data[NumCh];
  int delay_bad[NumCh];
  int invariant_bad[NumCh];
  int injections_data[NumCh];
  int flags_measured[NumCh];
  int flag_length_bad[NumCh];
  int flag_boundary_bad[NumCh];
  longint flag_delay[NumCh];
  int losses_at_flag[NumCh];  // arbitrations lost up to the end of the last flag
  int joins_at_flag[NumCh];
  int disagreements[NumCh] = '{default: 0};
  int sent_main[NumCh];
  int received_main[NumCh];
  int errors_main[NumCh];
  int lost_main[NumCh];
  int sent_other[NumCh];
  int received_other[NumCh];
  int errors_other[NumCh];
  logic [28:0] other_last_id[NumCh];
  logic [3:0] other_last_dlc[NumCh];
  logic [511:0] other_last_data[NumCh];
  logic [28:0] main_last_id[NumCh];
  logic [511:0] main_last_data[NumCh];
  int ref_state[NumCh];
  logic [NumCh-1:0] ref_bit_start;
  logic [NumCh-1:0] ref_repeat;
  logic [NumCh-1:0] ref_data_set;
  int ref_to_data[NumCh];
  int ref_to_nominal_crc[NumCh];
  int ref_to_nominal_error[NumCh];
  int ref_to_nominal_flag[NumCh];
  int ref_to_nominal_entry[NumCh];
  int ref_losses[NumCh];
  int ref_starts_after_ten[NumCh];
  int ref_joins[NumCh];
  logic [NumCh-1:0] main_transmitter;
  logic [NumCh-1:0] main_data_phase;
  int main_bit_count[NumCh];
  logic [NumCh-1:0] main_bit_start;
  int other_bit_count[NumCh];
  logic [NumCh-1:0] other_bit_start;
  logic [NumCh-1:0] other_data_phase;
  logic [NumCh-1:0] other_pending;

  // cover counters: disagreements by field, flags by case
  int cover_field[string];

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s (cycle %0d)", what, cycle);
    end
  endtask

  function automatic int nominal_bit(int c);
    return (NominalBrp[c] + 1) * 16;
  endfunction

  function automatic int set_bit(can_timing_t t);
    return (int'(t.brp) + 1) * (4 + int'(t.prop) + int'(t.phase1) + int'(t.phase2));
  endfunction

  function automatic int set_sample(can_timing_t t);
    return (int'(t.brp) + 1) * (3 + int'(t.prop) + int'(t.phase1));
  endfunction

  function automatic int set_phase2(can_timing_t t);
    return (int'(t.brp) + 1) * (int'(t.phase2) + 1);
  endfunction

  for (genvar c = 0; c < NumCh; c++) begin : g_ch
    // TRANSCEIVERS AND BUS
    logic [LineDepth-1:0] txd_line = '1;
    logic [LineDepth-1:0] other_line = '1;
    logic [LineDepth-1:0] rx_line = '1;
    logic [LineDepth-1:0] other_rx_line = '1;
    logic [LineDepth-1:0] receiver_line = '1;
    logic [1:0] sync_line = '1;
    logic bus;
    logic other_tx;
    logic receiver_tx;
    logic chk_node_tx;
    logic noise = 1'b0;
    int flag_left = 0;  // clocks left of another node's error flag

    assign bus = txd_line[TxDelay-1] & other_line[OtherTxDelay-1] &
        receiver_line[OtherTxDelay-1] & (flag_left == 0);

    always @(posedge clk) begin
      txd_line <= {txd_line[LineDepth-2:0], txd[c]};
      other_line <= {other_line[LineDepth-2:0], other_tx};
      receiver_line <= {receiver_line[LineDepth-2:0], receiver_tx};
      rx_line <= {rx_line[LineDepth-2:0], bus};
      other_rx_line <= {other_rx_line[LineDepth-2:0], bus};
      sync_line <= {sync_line[0], rx_line[RxDelay-1]};
      if ($urandom_range(199) == 0) noise <= ~noise;
    end

    assign rxd_sync[c] = sync_line[1];

    // ANOTHER NODE'S ERROR FLAG
    always @(posedge clk) begin
      if (flag_left > 0) begin
        flag_left <= flag_left - 1;
      end else if (error_flag_at[c] >= 0) begin
        if (error_flag_by_other[c] ? (other_bit_start[c] && other_bit_count[c] == error_flag_at[c] &&
                                      int'(u_other.state) == 2) :
            (main_bit_start[c] && main_bit_count[c] == error_flag_at[c] && main_transmitter[c])) begin
          flag_left <= 6 * nominal_bit(c);
          error_flag_at[c] <= -1;
        end
      end
    end

    // COPY INPUTS, THE CHECKER STAGGER CYCLES LATE
    logic main_rst_n;
    logic [Stagger-1:0] rst_line;
    logic [Stagger-1:0] rx_line_chk;
    logic [Stagger-1:0] restart_line;
    logic [Stagger-1:0] send_line;
    logic [Stagger-1:0] flip_line;
    request_t request_line[Stagger];
    int kind_line[Stagger];
    int bit_line[Stagger];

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
      request_line[0] <= main_request[c];
      kind_line[0] <= flip_kind[c];
      bit_line[0] <= flip_bit[c];
      for (int i = 1; i < Stagger; i++) begin
        request_line[i] <= request_line[i-1];
        kind_line[i] <= kind_line[i-1];
        bit_line[i] <= bit_line[i-1];
      end
    end

    tb_can_fd_node u_main (
      .clk_i        (clk),
      .rst_ni       (main_rst_n),
      .restart_i    (restart[c]),
      .timing_i     (timing[c]),
      .data_timing_i(node_data_timing[c]),
      .rx_i         (rxd_sync[c]),
      .send_i       (send_main[c]),
      .id_i         (main_request[c].id),
      .ide_i        (main_request[c].ide),
      .fdf_i        (main_request[c].fdf),
      .brs_i        (main_request[c].brs),
      .rtr_i        (main_request[c].rtr),
      .dlc_i        (main_request[c].dlc),
      .data_i       (main_request[c].data),
      .start_i      (1'b0),
      .flip_i       (flip_main[c]),
      .flip_kind_i  (flip_kind[c]),
      .flip_bit_i   (flip_bit[c]),
      .tx_o         (main_tx[c]),
      .sent_o       (sent_main[c]),
      .received_o   (received_main[c]),
      .errors_o     (errors_main[c]),
      .lost_o       (lost_main[c]),
      .last_id_o    (main_last_id[c]),
      .last_dlc_o   (),
      .last_data_o  (main_last_data[c]),
      .transmitter_o(main_transmitter[c]),
      .data_phase_o (main_data_phase[c]),
      .bit_count_o  (main_bit_count[c]),
      .bit_start_o  (main_bit_start[c])
    );

    tb_can_fd_node u_chk (
      .clk_i        (clk),
      .rst_ni       (rst_line[Stagger-1]),
      .restart_i    (restart_line[Stagger-1]),
      .timing_i     (timing[c]),
      .data_timing_i(node_data_timing[c]),
      .rx_i         (rx_line_chk[Stagger-1]),
      .send_i       (send_line[Stagger-1]),
      .id_i         (request_line[Stagger-1].id),
      .ide_i        (request_line[Stagger-1].ide),
      .fdf_i        (request_line[Stagger-1].fdf),
      .brs_i        (request_line[Stagger-1].brs),
      .rtr_i        (request_line[Stagger-1].rtr),
      .dlc_i        (request_line[Stagger-1].dlc),
      .data_i       (request_line[Stagger-1].data),
      .start_i      (1'b0),
      .flip_i       (flip_line[Stagger-1]),
      .flip_kind_i  (kind_line[Stagger-1]),
      .flip_bit_i   (bit_line[Stagger-1]),
      .tx_o         (chk_node_tx),
      .sent_o       (),
      .received_o   (),
      .errors_o     (),
      .lost_o       (),
      .last_id_o    (),
      .last_dlc_o   (),
      .last_data_o  (),
      .transmitter_o(),
      .data_phase_o (),
      .bit_count_o  (),
      .bit_start_o  ()
    );

    // split mode lets the checker copy run its own program
    assign chk_tx[c] = chk_node_tx ^ (noise_on[c] & noise);

    tb_can_fd_node u_other (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .restart_i    (1'b0),
      .timing_i     (timing[c]),
      .data_timing_i(node_data_timing[c]),
      .rx_i         (other_rx_line[OtherRxDelay-1]),
      .send_i       (send_other[c]),
      .id_i         (other_request[c].id),
      .ide_i        (other_request[c].ide),
      .fdf_i        (other_request[c].fdf),
      .brs_i        (other_request[c].brs),
      .rtr_i        (other_request[c].rtr),
      .dlc_i        (other_request[c].dlc),
      .data_i       (other_request[c].data),
      .start_i      (other_go),
      .flip_i       (flip_other[c]),
      .flip_kind_i  (0),
      .flip_bit_i   (0),
      .tx_o         (other_tx),
      .sent_o       (sent_other[c]),
      .received_o   (received_other[c]),
      .errors_o     (errors_other[c]),
      .lost_o       (),
      .last_id_o    (other_last_id[c]),
      .last_dlc_o   (other_last_dlc[c]),
      .last_data_o  (other_last_data[c]),
      .transmitter_o(),
      .data_phase_o (other_data_phase[c]),
      .bit_count_o  (other_bit_count[c]),
      .bit_start_o  (other_bit_start[c])
    );

    assign other_pending[c] = u_other.pending || u_other.transmitter;

    // Node W retransmits at the start of the third intermission bit of the main copy, so
    // that its start of frame reaches the copies and the guardian inside that bit.
    logic other_go;

    assign other_go = other_early[c] && main_bit_start[c] && int'(u_main.state) == 5 &&
        u_main.intermission_bit == 2;

    // a receiver that only acknowledges, on the same transceiver delays as node W
    tb_can_fd_node u_receiver (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .restart_i    (1'b0),
      .timing_i     (timing[c]),
      .data_timing_i(node_data_timing[c]),
      .rx_i         (other_rx_line[OtherRxDelay-1]),
      .send_i       (1'b0),
      .id_i         ('0),
      .ide_i        (1'b0),
      .fdf_i        (1'b0),
      .brs_i        (1'b0),
      .rtr_i        (1'b0),
      .dlc_i        ('0),
      .data_i       ('0),
      .start_i      (1'b0),
      .flip_i       (1'b0),
      .flip_kind_i  (0),
      .flip_bit_i   (0),
      .tx_o         (receiver_tx),
      .sent_o       (),
      .received_o   (),
      .errors_o     (),
      .lost_o       (),
      .last_id_o    (),
      .last_dlc_o   (),
      .last_data_o  (),
      .transmitter_o(),
      .data_phase_o (),
      .bit_count_o  (),
      .bit_start_o  ()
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
      .thd_tx_i          (chk_tx[c]),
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
      .data_set_o        (ref_data_set[c]),
      .own_frame_o       (),
      .to_data_o         (ref_to_data[c]),
      .to_nominal_crc_o  (ref_to_nominal_crc[c]),
      .to_nominal_error_o(ref_to_nominal_error[c]),
      .to_nominal_flag_o (ref_to_nominal_flag[c]),
      .to_nominal_entry_o(ref_to_nominal_entry[c]),
      .losses_o          (ref_losses[c]),
      .frame_starts_o    (),
      .starts_after_ten_o(ref_starts_after_ten[c]),
      .joins_o           (ref_joins[c])
    );

    // CYCLE CHECKS
    logic [2:0] main_history = '1;
    logic [Stagger-1:0] phase_line = '0;
    logic main_delayed;

    assign main_delayed = main_history[1];

    always @(negedge clk) begin
      if (rst_n) begin
        if (txd[c] !== ref_txd || disagree[c] !== ref_disagree || mask[c] !== ref_mask ||
            bus_idle[c] !== ref_bus_idle || armed[c] !== ref_armed ||
            st_disagree[c] !== ref_st_disagree || st_compare[c] !== ref_st_compare ||
            restart[c] !== ref_restart) begin
          mismatches[c]++;
          if (reports < MaxReports && mismatches[c] <= MaxReports / NumCh) begin
            reports++;
            $display(
                "MISMATCH ch%0d cycle %0d state %0d data set %b: txd %b/%b dis %b/%b mask %b/%b idle %b/%b",
                c, cycle, ref_state[c], ref_data_set[c], txd[c], ref_txd, disagree[c],
                ref_disagree, mask[c], ref_mask, bus_idle[c], ref_bus_idle);
            $display("  armed %b/%b st disagree %b/%b compare %b/%b restart %b/%b", armed[c],
                     ref_armed, st_disagree[c], ref_st_disagree, st_compare[c], ref_st_compare,
                     restart[c], ref_restart);
          end
        end

        // exactly two clocks of transmit delay on every driven bit, in both phases
        if (ref_state[c] == 0 || (ref_state[c] == 1 && main_delayed == chk_tx[c])) begin
          if (txd[c] !== main_delayed) delay_bad[c]++;
          else if (txd[c] != main_history[2]) begin
            delay_edges[c]++;
            if (phase_line[Stagger-1]) delay_edges_data[c]++;
          end
        end

        // no disagreeing bit on TXD outside an error flag
        if (ref_state[c] != 0 && ref_state[c] != 3 && main_delayed != chk_tx[c] && !txd[c]) begin
          invariant_bad[c]++;
        end

        if (inject[c] && ref_data_set[c] && ref_state[c] == 1) injections_data[c]++;
        if (disagree[c]) disagreements[c]++;
      end
      main_history <= {main_history[1:0], main_tx[c]};
      phase_line   <= {phase_line[Stagger-2:0], main_data_phase[c] & main_transmitter[c]};
    end

    // FLAG MEASUREMENT
    // The flag must start at the first boundary of the reference timing after the
    // disagreement and last six nominal bits. An agreed edge of the copies during the
    // flag restarts the timing, so the length is checked only for flags without one.
    bit active = 0;
    bit moved;
    logic main_seen = 1'b1;
    logic chk_seen = 1'b1;
    longint disagree_at;
    longint first_boundary;
    longint first_dominant;
    longint last_dominant;
    int dominant_clocks;

    always @(negedge clk) begin
      if (!rst_n) begin
        active = 0;
      end else begin
        if (disagree[c] && !active) begin
          active = 1;
          disagree_at = cycle - 1;
          first_boundary = -1;
          first_dominant = -1;
          dominant_clocks = 0;
          moved = 0;
        end
        if (active) begin
          if (ref_bit_start[c] && first_boundary < 0 && cycle > disagree_at) first_boundary = cycle;
          if (ref_state[c] == 3 && main_delayed != main_seen && chk_tx[c] != chk_seen &&
              main_delayed == chk_tx[c])
            moved = 1;
          if (!txd[c] && ref_state[c] == 3) begin
            dominant_clocks++;
            if (first_dominant < 0) first_dominant = cycle;
            last_dominant = cycle;
          end
          if (ref_state[c] == 4 || ref_state[c] >= 5) begin
            active = 0;
            flags_measured[c]++;
            losses_at_flag[c] = ref_losses[c];
            joins_at_flag[c] = ref_joins[c];
            flag_delay[c] = (first_dominant < 0) ? -1 : first_dominant - disagree_at;
            if (first_dominant != first_boundary) flag_boundary_bad[c]++;
            if (dominant_clocks != 6 * nominal_bit(c) && !moved) flag_length_bad[c]++;
            $display(
                "ch%0d: disagreement %0d, flag from %0d (%0d clocks later), %0d dominant clocks%s",
                c, disagree_at, first_dominant, first_dominant - disagree_at, dominant_clocks,
                moved ? ", moved by an agreed edge" : "");
          end
        end
      end
      main_seen <= main_delayed;
      chk_seen  <= chk_tx[c];
    end
  end

  always @(negedge clk) begin
    if (rst_n && repeat_any !== |ref_repeat) begin
      mismatches[0]++;
      $display("MISMATCH repeat %b/%b at cycle %0d", repeat_any, |ref_repeat, cycle);
    end
  end

  // SELF-TEST INJECTION
  always @(posedge clk) begin
    for (int c = 0; c < NumCh; c++) begin
      inject[c] <= inject_force[c] || (random_inject && ($urandom_range(199) == 0));
    end
  end

  // no fatal faults in these tests
  assign fatal = 1'b0;

  // SEQUENCE HELPERS
  task automatic tick(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic request_t make_request(logic [28:0] id, bit fdf, bit brs, logic [3:0] dlc,
                                            int seed);
    request_t r;
    r.id  = id;
    r.ide = 1'b0;
    r.fdf = fdf;
    r.brs = brs;
    r.rtr = 1'b0;
    r.dlc = dlc;
    // runs of equal bits in every fourth byte give dynamic stuff bits in the data field
    for (int i = 0; i < 64; i++) begin
      r.data[511-8*i-:8] = (i % 4 == 1) ? 8'h00 : ((i % 4 == 3) ? 8'hFF : 8'(seed * 37 + i * 11));
    end
    return r;
  endfunction

  function automatic frame_t to_frame(request_t r);
    frame_t f;
    f.id  = r.id;
    f.ide = r.ide;
    f.fdf = r.fdf;
    f.brs = r.brs;
    f.esi = 1'b0;
    f.rtr = r.rtr;
    f.dlc = r.dlc;
    for (int i = 0; i < MaxDataBytes; i++) f.data[i] = r.data[511-8*i-:8];
    return f;
  endfunction

  function automatic logic [511:0] expected_data(request_t r);
    int bytes;
    logic [511:0] d;
    bytes = (r.rtr && !r.fdf) ? 0 : data_bytes(r.fdf, r.dlc);
    d = '0;
    for (int i = 0; i < bytes; i++) d[511-8*i-:8] = r.data[511-8*i-:8];
    return d;
  endfunction

  // queue a frame in both copies, with a flip in one of them (kind -1 for none)
  task automatic send(input int c, input request_t r, input int kind, input int bit_index,
                      input bit in_checker);
    @(posedge clk);
    main_request[c] <= r;
    send_main[c] <= 1'b1;
    flip_kind[c] <= kind;
    flip_bit[c] <= bit_index;
    flip_main[c] <= kind >= 0 && !in_checker;
    flip_chk[c] <= kind >= 0 && in_checker;
    @(posedge clk);
    send_main[c] <= 1'b0;
    flip_main[c] <= 1'b0;
    flip_chk[c]  <= 1'b0;
  endtask

  // arm a flip in one copy without a frame of its own
  task automatic flip_only(input int c, input int kind, input int bit_index, input bit in_checker);
    @(posedge clk);
    flip_kind[c] <= kind;
    flip_bit[c]  <= bit_index;
    flip_main[c] <= !in_checker;
    flip_chk[c]  <= in_checker;
    @(posedge clk);
    flip_main[c] <= 1'b0;
    flip_chk[c]  <= 1'b0;
  endtask

  task automatic send_from_other(input int c, input request_t r, input bit early);
    @(posedge clk);
    other_request[c] <= r;
    other_early[c] <= early;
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

  task automatic wait_idle(input logic [NumCh-1:0] which);
    longint start;
    start = cycle;
    while ((bus_idle & which) != which && cycle - start < 400_000) @(posedge clk);
  endtask

  // wait for a flag on every listed channel, then for its re-arm
  task automatic wait_recovered(input logic [NumCh-1:0] which, input string what);
    longint start;
    int base[NumCh];
    logic [NumCh-1:0] seen;
    start = cycle;
    base  = flags_measured;
    seen  = '0;
    while ((seen & which) != which && cycle - start < 400_000) begin
      @(posedge clk);
      for (int c = 0; c < NumCh; c++) seen[c] = flags_measured[c] > base[c];
    end
    check((seen & which) == which, {what, ": flag seen"});
    tick(2);
    wait_armed(which, what);
  endtask

  // Node W retransmits after an error, and restarted copies integrate for eleven
  // recessive bits before they take part.
  task automatic wait_integrated();
    longint start;
    start = cycle;
    while ((other_pending != '0 || bus_idle != '1) && cycle - start < 400_000) @(posedge clk);
    tick(12 * nominal_bit(0));
  endtask

  // wait for a frame count to reach its target
  task automatic wait_count(ref int count[NumCh], input int c, input int target);
    longint start;
    start = cycle;
    while (count[c] < target && cycle - start < 400_000) @(posedge clk);
  endtask

  // CASES

  // a disagreement on one bit of an own FD frame, on channels 0 to 2
  task automatic own_case(input string what, input can_field_e field, input tail_e tail,
                          input bit last, input logic [3:0] dlc, input bit brs,
                          input bit in_checker);
    request_t r;
    frame_bits_t b;
    int index[NumCh];
    int expected[NumCh];
    int base[NumCh];
    can_timing_t d;
    for (int c = 0; c < 3; c++) begin
      d = data_timing[c];
      r = make_request(29'(11'h120 + c), 1'b1, brs, dlc, passed + c);
      b = build(to_frame(r));
      if (what == "dynamic stuff bit") index[c] = find_data_stuff(b);
      else if (what == "last EOF bit") index[c] = b.length - 1;
      else if (what == "fixed stuff bit") index[c] = find_bit(b, field, tail, 0) + 10;
      else if (what == "identifier bit") index[c] = find_bit(b, field, tail, 0) + 2;
      else index[c] = find_bit(b, field, tail, last);
      check(index[c] >= 0 && b.field[index[c]] == field && b.tail[index[c]] == tail, $sformatf(
            "%s: bit found in the frame on ch%0d (%0d)", what, c, index[c]));
      // one bit of the set in use after the disagreement, and the switching bits
      if (field == CAN_FIELD_BRS && brs) expected[c] = set_sample(timing[c]) + set_phase2(d);
      else if (field == CAN_FIELD_CRC_DELIMITER && brs)
        expected[c] = set_sample(d) + set_phase2(timing[c]);
      else if (brs && field inside {CAN_FIELD_ESI, CAN_FIELD_DLC, CAN_FIELD_DATA, CAN_FIELD_STUFF,
                                    CAN_FIELD_FIXED_STUFF, CAN_FIELD_STUFF_COUNT, CAN_FIELD_CRC})
        expected[c] = set_bit(d);
      else expected[c] = nominal_bit(c);
      // In the ACK slot the copy that did not invert its bit starts the slot again or
      // lengthens it on the late ACK, and only the reference timing gives the boundary.
      if (tail == BIT_ACK_SLOT) expected[c] = -1;
      base[c] = flags_measured[c];
      send(c, r, 0, index[c], in_checker);
    end
    wait_recovered(3'b111, what);
    for (int c = 0; c < 3; c++) begin
      check(flags_measured[c] == base[c] + 1 && (expected[c] < 0 || flag_delay[c] == expected[c]), $sformatf(
            "%s: flag %0d clocks after the disagreement on ch%0d, %0d expected",
            what,
            flag_delay[c],
            c,
            expected[c]
            ));
    end
    cover_field[what]++;
  endtask

  // A disagreement after bit "after" of the ACK delimiter (0 the delimiter, 1 to 7 the
  // EOF bits, 8 to 10 the intermission bits) of an FD frame without BRS, on channels 0
  // to 2. The other node's ACK reaches the copies a loop delay into their ACK slot,
  // beyond the jump width, so the copies' bits move by the jump width from there.
  int after_ack_cases = 0;

  task automatic after_ack_case(input string what, input int after, input bit in_checker);
    request_t r;
    frame_bits_t b;
    int index[NumCh];
    int base[NumCh];
    for (int c = 0; c < 3; c++) begin
      r = make_request(29'(11'h140 + c), 1'b1, 1'b0, 4'd10, passed + c);
      b = build(to_frame(r));
      index[c] = find_bit(b, CAN_FIELD_TAIL, BIT_ACK_DELIMITER, 0) + after;
      base[c] = flags_measured[c];
      if (after <= 7) send(c, r, 0, index[c], in_checker);
      else send(c, r, 2, after - 8, in_checker);
    end
    wait_recovered(3'b111, what);
    for (int c = 0; c < 3; c++) begin
      check(flags_measured[c] == base[c] + 1 && flag_delay[c] == nominal_bit(c), $sformatf(
            "%s: flag %0d clocks after the disagreement on ch%0d, %0d expected",
            what,
            flag_delay[c],
            c,
            nominal_bit(c)
            ));
    end
    after_ack_cases++;
  endtask

  // clean frames both ways on every channel
  task automatic clean_traffic(input logic [NumCh-1:0] which, input bit fdf, input bit brs,
                               input logic [3:0] dlc, input string what, input bit ide = 1'b0,
                               input bit rtr = 1'b0);
    request_t r_main[NumCh];
    request_t r_other[NumCh];
    int target[NumCh];
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      r_main[c] = make_request(29'(11'h300 + 11'(c) + 11'(dlc)), fdf, brs, dlc, passed + c);
      r_main[c].ide = ide;
      r_main[c].rtr = rtr;
      if (ide) r_main[c].id = {r_main[c].id[10:0], 18'(passed + c)};
      target[c] = received_other[c] + 1;
      send(c, r_main[c], -1, 0, 1'b0);
    end
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      wait_count(received_other, c, target[c]);
      check(
          received_other[c] == target[c] && other_last_id[c] == r_main[c].id &&
            other_last_data[c] == expected_data(
          r_main[c]), $sformatf("%s: frame of the copies received on ch%0d", what, c));
    end
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      r_other[c] = make_request(29'(11'h500 + 11'(c) + 11'(dlc)), fdf, brs, dlc, passed + 7 * c);
      r_other[c].ide = ide;
      r_other[c].rtr = rtr;
      if (ide) r_other[c].id = {r_other[c].id[10:0], 18'(passed + 3 * c)};
      target[c]  = received_main[c] + 1;
      send_from_other(c, r_other[c], 1'b0);
    end
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      wait_count(received_main, c, target[c]);
      check(
          received_main[c] == target[c] && main_last_id[c] == r_other[c].id &&
            main_last_data[c] == expected_data(
          r_other[c]), $sformatf("%s: frame of node W received by the copies on ch%0d", what, c));
    end
  endtask

  // the copies lose arbitration to node W and disagree in W's frame
  task automatic arbitration_case(input string what, input bit fdf, input bit at_delimiter,
                                  input logic [NumCh-1:0] which);
    request_t r_main;
    request_t r_other;
    frame_bits_t b;
    int index[NumCh];
    int losses_before[NumCh];
    wait_integrated();
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      r_other = make_request(29'(11'h0F0), fdf, 1'b1, 4'd10, 3 * c);
      r_main = make_request(29'(11'h0F8), fdf, 1'b1, 4'd9, 5 * c);
      b = build(to_frame(r_other));
      index[c] = at_delimiter ? find_bit(b, CAN_FIELD_CRC_DELIMITER, BIT_FRAME, 0) :
          find_bit(b, CAN_FIELD_DATA, BIT_FRAME, 0) + 37;
      losses_before[c] = ref_losses[c];
      fork
        send(c, r_main, 0, index[c], 1'b1);
        send_from_other(c, r_other, 1'b0);
      join
    end
    wait_recovered(which, what);
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      check(losses_at_flag[c] == losses_before[c] + 1, $sformatf(
            "%s: arbitration lost once on ch%0d up to the flag (%0d times)", what, c,
            losses_at_flag[c] - losses_before[c]));
      if (!fdf) begin
        check(flag_delay[c] > 0 && flag_delay[c] <= nominal_bit(c), $sformatf(
              "%s: flag within one nominal bit on ch%0d (%0d clocks)", what, c, flag_delay[c]));
      end else if (at_delimiter) begin
        check(flag_delay[c] > 0 && flag_delay[c] <= set_sample(data_timing[c]) + set_phase2(
              timing[c]) + set_bit(data_timing[c]), $sformatf(
              "%s: flag at the end of the delimiter on ch%0d (%0d clocks)", what, c, flag_delay[c]
              ));
      end else begin
        check(flag_delay[c] > 0 && flag_delay[c] <= set_bit(data_timing[c]), $sformatf(
              "%s: flag within one data bit on ch%0d (%0d clocks)", what, c, flag_delay[c]));
      end
    end
    cover_field[what]++;
  endtask


  // A frame of the copies without data, so that a flip armed for a bit of the next frame
  // cannot fall in it.
  function automatic request_t short_request(int c);
    return make_request(29'(11'h0C8 + c), 1'b0, 1'b0, 4'd0, c);
  endfunction

  // Node W gets its frame once it receives that of the copies, because in bus idle it
  // would start one of its own.
  task automatic wait_transmitting(input logic [NumCh-1:0] which);
    longint start;
    logic [NumCh-1:0] under_way;
    start = cycle;
    under_way = '0;
    while ((under_way & which) != which && cycle - start < 400_000) begin
      @(posedge clk);
      for (int c = 0; c < NumCh; c++) under_way[c] = main_transmitter[c] && main_bit_count[c] >= 4;
    end
    check((under_way & which) == which, "copies transmitting");
  endtask

  // node W starts its FD frame in the third intermission bit after a frame of the copies,
  // and the checker copy disagrees in its data phase
  task automatic third_bit_after_own_case(input string what, input logic [NumCh-1:0] which);
    request_t r_other[NumCh];
    frame_bits_t b;
    int after_ten[NumCh];
    int target[NumCh];
    wait_integrated();
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      r_other[c] = make_request(29'(11'h0D0 + c), 1'b1, 1'b1, 4'd10, 13 * c);
      b = build(to_frame(r_other[c]));
      after_ten[c] = ref_starts_after_ten[c];
      target[c] = sent_main[c] + 1;
      send(c, short_request(c), 0, find_bit(b, CAN_FIELD_DATA, BIT_FRAME, 0) + 37, 1'b1);
    end
    wait_transmitting(which);
    for (int c = 0; c < NumCh; c++) if (which[c]) send_from_other(c, r_other[c], 1'b1);
    wait_recovered(which, what);
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      check(sent_main[c] == target[c], $sformatf("%s: frame of the copies sent on ch%0d", what, c));
      check(ref_starts_after_ten[c] > after_ten[c], $sformatf(
            "%s: start of frame after ten recessive bits on ch%0d", what, c));
      check(flag_delay[c] > 0 && flag_delay[c] <= set_bit(data_timing[c]), $sformatf(
            "%s: flag within one data bit on ch%0d (%0d clocks)", what, c, flag_delay[c]));
    end
    cover_field[what]++;
  endtask

  // The copies have a frame pending when node W starts one in their third intermission bit.
  // They join it without a start of frame of their own, win arbitration and then disagree.
  task automatic join_case(input string what, input bit at_delimiter,
                           input logic [NumCh-1:0] which);
    request_t r_main[NumCh];
    request_t r_other[NumCh];
    frame_bits_t b;
    int index[NumCh];
    int joins_before[NumCh];
    int losses_before[NumCh];
    int expected[NumCh];
    wait_integrated();
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      r_main[c] = make_request(29'(11'h0A0 + c), 1'b1, 1'b1, 4'd10, 17 * c);
      r_other[c] = make_request(29'(11'h0B0 + c), 1'b1, 1'b1, 4'd10, 19 * c);
      b = build(to_frame(r_main[c]));
      index[c] = at_delimiter ? find_bit(b, CAN_FIELD_CRC_DELIMITER, BIT_FRAME, 0) :
          find_bit(b, CAN_FIELD_DATA, BIT_FRAME, 0) + 37;
      expected[c] = at_delimiter ? set_sample(data_timing[c]) + set_phase2(timing[c]) :
          set_bit(data_timing[c]);
      joins_before[c] = ref_joins[c];
      losses_before[c] = ref_losses[c];
      send(c, short_request(c), -1, 0, 1'b0);
    end
    wait_transmitting(which);
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      send(c, r_main[c], 0, index[c], 1'b1);
      send_from_other(c, r_other[c], 1'b1);
    end
    wait_recovered(which, what);
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      check(joins_at_flag[c] == joins_before[c] + 1 && losses_at_flag[c] == losses_before[c],
            $sformatf("%s: frame joined and arbitration won on ch%0d", what, c));
      check(flag_delay[c] == expected[c], $sformatf(
            "%s: flag %0d clocks after the disagreement on ch%0d, %0d expected", what,
            flag_delay[c], c, expected[c]));
    end
    cover_field[what]++;
  endtask

  // Another node's flag in a frame of node W gives the tracker a fixed stuff bit of the
  // wrong value or a dominant CRC delimiter. With a disagreement on the same delimiter
  // the channel is Blocked and the tracker finds no error.
  task automatic received_error_case(input string what, input bit at_delimiter,
                                     input bit blocked, input logic [NumCh-1:0] which);
    request_t r_other[NumCh];
    frame_bits_t b;
    int index[NumCh];
    int errors_before[NumCh];
    int target[NumCh];
    wait_integrated();
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      index[c] = -1;
      // a recessive fixed stuff bit, which a dominant flag turns into an error
      for (int s = 0; s < 32 && index[c] < 0; s++) begin
        r_other[c] = make_request(29'(11'h1A0 + c), 1'b1, 1'b1, 4'd10, 23 * c + s);
        b = build(to_frame(r_other[c]));
        if (at_delimiter) index[c] = find_bit(b, CAN_FIELD_CRC_DELIMITER, BIT_FRAME, 0);
        else
          for (int i = b.length - 1; i > 0; i--)
            if (b.field[i] == CAN_FIELD_FIXED_STUFF && b.value[i]) index[c] = i;
      end
      check(index[c] > 0, $sformatf("%s: bit found in the frame on ch%0d", what, c));
      errors_before[c] = ref_to_nominal_error[c];
      target[c] = received_main[c] + 1;
      error_flag_by_other[c] = 1'b1;
      error_flag_at[c] = index[c];
      if (blocked) flip_only(c, 0, index[c], 1'b1);
      send_from_other(c, r_other[c], 1'b0);
    end
    if (blocked) wait_recovered(which, what);
    // restarted copies integrate first and can miss the retransmission
    for (int c = 0; c < NumCh; c++) begin
      if (!which[c]) continue;
      if (!blocked) wait_count(received_main, c, target[c]);
      error_flag_by_other[c] = 1'b0;
      if (blocked) begin
        check(ref_to_nominal_error[c] == errors_before[c], $sformatf(
              "%s: no tracker error while Blocked on ch%0d", what, c));
        check(flag_delay[c] > 0 && flag_delay[c] <= set_sample(data_timing[c]) + set_phase2(
              timing[c]) + set_bit(data_timing[c]), $sformatf(
              "%s: flag at the end of the delimiter on ch%0d (%0d clocks)", what, c, flag_delay[c]
              ));
      end else begin
        check(ref_to_nominal_error[c] > errors_before[c], $sformatf(
              "%s: nominal set taken back at the error on ch%0d", what, c));
        check(received_main[c] == target[c] && main_last_id[c] == r_other[c].id, $sformatf(
              "%s: frame of node W received after its retransmission on ch%0d", what, c));
      end
    end
    cover_field[what]++;
  endtask

  // TEST SEQUENCE
  initial begin
    int seed;
    logic [NumCh-1:0] all;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    all = '1;
    rst_n = 1'b0;
    mode = MODE_ROLLBACK;
    gd_clear = 1'b0;
    ftti = 32'd0;
    for (int c = 0; c < NumCh; c++) begin
      timing[c] = '{brp: 8'(NominalBrp[c]), prop: 4'd6, phase1: 4'd3, phase2: 4'd3, sjw: 2'd3};
      data_timing[c] = (c == 0) ? Data2M : ((c == 1) ? Data5M : Data8M);
      node_data_timing[c] = data_timing[c];
      flip_kind[c] = 0;
      flip_bit[c] = 0;
      main_request[c] = '0;
      other_request[c] = '0;
      error_flag_at[c] = -1;
    end
    send_main = '0;
    send_other = '0;
    other_early = '0;
    flip_main = '0;
    flip_chk = '0;
    flip_other = '0;
    noise_on = '0;
    copy_rst_n = '1;
    error_flag_by_other = '0;
    random_inject = 1'b1;
    inject_force = '0;
    tick(5);
    rst_n <= 1'b1;

    wait_armed(all, "armed at bus idle after reset");

    // CLEAN TRAFFIC, FD FRAMES OF 0 TO 64 BYTES AND CLASSICAL FRAMES
    clean_traffic(all, 1'b1, 1'b1, 4'd0, "FD, BRS, no data");
    clean_traffic(all, 1'b1, 1'b1, 4'd8, "FD, BRS, 8 bytes");
    clean_traffic(all, 1'b1, 1'b0, 4'd10, "FD, no BRS, 16 bytes");
    clean_traffic(all, 1'b1, 1'b1, 4'd13, "FD, BRS, 32 bytes");
    clean_traffic(all, 1'b1, 1'b1, 4'd15, "FD, BRS, 64 bytes");
    clean_traffic(all, 1'b0, 1'b0, 4'd8, "classical, 8 bytes");
    clean_traffic(all, 1'b1, 1'b1, 4'd9, "FD, BRS, extended format", 1'b1);
    clean_traffic(all, 1'b0, 1'b0, 4'd4, "classical remote frame", 1'b0, 1'b1);
    check(ref_to_data.sum() >= 16 && ref_to_nominal_crc.sum() >= 16,
          "data set taken over at BRS and back at the CRC delimiter");

    // DISAGREEMENTS IN AN OWN FD FRAME
    own_case("SOF", CAN_FIELD_SOF, BIT_FRAME, 0, 4'd10, 1'b1, 1'b1);
    own_case("identifier bit", CAN_FIELD_ARBITRATION, BIT_FRAME, 0, 4'd10, 1'b1, 1'b0);
    own_case("reserved bit", CAN_FIELD_CONTROL, BIT_FRAME, 1, 4'd10, 1'b1, 1'b1);
    own_case("BRS", CAN_FIELD_BRS, BIT_FRAME, 0, 4'd10, 1'b1, 1'b0);
    own_case("ESI", CAN_FIELD_ESI, BIT_FRAME, 0, 4'd10, 1'b1, 1'b1);
    own_case("DLC bit", CAN_FIELD_DLC, BIT_FRAME, 1, 4'd15, 1'b1, 1'b0);
    own_case("dynamic stuff bit", CAN_FIELD_STUFF, BIT_FRAME, 0, 4'd10, 1'b1, 1'b1);
    own_case("last data bit", CAN_FIELD_DATA, BIT_FRAME, 1, 4'd15, 1'b1, 1'b0);
    own_case("stuff count", CAN_FIELD_STUFF_COUNT, BIT_FRAME, 0, 4'd10, 1'b1, 1'b1);
    own_case("fixed stuff bit", CAN_FIELD_FIXED_STUFF, BIT_FRAME, 0, 4'd15, 1'b1, 1'b0);
    own_case("last CRC bit", CAN_FIELD_CRC, BIT_FRAME, 1, 4'd15, 1'b1, 1'b1);
    own_case("CRC delimiter", CAN_FIELD_CRC_DELIMITER, BIT_FRAME, 0, 4'd10, 1'b1, 1'b0);
    own_case("ACK slot", CAN_FIELD_TAIL, BIT_ACK_SLOT, 0, 4'd10, 1'b1, 1'b1);
    own_case("last EOF bit", CAN_FIELD_TAIL, BIT_EOF, 1, 4'd12, 1'b1, 1'b0);
    own_case("data bit without BRS", CAN_FIELD_DATA, BIT_FRAME, 1, 4'd8, 1'b0, 1'b1);
    check(ref_to_nominal_flag.sum() > 0, "nominal set taken back at the start of a flag");

    // DISAGREEMENTS AFTER THE ACK
    after_ack_case("ACK delimiter after the ACK", 0, 1'b0);
    for (int i = 0; i < 7; i++) after_ack_case($sformatf("EOF bit %0d after the ACK", i), 1 + i, i % 2 == 0);
    for (int i = 0; i < 3; i++)
      after_ack_case($sformatf("intermission bit %0d after the ACK", i), 8 + i, i % 2 == 1);
    check(after_ack_cases == 11, "every bit after the ACK slot taken");

    // A FLIPPED BIT IN BUS IDLE
    begin
      int base[NumCh];
      for (int c = 0; c < 3; c++) begin
        base[c] = flags_measured[c];
        send(c, short_request(c), 3, 0, 1'b1);
      end
      wait_recovered(3'b111, "bus idle");
      for (int c = 0; c < 3; c++) begin
        check(flags_measured[c] == base[c] + 1 && flag_delay[c] > 0 &&
                flag_delay[c] <= nominal_bit(c), $sformatf(
              "bus idle: flag within one nominal bit on ch%0d (%0d)", c, flag_delay[c]));
      end
      cover_field["bus idle"]++;
    end

    // ANOTHER NODE'S ERROR FLAG IN OUR DATA PHASE
    // The copies flag a bit error and then disagree in their delimiter or intermission.
    for (int k = 0; k < 2; k++) begin
      request_t r;
      frame_bits_t b;
      int count_before[NumCh];
      for (int c = 0; c < 3; c++) begin
        r = make_request(29'(11'h140 + c), 1'b1, 1'b1, 4'd12, k + c);
        b = build(to_frame(r));
        error_flag_at[c] = find_bit(b, CAN_FIELD_DATA, BIT_FRAME, 0) + 5 + 9 * k;
        count_before[c] = errors_main[c];
        send(c, r, k == 0 ? 1 : 2, k == 0 ? 3 : 1, k == 1);
      end
      wait_recovered(3'b111,
                     k == 0 ? "error flag of another node, disagreement in the delimiter" :
                     "error flag of another node, disagreement in intermission");
      for (int c = 0; c < 3; c++) begin
        check(errors_main[c] > count_before[c] && flag_delay[c] == nominal_bit(c), $sformatf(
              "another node's flag, then one nominal bit from the disagreement to the flag on ch%0d (%0d)",
              c,
              flag_delay[c]
              ));
      end
      cover_field[k==0?"error delimiter" : "intermission"]++;
    end
    check(ref_to_nominal_error.sum() > 0, "nominal set taken back at a tracker error");

    // ARBITRATION LOST TO AN FD FRAME WITH BRS
    arbitration_case("arbitration lost, disagreement in the data phase", 1'b1, 1'b0, 3'b111);
    arbitration_case("arbitration lost, disagreement at the CRC delimiter", 1'b1, 1'b1, 3'b111);

    // RETRANSMISSION IN THE THIRD INTERMISSION BIT AFTER AN ERROR FRAME
    for (int k = 0; k < 2; k++) begin
      request_t r;
      frame_bits_t b;
      int after_ten[NumCh];
      logic [NumCh-1:0] which;
      which = (k == 0) ? 4'b0111 : 4'b1110;
      wait_integrated();
      for (int c = 0; c < NumCh; c++) begin
        if (!which[c]) continue;
        r = make_request(29'(11'h0A0 + c), k == 0, 1'b1, 4'd10, 11 * c);
        b = build(to_frame(r));
        after_ten[c] = ref_starts_after_ten[c];
        error_flag_by_other[c] = 1'b1;
        error_flag_at[c] = find_bit(b, CAN_FIELD_DATA, BIT_FRAME, 0) + 3;
        flip_only(c, 0, find_bit(b, CAN_FIELD_DATA, BIT_FRAME, 0) + 40, 1'b1);
        send_from_other(c, r, 1'b1);
      end
      wait_recovered(which,
                     k == 0 ? "FD retransmission in the third intermission bit" :
                     "classical retransmission in the third intermission bit");
      for (int c = 0; c < NumCh; c++) begin
        if (!which[c]) continue;
        error_flag_by_other[c] = 1'b0;
        check(ref_starts_after_ten[c] > after_ten[c], $sformatf(
              "retransmission taken as a start of frame after ten recessive bits on ch%0d", c));
        check(flag_delay[c] > 0 && flag_delay[c] <= (k == 0 ? set_bit(data_timing[c]) : nominal_bit(
              c)), $sformatf("retransmission: flag within one bit on ch%0d (%0d)", c, flag_delay[c]
              ));
      end
      cover_field[k==0?"FD retransmission" : "classical retransmission"]++;
    end

    // ANOTHER NODE'S FRAME AND A JOINED FRAME IN THE THIRD INTERMISSION BIT
    third_bit_after_own_case("frame of node W in the third intermission bit", 4'b0111);
    join_case("joined frame, disagreement in the data phase", 1'b0, 4'b1100);
    join_case("joined frame, disagreement at the CRC delimiter", 1'b1, 4'b1100);

    // TRACKER ERRORS IN A RECEIVED FRAME
    received_error_case("fixed stuff bit error", 1'b0, 1'b0, 4'b0111);
    received_error_case("CRC delimiter error", 1'b1, 1'b0, 4'b0111);
    received_error_case("dominant CRC delimiter while Blocked", 1'b1, 1'b1, 4'b0111);

    // CLASSICAL ARBITRATION LOSS AT 1 MBIT/S
    arbitration_case("classical arbitration lost, disagreement in the data field", 1'b0, 1'b0,
                     4'b1110);
    arbitration_case("classical arbitration lost, disagreement at the CRC delimiter", 1'b0, 1'b1,
                     4'b1110);

    // SELF-TEST INJECTION IN THE DATA PHASE OF AN OWN FRAME
    begin
      request_t r;
      int count_before[NumCh];
      for (int c = 0; c < NumCh; c++) begin
        count_before[c] = injections_data[c];
        r = make_request(29'(11'h160 + c), 1'b1, 1'b1, 4'd15, c);
        send(c, r, -1, 0, 1'b0);
      end
      for (int i = 0; i < 40; i++) begin
        @(posedge clk);
        while (!(main_data_phase & main_transmitter)) @(posedge clk);
        tick(3);
        inject_force <= main_data_phase & main_transmitter;
        @(posedge clk);
        inject_force <= '0;
        tick(7);
      end
      wait_idle(all);
      for (int c = 0; c < NumCh; c++) begin
        check(injections_data[c] > count_before[c], $sformatf(
              "self-test injections in the data phase of an own frame on ch%0d", c));
      end
    end
    clean_traffic(all, 1'b1, 1'b1, 4'd9, "traffic after the injections");

    // DATA BIT-TIMING CHANGES
    // Between frames: channel 1 from 5 to 8 Mbit/s and back.
    wait_idle(all);
    @(posedge clk);
    data_timing[1] <= Data8M;
    node_data_timing[1] <= Data8M;
    own_case("data bit after a change between frames", CAN_FIELD_DATA, BIT_FRAME, 1, 4'd10, 1'b1,
             1'b0);
    wait_idle(all);
    @(posedge clk);
    data_timing[1] <= Data5M;
    node_data_timing[1] <= Data5M;

    // Within a frame on channel 3: the data set changes during arbitration, so that the
    // switch takes its PHASE2, and its segments again during the data phase.
    begin
      request_t r;
      frame_bits_t b;
      int index;
      r = make_request(29'(11'h170), 1'b1, 1'b1, 4'd12, 5);
      b = build(to_frame(r));
      index = find_bit(b, CAN_FIELD_DATA, BIT_FRAME, 0) + 60;
      send(3, r, 0, index, 1'b1);
      while (!(main_transmitter[3] && main_bit_count[3] == 5)) @(posedge clk);
      data_timing[3] <= Data5M;
      node_data_timing[3] <= Data5M;
      while (!(main_data_phase[3] && main_bit_count[3] == index - 30)) @(posedge clk);
      tick(4);
      data_timing[3] <= '{brp: 8'd0, prop: 4'd2, phase1: 4'd2, phase2: 4'd2, sjw: 2'd1};
      node_data_timing[3] <= '{brp: 8'd0, prop: 4'd2, phase1: 4'd2, phase2: 4'd2, sjw: 2'd1};
      wait_recovered(4'b1000, "data timing changed within a frame");
      check(flag_delay[3] == 10, $sformatf(
            "flag one new data bit after the disagreement (%0d clocks)", flag_delay[3]));
      cover_field["timing change within a frame"]++;
    end
    clean_traffic(all, 1'b1, 1'b1, 4'd11, "traffic after the timing changes");

    // SPLIT MODE, THE MAIN COPY ALONE
    wait_idle(all);
    @(posedge clk);
    mode <= MODE_SPLIT;
    noise_on <= '1;
    tick(10);
    check(armed == '0, "split mode is not armed");
    clean_traffic(all, 1'b1, 1'b1, 4'd14, "split mode");
    clean_traffic(all, 1'b1, 1'b0, 4'd3, "split mode without BRS");
    wait_idle(all);
    @(posedge clk);
    mode <= MODE_ROLLBACK;
    gd_clear <= 1'b1;
    copy_rst_n <= '0;
    noise_on <= '0;
    @(posedge clk);
    gd_clear   <= 1'b0;
    copy_rst_n <= '1;
    wait_armed(all, "armed again after split mode");
    tick(2000);
    clean_traffic(all, 1'b1, 1'b1, 4'd15, "lockstep after split mode");

    // LOCKSTEP ENTRY IN THE DATA PHASE
    // Both copies are reset at the entry, and a channel left Held on a busy bus is Armed at
    // bus idle without a restart.
    wait_idle(all);
    @(posedge clk);
    mode <= MODE_SPLIT;
    tick(10);
    begin
      int entries[NumCh];
      longint start;
      for (int c = 0; c < NumCh; c++) begin
        entries[c] = ref_to_nominal_entry[c];
        send(c, make_request(29'(11'h180 + c), 1'b1, 1'b1, 4'd15, c), -1, 0, 1'b0);
      end
      start = cycle;
      while ((main_data_phase & main_transmitter) != all && cycle - start < 400_000)
        @(posedge clk);
      tick(5);
      mode <= MODE_ROLLBACK;
      gd_clear <= 1'b1;
      copy_rst_n <= '0;
      @(posedge clk);
      gd_clear   <= 1'b0;
      copy_rst_n <= '1;
      tick(2);
      check(armed == '0, "held after an entry on a busy bus");
      wait_armed(all, "armed at bus idle after an entry in the data phase");
      for (int c = 0; c < NumCh; c++) begin
        check(ref_to_nominal_entry[c] == entries[c] + 1, $sformatf(
              "nominal set taken back at the entry on ch%0d", c));
      end
      cover_field["lockstep entry in the data phase"]++;
    end
    tick(2000);
    clean_traffic(all, 1'b1, 1'b1, 4'd12, "lockstep after an entry in the data phase");

    // SUMMARY
    for (int c = 0; c < NumCh; c++) begin
      $display(
          "ch%0d: %0d TXD edges with exactly 2 clocks of delay (%0d in the data phase), %0d late",
          c, delay_edges[c], delay_edges_data[c], delay_bad[c]);
      check(delay_bad[c] == 0 && delay_edges_data[c] > 100, $sformatf(
            "transmit delay in both phases on ch%0d", c));
      check(mismatches[c] == 0, $sformatf("cycle-exact match with the reference on ch%0d", c));
      check(invariant_bad[c] == 0, $sformatf("no disagreeing dominant bit on ch%0d", c));
      check(flag_boundary_bad[c] == 0, $sformatf(
            "every flag at the first boundary after its disagreement on ch%0d", c));
      check(flag_length_bad[c] == 0, $sformatf("every flag six nominal bits long on ch%0d", c));
      $display(
          "ch%0d: set switches to data %0d, to nominal at the CRC delimiter %0d, at an error %0d, at a flag %0d; arbitrations lost %0d",
          c, ref_to_data[c], ref_to_nominal_crc[c], ref_to_nominal_error[c],
          ref_to_nominal_flag[c], ref_losses[c]);
    end
    for (int c = 0; c < 3; c++) begin
      check(
          ref_to_data[c] > 0 && ref_to_nominal_crc[c] > 0 && ref_to_nominal_error[c] > 0 &&
            ref_to_nominal_flag[c] > 0 && ref_losses[c] > 0,
          $sformatf("every switch of the parameter set and an arbitration loss covered on ch%0d", c
          ));
    end
    check(cover_field.num() == 33, $sformatf("%0d of 33 cases covered", cover_field.num()
          ));
    foreach (cover_field[name]) $display("cover: %s %0d", name, cover_field[name]);
    $display("can_fd: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "can_fd failed");
    $finish;
  end

  initial begin
    wait (cycle == Watchdog);
    $display("FAIL watchdog at cycle %0d", cycle);
    $display("can_fd: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "can_fd watchdog");
  end

endmodule
