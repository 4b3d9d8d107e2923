// APB4 register file with keyed configuration, interrupt status and event counters.
module flm_regs
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg       = FLM_CFG_DEFAULT,
  parameter type      apb_req_t = flm_pkg::apb_req_t,
  parameter type      apb_rsp_t = flm_pkg::apb_rsp_t
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  apb_req_t     apb_req_i,
  output apb_rsp_t     apb_rsp_o,
  output flm_regcfg_t  cfg_o,
  input  flm_regstat_t stat_i,
  output logic         irq_o,
  output logic         reg_locked_wr_o,
  output logic         cnt_corrected_clear_o
);

  localparam int unsigned CountW = 16;
  localparam int unsigned NumCounters = 6;
  localparam int unsigned SeStride = 8;
  localparam int unsigned CanBtStride = 4;
  localparam int unsigned CanWinBaseW = 16;

  typedef enum logic [2:0] {
    CNT_MISMATCH  = 3'd0,
    CNT_ROLLBACK  = 3'd1,
    CNT_TORN      = 3'd2,
    CNT_CORRECTED = 3'd3,
    CNT_COMMIT    = 3'd4,
    CNT_VOTED     = 3'd5
  } counter_e;

  if (Cfg.se_windows != SE_WIN || Cfg.can_channels != CAN_CH) begin : gen_bad_cfg
    $error(
        "flm_regs: the register map is fixed at %0d windows and %0d CAN channels", SE_WIN, CAN_CH
    );
  end

  // APB DECODE
  // The response of an access is decided in the cycle before it completes: the setup phase,
  // or an access phase that waits because the block has just left reset.
  logic                  pready_q;
  logic                  decide;
  logic                  access;
  logic                  write;
  logic [APB_ADDR_W-1:0] addr;
  logic [APB_DATA_W-1:0] wdata_masked;
  logic [APB_DATA_W-1:0] strobe_mask;

  assign access = apb_req_i.psel & apb_req_i.penable & pready_q;
  assign decide = apb_req_i.psel & !(apb_req_i.penable & pready_q);
  assign write  = access & apb_req_i.pwrite;
  assign addr   = apb_req_i.paddr;

  for (genvar b = 0; b < APB_DATA_W / 8; b++) begin : gen_strobe
    assign strobe_mask[b*8+:8] = {8{apb_req_i.pstrb[b]}};
  end
  assign wdata_masked = apb_req_i.pwdata & strobe_mask;

  // Protection attributes are accepted and ignored.
  logic unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;

  // REGISTER STATE
  logic                                          open_q;
  logic                                          locked_q;
  flm_mode_e                                     mode_req_q;
  logic                                          mode_req_pulse_q;
  logic        [           31:0]                 ckpt_timer_q;
  logic                                          ckpt_sw_req_q;
  logic        [           31:0]                 ftti_q;
  logic        [            7:0]                 rb_limit_q;
  logic        [           31:0]                 entry_timeout_q;
  logic        [     SE_WIN-1:0][AXI_ADDR_W-1:0] se_base_q;
  logic        [     SE_WIN-1:0][AXI_ADDR_W-1:0] se_mask_q;
  logic        [     SE_WIN-1:0]                 se_en_q;
  logic        [CanWinBaseW-1:0]                 can_win_base_q;
  logic                                          can_win_en_q;
  can_timing_t [     CAN_CH-1:0]                 can_timing_q;
  can_timing_t [     CAN_CH-1:0]                 can_data_timing_q;
  logic        [    NUM_IRQ-1:0]                 irq_status_q;
  logic        [    NUM_IRQ-1:0]                 irq_enable_q;
  logic        [NumCounters-1:0][    CountW-1:0] count_q;
  logic                                          irq_q;
  logic                                          locked_wr_q;
  logic        [ APB_DATA_W-1:0]                 prdata_q;
  logic                                          pslverr_q;
  logic                                          refused_q;

  // READ MUX AND ERROR DECODE
  logic                                          mapped;
  logic                                          read_only;
  logic                                          config_reg;
  logic        [ APB_DATA_W-1:0]                 rdata;
  logic                                          key_refused;
  logic                                          config_refused;
  logic                                          error;
  logic                                          write_ok;

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    config_reg = 1'b0;
    rdata = '0;

    unique case (addr)
      REG_ID: begin
        read_only = 1'b1;
        rdata = REG_ID_VALUE;
      end
      REG_KEY: rdata = {30'd0, locked_q, open_q};
      REG_MODE: begin
        config_reg = 1'b1;
        rdata = {27'd0, stat_i.mode_pending, 2'd0, stat_i.mode};
      end
      REG_CKPT_TIMER: begin
        config_reg = 1'b1;
        rdata = ckpt_timer_q;
      end
      REG_CKPT_REQ: ;
      REG_FTTI: begin
        config_reg = 1'b1;
        rdata = ftti_q;
      end
      REG_RB_LIMIT: begin
        config_reg = 1'b1;
        rdata = {24'd0, rb_limit_q};
      end
      REG_ENTRY_TIMEOUT: begin
        config_reg = 1'b1;
        rdata = entry_timeout_q;
      end
      REG_SE_EN: begin
        config_reg = 1'b1;
        rdata = APB_DATA_W'(se_en_q);
      end
      REG_CAN_WIN: begin
        config_reg = 1'b1;
        rdata = {can_win_base_q, 15'd0, can_win_en_q};
      end
      REG_IRQ_STATUS: rdata = APB_DATA_W'(irq_status_q);
      REG_IRQ_ENABLE: rdata = APB_DATA_W'(irq_enable_q);
      REG_STATUS: begin
        read_only = 1'b1;
        rdata = {
          16'd0,
          stat_i.can_armed,
          2'd0,
          locked_q,
          open_q,
          stat_i.mode_pending,
          stat_i.newest_slot,
          stat_i.slot_valid,
          stat_i.fatal,
          stat_i.rb_active,
          stat_i.mode
        };
      end
      REG_SLOT0_SEQ: begin
        read_only = 1'b1;
        rdata = stat_i.slot_valid[0] ? stat_i.slot0_seq : '0;
      end
      REG_SLOT1_SEQ: begin
        read_only = 1'b1;
        rdata = stat_i.slot_valid[1] ? stat_i.slot1_seq : '0;
      end
      REG_FAULT_CAUSE: begin
        read_only = 1'b1;
        rdata = {28'd0, stat_i.cause};
      end
      REG_CNT_MISMATCH: rdata = {16'd0, count_q[CNT_MISMATCH]};
      REG_CNT_ROLLBACK: rdata = {16'd0, count_q[CNT_ROLLBACK]};
      REG_CNT_TORN: rdata = {16'd0, count_q[CNT_TORN]};
      REG_CNT_CORRECTED: rdata = {16'd0, count_q[CNT_CORRECTED]};
      REG_CNT_COMMIT: rdata = {16'd0, count_q[CNT_COMMIT]};
      REG_CNT_VOTED: rdata = {16'd0, count_q[CNT_VOTED]};
      REG_VOTE_STATUS: begin
        read_only = 1'b1;
        rdata = {28'd0, stat_i.odd_out, stat_i.resync_active, stat_i.odd_half};
      end
      default: mapped = 1'b0;
    endcase

    // Window and channel registers
    for (int unsigned w = 0; w < SE_WIN; w++) begin
      if (addr == REG_SE_BASE0 + APB_ADDR_W'(w * SeStride)) begin
        mapped = 1'b1;
        config_reg = 1'b1;
        rdata = se_base_q[w];
      end
      if (addr == REG_SE_MASK0 + APB_ADDR_W'(w * SeStride)) begin
        mapped = 1'b1;
        config_reg = 1'b1;
        rdata = se_mask_q[w];
      end
    end
    for (int unsigned c = 0; c < CAN_CH; c++) begin
      if (addr == REG_CAN_BT0 + APB_ADDR_W'(c * CanBtStride)) begin
        mapped = 1'b1;
        config_reg = 1'b1;
        rdata = {
          10'd0,
          can_timing_q[c].sjw,
          can_timing_q[c].phase2,
          can_timing_q[c].phase1,
          can_timing_q[c].prop,
          can_timing_q[c].brp
        };
      end
      if (addr == REG_CAN_DBT0 + APB_ADDR_W'(c * CanBtStride)) begin
        mapped = 1'b1;
        config_reg = 1'b1;
        rdata = {
          10'd0,
          can_data_timing_q[c].sjw,
          can_data_timing_q[c].phase2,
          can_data_timing_q[c].phase1,
          can_data_timing_q[c].prop,
          can_data_timing_q[c].brp
        };
      end
    end
  end

  assign key_refused = addr == REG_KEY && locked_q;
  assign config_refused = config_reg && (!open_q || locked_q);
  assign error = !mapped || (apb_req_i.pwrite && (read_only || config_refused || key_refused));

  // REGISTERED RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      pready_q  <= 1'b1;
      prdata_q  <= (decide && !apb_req_i.pwrite && mapped) ? rdata : '0;
      pslverr_q <= decide && error;
      refused_q <= decide && mapped && (config_refused || key_refused);
    end
  end

  // The decision of the setup phase is the one applied, so PSLVERR and the write never differ.
  assign write_ok = write && !pslverr_q;

  assign apb_rsp_o.pready = pready_q;
  assign apb_rsp_o.prdata = prdata_q;
  assign apb_rsp_o.pslverr = pslverr_q;

  // KEY AND LOCK
  logic key_write;

  assign key_write = write_ok && addr == REG_KEY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= 1'b0;
      locked_q <= 1'b0;
    end else if (key_write) begin
      if (wdata_masked == KEY_LOCK) begin
        open_q   <= 1'b0;
        locked_q <= 1'b1;
      end else begin
        open_q <= wdata_masked == KEY_OPEN;
      end
    end
  end

  // CONFIGURATION REGISTERS
  // Byte lanes without a strobe keep the value that the register reads.
  logic [APB_DATA_W-1:0] wdata_merged;

  assign wdata_merged = (rdata & ~strobe_mask) | (apb_req_i.pwdata & strobe_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_req_q <= MODE_FAIL_SILENT;
      ckpt_timer_q <= '0;
      ftti_q <= FTTI_RESET;
      rb_limit_q <= RB_LIMIT_RESET;
      entry_timeout_q <= ENTRY_TIMEOUT_RESET;
      se_base_q <= '0;
      se_mask_q <= '0;
      se_en_q <= '0;
      can_win_base_q <= '0;
      can_win_en_q <= 1'b0;
      can_timing_q <= {CAN_CH{CAN_TIMING_RESET}};
      can_data_timing_q <= {CAN_CH{CAN_DATA_TIMING_RESET}};
    end else if (write_ok) begin
      if (addr == REG_MODE) begin
        if (apb_req_i.pstrb[0]) begin
          mode_req_q <= flm_mode_e'(apb_req_i.pwdata[1:0]);
        end
      end
      if (addr == REG_CKPT_TIMER) begin
        ckpt_timer_q <= wdata_merged;
      end
      if (addr == REG_FTTI) begin
        ftti_q <= wdata_merged;
      end
      if (addr == REG_RB_LIMIT) begin
        rb_limit_q <= wdata_merged[7:0];
      end
      if (addr == REG_ENTRY_TIMEOUT) begin
        entry_timeout_q <= wdata_merged;
      end
      for (int unsigned w = 0; w < SE_WIN; w++) begin
        if (addr == REG_SE_BASE0 + APB_ADDR_W'(w * SeStride)) begin
          se_base_q[w] <= wdata_merged;
        end
        if (addr == REG_SE_MASK0 + APB_ADDR_W'(w * SeStride)) begin
          se_mask_q[w] <= wdata_merged;
        end
      end
      if (addr == REG_SE_EN) begin
        se_en_q <= wdata_merged[SE_WIN-1:0];
      end
      if (addr == REG_CAN_WIN) begin
        can_win_en_q   <= wdata_merged[0];
        can_win_base_q <= wdata_merged[APB_DATA_W-1-:CanWinBaseW];
      end
      for (int unsigned c = 0; c < CAN_CH; c++) begin
        if (addr == REG_CAN_BT0 + APB_ADDR_W'(c * CanBtStride)) begin
          can_timing_q[c].brp <= wdata_merged[7:0];
          can_timing_q[c].prop <= wdata_merged[11:8];
          can_timing_q[c].phase1 <= wdata_merged[15:12];
          can_timing_q[c].phase2 <= wdata_merged[19:16];
          can_timing_q[c].sjw <= wdata_merged[21:20];
        end
        if (addr == REG_CAN_DBT0 + APB_ADDR_W'(c * CanBtStride)) begin
          can_data_timing_q[c].brp <= wdata_merged[7:0];
          can_data_timing_q[c].prop <= wdata_merged[11:8];
          can_data_timing_q[c].phase1 <= wdata_merged[15:12];
          can_data_timing_q[c].phase2 <= wdata_merged[19:16];
          can_data_timing_q[c].sjw <= wdata_merged[21:20];
        end
      end
    end
  end

  // COMMAND PULSES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_req_pulse_q <= 1'b0;
      ckpt_sw_req_q <= 1'b0;
    end else begin
      mode_req_pulse_q <= write_ok && addr == REG_MODE;
      ckpt_sw_req_q <= write_ok && addr == REG_CKPT_REQ && wdata_masked[0];
    end
  end

  // INTERRUPTS
  // A new event wins over a W1C clear of the same bit in the same cycle, so
  // no event is lost.
  logic [NUM_IRQ-1:0] irq_event;
  logic [NUM_IRQ-1:0] irq_clear;
  logic [NUM_IRQ-1:0] irq_status_d;
  logic [NUM_IRQ-1:0] irq_enable_d;
  logic               locked_wr;

  assign locked_wr = write && refused_q;

  always_comb begin
    irq_event = stat_i.irq_event;
    irq_event[IRQ_LOCKED_WR] = stat_i.irq_event[IRQ_LOCKED_WR] | locked_wr;
  end

  assign irq_clear = (write_ok && addr == REG_IRQ_STATUS) ? wdata_masked[NUM_IRQ-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_d = (write_ok && addr == REG_IRQ_ENABLE) ? wdata_merged[NUM_IRQ-1:0] :
      irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      locked_wr_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_q & irq_enable_q);
      locked_wr_q <= locked_wr;
    end
  end

  assign irq_o = irq_q;
  assign reg_locked_wr_o = locked_wr_q;

  // EVENT COUNTERS
  // An increment arrives one cycle after its event, so the increment of the clear's own
  // cycle belongs to an older event and is dropped with the count.
  logic [NumCounters-1:0] count_inc;
  logic [NumCounters-1:0] count_clear;

  assign count_inc[CNT_MISMATCH] = stat_i.cnt_mismatch;
  assign count_inc[CNT_ROLLBACK] = stat_i.cnt_rollback;
  assign count_inc[CNT_TORN] = stat_i.cnt_torn;
  assign count_inc[CNT_CORRECTED] = stat_i.cnt_corrected;
  assign count_inc[CNT_COMMIT] = stat_i.cnt_commit;
  assign count_inc[CNT_VOTED] = stat_i.cnt_voted;

  assign count_clear[CNT_MISMATCH] = write_ok && addr == REG_CNT_MISMATCH;
  assign count_clear[CNT_ROLLBACK] = write_ok && addr == REG_CNT_ROLLBACK;
  assign count_clear[CNT_TORN] = write_ok && addr == REG_CNT_TORN;
  assign count_clear[CNT_CORRECTED] = write_ok && addr == REG_CNT_CORRECTED;
  assign count_clear[CNT_COMMIT] = write_ok && addr == REG_CNT_COMMIT;
  assign count_clear[CNT_VOTED] = write_ok && addr == REG_CNT_VOTED;

  for (genvar i = 0; i < NumCounters; i++) begin : gen_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
      end else if (count_clear[i]) begin
        count_q[i] <= '0;
      end else if (count_inc[i] && count_q[i] != '1) begin
        count_q[i] <= count_q[i] + 1'b1;
      end
    end
  end

  assign cnt_corrected_clear_o = count_clear[CNT_CORRECTED];

  // CONFIGURATION OUTPUT
  always_comb begin
    cfg_o = '0;
    cfg_o.mode_req = mode_req_q;
    cfg_o.mode_req_pulse = mode_req_pulse_q;
    cfg_o.ckpt_timer = ckpt_timer_q;
    cfg_o.ckpt_sw_req = ckpt_sw_req_q;
    cfg_o.ftti = ftti_q;
    cfg_o.rb_limit = rb_limit_q;
    cfg_o.entry_timeout = entry_timeout_q;
    cfg_o.se_base = se_base_q;
    cfg_o.se_mask = se_mask_q;
    cfg_o.se_en = se_en_q;
    cfg_o.can_win_base = {can_win_base_q, 16'd0};
    cfg_o.can_win_en = can_win_en_q;
    cfg_o.can_timing = can_timing_q;
    cfg_o.can_data_timing = can_data_timing_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // APB protocol
  a_pready_stays :
  assert property (apb_rsp_o.pready |=> apb_rsp_o.pready);
  a_response_in_access :
  assert property (!access |-> apb_rsp_o.prdata == '0 || $past(decide));
  a_refusal_unchanged :
  assert property (access |-> apb_rsp_o.pslverr == error);
  a_penable_needs_psel :
  assert property (apb_req_i.penable |-> apb_req_i.psel);
  a_setup_then_access :
  assert property (apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);
  a_access_stable :
  assert property (access |-> $stable(addr) && $stable(apb_req_i.pwrite));
  a_access_stable_write :
  assert property (write |-> $stable(apb_req_i.pwdata) && $stable(apb_req_i.pstrb));

  // Key, interrupts and counters
  a_open_excludes_locked :
  assert property (!(open_q && locked_q));
  a_lock_sticky :
  assert property (locked_q |=> locked_q);
  a_refused_config_kept :
  assert property (write && config_refused |=> $stable(cfg_o.ckpt_timer) && $stable(cfg_o.ftti));
  a_irq_follows_status :
  assert property (irq_o == |$past(irq_status_q & irq_enable_q));
  a_event_sets_status :
  assert property (irq_event[IRQ_FATAL] |=> irq_status_q[IRQ_FATAL]);

  for (genvar i = 0; i < NumCounters; i++) begin : gen_counter_assert
    a_count_saturates :
    assert property (count_q[i] == '1 && !count_clear[i] |=> count_q[i] == '1);
    a_count_step :
    assert property (!count_clear[i] |=> count_q[i] - $past(count_q[i]) <= 1);
    a_count_cleared :
    assert property (count_clear[i] |=> count_q[i] == '0);
  end

  // COVER POINTS
  // Counter event in the cycle of its clear
  c_clear_meets_event :
  cover property (|($past(count_clear) & count_inc));

  // W1C clear and its event
  c_w1c_meets_event :
  cover property (|(irq_clear & irq_event));

  // KEY write after the lock
  c_key_refused :
  cover property (write && refused_q && addr == REG_KEY);
`endif

endmodule
