// Classical CAN bit timing and bus idle tracking of one channel.
module flm_can_bittiming
  import flm_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  can_timing_t timing_i,
  input  logic        rx_i,              // RXD as the checker copy sees it
  input  logic        tx_dominant_i,     // own TXD dominant in the previous clock
  input  logic        tx_sof_i,          // own TXD turns dominant in the next clock
  input  logic        tx_flag_i,         // own error flag starts in the next clock
  output logic        bit_start_o,       // first clock of a bit
  output logic        bit_start_next_o,  // the next clock is the first of a bit
  output logic        sample_o,          // last clock of phase segment 1
  output logic        bus_idle_o
);

  localparam int unsigned PrescW = $bits(timing_i.brp);
  localparam int unsigned QuantumW = 7;  // 49 quanta plus one jump
  localparam int unsigned IdleBits = 11;
  localparam int unsigned IdleW = $clog2(IdleBits + 1);
  localparam int unsigned FrameEndBits = 7;  // recessive run found only after the ACK slot

  // NOMINAL SEGMENTS
  logic [QuantumW-1:0] sample_nominal;  // quantum that ends at the sample point
  logic [QuantumW-1:0] last_nominal;
  logic [QuantumW-1:0] jump;

  assign sample_nominal = QuantumW'(timing_i.prop) + QuantumW'(timing_i.phase1) + QuantumW'(2);
  assign last_nominal = sample_nominal + QuantumW'(timing_i.phase2) + QuantumW'(1);
  assign jump = QuantumW'(timing_i.sjw) + QuantumW'(1);

  // STATE
  logic [PrescW-1:0] presc_q;
  logic [PrescW-1:0] presc_d;
  logic [QuantumW-1:0] quantum_q;
  logic [QuantumW-1:0] quantum_d;
  logic [QuantumW-1:0] sample_at_q;
  logic [QuantumW-1:0] sample_at_d;
  logic [QuantumW-1:0] last_q;
  logic [QuantumW-1:0] last_d;
  logic synced_q;  // one synchronization between two sample points
  logic synced_d;
  logic rx_q;
  logic sampled_q;  // bus value at the last sample point
  logic sampled_d;
  logic [IdleW-1:0] idle_count_q;
  logic [IdleW-1:0] idle_count_d;
  logic bus_idle_q;
  logic bit_start_q;
  logic own_frame_q;  // own start of frame sent, end of frame not yet seen
  logic own_frame_d;

  // EDGE AND PHASE ERROR
  logic quantum_end;
  logic falling_edge;
  logic hard_sync;
  logic flag_sync;
  logic resync_edge;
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

  assign quantum_end = presc_q >= timing_i.brp;
  assign falling_edge = rx_q & ~rx_i;
  assign hard_sync = (falling_edge | tx_sof_i) & bus_idle_q;
  assign flag_sync = tx_flag_i & bus_idle_q;
  assign resync_edge = falling_edge & ~bus_idle_q & ~synced_q & sampled_q;
  assign early = quantum_q <= sample_at_q;
  assign phase_error = early ? quantum_q : last_q - quantum_q + QuantumW'(1);

  // A transmitter does not resynchronize on its own dominant edge, which comes back late by
  // the loop delay and would otherwise stretch every bit it drives. Through its own frame it
  // also ignores late edges of other nodes (the ACK slot), so that its bit boundaries stay
  // on those of the copies and a flag never starts inside the bit that disagreed.
  assign resync = resync_edge & (quantum_q != '0) & ~(early & (tx_dominant_i | own_frame_q));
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

  assign bit_end = quantum_end & (quantum_q >= last_adj);
  assign sample  = quantum_end & (quantum_q == sample_at_adj) & ~restart;

  // NEXT POSITION
  always_comb begin
    presc_d = presc_q + PrescW'(1);
    quantum_d = quantum_q;
    sample_at_d = sample_at_adj;
    last_d = last_adj;
    if (restart || bit_end) begin
      presc_d = '0;
      quantum_d = '0;
      sample_at_d = sample_nominal;
      last_d = last_nominal;
    end else if (quantum_end) begin
      presc_d   = '0;
      quantum_d = quantum_q + QuantumW'(1);
    end
  end

  // SYNCHRONIZATION AND IDLE
  // An error flag that starts on an idle bus is its own hard synchronization. It already
  // starts on a bit start, so only the idle and synchronization state is updated here, which
  // keeps the echo of the flag from restarting its first bit.
  always_comb begin
    synced_d = synced_q;
    sampled_d = sampled_q;
    idle_count_d = idle_count_q;
    if (sample) begin
      synced_d  = 1'b0;
      sampled_d = rx_i;
      if (!rx_i) begin
        idle_count_d = '0;
      end else if (idle_count_q != IdleW'(IdleBits)) begin
        idle_count_d = idle_count_q + IdleW'(1);
      end
    end
    if (hard_sync || flag_sync || resync_edge) begin
      synced_d = 1'b1;
    end
    if (falling_edge || hard_sync || flag_sync) begin
      idle_count_d = '0;
    end
  end

  // OWN FRAME
  always_comb begin
    own_frame_d = own_frame_q;
    if (idle_count_q >= IdleW'(FrameEndBits)) begin
      own_frame_d = tx_sof_i;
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
      synced_q <= synced_d;
      rx_q <= rx_i;
      sampled_q <= sampled_d;
      idle_count_q <= idle_count_d;
      bus_idle_q <= idle_count_d == IdleW'(IdleBits);
      bit_start_q <= restart | bit_end;
      own_frame_q <= own_frame_d;
    end
  end

  assign bit_start_o = bit_start_q;
  assign bit_start_next_o = restart | bit_end;
  assign sample_o = sample;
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
  assert property (tx_sof_i && bus_idle_q |=> bit_start_o && !bus_idle_o);

  a_own_flag :
  assert property (tx_flag_i |-> bit_start_next_o);

  a_own_flag_not_idle :
  assert property (tx_flag_i |=> !bus_idle_o);

  // COVER POINTS
  // Error flag in the recessive run that ends a frame
  c_flag_at_frame_end :
  cover property (tx_flag_i && !bus_idle_q && idle_count_q >= IdleW'(FrameEndBits));
`endif

endmodule
