// Bit-level CAN FD node with bit-rate switching for the guardian testbench.
// Behavioural model: state moves with blocking assignments and outputs with nonblocking ones.
// verilator lint_off BLKSEQ
module tb_can_fd_node
  import flm_pkg::*;
  import tb_can_frame_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic restart_i,  // protocol restart, configuration kept
  input can_timing_t timing_i,
  input can_timing_t data_timing_i,
  input logic rx_i,
  input logic send_i,  // queue one frame
  input logic [28:0] id_i,
  input logic ide_i,
  input logic fdf_i,
  input logic brs_i,
  input logic rtr_i,
  input logic [3:0] dlc_i,
  input logic [511:0] data_i,  // byte 0 in bits 511:504
  input logic start_i,  // start the queued frame now, in intermission or idle
  input logic flip_i,  // invert the output for one bit
  input int flip_kind_i,  // 0 bit of the frame, 1 error delimiter, 2 intermission, 3 idle
  input int flip_bit_i,  // SOF is bit 0, -1 the last bit of a sent frame
  output logic tx_o,
  output int sent_o,  // frames completed as transmitter
  output int received_o,  // frames accepted as receiver
  output int errors_o,  // error or overload flags started
  output int lost_o,  // arbitrations lost
  output logic [28:0] last_id_o,
  output logic [3:0] last_dlc_o,
  output logic [511:0] last_data_o,
  output logic transmitter_o,
  output logic data_phase_o,
  output int bit_count_o,  // bit now on TX, counted from SOF
  output logic bit_start_o  // TX starts a bit in this cycle
);

  localparam int Ring = 256;

  typedef enum int {
    N_INTEGRATE,
    N_IDLE,
    N_FRAME,
    N_FLAG,
    N_DELIM,
    N_INTERMISSION
  } node_state_e;

  node_state_e  state;
  int           position;  // clock of the cycle that just ended within its bit
  int           bit_length;  // clocks of the current bit
  int           sample_at;  // clock of the sample point of the current bit
  bit           data_set;
  bit           rx_prev;
  bit           tx_bit;
  bit           out_flip;
  bit           synced;
  bit           restarted;  // a late edge started the transmitted bit again
  bit           sampled;
  int           recessive_run;
  int           flag_bits;
  int           delimiter_bit;
  int           intermission_bit;
  int           bit_count;
  longint       now;

  // transmit side
  bit           transmitter;
  bit           joined;  // took a start of frame in intermission and sends no SOF of its own
  bit           pending;
  frame_t       pending_frame;
  frame_bits_t  bits;
  bit           flip_armed;
  int           flip_kind;
  int           flip_bit;

  // receive side
  frame_tracker tracker;
  int           tail_bit;  // after the CRC delimiter, 1 is the ACK slot
  bit           ack_ok;

  // transmitter delay compensation
  int           loop_delay;
  bit           loop_measuring;
  int           loop_count;
  bit           check_due                                                      [Ring];
  bit           check_value                                                    [Ring];

  // a sent bit from a recessive BRS up to the CRC delimiter, whose echo comes back late
  function automatic bit echo_span();
    int brs_at;
    int delimiter_at;
    brs_at = -1;
    delimiter_at = -1;
    for (int i = 0; i < bits.length; i++) begin
      if (bits.field[i] == CAN_FIELD_BRS && bits.value[i]) brs_at = i;
      if (bits.field[i] == CAN_FIELD_CRC_DELIMITER) delimiter_at = i;
    end
    return brs_at >= 0 && bit_count >= brs_at && bit_count <= delimiter_at;
  endfunction

  function automatic int quantum_clocks(bit data);
    return data ? int'(data_timing_i.brp) + 1 : int'(timing_i.brp) + 1;
  endfunction

  function automatic int bit_clocks(bit data);
    can_timing_t t;
    t = data ? data_timing_i : timing_i;
    return quantum_clocks(data) * (4 + int'(t.prop) + int'(t.phase1) + int'(t.phase2));
  endfunction

  function automatic int sample_clock(bit data);
    can_timing_t t;
    t = data ? data_timing_i : timing_i;
    return quantum_clocks(data) * (3 + int'(t.prop) + int'(t.phase1)) - 1;
  endfunction

  function automatic int phase2_clocks(bit data);
    can_timing_t t;
    t = data ? data_timing_i : timing_i;
    return quantum_clocks(data) * (int'(t.phase2) + 1);
  endfunction

  // the rest of the bit after a sample point is a phase segment 2 of the new set
  task automatic switch_set(input bit data);
    data_set   = data;
    bit_length = position + 1 + phase2_clocks(data);
    sample_at  = -1;
  endtask

  task automatic start_flag();
    if (data_set) switch_set(1'b0);
    sample_at = -1;
    tracker.stop();
    if (state == N_FRAME && transmitter) pending = 1'b1;
    transmitter = 1'b0;
    state = N_FLAG;
    flag_bits = 0;
    delimiter_bit = -1;
    errors_o++;
  endtask

  task automatic start_frame(input bit as_transmitter);
    state = N_FRAME;
    transmitter = as_transmitter;
    joined = 1'b0;
    tracker.start();
    tail_bit = 0;
    ack_ok = 1'b0;
    bit_count = 0;
    data_set = 1'b0;
  endtask

  task automatic take_pending();
    pending = 1'b0;
    bits = build(pending_frame);
  endtask

  // SAMPLE POINT
  task automatic sample (input bit rx);
    take_t t;
    bit sent;
    sampled = rx;
    synced  = 1'b0;
    unique case (state)
      N_INTEGRATE: begin
        recessive_run = rx ? recessive_run + 1 : 0;
        if (recessive_run >= 11) state = N_IDLE;
      end
      N_IDLE:  ;
      N_FRAME: begin
        if (transmitter && bit_count < bits.length) begin
          sent = bits.value[bit_count];
          if (bits.tail[bit_count] == BIT_FRAME) begin
            if (tracker.in_arbitration() && sent && !rx) begin
              transmitter = 1'b0;
              pending = 1'b1;
              lost_o++;
              t = tracker.take(rx, 1'b0);
              return;
            end else begin
              // bits of the data phase are checked at the secondary sample point
              if (!data_set && rx != tx_o && !(joined && bit_count == 0)) begin
                start_flag();
                return;
              end
              t = tracker.take(sent, 1'b1);
              if (t.to_data) switch_set(1'b1);
              if (t.to_nominal) switch_set(1'b0);
              return;
            end
          end else begin
            if (bits.tail[bit_count] == BIT_ACK_SLOT ? rx : !rx) begin
              start_flag();
              return;
            end
            if (bit_count == bits.length - 1) begin
              sent_o++;
              state = N_INTERMISSION;
              intermission_bit = 0;
              transmitter = 1'b0;
            end
            return;
          end
        end

        // receiver
        if (tracker.active) begin
          t = tracker.take(rx, 1'b0);
          if (t.to_data) switch_set(1'b1);
          if (t.to_nominal) switch_set(1'b0);
          if (t.error) begin
            start_flag();
            return;
          end
          if (t.done) begin
            ack_ok   = tracker.crc_ok;
            tail_bit = 1;
          end
          return;
        end
        if (tail_bit == 2 && (!rx || !ack_ok)) begin
          start_flag();
          return;
        end
        if (tail_bit >= 3 && tail_bit <= 8 && !rx) begin
          start_flag();
          return;
        end
        if (tail_bit == 8) begin
          received_o++;
          last_id_o   = tracker.frame.id;
          last_dlc_o  = tracker.frame.dlc;
          last_data_o = '0;
          for (int i = 0; i < tracker.bytes; i++) last_data_o[511-8*i-:8] = tracker.frame.data[i];
        end
        if (tail_bit == 9) begin
          state = N_INTERMISSION;
          intermission_bit = 0;
        end
        tail_bit++;
      end
      N_FLAG: begin
        flag_bits++;
        if (flag_bits == 6) begin
          state = N_DELIM;
          recessive_run = 0;
        end
      end
      N_DELIM: begin
        recessive_run = rx ? recessive_run + 1 : 0;
        if (recessive_run == 8) begin
          state = N_INTERMISSION;
          intermission_bit = 0;
        end
      end
      N_INTERMISSION: begin
        // a dominant third bit is a start of frame, taken at its edge
        if (!rx) begin
          if (intermission_bit != 2) start_flag();
        end else if (++intermission_bit == 3) begin
          state = N_IDLE;
        end
      end
      default: ;
    endcase
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    bit fall;
    bit bit_start;
    bit hard_sync;
    bit start_now;
    bit in_intermission;
    if (!rst_ni) begin
      state = N_INTEGRATE;
      position = 0;
      bit_length = 80;
      sample_at = 59;
      data_set = 1'b0;
      rx_prev = 1'b1;
      tx_bit = 1'b1;
      out_flip = 1'b0;
      synced = 1'b0;
      restarted = 1'b0;
      sampled = 1'b1;
      recessive_run = 0;
      flag_bits = 0;
      delimiter_bit = 0;
      intermission_bit = 0;
      bit_count = 0;
      now = 0;
      transmitter = 1'b0;
      joined = 1'b0;
      pending = 1'b0;
      flip_armed = 1'b0;
      flip_kind = 0;
      flip_bit = 0;
      tail_bit = 0;
      ack_ok = 1'b0;
      loop_delay = 0;
      loop_measuring = 1'b0;
      loop_count = 0;
      for (int i = 0; i < Ring; i++) check_due[i] = 1'b0;
      if (tracker == null) tracker = new();
      tracker.stop();
      bits.length = 0;
      sent_o = 0;
      received_o = 0;
      errors_o = 0;
      lost_o = 0;
      last_id_o = '0;
      last_dlc_o = '0;
      last_data_o = '0;
      tx_o <= 1'b1;
      bit_start_o <= 1'b0;
    end else begin
      now++;
      if (send_i) begin
        pending = 1'b1;
        pending_frame.id = id_i;
        pending_frame.ide = ide_i;
        pending_frame.fdf = fdf_i;
        pending_frame.brs = brs_i;
        pending_frame.esi = 1'b0;
        pending_frame.rtr = rtr_i;
        pending_frame.dlc = dlc_i;
        for (int i = 0; i < MaxDataBytes; i++) pending_frame.data[i] = data_i[511-8*i-:8];
      end
      if (flip_i) begin
        flip_armed = 1'b1;
        flip_kind  = flip_kind_i;
        flip_bit   = flip_bit_i;
      end

      bit_start = 1'b0;
      if (restart_i) begin
        state = N_INTEGRATE;
        recessive_run = 0;
        pending = 1'b0;
        transmitter = 1'b0;
        tx_bit = 1'b1;
        out_flip = 1'b0;
        position = 0;
        data_set = 1'b0;
        tracker.stop();
        bit_length = bit_clocks(1'b0);
        sample_at  = sample_clock(1'b0);
      end else begin
        fall = rx_prev && !rx_i;

        // loop delay, from the falling edge of an own SOF to its echo
        if (loop_measuring) begin
          loop_count++;
          if (fall) begin
            loop_delay = loop_count - 1;
            loop_measuring = 1'b0;
          end
        end

        // secondary sample point of a data bit sent earlier
        if (check_due[now%Ring]) begin
          check_due[now%Ring] = 1'b0;
          if (state == N_FRAME && transmitter && rx_i != check_value[now%Ring]) start_flag();
        end

        if (position == sample_at) begin
          if (transmitter && state == N_FRAME && data_set) begin
            check_due[(now+loop_delay)%Ring]   = 1'b1;
            check_value[(now+loop_delay)%Ring] = tx_o;
          end
          sample (rx_i);
        end

        // hard synchronization on a start of frame
        restarted = 1'b0;
        hard_sync = fall && (state == N_IDLE || (state == N_INTERMISSION && intermission_bit == 2));
        start_now = start_i && pending && (state == N_IDLE || state == N_INTERMISSION);
        if (start_now && !hard_sync) begin
          position  = 0;
          bit_start = 1'b1;
        end else if (hard_sync) begin
          in_intermission = state == N_INTERMISSION;
          start_frame(1'b0);
          if (pending) begin
            take_pending();
            transmitter = 1'b1;
            joined = in_intermission;
          end
          synced = 1'b1;
          position = 0;
          bit_start = 1'b1;
        end else begin
          // Resynchronization, at most SJW+1 quanta. A transmitter resynchronizes in the
          // nominal phase outside BRS to the CRC delimiter, the ACK slot included, and not
          // on a late edge while it sends dominant, and its bit starts again on a late edge.
          if (fall && state == N_FRAME && !synced && sampled && position != 0 &&
              (!transmitter || (!data_set && !echo_span()))) begin
            int quantum;
            int quanta;
            int error;
            int jump;
            int tq;
            tq = quantum_clocks(data_set);
            quantum = position / tq;
            quanta = bit_length / tq;
            jump = int'(data_set ? data_timing_i.sjw : timing_i.sjw) + 1;
            synced = 1'b1;
            if (quantum != 0) begin
              if (position <= sample_at) begin
                error = quantum;
                if (transmitter && !(tx_bit ^ out_flip)) begin
                end else if (error <= jump && transmitter) begin
                  position  = -1;
                  restarted = 1'b1;
                end else if (error <= jump) begin
                  position = bit_length - 1;
                end else begin
                  sample_at += jump * tq;
                  bit_length += jump * tq;
                end
              end else begin
                error = quanta - quantum;
                if (error <= jump) position = bit_length - 1;
                else bit_length -= jump * tq;
              end
            end
          end
          position++;
          if (position >= bit_length) begin
            position  = 0;
            bit_start = 1'b1;
          end
        end

        // BIT START of the next cycle
        if (bit_start) begin
          bit_length = bit_clocks(data_set);
          sample_at  = sample_clock(data_set);
          out_flip   = 1'b0;
          if ((state == N_IDLE || start_now) && pending && !hard_sync) begin
            take_pending();
            start_frame(1'b1);
            loop_measuring = 1'b1;
            loop_count = 0;
          end else if (!hard_sync && state != N_INTEGRATE) begin
            bit_count++;
          end
          if (state == N_DELIM) delimiter_bit++;
          // the loop delay is measured again on the edge from FDF to the reserved bit
          if (state == N_FRAME && transmitter && bit_count > 0 && bit_count < bits.length &&
              bits.field[bit_count] == CAN_FIELD_CONTROL && !bits.value[bit_count] &&
              bits.value[bit_count-1]) begin
            loop_measuring = 1'b1;
            loop_count = 0;
          end
          unique case (state)
            N_FRAME: begin
              if (transmitter) tx_bit = bits.value[bit_count] || (joined && bit_count == 0);
              else tx_bit = !(tail_bit == 1 && ack_ok);
            end
            N_FLAG:  tx_bit = 1'b0;
            default: tx_bit = 1'b1;
          endcase
          if (flip_armed) begin
            if ((flip_kind == 0 && state == N_FRAME &&
                 (bit_count == flip_bit || (flip_bit < 0 && transmitter && bit_count == bits.length - 1))) ||
                (flip_kind == 1 && state == N_DELIM && delimiter_bit == flip_bit) ||
                (flip_kind == 2 && state == N_INTERMISSION && intermission_bit == flip_bit) ||
                (flip_kind == 3 && state == N_IDLE)) begin
              out_flip   = 1'b1;
              flip_armed = 1'b0;
            end
          end
        end
      end
      rx_prev = rx_i;
      tx_o <= tx_bit ^ out_flip;
      bit_start_o <= bit_start || restarted;
    end
  end

  assign transmitter_o = transmitter;
  assign data_phase_o  = data_set;
  assign bit_count_o   = bit_count;

endmodule
