// Bit-level classical CAN node for the guardian testbench.
// Behavioural model: state moves with blocking assignments and outputs with nonblocking ones.
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL
module tb_can_node
  import flm_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               restart_i,   // protocol restart, configuration kept
  input  can_timing_t        timing_i,
  input  logic               rx_i,
  input  logic               send_i,      // queue one frame
  input  logic        [10:0] id_i,
  input  logic        [ 3:0] dlc_i,
  input  logic        [63:0] data_i,
  input  logic               flip_i,      // invert the output for one bit of the next frame
  input  int                 flip_bit_i,  // transmitted bit index, SOF is 0, -1 the last,
                                           // 1000 + k the k-th bit after the ACK slot
  input  int                 ack_shift_i, // clocks the ACK of a received frame is moved, < 0 earlier
  output logic               tx_o,
  output logic               idle_o,
  output int                 sent_o,      // frames completed as transmitter
  output int                 received_o,  // frames accepted as receiver
  output int                 errors_o,    // error or overload flags started
  output logic        [10:0] last_id_o,
  output logic        [63:0] last_data_o
);

  localparam int MaxBits = 160;
  localparam logic [14:0] CrcPoly = 15'h4599;

  typedef enum int {
    N_INTEGRATE,
    N_IDLE,
    N_FRAME,
    N_FLAG,
    N_DELIM,
    N_INTERMISSION
  } node_state_e;

  node_state_e state;
  int clock_in_bit;
  logic rx_prev;
  logic tx_bit;
  logic out_flip;
  int recessive_run;

  // transmit side
  logic transmitter;
  logic pending;
  logic [MaxBits-1:0] frame_bits;
  int frame_len;
  int ack_slot;
  int bit_index;
  logic [10:0] pend_id;
  logic [3:0] pend_dlc;
  logic [63:0] pend_data;
  logic flip_armed;
  int flip_bit;

  // receive side
  logic stuffed_region;
  logic run_value;
  int run_length;
  int field_bit;
  logic crc_done;
  int tail_bit;
  logic [14:0] crc;
  logic [14:0] crc_rx;
  logic [10:0] id_rx;
  logic [3:0] dlc_rx;
  logic [63:0] data_rx;
  logic ack_ok;
  int data_bits;

  int flag_bits;

  // resynchronization of a transmitter, one per bit between sample points
  int bit_length;
  int sample_at;
  logic sampled_rx;
  logic synced;
  logic restarted;  // the bit in progress starts again, with its value kept
  longint now;
  longint ack_from;
  longint ack_to;

  function automatic int bit_clocks();
    return (int'(timing_i.brp) + 1) *
        (4 + int'(timing_i.prop) + int'(timing_i.phase1) + int'(timing_i.phase2));
  endfunction

  function automatic int sample_clock();
    return (int'(timing_i.brp) + 1) * (3 + int'(timing_i.prop) + int'(timing_i.phase1)) - 1;
  endfunction

  function automatic logic [14:0] crc_step(logic [14:0] value, logic b);
    logic [14:0] next;
    next = {value[13:0], 1'b0};
    if (b ^ value[14]) next = next ^ CrcPoly;
    return next;
  endfunction

  // FRAME BUILDER
  task automatic build_frame(input logic [10:0] id, input logic [3:0] dlc, input logic [63:0] data);
    logic [MaxBits-1:0] raw;
    int raw_len;
    int bytes;
    logic [14:0] value;
    logic last;
    int run;
    raw = '0;
    raw_len = 0;
    bytes = (dlc > 8) ? 8 : int'(dlc);
    raw[raw_len++] = 1'b0;
    for (int i = 10; i >= 0; i--) raw[raw_len++] = id[i];
    raw[raw_len++] = 1'b0;
    raw[raw_len++] = 1'b0;
    raw[raw_len++] = 1'b0;
    for (int i = 3; i >= 0; i--) raw[raw_len++] = dlc[i];
    for (int i = 0; i < bytes * 8; i++) raw[raw_len++] = data[63-i];
    value = '0;
    for (int i = 0; i < raw_len; i++) value = crc_step(value, raw[i]);
    for (int i = 14; i >= 0; i--) raw[raw_len++] = value[i];
    frame_len = 0;
    last = 1'b1;
    run = 0;
    for (int i = 0; i < raw_len; i++) begin
      frame_bits[frame_len++] = raw[i];
      if (raw[i] == last) run++;
      else begin
        last = raw[i];
        run  = 1;
      end
      if (run == 5) begin
        frame_bits[frame_len++] = ~last;
        last = ~last;
        run = 1;
      end
    end
    frame_bits[frame_len++] = 1'b1;
    ack_slot = frame_len;
    frame_bits[frame_len++] = 1'b1;
    for (int i = 0; i < 8; i++) frame_bits[frame_len++] = 1'b1;
  endtask

  task automatic start_receive();
    transmitter = 1'b0;
    ack_from = -1;
    ack_to = -1;
    stuffed_region = 1'b1;
    run_value = 1'b1;
    run_length = 0;
    field_bit = 0;
    crc_done = 1'b0;
    tail_bit = 0;
    crc = '0;
    crc_rx = '0;
    id_rx = '0;
    dlc_rx = '0;
    data_rx = '0;
    data_bits = 0;
    ack_ok = 1'b0;
  endtask

  task automatic start_flag();
    state = N_FLAG;
    flag_bits = 0;
    errors_o++;
  endtask

  task automatic receive_bit(input logic b);
    if (stuffed_region && run_length == 5) begin
      if (b == run_value) begin
        start_flag();
        return;
      end
      run_value  = b;
      run_length = 1;
      if (crc_done) stuffed_region = 1'b0;
      return;
    end
    if (stuffed_region && crc_done) stuffed_region = 1'b0;
    if (stuffed_region) begin
      if (b == run_value) run_length++;
      else begin
        run_value  = b;
        run_length = 1;
      end
      if (field_bit < 19 + data_bits) begin
        crc = crc_step(crc, b);
        if (field_bit >= 1 && field_bit <= 11) id_rx = {id_rx[9:0], b};
        if (field_bit >= 15 && field_bit <= 18) begin
          dlc_rx = {dlc_rx[2:0], b};
          if (field_bit == 18) data_bits = (dlc_rx > 8) ? 64 : 8 * int'(dlc_rx);
        end
        if (field_bit >= 19) data_rx = {data_rx[62:0], b};
      end else begin
        crc_rx = {crc_rx[13:0], b};
        if (field_bit == 19 + data_bits + 14) begin
          crc_done = 1'b1;
          ack_ok   = crc_rx == crc;
        end
      end
      field_bit++;
      return;
    end
    // crc delimiter, ack slot, ack delimiter, end of frame
    if (tail_bit == 0 && !b) begin
      start_flag();
      return;
    end
    if (tail_bit == 2 && (!b || !ack_ok)) begin
      start_flag();
      return;
    end
    if (tail_bit >= 3 && tail_bit <= 8 && !b) begin
      start_flag();
      return;
    end
    if (tail_bit == 8) begin
      received_o++;
      last_id_o   = id_rx;
      last_data_o = data_rx << (64 - data_bits);
    end
    tail_bit++;
    if (tail_bit == 10) begin
      state = N_INTERMISSION;
      recessive_run = 0;
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state = N_INTEGRATE;
      clock_in_bit = 0;
      rx_prev = 1'b1;
      tx_bit = 1'b1;
      out_flip = 1'b0;
      recessive_run = 0;
      transmitter = 1'b0;
      pending = 1'b0;
      flip_armed = 1'b0;
      flip_bit = 0;
      sent_o = 0;
      received_o = 0;
      errors_o = 0;
      last_id_o = '0;
      last_data_o = '0;
      frame_len = 0;
      bit_index = 0;
      stuffed_region = 1'b0;
      bit_length = bit_clocks();
      sample_at = sample_clock();
      sampled_rx = 1'b1;
      synced = 1'b0;
      restarted = 1'b0;
      now = 0;
      ack_from = -1;
      ack_to = -1;
    end else begin
      now++;
      if (send_i) begin
        pending = 1'b1;
        pend_id = id_i;
        pend_dlc = dlc_i;
        pend_data = data_i;
        // a frame queued behind the one being sent keeps that frame's inverted bit
        if (flip_i || !(state == N_FRAME && transmitter)) begin
          flip_armed = flip_i;
          flip_bit   = flip_bit_i;
        end
      end

      if (restart_i) begin
        state = N_INTEGRATE;
        recessive_run = 0;
        pending = 1'b0;
        transmitter = 1'b0;
        tx_bit = 1'b1;
        out_flip = 1'b0;
        clock_in_bit = 0;
        bit_length = bit_clocks();
        sample_at = sample_clock();
        sampled_rx = 1'b1;
        synced = 1'b0;
        ack_from = -1;
        ack_to = -1;
      end else begin
        // RESYNCHRONIZATION of a transmitter on a recessive-to-dominant edge, by the
        // phase error in quanta
        if (state == N_FRAME && transmitter && rx_prev && !rx_i && sampled_rx && !synced) begin
          int tq;
          int q;
          int error;
          int jump;
          bit late;
          synced = 1'b1;
          tq = int'(timing_i.brp) + 1;
          jump = int'(timing_i.sjw) + 1;
          q = clock_in_bit / tq;
          late = clock_in_bit <= sample_at;
          error = late ? q : q - bit_length / tq;
          if (error != 0 && !(late && !(tx_bit ^ out_flip))) begin
            if (error <= jump && error >= -jump) begin
              // the next clock is the first of a bit, the same one when the edge is late
              if (late) restarted = 1'b1;
              else bit_length = clock_in_bit + 1;
              if (late) clock_in_bit = -1;
            end else if (late) begin
              bit_length += jump * tq;
              sample_at += jump * tq;
            end else begin
              bit_length -= jump * tq;
            end
          end
        end

        // SAMPLE POINT of the cycle that just ended
        if (clock_in_bit == sample_at) begin
          sampled_rx = rx_i;
          synced = 1'b0;
          unique case (state)
            N_INTEGRATE: begin
              recessive_run = rx_i ? recessive_run + 1 : 0;
              if (recessive_run >= 11) state = N_IDLE;
            end
            N_IDLE:  ;
            N_FRAME: begin
              if (transmitter) begin
                if (bit_index == ack_slot) begin
                  if (rx_i) start_flag();
                end else if (rx_i != tx_bit) begin
                  start_flag();
                end
                if (state == N_FRAME) begin
                  bit_index++;
                  if (bit_index == frame_len) begin
                    sent_o++;
                    state = N_INTERMISSION;
                    recessive_run = 0;
                  end
                end
              end else begin
                // an ACK of this node moved ahead of its own CRC delimiter is not a form error
                receive_bit(rx_i | (crc_done && tail_bit == 0 && ack_from >= 0 && now - 1 >= ack_from));
                if (tail_bit == 0 && crc_done && ack_ok && ack_shift_i != 0 && ack_from < 0) begin
                  // Last CRC bit sampled in the cycle that ended: the ACK slot follows the
                  // delimiter and a stuff bit, if one is due.
                  ack_from = now - 1 + longint'(bit_length) - longint'(clock_in_bit) +
                      longint'(bit_clocks()) * ((run_length == 5) ? 2 : 1) + longint'(ack_shift_i);
                  ack_to = ack_from + longint'(bit_clocks());
                end
              end
            end
            N_FLAG: begin
              flag_bits++;
              if (flag_bits == 6) begin
                state = N_DELIM;
                recessive_run = 0;
              end
            end
            N_DELIM: begin
              recessive_run = rx_i ? recessive_run + 1 : 0;
              if (recessive_run == 8) begin
                state = N_INTERMISSION;
                recessive_run = 0;
              end
            end
            N_INTERMISSION: begin
              if (!rx_i) start_flag();
              else begin
                recessive_run++;
                if (recessive_run == 3) state = N_IDLE;
              end
            end
            default: ;
          endcase
          if (state != N_FRAME) transmitter = 1'b0;
        end

        // hard synchronization on a start of frame
        if (state == N_IDLE && rx_prev && !rx_i) begin
          state = N_FRAME;
          start_receive();
          clock_in_bit = 0;
          synced = 1'b1;
        end else begin
          clock_in_bit++;
          if (clock_in_bit >= bit_length) clock_in_bit = 0;
        end
        if (clock_in_bit == 0) begin
          bit_length = bit_clocks();
          sample_at  = sample_clock();
        end

        // BIT START of the next cycle
        if (clock_in_bit == 0 && restarted) begin
          restarted = 1'b0;
        end else if (clock_in_bit == 0) begin
          out_flip = 1'b0;
          if (state == N_IDLE && pending) begin
            pending = 1'b0;
            build_frame(pend_id, pend_dlc, pend_data);
            if (flip_armed && flip_bit >= 1000) flip_bit = ack_slot + flip_bit - 1000;
            start_receive();
            transmitter = 1'b1;
            bit_index = 0;
            state = N_FRAME;
          end
          unique case (state)
            N_FRAME: begin
              if (transmitter) begin
                tx_bit = frame_bits[bit_index];
                if (flip_armed && (bit_index == flip_bit || (flip_bit < 0 && bit_index == frame_len - 1))) begin
                  out_flip   = 1'b1;
                  flip_armed = 1'b0;
                end
              end else begin
                tx_bit = !(tail_bit == 1 && !stuffed_region && ack_ok && ack_shift_i == 0);
              end
            end
            N_FLAG:  tx_bit = 1'b0;
            N_INTERMISSION: begin
              tx_bit = 1'b1;
              // a bit inverted after the frame, counted on from its last bit
              if (flip_armed && flip_bit == frame_len + recessive_run) begin
                out_flip   = 1'b1;
                flip_armed = 1'b0;
              end
            end
            default: tx_bit = 1'b1;
          endcase
        end
      end
      rx_prev = rx_i;
    end
    tx_o   <= (tx_bit ^ out_flip) & !(ack_from >= 0 && now >= ack_from && now < ack_to);
    idle_o <= state == N_IDLE && !pending && !send_i;
  end

endmodule
