// CAN and CAN FD frame tracker of one channel, one sampled bit at a time.
module flm_can_tracker
  import flm_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       start_i,        // hard synchronization at a start of frame
  input  logic       stop_i,         // own error flag starts or lockstep entry
  input  logic       sample_i,
  input  logic       bit_i,          // 1 recessive
  input  logic       hold_i,         // disagreement pending, no error from here on
  input  logic       data_set_i,     // parameter set of the bit timing
  output logic       to_data_o,
  output logic       to_nominal_o,
  output logic       error_o,
  output logic       arbitration_o,
  output logic       in_frame_o,
  output can_field_e field_o         // field of the bit sampled next
);

  localparam int unsigned CountW = 9;  // 64 data bytes
  localparam int unsigned RunW = 3;
  localparam int unsigned DlcW = 4;
  localparam int unsigned BytesW = 7;
  localparam int unsigned ByteW = 6;
  localparam int unsigned StuffRun = 5;
  localparam int unsigned IdentifierBits = 13;  // identifier, RTR or SRR, IDE
  localparam int unsigned ExtensionBits = 19;  // identifier extension, RTR or RRS
  localparam int unsigned DlcBits = 4;
  localparam int unsigned StuffCountBits = 4;  // Gray-coded count and parity
  localparam int unsigned ClassicalCrcBits = 15;
  localparam int unsigned ShortCrcBits = 17;
  localparam int unsigned LongCrcBits = 21;
  localparam logic [DlcW-1:0] LongCrcDlc = 4'd11;  // 20 bytes and up
  localparam logic [DlcW-1:0] ClassicalMaxDlc = 4'd8;

  typedef enum logic [3:0] {
    ST_IDLE          = 4'd0,
    ST_SOF           = 4'd1,
    ST_IDENTIFIER    = 4'd2,
    ST_EXTENSION     = 4'd3,
    ST_FDF           = 4'd4,
    ST_RESERVED      = 4'd5,   // r0 of the extended classical format, res of FD
    ST_BRS           = 4'd6,
    ST_ESI           = 4'd7,
    ST_DLC           = 4'd8,
    ST_DATA          = 4'd9,
    ST_STUFF_COUNT   = 4'd10,
    ST_CRC           = 4'd11,
    ST_CRC_DELIMITER = 4'd12,
    ST_TAIL          = 4'd13
  } state_e;

  typedef enum logic [1:0] {
    INSERT_NONE    = 2'd0,
    INSERT_DYNAMIC = 2'd1,
    INSERT_FIXED   = 2'd2
  } insert_e;

  // STATE
  state_e state_q;
  state_e state_d;
  insert_e insert_q;  // stuff bit expected next
  insert_e insert_d;
  logic [CountW-1:0] count_q;  // bits left in the field after the next one
  logic [CountW-1:0] count_d;
  logic [RunW-1:0] run_q;  // equal bits in a row, stuff bits included
  logic [RunW-1:0] run_d;
  logic previous_q;
  logic previous_d;
  logic extended_q;
  logic extended_d;
  logic remote_q;
  logic remote_d;
  logic fd_q;
  logic fd_d;
  logic long_crc_q;
  logic long_crc_d;
  logic [DlcW-2:0] dlc_q;
  logic [DlcW-2:0] dlc_d;
  logic held_q;
  logic held_d;
  logic in_frame_q;
  logic in_frame_d;
  can_field_e field_q;
  can_field_e field_d;
  logic arbitration_q;

  // BIT CLASS
  logic take;
  logic dynamic_stuff;
  logic fixed_stuff;
  logic frame_bit;
  logic last_bit;
  logic check;
  logic dynamic_part;

  assign take = sample_i & in_frame_q & ~start_i & ~stop_i;
  assign dynamic_stuff = take & (insert_q == INSERT_DYNAMIC);
  assign fixed_stuff = take & (insert_q == INSERT_FIXED);
  assign frame_bit = take & (insert_q == INSERT_NONE);
  assign last_bit = count_q == '0;
  assign check = ~hold_i & ~held_q;
  assign dynamic_part = (state_q <= ST_DATA) | ((state_q == ST_CRC) & ~fd_q);

  // ERRORS AND SWITCHES
  logic stuff_error;
  logic fixed_error;
  logic delimiter_error;
  logic false_start;  // recessive SOF after a glitch
  logic frame_end;

  assign stuff_error = dynamic_stuff & (bit_i == previous_q) & check;
  assign fixed_error = fixed_stuff & (bit_i == previous_q) & check;
  assign delimiter_error = frame_bit & (state_q == ST_CRC_DELIMITER) & ~bit_i & check;
  assign false_start = frame_bit & (state_q == ST_SOF) & bit_i;
  assign frame_end = frame_bit & (state_q == ST_CRC_DELIMITER);

  assign error_o = stuff_error | fixed_error | delimiter_error;
  assign to_data_o = frame_bit & (state_q == ST_BRS) & bit_i;
  assign to_nominal_o = data_set_i & (error_o | frame_end);

  // DATA LENGTH
  logic [  DlcW-1:0] dlc;
  logic [BytesW-1:0] fd_bytes;
  logic [BytesW-1:0] data_bytes;
  logic [ ByteW-1:0] last_byte;

  assign dlc = {dlc_q, bit_i};

  always_comb begin
    unique case (dlc)
      4'd9:    fd_bytes = BytesW'(12);
      4'd10:   fd_bytes = BytesW'(16);
      4'd11:   fd_bytes = BytesW'(20);
      4'd12:   fd_bytes = BytesW'(24);
      4'd13:   fd_bytes = BytesW'(32);
      4'd14:   fd_bytes = BytesW'(48);
      4'd15:   fd_bytes = BytesW'(64);
      default: fd_bytes = BytesW'(dlc);
    endcase
  end

  always_comb begin
    if (fd_q) begin
      data_bytes = fd_bytes;
    end else if (remote_q) begin
      data_bytes = '0;
    end else if (dlc > ClassicalMaxDlc) begin
      data_bytes = BytesW'(ClassicalMaxDlc);
    end else begin
      data_bytes = BytesW'(dlc);
    end
  end

  assign last_byte = ByteW'(data_bytes - BytesW'(1));

  // NEXT FIELD
  always_comb begin
    state_d = state_q;
    insert_d = insert_q;
    count_d = count_q;
    run_d = run_q;
    previous_d = previous_q;
    extended_d = extended_q;
    remote_d = remote_q;
    fd_d = fd_q;
    long_crc_d = long_crc_q;
    dlc_d = dlc_q;

    if (dynamic_stuff || fixed_stuff) begin
      insert_d = INSERT_NONE;
      run_d = RunW'(1);
      previous_d = bit_i;
    end

    if (frame_bit) begin
      previous_d = bit_i;
      run_d = (bit_i == previous_q) ? run_q + RunW'(1) : RunW'(1);
      count_d = count_q - CountW'(1);

      unique case (state_q)
        ST_SOF: begin
          state_d = ST_IDENTIFIER;
          count_d = CountW'(IdentifierBits - 1);
          if (bit_i) begin
            state_d = ST_TAIL;
          end
        end

        ST_IDENTIFIER: begin
          if (count_q == CountW'(1)) begin
            remote_d = bit_i;
          end
          if (last_bit) begin
            extended_d = bit_i;
            state_d = bit_i ? ST_EXTENSION : ST_FDF;
            count_d = CountW'(ExtensionBits - 1);
          end
        end

        ST_EXTENSION: begin
          if (last_bit) begin
            remote_d = bit_i;
            state_d  = ST_FDF;
          end
        end

        ST_FDF: begin
          fd_d = bit_i;
          state_d = (bit_i || extended_q) ? ST_RESERVED : ST_DLC;
          count_d = CountW'(DlcBits - 1);
        end

        ST_RESERVED: begin
          state_d = fd_q ? ST_BRS : ST_DLC;
          count_d = CountW'(DlcBits - 1);
        end

        ST_BRS: begin
          state_d = ST_ESI;
        end

        ST_ESI: begin
          state_d = ST_DLC;
          count_d = CountW'(DlcBits - 1);
        end

        ST_DLC: begin
          dlc_d = {dlc_q[DlcW-3:0], bit_i};
          if (last_bit) begin
            long_crc_d = fd_q & (dlc >= LongCrcDlc);
            if (data_bytes != '0) begin
              state_d = ST_DATA;
              count_d = {last_byte, 3'b111};
            end else if (fd_q) begin
              state_d  = ST_STUFF_COUNT;
              insert_d = INSERT_FIXED;
              count_d  = CountW'(StuffCountBits - 1);
            end else begin
              state_d = ST_CRC;
              count_d = CountW'(ClassicalCrcBits - 1);
            end
          end
        end

        ST_DATA: begin
          if (last_bit) begin
            if (fd_q) begin
              state_d  = ST_STUFF_COUNT;
              insert_d = INSERT_FIXED;
              count_d  = CountW'(StuffCountBits - 1);
            end else begin
              state_d = ST_CRC;
              count_d = CountW'(ClassicalCrcBits - 1);
            end
          end
        end

        ST_STUFF_COUNT: begin
          if (last_bit) begin
            state_d  = ST_CRC;
            insert_d = INSERT_FIXED;
            count_d  = CountW'(long_crc_q ? LongCrcBits - 1 : ShortCrcBits - 1);
          end
        end

        // Both FD lengths are 1 modulo 4, so a fixed stuff bit follows every CRC bit with 1
        // left in its low two count bits, and never the last one.
        ST_CRC: begin
          if (fd_q && count_q[1:0] == 2'b01) begin
            insert_d = INSERT_FIXED;
          end
          if (last_bit) begin
            state_d = ST_CRC_DELIMITER;
          end
        end

        ST_CRC_DELIMITER: begin
          state_d = ST_TAIL;
        end

        default: begin
          state_d = ST_TAIL;
        end
      endcase

      // A fixed insert set above wins, because in FD the first fixed stuff bit takes the
      // place of a dynamic stuff bit due after the last data bit.
      if (dynamic_part && run_d == RunW'(StuffRun) && insert_d == INSERT_NONE) begin
        insert_d = INSERT_DYNAMIC;
      end
    end

    if (error_o) begin
      state_d  = ST_TAIL;
      insert_d = INSERT_NONE;
    end

    if (start_i) begin
      state_d = ST_SOF;
      insert_d = INSERT_NONE;
      count_d = '0;
      run_d = '0;
      previous_d = 1'b1;
      extended_d = 1'b0;
      remote_d = 1'b0;
      fd_d = 1'b0;
      long_crc_d = 1'b0;
    end

    if (stop_i) begin
      state_d  = ST_TAIL;
      insert_d = INSERT_NONE;
    end
  end

  // FRAME
  logic frame_over;

  assign frame_over = stop_i | error_o | frame_end | false_start;
  assign in_frame_d = start_i ? ~stop_i : in_frame_q & ~frame_over;
  assign held_d = in_frame_d & (hold_i | (held_q & ~start_i));

  // FIELD
  always_comb begin
    unique case (state_d)
      ST_IDLE:          field_d = CAN_FIELD_IDLE;
      ST_SOF:           field_d = CAN_FIELD_SOF;
      ST_IDENTIFIER:    field_d = CAN_FIELD_ARBITRATION;
      ST_EXTENSION:     field_d = CAN_FIELD_ARBITRATION;
      ST_FDF:           field_d = CAN_FIELD_CONTROL;
      ST_RESERVED:      field_d = CAN_FIELD_CONTROL;
      ST_BRS:           field_d = CAN_FIELD_BRS;
      ST_ESI:           field_d = CAN_FIELD_ESI;
      ST_DLC:           field_d = CAN_FIELD_DLC;
      ST_DATA:          field_d = CAN_FIELD_DATA;
      ST_STUFF_COUNT:   field_d = CAN_FIELD_STUFF_COUNT;
      ST_CRC:           field_d = CAN_FIELD_CRC;
      ST_CRC_DELIMITER: field_d = CAN_FIELD_CRC_DELIMITER;
      default:          field_d = CAN_FIELD_TAIL;
    endcase
    if (insert_d == INSERT_DYNAMIC) begin
      field_d = CAN_FIELD_STUFF;
    end else if (insert_d == INSERT_FIXED) begin
      field_d = CAN_FIELD_FIXED_STUFF;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      insert_q <= INSERT_NONE;
      count_q <= '0;
      run_q <= '0;
      previous_q <= 1'b1;
      extended_q <= 1'b0;
      remote_q <= 1'b0;
      fd_q <= 1'b0;
      long_crc_q <= 1'b0;
      dlc_q <= '0;
      held_q <= 1'b0;
      in_frame_q <= 1'b0;
      field_q <= CAN_FIELD_IDLE;
      arbitration_q <= 1'b0;
    end else begin
      state_q <= state_d;
      insert_q <= insert_d;
      count_q <= count_d;
      run_q <= run_d;
      previous_q <= previous_d;
      extended_q <= extended_d;
      remote_q <= remote_d;
      fd_q <= fd_d;
      long_crc_q <= long_crc_d;
      dlc_q <= dlc_d;
      held_q <= held_d;
      in_frame_q <= in_frame_d;
      field_q <= field_d;
      arbitration_q <= field_d == CAN_FIELD_ARBITRATION;
    end
  end

  assign arbitration_o = arbitration_q;
  assign in_frame_o = in_frame_q;
  assign field_o = field_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_switch_exclusive :
  assert property (!(to_data_o && to_nominal_o));

  a_switch_at_sample :
  assert property (to_data_o || to_nominal_o || error_o |-> sample_i);

  a_error_not_held :
  assert property (hold_i || held_q |-> !error_o);

  a_error_in_frame :
  assert property (error_o |-> in_frame_o);

  a_error_ends_frame :
  assert property (error_o |=> !in_frame_o);

  a_data_set_fd :
  assert property (data_set_i |-> in_frame_o && fd_q);

  a_data_set_after_brs :
  assert property (data_set_i |-> state_q inside {[ST_ESI : ST_CRC_DELIMITER]});

  a_data_set_rise :
  assert property ($rose(data_set_i) |-> $past(to_data_o));

  a_data_set_fall :
  assert property ($fell(data_set_i) |-> $past(to_nominal_o || start_i || stop_i));

  a_field_outside_frame :
  assert property (!in_frame_o |-> field_o == CAN_FIELD_IDLE || field_o == CAN_FIELD_TAIL);

  a_field_inside_frame :
  assert property (in_frame_o |-> field_o != CAN_FIELD_IDLE && field_o != CAN_FIELD_TAIL);

  a_arbitration_field :
  assert property (arbitration_o == (field_o == CAN_FIELD_ARBITRATION));

  a_start :
  assert property (start_i && !stop_i |=> in_frame_o && field_o == CAN_FIELD_SOF && !data_set_i);

  a_stop :
  assert property (stop_i |=> !in_frame_o && field_o == CAN_FIELD_TAIL && !data_set_i);

  a_run_bound :
  assert property (run_q <= RunW'(StuffRun));

  a_insert_in_frame :
  assert property (insert_q != INSERT_NONE |-> in_frame_o);

  a_fixed_stuff_fd :
  assert property (insert_q == INSERT_FIXED |-> fd_q && state_q inside {ST_STUFF_COUNT, ST_CRC});

  // COVER POINTS
  c_field_sof :
  cover property (sample_i && in_frame_o && field_o == CAN_FIELD_SOF);

  c_field_arbitration :
  cover property (sample_i && in_frame_o && field_o == CAN_FIELD_ARBITRATION);

  c_field_control :
  cover property (sample_i && in_frame_o && field_o == CAN_FIELD_CONTROL);

  c_field_brs :
  cover property (sample_i && in_frame_o && field_o == CAN_FIELD_BRS);

  c_field_esi :
  cover property (sample_i && in_frame_o && field_o == CAN_FIELD_ESI);

  c_field_dlc :
  cover property (sample_i && in_frame_o && field_o == CAN_FIELD_DLC);

  c_field_data :
  cover property (sample_i && in_frame_o && field_o == CAN_FIELD_DATA);

  c_field_stuff :
  cover property (sample_i && in_frame_o && field_o == CAN_FIELD_STUFF);

  c_field_fixed_stuff :
  cover property (sample_i && in_frame_o && field_o == CAN_FIELD_FIXED_STUFF);

  c_field_stuff_count :
  cover property (sample_i && in_frame_o && field_o == CAN_FIELD_STUFF_COUNT);

  c_field_crc :
  cover property (sample_i && in_frame_o && field_o == CAN_FIELD_CRC);

  c_field_crc_delimiter :
  cover property (sample_i && in_frame_o && field_o == CAN_FIELD_CRC_DELIMITER);

  c_extended :
  cover property (frame_bit && state_q == ST_EXTENSION && last_bit);

  c_remote :
  cover property (frame_bit && state_q == ST_DLC && last_bit && remote_q && !fd_q);

  c_long_crc :
  cover property (frame_bit && state_q == ST_CRC && last_bit && long_crc_q);

  c_fixed_after_run :
  cover property (frame_bit && fd_q && state_d == ST_STUFF_COUNT && run_d == RunW'(StuffRun));

  c_to_data :
  cover property (to_data_o);

  c_to_nominal_at_delimiter :
  cover property (to_nominal_o && frame_end);

  c_to_nominal_on_error :
  cover property (to_nominal_o && !frame_end);

  c_stuff_error :
  cover property (stuff_error);

  c_fixed_error :
  cover property (fixed_error);

  c_delimiter_error :
  cover property (delimiter_error);

  c_held_brs :
  cover property (to_data_o && (hold_i || held_q));

  c_held_fixed_stuff :
  cover property (fixed_stuff && bit_i == previous_q && !check);

  c_held_delimiter :
  cover property (frame_end && !bit_i && !check);

  c_stop_in_data_phase :
  cover property (stop_i && data_set_i);
`endif

endmodule
