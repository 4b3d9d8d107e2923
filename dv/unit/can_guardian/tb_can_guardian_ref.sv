// Reference model of one guardian channel, timed in clocks from its own bit start.
// Behavioural model: state moves with blocking assignments and outputs with nonblocking ones.
// verilator lint_off BLKSEQ
module tb_can_guardian_ref
  import flm_pkg::*;
  import tb_can_frame_pkg::*;
#(
  parameter int Stagger = 2
) (
  input logic clk_i,
  input logic rst_ni,
  input flm_mode_e mode_i,
  input logic clear_i,
  input logic fatal_i,
  input can_timing_t timing_i,
  input can_timing_t data_timing_i,
  input logic [31:0] ftti_i,
  input logic inject_i,
  input logic main_tx_i,
  input logic chk_tx_i,
  input logic thd_tx_i,  // compared and gated in voting only
  input logic rxd_i,
  output logic txd_o,
  output logic disagree_o,
  output logic repeat_o,
  output logic mask_o,
  output logic bus_idle_o,
  output logic armed_o,
  output logic st_disagree_o,
  output logic st_compare_o,
  output logic restart_o,
  output logic bit_start_o,  // this cycle is the first clock of a bit
  output int state_o,
  output logic data_set_o,
  output logic own_frame_o,
  output int to_data_o,  // switches of the parameter set, by cause
  output int to_nominal_crc_o,
  output int to_nominal_error_o,
  output int to_nominal_flag_o,
  output int to_nominal_entry_o,
  output int losses_o,  // arbitrations lost by the copies
  output int frame_starts_o,
  output int starts_after_ten_o,  // starts of frame after exactly ten recessive bits
  output int joins_o  // frames of another node that the copies joined in arbitration
);

  localparam int Split = 0;
  localparam int Armed = 1;
  localparam int Blocked = 2;
  localparam int Flag = 3;
  localparam int Delim = 4;
  localparam int Held = 5;
  localparam int Restart = 6;
  localparam int Silent = 7;

  // bit timing, in clocks of a quantum and quanta of a bit
  int prescale;
  int quantum;
  int sample_quantum;
  int quanta_in_bit;
  bit data_set;
  bit synced;
  bit sampled;
  int recessive_bits;
  bit idle;
  bit rx_prev;
  bit txd_prev;
  bit main_prev;
  bit chk_prev;
  bit thd_prev;
  bit boundary;
  bit own_frame;
  bit rx_frame;  // the tracker follows a frame started on the delayed RX
  bit echo;  // from the switch to the data set to the end of the bit that switches back
  bit echo_ends;
  frame_tracker tracker;

  // guardian
  int state;
  int bits_done;
  int restart_wait;
  bit recovering;
  longint window;
  bit [Stagger-1:0] main_line;
  bit [Stagger-1:0] rx_line;

  // thd is the checker TX outside voting
  function automatic bit predicted_txd(int st, bit main_delayed, bit chk, bit thd);
    if (st == Split) return main_delayed;
    if (st == Armed) return main_delayed || chk || thd;
    if (st == Flag) return 1'b0;
    return 1'b1;
  endfunction

  // An agreed edge of the copies in an own frame is the first clock of a bit in its own
  // cycle, and in Blocked the flag starts with it.
  logic voting;
  logic thd_seen;
  logic edge_now;
  assign voting = mode_i == MODE_VOTING;
  assign thd_seen = voting ? thd_tx_i : chk_tx_i;
  assign edge_now = own_frame && main_line[Stagger-1] != main_prev &&
      (state == Split || (chk_tx_i != chk_prev && chk_tx_i == main_line[Stagger-1] &&
                          (!voting || (thd_tx_i != thd_prev && thd_tx_i == main_line[Stagger-1])))) &&
      (state == Split || state == Armed || state == Blocked);
  assign txd_o = (state == Blocked && edge_now) ? 1'b0 :
      predicted_txd(state, main_line[Stagger-1], chk_tx_i, thd_seen);
  assign state_o = state;
  assign bus_idle_o = idle;
  assign armed_o = state == Armed;
  assign mask_o = recovering;
  assign bit_start_o = boundary || edge_now;
  assign data_set_o = data_set;
  assign own_frame_o = own_frame;

  function automatic int first_quanta(can_timing_t t);
    return int'(t.prop) + int'(t.phase1) + 2;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    can_timing_t set_timing;
    int tq;
    bit quantum_last_clock;
    bit fall;
    bit early;
    int error;
    int jump;
    bit eligible;
    bit act;
    bit restart_bit;
    bit sample_now;
    bit bit_over;
    bit next_boundary;
    bit lockstep;
    bit disagree_now;
    bit main_delayed;
    bit rx_late;
    bit own_sof;
    bit rx_sof;
    bit between;
    bit agreed;
    bit copies_edge;
    bit join_now;
    bit entry_switch;
    bit taken;
    bit nominal_sample;
    take_t take;
    int next_state;
    bit txd_now;
    if (!rst_ni) begin
      prescale = 0;
      quantum = 0;
      sample_quantum = 127;
      quanta_in_bit = 1;
      data_set = 0;
      synced = 0;
      sampled = 1;
      recessive_bits = 0;
      idle = 0;
      rx_prev = 1;
      txd_prev = 1;
      main_prev = 1;
      chk_prev = 1;
      boundary = 0;
      own_frame = 0;
      rx_frame = 0;
      echo = 0;
      echo_ends = 0;
      if (tracker == null) tracker = new();
      tracker.stop();
      to_data_o = 0;
      to_nominal_crc_o = 0;
      to_nominal_error_o = 0;
      to_nominal_flag_o = 0;
      to_nominal_entry_o = 0;
      losses_o = 0;
      frame_starts_o = 0;
      starts_after_ten_o = 0;
      joins_o = 0;
      state = Held;
      bits_done = 0;
      restart_wait = 0;
      recovering = 0;
      window = 0;
      main_line = '1;
      rx_line = '1;
      thd_prev = 1;
      disagree_o <= 0;
      repeat_o <= 0;
      restart_o <= 0;
      st_disagree_o <= 0;
      st_compare_o <= 0;
    end else begin
      main_delayed = main_line[Stagger-1];
      txd_now = (state == Blocked && edge_now) ? 1'b0 : predicted_txd(state, main_delayed, chk_tx_i, thd_seen);
      lockstep = mode_i != MODE_SPLIT;
      disagree_now = state == Armed && lockstep && (main_delayed != chk_tx_i || main_delayed != thd_seen);

      // BIT TIMING
      set_timing = data_set ? data_timing_i : timing_i;
      tq = int'(set_timing.brp) + 1;
      jump = int'(set_timing.sjw) + 1;
      rx_late = rx_line[Stagger-1];
      fall = rx_prev && !rx_late;
      between = recessive_bits >= 10;

      // an agreed edge of the copies makes this cycle the first clock of a bit
      copies_edge = main_delayed != main_prev &&
          (state == Split || (chk_tx_i != chk_prev && chk_tx_i == main_delayed &&
                              (!voting || (thd_tx_i != thd_prev && thd_tx_i == main_delayed))));
      // only a channel that passes the copies' TX lets them join a frame on the bus
      join_now = copies_edge && !own_frame && rx_frame && tracker.in_arbitration_field() &&
          (state == Split || state == Armed);
      if (join_now) begin
        own_frame = 1;
        rx_frame  = 0;
        joins_o++;
      end
      // from the own flag on, the copies' edges no longer move the timing
      agreed = own_frame && copies_edge && (state == Split || state == Armed || state == Blocked);
      if (agreed) begin
        prescale = 0;
        quantum = 0;
        sample_quantum = first_quanta(set_timing);
        quanta_in_bit = sample_quantum + int'(set_timing.phase2) + 2;
      end
      quantum_last_clock = prescale >= tq - 1;

      own_sof = (state == Split || state == Armed) && main_delayed && !main_line[Stagger-2] &&
          between;
      rx_sof = fall && between && !own_frame && !own_sof;
      early = quantum <= sample_quantum;
      error = early ? quantum : quanta_in_bit - quantum;
      // In an own frame the delayed RX resynchronizes as the copies do, in the nominal
      // phase outside the echo of their data bits, and not in a cycle of an agreed edge.
      eligible = fall && !between && !synced && sampled && !agreed &&
          (!own_frame || ((state == Split || state == Armed || state == Blocked) && !data_set && !echo));
      act = eligible && quantum != 0 && !(early && !txd_prev);
      restart_bit = own_sof || rx_sof || (act && error <= jump);
      if (act && error > jump) begin
        if (early) begin
          sample_quantum += jump;
          quanta_in_bit += jump;
        end else begin
          quanta_in_bit -= jump;
        end
      end
      sample_now = !agreed && quantum_last_clock && quantum == sample_quantum && !restart_bit;
      bit_over = quantum_last_clock && quantum >= quanta_in_bit - 1;
      next_boundary = restart_bit || bit_over;

      // SAMPLE POINT AND FRAME TRACKER
      if (sample_now) begin
        synced = 0;
        sampled = rx_late;
        nominal_sample = !data_set;
        taken = own_frame ? txd_now : rx_late;
        if (own_frame && tracker.in_arbitration() && main_delayed && !rx_late) begin
          own_frame = 0;
          taken = rx_late;
          losses_o++;
        end
        take = tracker.take(taken, state == Blocked || disagree_now);
        if (nominal_sample) begin
          recessive_bits = rx_late ? ((recessive_bits < 11) ? recessive_bits + 1 : 11) : 0;
        end
        if (take.to_data) begin
          data_set = 1;
          echo = 1;
          quanta_in_bit = quantum + int'(data_timing_i.phase2) + 2;
          recessive_bits = 0;
          to_data_o++;
        end
        if (take.to_nominal) begin
          data_set = 0;
          echo_ends = 1;
          quanta_in_bit = quantum + int'(timing_i.phase2) + 2;
          if (take.error) to_nominal_error_o++;
          else to_nominal_crc_o++;
        end
      end
      if (own_sof || rx_sof || eligible) synced = 1;
      if (own_sof || rx_sof) begin
        tracker.start();
        data_set = 0;
        frame_starts_o++;
        if (recessive_bits == 10) starts_after_ten_o++;
      end
      if (rx_sof) rx_frame = 1;
      if (own_sof) rx_frame = 0;
      if (fall || own_sof) recessive_bits = 0;
      if (own_sof) own_frame = 1;

      // GUARDIAN
      lockstep = mode_i != MODE_SPLIT;
      disagree_now = state == Armed && lockstep && (main_delayed != chk_tx_i || main_delayed != thd_seen);
      disagree_o <= disagree_now;
      repeat_o <= disagree_now && window > 0;
      // the self-test injection reaches only the compare registers
      st_compare_o <= main_delayed ^ chk_tx_i ^ inject_i;
      st_disagree_o <= state == Armed && lockstep && (main_delayed ^ chk_tx_i ^ inject_i);
      if (window > 0) window--;
      next_state = state;
      case (state)
        Split: begin
          recovering = 0;
          window = 0;
          if (fatal_i) next_state = next_boundary ? Silent : Split;
          else if (lockstep) next_state = idle ? Armed : Held;
        end
        Armed: begin
          if (disagree_now) begin
            next_state = next_boundary ? Flag : Blocked;
            bits_done  = 0;
            recovering = 1;
            window     = (ftti_i > 0) ? longint'(ftti_i) - 1 : 0;
          end else if (fatal_i) next_state = next_boundary ? Silent : Armed;
          else if (!lockstep) next_state = Split;
        end
        Blocked: if (next_boundary || agreed) next_state = Flag;
        Flag:
        if (next_boundary) begin
          bits_done++;
          if (bits_done == 6) begin
            next_state = Delim;
            bits_done  = 0;
          end
        end
        Delim:
        if (next_boundary) begin
          bits_done++;
          if (bits_done == 8) begin
            bits_done = 0;
            if (fatal_i || mode_i == MODE_FAIL_SILENT) next_state = Silent;
            else if (!lockstep) next_state = Split;
            else next_state = Held;
          end
        end
        Held: begin
          if (fatal_i) next_state = Silent;
          else if (!lockstep) next_state = Split;
          else if (idle) begin
            next_state   = recovering ? Restart : Armed;
            restart_wait = 0;
          end
        end
        Restart: begin
          restart_wait++;
          if (fatal_i) next_state = Silent;
          else if (!lockstep) next_state = Split;
          else if (restart_wait == Stagger + 2) begin
            next_state = Armed;
            recovering = 0;
          end
        end
        default: next_state = Silent;
      endcase
      if (clear_i && lockstep && !fatal_i && state != Silent && state != Split) begin
        next_state = idle ? Armed : Held;
        bits_done = 0;
        recovering = 0;
        window = 0;
      end
      // the own error flag ends the frame for the tracker and runs on nominal bits
      if (next_state == Flag && state == Blocked && agreed) begin
        sample_quantum = first_quanta(timing_i);
        quanta_in_bit = sample_quantum + int'(timing_i.phase2) + 2;
      end
      if (next_state == Flag && state != Flag) begin
        if (idle) synced = 1;
        echo = 0;
        echo_ends = 0;
        recessive_bits = 0;
        tracker.stop();
        if (data_set) to_nominal_flag_o++;
        data_set = 0;
      end
      // A lockstep entry ends the frame for the tracker, also when it leaves Split. In the
      // data set the rest of the bit is a nominal phase segment 2.
      entry_switch = 0;
      if (clear_i && lockstep && !fatal_i && state != Silent) begin
        tracker.stop();
        echo = 0;
        echo_ends = 0;
        if (data_set) begin
          to_nominal_entry_o++;
          entry_switch = 1;
        end
        data_set = 0;
      end
      restart_o <= state == Held && next_state == Restart;
      state = next_state;

      // advance the bit clock
      if (next_boundary && echo_ends) begin
        echo = 0;
        echo_ends = 0;
      end
      if (next_boundary) begin
        set_timing = data_set ? data_timing_i : timing_i;
        prescale = 0;
        quantum = 0;
        sample_quantum = first_quanta(set_timing);
        quanta_in_bit = sample_quantum + int'(set_timing.phase2) + 2;
      end else if (entry_switch) begin
        prescale = 0;
        sample_quantum = first_quanta(timing_i);
        quantum = sample_quantum + 1;
        quanta_in_bit = sample_quantum + int'(timing_i.phase2) + 2;
      end else if (quantum_last_clock) begin
        prescale = 0;
        quantum++;
      end else begin
        prescale++;
      end
      boundary = next_boundary;
      idle = recessive_bits == 11;
      if (recessive_bits >= 10) own_frame = 0;
      rx_prev   = rx_late;
      txd_prev  = txd_now;
      main_prev = main_delayed;
      chk_prev  = chk_tx_i;
      thd_prev  = thd_tx_i;
      main_line = {main_line[Stagger-2:0], main_tx_i};
      rx_line   = {rx_line[Stagger-2:0], rxd_i};
    end
  end

endmodule
