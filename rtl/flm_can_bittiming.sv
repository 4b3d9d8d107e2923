// CAN and CAN FD bit timing, own frame and bus idle tracking of one channel.
module flm_can_bittiming
  import flm_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  can_timing_t timing_i,          // nominal set
  input  can_timing_t data_timing_i,     // data set
  input  logic        rx_i,              // RXD as the checker copy sees it
  input  logic        tx_dominant_i,     // own TXD dominant in the previous clock
  input  logic        tx_sof_i,          // own TXD turns dominant in the next clock
  input  logic        tx_edge_i,         // copies' TX change together in this clock
  input  logic        follow_i,          // Split, Armed or Blocked, the copies time an own frame
  input  logic        join_i,            // with tx_edge_i, copies join a frame taken from RX
  input  logic        tx_flag_i,         // own error flag starts next, or now at an agreed edge
  input  logic        lost_i,            // own TX recessive in the arbitration field, RX dominant
  input  logic        to_data_i,         // with sample_o, data set from the next clock
  input  logic        to_nominal_i,      // with sample_o, nominal set from the next clock
  input  logic        nominal_i,         // frame abandoned, nominal set from the next clock
  output logic        bit_start_o,       // first clock of a bit
  output logic        bit_start_next_o,  // the next clock is the first of a bit
  output logic        sample_o,          // last clock of phase segment 1
  output logic        sof_o,             // hard synchronization at a start of frame
  output logic        edge_o,            // agreed edge that starts a bit in this clock
  output logic        own_frame_o,
  output logic        own_frame_next_o,
  output logic        data_set_o,
  output logic        bus_idle_o
);

  localparam int unsigned PrescW = $bits(timing_i.brp);
  localparam int unsigned QuantumW = 7;  // 49 quanta plus one jump
  localparam int unsigned IdleBits = 11;
  localparam int unsigned GapBits = 10;  // between frames, a falling edge is a start of frame
  localparam int unsigned IdleW = $clog2(IdleBits + 1);

  // SEGMENTS OF BOTH SETS
  // Quantum index of the sample point and of the last quantum
  logic [QuantumW-1:0] sample_nominal;
  logic [QuantumW-1:0] last_nominal;
  logic [QuantumW-1:0] sample_data;
  logic [QuantumW-1:0] last_data;

  assign sample_nominal = QuantumW'(timing_i.prop) + QuantumW'(timing_i.phase1) + QuantumW'(2);
  assign last_nominal = sample_nominal + QuantumW'(timing_i.phase2) + QuantumW'(1);
  assign sample_data = QuantumW'(data_timing_i.prop) + QuantumW'(data_timing_i.phase1) +
      QuantumW'(2);
  assign last_data = sample_data + QuantumW'(data_timing_i.phase2) + QuantumW'(1);

  // STATE
  logic [PrescW-1:0] presc_q;
  logic [PrescW-1:0] presc_d;
  logic [QuantumW-1:0] quantum_q;
  logic [QuantumW-1:0] quantum_d;
  logic [QuantumW-1:0] sample_at_q;
  logic [QuantumW-1:0] sample_at_d;
  logic [QuantumW-1:0] last_q;
  logic [QuantumW-1:0] last_d;
  logic data_set_q;
  logic data_set_d;
  logic echo_q;  // bit timed or begun in the data set, when RXD carries the late echo
  logic echo_d;
  logic synced_q;  // one synchronization between two sample points
  logic synced_d;
  logic rx_q;
  logic sampled_q;  // bus value at the last sample point
  logic sampled_d;
  logic [IdleW-1:0] idle_count_q;
  logic [IdleW-1:0] idle_count_d;
  logic bus_idle_q;
  logic bit_start_q;
  logic own_frame_q;  // copies sending, not yet between frames, arbitration not lost
  logic own_frame_d;

  // SET IN USE
  logic [PrescW-1:0] brp;
  logic [QuantumW-1:0] jump;

  assign brp = data_set_q ? data_timing_i.brp : timing_i.brp;
  assign jump = data_set_q ? QuantumW'(data_timing_i.sjw) + QuantumW'(1) :
      QuantumW'(timing_i.sjw) + QuantumW'(1);

  // EDGE AND PHASE ERROR
  logic quantum_end;
  logic between;
  logic falling_edge;
  logic hard_sync;
  logic flag_sync;
  logic edge_sync;
  logic resync_edge;
  logic rx_timing;
  logic early;
  logic [QuantumW-1:0] phase_error;
  logic resync;
  logic restart;
  logic lengthen;
  logic shorten;
  logic [QuantumW-1:0] sample_at_adj;
  logic [QuantumW-1:0] last_adj;
  logic bit_end;
  logic sample;
  logic switch_data;
  logic switch_nominal;
  logic switch_entry;

  assign quantum_end = presc_q >= brp;
  assign between = idle_count_q >= IdleW'(GapBits);
  assign falling_edge = rx_q & ~rx_i;
  assign hard_sync = (tx_sof_i | (falling_edge & ~own_frame_q)) & between;
  assign flag_sync = tx_flag_i & bus_idle_q;
  assign edge_sync = tx_edge_i & (own_frame_q | join_i);

  // In the nominal bits of an own frame RXD resynchronizes the timing as it does a
  // transmitting copy, which moves its grid on the ACK of other nodes without an edge on its
  // TX. In and just after the data phase RXD is a loop delay late and is not used.
  assign rx_timing = ~own_frame_q | (follow_i & ~echo_q);
  assign resync_edge = falling_edge & ~between & rx_timing & ~synced_q & sampled_q & ~edge_sync;
  assign early = quantum_q <= sample_at_q;
  assign phase_error = early ? quantum_q : last_q - quantum_q + QuantumW'(1);

  // A receiver does not resynchronize on the echo of its own dominant TXD, which comes back
  // late by the loop delay and would otherwise stretch every bit it drives.
  assign resync = resync_edge & (quantum_q != '0) & ~(early & tx_dominant_i);
  assign restart = hard_sync | (resync & (phase_error <= jump));
  assign lengthen = resync & early & (phase_error > jump);
  assign shorten = resync & ~early & (phase_error > jump);

  always_comb begin
    sample_at_adj = sample_at_q;
    last_adj = last_q;
    if (lengthen) begin
      sample_at_adj = sample_at_q + jump;
      last_adj = last_q + jump;
    end else if (shorten) begin
      last_adj = last_q - jump;
    end
  end

  // An agreed edge makes this clock the first of a bit, so neither the end of the bit nor its
  // sample point that the count would give falls here.
  assign bit_end = quantum_end & (quantum_q >= last_adj) & ~edge_sync;
  assign sample = quantum_end & (quantum_q == sample_at_adj) & ~restart & ~edge_sync;
  assign switch_data = sample & to_data_i;
  assign switch_nominal = sample & to_nominal_i;
  assign switch_entry = nominal_i & data_set_q;

  // PARAMETER SET
  always_comb begin
    data_set_d = data_set_q;
    if (switch_data) begin
      data_set_d = 1'b1;
    end
    if (switch_nominal || hard_sync || tx_flag_i || nominal_i) begin
      data_set_d = 1'b0;
    end
  end

  // A bit that the data set has timed keeps RXD out until it ends, so the echo of the last
  // data bits is not taken for an edge in the CRC delimiter.
  assign echo_d = data_set_d | (echo_q & ~restart & ~bit_end & ~edge_sync);

  // NEXT POSITION
  // A switch at the sample point continues the bit in phase segment 2 of the new set. A
  // lockstep entry in the data set does the same from any clock of the bit.
  logic [QuantumW-1:0] sample_next;
  logic [QuantumW-1:0] phase2_next;
  logic [QuantumW-1:0] last_next;
  logic first_quantum_end;  // a quantum of one clock in the set of the next bit

  assign sample_next = data_set_d ? sample_data : sample_nominal;
  assign phase2_next = sample_next + QuantumW'(1);
  assign last_next = data_set_d ? last_data : last_nominal;
  assign first_quantum_end = (data_set_d ? data_timing_i.brp : timing_i.brp) == '0;

  always_comb begin
    presc_d = presc_q + PrescW'(1);
    quantum_d = quantum_q;
    sample_at_d = sample_at_adj;
    last_d = last_adj;
    if (edge_sync) begin
      presc_d = first_quantum_end ? '0 : PrescW'(1);
      quantum_d = first_quantum_end ? QuantumW'(1) : '0;
      sample_at_d = sample_next;
      last_d = last_next;
    end else if (restart || bit_end) begin
      presc_d = '0;
      quantum_d = '0;
      sample_at_d = sample_next;
      last_d = last_next;
    end else if (switch_data || switch_nominal || switch_entry) begin
      presc_d = '0;
      quantum_d = phase2_next;
      sample_at_d = sample_next;
      last_d = last_next;
    end else if (quantum_end) begin
      presc_d   = '0;
      quantum_d = quantum_q + QuantumW'(1);
    end
  end

  // SYNCHRONIZATION AND IDLE
  // An error flag that starts on an idle bus is its own hard synchronization. It already
  // starts on a bit start, so only the synchronization state is updated here, which keeps
  // the echo of the flag from restarting its first bit.
  always_comb begin
    synced_d = synced_q;
    sampled_d = sampled_q;
    idle_count_d = idle_count_q;
    if (sample) begin
      synced_d  = 1'b0;
      sampled_d = rx_i;
      if (!rx_i) begin
        idle_count_d = '0;
      end else if (!data_set_q && idle_count_q != IdleW'(IdleBits)) begin
        idle_count_d = idle_count_q + IdleW'(1);
      end
    end
    if (hard_sync || flag_sync || resync_edge) begin
      synced_d = 1'b1;
    end
    if (falling_edge || hard_sync || tx_flag_i || switch_data) begin
      idle_count_d = '0;
    end
  end

  // OWN FRAME
  always_comb begin
    own_frame_d = own_frame_q;
    if ((sample && lost_i) || idle_count_d >= IdleW'(GapBits)) begin
      own_frame_d = 1'b0;
    end
    if ((tx_sof_i && between) || (tx_edge_i && join_i)) begin
      own_frame_d = 1'b1;
    end
  end

  // The first bit after reset lasts one quantum and has no sample point, so the
  // configured segments are loaded at its end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presc_q <= '0;
      quantum_q <= '0;
      sample_at_q <= '1;
      last_q <= '0;
      data_set_q <= 1'b0;
      echo_q <= 1'b0;
      synced_q <= 1'b0;
      rx_q <= 1'b1;
      sampled_q <= 1'b1;
      idle_count_q <= '0;
      bus_idle_q <= 1'b0;
      bit_start_q <= 1'b0;
      own_frame_q <= 1'b0;
    end else begin
      presc_q <= presc_d;
      quantum_q <= quantum_d;
      sample_at_q <= sample_at_d;
      last_q <= last_d;
      data_set_q <= data_set_d;
      echo_q <= echo_d;
      synced_q <= synced_d;
      rx_q <= rx_i;
      sampled_q <= sampled_d;
      idle_count_q <= idle_count_d;
      bus_idle_q <= idle_count_d == IdleW'(IdleBits);
      bit_start_q <= (restart | bit_end) & ~edge_sync;
      own_frame_q <= own_frame_d;
    end
  end

  assign bit_start_o = bit_start_q;
  assign bit_start_next_o = (restart | bit_end) & ~edge_sync;
  assign sample_o = sample;
  assign sof_o = hard_sync;
  assign edge_o = edge_sync;
  assign own_frame_o = own_frame_q;
  assign own_frame_next_o = own_frame_d;
  assign data_set_o = data_set_q;
  assign bus_idle_o = bus_idle_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_bit_start_position :
  assert property (bit_start_o |-> presc_q == '0 && quantum_q == '0);

  a_sample_after_sync :
  assert property (sample_o |-> quantum_q != '0);

  a_idle_after_recessive :
  assert property (bus_idle_o |-> sampled_q);

  a_own_start_of_frame :
  assert property (tx_sof_i && between |=> bit_start_o && own_frame_o && !bus_idle_o);

  a_own_flag :
  assert property (tx_flag_i |-> bit_start_next_o || edge_sync);

  a_own_flag_nominal :
  assert property (tx_flag_i |=> !data_set_o && !bus_idle_o);

  a_own_frame_not_idle :
  assert property (own_frame_q |-> !bus_idle_q);

  a_no_rx_hard_sync_in_own_frame :
  assert property (own_frame_q && hard_sync |-> tx_sof_i);

  a_no_rx_sync_in_own_data_phase :
  assert property (own_frame_q && (data_set_q || echo_q || !follow_i) |-> !resync_edge);

  a_echo_with_data_set :
  assert property (data_set_q |-> echo_q);

  a_edge_restarts :
  assert property (edge_sync |=> !bit_start_o && (presc_q == PrescW'(1) || quantum_q == QuantumW'(1)));

  a_data_set_no_idle_count :
  assert property (data_set_q |-> idle_count_q == '0 && !bus_idle_o);

  a_data_set_rise :
  assert property ($rose(data_set_o) |-> $past(switch_data));

  a_switch_exclusive :
  assert property (!(to_data_i && to_nominal_i));

  a_switch_phase2 :
  assert property (switch_data || switch_nominal |=> quantum_q > sample_at_q && !bit_start_o);

  a_entry_phase2 :
  assert property (switch_entry && !restart && !bit_end && !edge_sync |=>
      !data_set_o && quantum_q > sample_at_q && !bit_start_o);

  // COVER POINTS
  // Set switches
  c_to_data :
  cover property (switch_data);

  c_to_nominal :
  cover property (switch_nominal);

  c_flag_in_data_phase :
  cover property (tx_flag_i && data_set_q);

  c_nominal_on_entry :
  cover property (nominal_i && data_set_q);

  // Synchronization in each set
  c_edge_sync_off_count :
  cover property (edge_sync && quantum_q != '0);

  c_resync_data :
  cover property (resync && data_set_q);

  c_resync_own_frame :
  cover property (resync && own_frame_q);

  c_resync_own_frame_late :
  cover property (resync && own_frame_q && early);

  c_echo_after_data_phase :
  cover property (own_frame_q && echo_q && !data_set_q && falling_edge);

  c_start_in_intermission :
  cover property (hard_sync && !bus_idle_q && !tx_sof_i);

  c_arbitration_lost :
  cover property (sample && lost_i && own_frame_q);
`endif

endmodule
