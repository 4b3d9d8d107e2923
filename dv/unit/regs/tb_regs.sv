// Unit testbench of the APB4 register file, driven through the software header.
module tb_regs;
  import flm_pkg::*;

  import "DPI-C" function int flm_hdr(input string name);
  import "DPI-C" function int flm_hdr_se_base(input int window);
  import "DPI-C" function int flm_hdr_se_mask(input int window);
  import "DPI-C" function int flm_hdr_can_bt(input int channel);
  import "DPI-C" function int flm_hdr_can_dbt(input int channel);

  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned RandomOps = 4000;

  // DUT
  logic         clk;
  logic         rst_ni;
  apb_req_t     req;
  apb_rsp_t     rsp;
  flm_regcfg_t  cfg;
  flm_regstat_t stat;
  logic         irq;
  logic         locked_wr;
  logic         corrected_clear;

  flm_regs u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .apb_req_i      (req),
    .apb_rsp_o      (rsp),
    .cfg_o          (cfg),
    .stat_i         (stat),
    .irq_o                (irq),
    .reg_locked_wr_o      (locked_wr),
    .cnt_corrected_clear_o(corrected_clear)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RESULTS
  int passed = 0;
  int failed = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("regs: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("regs: watchdog expired");
      $display("regs: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // HEADER CONSTANTS
  int unsigned h_id, h_key, h_mode, h_ckpt_timer, h_ckpt_req, h_ftti, h_rb_limit;
  int unsigned h_entry_timeout, h_se_en, h_can_win, h_irq_status, h_irq_enable, h_status;
  int unsigned h_slot0, h_slot1, h_cause, h_vote_status;
  int unsigned h_cnt[6];
  int unsigned h_se_base[SE_WIN], h_se_mask[SE_WIN], h_can_bt[CAN_CH];
  int unsigned h_can_dbt[CAN_CH];
  int unsigned h_key_open, h_key_lock, h_irq_locked_wr, h_count_mask;

  function automatic int unsigned hdr(input string name);
    int value = flm_hdr(name);
    if (value == -1) $fatal(1, "header has no %s", name);
    return value;
  endfunction

  // MODEL
  // Storage registers are kept by offset with their writable bits.
  int unsigned store[int unsigned];
  int unsigned wmask[int unsigned];
  int unsigned reset_value[int unsigned];
  bit config_addr[int unsigned];
  bit m_open, m_locked;
  int unsigned m_irq_status, m_irq_enable;
  int unsigned m_count[6];
  bit m_irq, m_locked_wr, m_mode_pulse, m_ckpt_pulse;
  bit m_pready, m_pslverr, m_corrected_clear;
  int unsigned m_prdata;
  int unsigned m_mode_req;

  function automatic bit is_counter(input int unsigned addr, output int index);
    for (int i = 0; i < 6; i++) begin
      if (addr == h_cnt[i]) begin
        index = i;
        return 1'b1;
      end
    end
    index = 0;
    return 1'b0;
  endfunction

  function automatic bit is_read_only(input int unsigned addr);
    return addr inside {h_id, h_status, h_slot0, h_slot1, h_cause, h_vote_status};
  endfunction

  function automatic bit is_mapped(input int unsigned addr);
    int index;
    return store.exists(
        addr
    ) || is_read_only(
        addr
    ) || is_counter(
        addr, index
    ) || addr inside {h_key, h_mode, h_ckpt_req, h_irq_status, h_irq_enable};
  endfunction

  function automatic int unsigned strobe_mask(input logic [3:0] strb);
    int unsigned mask = 0;
    for (int b = 0; b < 4; b++) if (strb[b]) mask |= 32'hFF << (8 * b);
    return mask;
  endfunction

  function automatic int unsigned status_word();
    return {
      16'd0,
      stat.can_armed,
      2'd0,
      m_locked,
      m_open,
      stat.mode_pending,
      stat.newest_slot,
      stat.slot_valid,
      stat.fatal,
      stat.rb_active,
      stat.mode
    };
  endfunction

  function automatic int unsigned model_read(input int unsigned addr);
    int index;
    if (store.exists(addr)) return store[addr];
    if (is_counter(addr, index)) return m_count[index];
    case (addr)
      h_id: return hdr("ID_VALUE");
      h_key: return (m_locked ? hdr("KEY_IS_LOCKED") : 0) | (m_open ? hdr("KEY_IS_OPEN") : 0);
      h_mode: return (stat.mode_pending ? hdr("MODE_PENDING") : 0) | 32'(stat.mode);
      h_irq_status: return m_irq_status;
      h_irq_enable: return m_irq_enable;
      h_status: return status_word();
      h_slot0: return stat.slot_valid[0] ? stat.slot0_seq : 0;
      h_slot1: return stat.slot_valid[1] ? stat.slot1_seq : 0;
      h_cause: return 32'(stat.cause);
      h_vote_status:
      return (32'(stat.odd_half) & hdr("VOTE_ODD_MASK")) |
          (stat.resync_active ? hdr("VOTE_RESYNC") : 0) | (stat.odd_out ? hdr("VOTE_ODD_OUT") : 0);
      default: return 0;
    endcase
  endfunction

  function automatic bit model_error(input int unsigned addr, input bit write,
                                     input int unsigned wdata_masked);
    if (!is_mapped(addr)) return 1'b1;
    if (!write) return 1'b0;
    if (is_read_only(addr)) return 1'b1;
    if (config_addr.exists(addr) && (!m_open || m_locked)) return 1'b1;
    if (addr == h_key && m_locked) return 1'b1;
    return 1'b0;
  endfunction

  task automatic model_reset();
    foreach (reset_value[addr]) store[addr] = reset_value[addr];
    m_open = 0;
    m_locked = 0;
    m_irq_status = 0;
    m_irq_enable = 0;
    foreach (m_count[i]) m_count[i] = 0;
    m_irq = 0;
    m_locked_wr = 0;
    m_mode_pulse = 0;
    m_ckpt_pulse = 0;
    m_mode_req = hdr("MODE_FAIL_SILENT");
    m_pready = 0;
    m_pslverr = 0;
    m_prdata = 0;
    m_corrected_clear = 0;
  endtask

  // One clock of the register file, from the inputs before the edge. The response of an
  // access is decided in the cycle before it completes, from the state of that cycle.
  task automatic model_step();
    int unsigned addr = 32'(req.paddr);
    bit access = req.psel && req.penable && m_pready;
    bit decide = req.psel && !(req.penable && m_pready);
    bit write = access && req.pwrite;
    int unsigned mask = strobe_mask(req.pstrb);
    int unsigned wdata_masked = req.pwdata & mask;
    bit error = model_error(addr, req.pwrite, wdata_masked);
    int unsigned clear = 0;
    int unsigned events;
    bit inc[6];
    int index;

    m_pslverr = decide && error;
    m_prdata = (decide && !req.pwrite && !error) ? model_read(addr) : 0;
    m_pready = 1;
    m_irq = (m_irq_status & m_irq_enable) != 0;
    m_corrected_clear = write && !error && addr == h_cnt[3];

    m_locked_wr = write && is_mapped(addr) &&
        ((config_addr.exists(addr) && (!m_open || m_locked)) || (addr == h_key && m_locked));
    m_mode_pulse = write && !error && addr == h_mode;
    m_ckpt_pulse = write && !error && addr == h_ckpt_req && (wdata_masked & hdr("CKPT_REQ_SW"));

    inc = '{
        stat.cnt_mismatch,
        stat.cnt_rollback,
        stat.cnt_torn,
        stat.cnt_corrected,
        stat.cnt_commit,
        stat.cnt_voted
    };

    if (write && !error) begin
      if (store.exists(addr)) begin
        store[addr] = ((store[addr] & ~mask) | (req.pwdata & mask)) & wmask[addr];
      end
      if (addr == h_mode && req.pstrb[0]) m_mode_req = req.pwdata & hdr("MODE_MASK");
      if (addr == h_key) begin
        if (wdata_masked == h_key_lock) begin
          m_locked = 1;
          m_open   = 0;
        end else begin
          m_open = wdata_masked == h_key_open;
        end
      end
      if (addr == h_irq_status) clear = wdata_masked & hdr("IRQ_ALL");
      if (addr == h_irq_enable) begin
        m_irq_enable = ((m_irq_enable & ~mask) | (req.pwdata & mask)) & hdr("IRQ_ALL");
      end
      if (is_counter(addr, index)) begin
        m_count[index] = 0;
        inc[index] = 0;
      end
    end

    events = 32'(stat.irq_event) | (m_locked_wr ? h_irq_locked_wr : 0);
    m_irq_status = (m_irq_status & ~clear) | events;
    for (int i = 0; i < 6; i++) begin
      if (inc[i] && m_count[i] != h_count_mask) m_count[i]++;
    end
  endtask

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      model_reset();
    end else begin
      model_step();
    end
  end

  // Outputs after every edge against the model
  function automatic int unsigned can_bt_word(input can_timing_t t);
    return {10'd0, t.sjw, t.phase2, t.phase1, t.prop, t.brp};
  endfunction

  bit compare_outputs = 0;

  always @(negedge clk) begin
    if (compare_outputs && rst_ni) begin
      check(irq == m_irq, "irq_o");
      check(rsp.pready == m_pready, "PREADY");
      check(rsp.pslverr == m_pslverr, $sformatf("PSLVERR %0b", rsp.pslverr));
      check(rsp.prdata == m_prdata, $sformatf(
            "PRDATA 0x%08x expected 0x%08x", rsp.prdata, m_prdata));
      check(locked_wr == m_locked_wr, "reg_locked_wr_o");
      check(cfg.mode_req_pulse == m_mode_pulse, "mode_req_pulse");
      check(cfg.ckpt_sw_req == m_ckpt_pulse, "ckpt_sw_req");
      check(32'(cfg.mode_req) == m_mode_req, "mode_req");
      check(cfg.ckpt_timer == store[h_ckpt_timer], "cfg ckpt_timer");
      check(cfg.ftti == store[h_ftti], "cfg ftti");
      check(32'(cfg.rb_limit) == store[h_rb_limit], "cfg rb_limit");
      check(cfg.entry_timeout == store[h_entry_timeout], "cfg entry_timeout");
      check(32'(cfg.se_en) == store[h_se_en], "cfg se_en");
      check(cfg.can_win_base == (store[h_can_win] & hdr("CAN_WIN_BASE_MASK")), "cfg can_win_base");
      check(cfg.can_win_en == store[h_can_win][0], "cfg can_win_en");
      for (int w = 0; w < SE_WIN; w++) begin
        check(cfg.se_base[w] == store[h_se_base[w]], $sformatf("cfg se_base[%0d]", w));
        check(cfg.se_mask[w] == store[h_se_mask[w]], $sformatf("cfg se_mask[%0d]", w));
      end
      for (int c = 0; c < CAN_CH; c++) begin
        check(can_bt_word(cfg.can_timing[c]) == store[h_can_bt[c]], $sformatf(
              "cfg can_timing[%0d]", c));
        check(can_bt_word(cfg.can_data_timing[c]) == store[h_can_dbt[c]], $sformatf(
              "cfg can_data_timing[%0d]", c));
      end
    end
  end

  always @(posedge clk) begin
    if (compare_outputs && rst_ni) begin
      check(corrected_clear == (req.psel && req.penable && m_pready && req.pwrite &&
                                32'(req.paddr) == h_cnt[3] && !m_pslverr),
            "CNT_CORRECTED clear output");
    end
  end

  // APB DRIVER
  // Signals change on the falling edge, and the access phase ends on the next
  // rising edge.
  logic [31:0] last_rdata;
  logic        last_err;

  task automatic idle();
    req.psel = 0;
    req.penable = 0;
  endtask

  task automatic apb(input bit write, input int unsigned addr, input int unsigned wdata,
                     input logic [3:0] strb = 4'hF);
    req.psel = 1;
    req.penable = 0;
    req.pwrite = write;
    req.paddr = APB_ADDR_W'(addr);
    req.pwdata = write ? wdata : $urandom;
    req.pstrb = write ? strb : 4'h0;
    req.pprot = 3'($urandom);
    @(negedge clk);
    req.penable = 1;
    #1;
    check(rsp.pready, "PREADY in the access phase");
    last_rdata = rsp.prdata;
    last_err   = rsp.pslverr;
    @(negedge clk);
    idle();
  endtask

  task automatic wr(input int unsigned addr, input int unsigned wdata,
                    input logic [3:0] strb = 4'hF);
    apb(1, addr, wdata, strb);
  endtask

  task automatic rd(input int unsigned addr);
    apb(0, addr, 0);
  endtask

  task automatic expect_read(input int unsigned addr, input int unsigned value, input string what);
    rd(addr);
    check(!last_err && last_rdata == value, $sformatf(
          "%s: read 0x%03x got 0x%08x expected 0x%08x", what, addr, last_rdata, value));
  endtask

  task automatic clear_stat_events();
    stat.irq_event = '0;
    stat.cnt_mismatch = 0;
    stat.cnt_rollback = 0;
    stat.cnt_torn = 0;
    stat.cnt_corrected = 0;
    stat.cnt_commit = 0;
    stat.cnt_voted = 0;
  endtask

  task automatic randomize_status();
    stat.mode = flm_mode_e'($urandom_range(3));
    stat.mode_pending = 1'($urandom);
    stat.rb_active = 1'($urandom);
    stat.fatal = 1'($urandom);
    stat.cause = flm_cause_e'($urandom_range(9));
    stat.slot_valid = 2'($urandom);
    stat.newest_slot = 1'($urandom);
    stat.slot0_seq = $urandom;
    stat.slot1_seq = $urandom;
    stat.can_armed = 4'($urandom);
    stat.odd_half = flm_odd_e'($urandom_range(2));
    stat.resync_active = 1'($urandom);
    stat.odd_out = 1'($urandom);
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_ni = 0;
    idle();
    repeat (cycles) @(negedge clk);
    rst_ni = 1;
  endtask

  // TEST SEQUENCES
  task automatic test_header_matches_package();
    check(
        h_id == 32'(REG_ID) && h_key == 32'(REG_KEY) && h_mode == 32'(REG_MODE) &&
          h_ckpt_timer == 32'(REG_CKPT_TIMER) && h_ckpt_req == 32'(REG_CKPT_REQ) &&
          h_ftti == 32'(REG_FTTI) && h_rb_limit == 32'(REG_RB_LIMIT) &&
          h_entry_timeout == 32'(REG_ENTRY_TIMEOUT) && h_se_en == 32'(REG_SE_EN) &&
          h_can_win == 32'(REG_CAN_WIN) && h_irq_status == 32'(REG_IRQ_STATUS) &&
          h_irq_enable == 32'(REG_IRQ_ENABLE) && h_status == 32'(REG_STATUS) &&
          h_slot0 == 32'(REG_SLOT0_SEQ) && h_slot1 == 32'(REG_SLOT1_SEQ) &&
          h_cause == 32'(REG_FAULT_CAUSE) && h_vote_status == 32'(REG_VOTE_STATUS),
        "header offsets match the package");
    check(
        h_cnt[0] == 32'(REG_CNT_MISMATCH) && h_cnt[1] == 32'(REG_CNT_ROLLBACK) &&
          h_cnt[2] == 32'(REG_CNT_TORN) && h_cnt[3] == 32'(REG_CNT_CORRECTED) &&
          h_cnt[4] == 32'(REG_CNT_COMMIT) && h_cnt[5] == 32'(REG_CNT_VOTED),
        "header counter offsets match the package");
    for (int w = 0; w < SE_WIN; w++) begin
      check(h_se_base[w] == 32'(REG_SE_BASE0) + 8 * w && h_se_mask[w] == 32'(REG_SE_MASK0) + 8 * w,
            "header window offsets");
    end
    for (int c = 0; c < CAN_CH; c++) begin
      check(h_can_bt[c] == 32'(REG_CAN_BT0) + 4 * c, "header CAN_BT offsets");
      check(h_can_dbt[c] == 32'(REG_CAN_DBT0) + 4 * c, "header CAN_DBT offsets");
    end
    check(hdr("SE_WINDOWS") == SE_WIN && hdr("CAN_CHANNELS") == CAN_CH, "header sizes");
    check(hdr("ID_VALUE") == REG_ID_VALUE && h_key_open == KEY_OPEN && h_key_lock == KEY_LOCK,
          "header key values");
    check(hdr("ID_MAJOR") == 1 && hdr("ID_MINOR") == 2, "header release 1.2");
    check(hdr("MODE_FAIL_SILENT") == MODE_FAIL_SILENT && hdr("MODE_ROLLBACK"
          ) == MODE_ROLLBACK && hdr("MODE_SPLIT") == MODE_SPLIT && hdr("MODE_VOTING") == MODE_VOTING,
          "header mode values");
    check(hdr("IRQ_RECOVERABLE") == 1 << IRQ_RECOVERABLE && hdr("IRQ_FATAL"
          ) == 1 << IRQ_FATAL && hdr("IRQ_RB_DONE") == 1 << IRQ_RB_DONE && hdr("IRQ_CORRECTED"
          ) == 1 << IRQ_CORRECTED && hdr("IRQ_TORN") == 1 << IRQ_TORN && hdr("IRQ_BUS_ERR"
          ) == 1 << IRQ_BUS_ERR && hdr("IRQ_LOCKED_WR") == 1 << IRQ_LOCKED_WR && hdr("IRQ_CAN"
          ) == 1 << IRQ_CAN && hdr("IRQ_MODE_DONE") == 1 << IRQ_MODE_DONE && hdr("IRQ_COMMIT"
          ) == 1 << IRQ_COMMIT && hdr("IRQ_VOTED") == 1 << IRQ_VOTED && hdr("IRQ_ALL"
          ) == (1 << NUM_IRQ) - 1, "header IRQ bits");
    check(hdr("VOTE_ODD_NONE") == ODD_NONE && hdr("VOTE_ODD_CHECKER") == ODD_CHECKER && hdr(
          "VOTE_ODD_THIRD") == ODD_THIRD, "header odd half values");
    check(hdr("CAUSE_NONE") == CAUSE_NONE && hdr("CAUSE_MISMATCH") == CAUSE_MISMATCH && hdr(
          "CAUSE_RB_MISMATCH") == CAUSE_RB_MISMATCH && hdr("CAUSE_LOG_UE") == CAUSE_LOG_UE && hdr(
          "CAUSE_NO_SLOT") == CAUSE_NO_SLOT && hdr("CAUSE_FTTI") == CAUSE_FTTI && hdr(
          "CAUSE_SELFTEST") == CAUSE_SELFTEST && hdr("CAUSE_CAN_REPEAT") == CAUSE_CAN_REPEAT && hdr(
          "CAUSE_RB_REPEAT") == CAUSE_RB_REPEAT && hdr("CAUSE_CAN_FAILSILENT"
          ) == CAUSE_CAN_FAILSILENT, "header cause values");
    check(hdr("CAUSE_CB_UE") == CAUSE_CB_UE, "header cause of a held beat");
    check(hdr("CAUSE_SE_REPLAY") == CAUSE_SE_REPLAY, "header cause of a re-run read");
    check(hdr("FTTI_RESET") == FTTI_RESET && hdr("RB_LIMIT_RESET") == RB_LIMIT_RESET && hdr(
          "ENTRY_TIMEOUT_RESET") == ENTRY_TIMEOUT_RESET && hdr("CAN_BT_RESET") == can_bt_word(
          CAN_TIMING_RESET) && hdr("CAN_DBT_RESET") == can_bt_word(CAN_DATA_TIMING_RESET),
          "header reset values");
  endtask

  task automatic test_reset_values();
    expect_read(h_id, hdr("ID_VALUE"), "ID");
    expect_read(h_key, 0, "KEY after reset");
    expect_read(h_ckpt_timer, 0, "CKPT_TIMER reset");
    expect_read(h_ftti, hdr("FTTI_RESET"), "FTTI reset");
    expect_read(h_rb_limit, hdr("RB_LIMIT_RESET"), "RB_LIMIT reset");
    expect_read(h_entry_timeout, hdr("ENTRY_TIMEOUT_RESET"), "ENTRY_TIMEOUT reset");
    for (int w = 0; w < SE_WIN; w++) begin
      expect_read(h_se_base[w], 0, "SE_BASE reset");
      expect_read(h_se_mask[w], 0, "SE_MASK reset");
    end
    expect_read(h_se_en, 0, "SE_EN reset");
    expect_read(h_can_win, 0, "CAN_WIN reset");
    for (int c = 0; c < CAN_CH; c++) expect_read(h_can_bt[c], hdr("CAN_BT_RESET"), "CAN_BT reset");
    for (int c = 0; c < CAN_CH; c++) begin
      expect_read(h_can_dbt[c], hdr("CAN_DBT_RESET"), "CAN_DBT reset");
    end
    expect_read(h_irq_status, 0, "IRQ_STATUS reset");
    expect_read(h_irq_enable, 0, "IRQ_ENABLE reset");
    for (int i = 0; i < 6; i++) expect_read(h_cnt[i], 0, "counter reset");
    expect_read(h_ckpt_req, 0, "CKPT_REQ reads zero");
    check(cfg.mode_req == MODE_FAIL_SILENT && !irq && !locked_wr, "outputs after reset");
  endtask

  task automatic test_status_reads();
    randomize_status();
    expect_read(h_status, status_word(), "STATUS");
    expect_read(h_slot0, stat.slot_valid[0] ? stat.slot0_seq : 0, "SLOT0_SEQ");
    expect_read(h_slot1, stat.slot_valid[1] ? stat.slot1_seq : 0, "SLOT1_SEQ");
    expect_read(h_cause, 32'(stat.cause), "FAULT_CAUSE");
    expect_read(h_mode, (stat.mode_pending ? 32'h10 : 0) | 32'(stat.mode), "MODE read");
  endtask

  task automatic test_closed_config();
    int unsigned ftti_before = store[h_ftti];
    wr(h_ftti, 32'h1234);
    check(last_err, "config write while closed is refused");
    check(locked_wr, "locked-write event after a closed write");
    @(negedge clk);
    expect_read(h_ftti, ftti_before, "FTTI unchanged after refused write");
    rd(h_irq_status);
    check((last_rdata & h_irq_locked_wr) != 0, "IRQ_LOCKED_WR set by refused write");
    wr(h_irq_status, h_irq_locked_wr);
    expect_read(h_irq_status, 0, "IRQ_LOCKED_WR cleared by W1C");
  endtask

  task automatic test_open_and_write();
    wr(h_key, h_key_open);
    check(!last_err, "KEY_OPEN accepted");
    expect_read(h_key, hdr("KEY_IS_OPEN"), "KEY reads open");
    rd(h_status);
    check((last_rdata & hdr("STATUS_CONFIG_OPEN")) != 0, "STATUS shows config open");
    wr(h_ckpt_timer, 32'hFFFF_FFFF);
    expect_read(h_ckpt_timer, 32'hFFFF_FFFF, "CKPT_TIMER all ones");
    wr(h_rb_limit, 32'hFFFF_FFFF);
    expect_read(h_rb_limit, 32'hFF, "RB_LIMIT width");
    wr(h_se_en, 32'hFFFF_FFFF);
    expect_read(h_se_en, 32'hF, "SE_EN width");
    wr(h_can_win, 32'hFFFF_FFFF);
    expect_read(h_can_win, 32'hFFFF_0001, "CAN_WIN fields");
    wr(h_can_bt[2], 32'hFFFF_FFFF);
    expect_read(h_can_bt[2], 32'h003F_FFFF, "CAN_BT fields");
    check(cfg.can_timing[2].brp == 8'hFF && cfg.can_timing[2].sjw == 2'h3, "CAN timing output");
    wr(h_can_bt[2], 32'h0000_0027, 4'b0001);
    expect_read(h_can_bt[2], 32'h003F_FF27, "CAN_BT byte write");
    wr(h_can_dbt[1], 32'hFFFF_FFFF);
    expect_read(h_can_dbt[1], 32'h003F_FFFF, "CAN_DBT fields");
    check(cfg.can_data_timing[1].brp == 8'hFF && cfg.can_data_timing[1].sjw == 2'h3 &&
          cfg.can_timing[1] == CAN_TIMING_RESET, "CAN data timing output");
    wr(h_can_dbt[1], 32'h0003_4901, 4'b0011);
    expect_read(h_can_dbt[1], 32'h003F_4901, "CAN_DBT two-lane write");
    wr(h_se_base[1], 32'hA5A5_0000, 4'b1100);
    expect_read(h_se_base[1], 32'hA5A5_0000, "SE_BASE upper half write");
    wr(h_mode, 32'(MODE_ROLLBACK));
    check(!last_err, "MODE write accepted");
    check(cfg.mode_req_pulse && cfg.mode_req == MODE_ROLLBACK, "mode request pulse");
    @(negedge clk);
    check(!cfg.mode_req_pulse, "mode request pulse lasts one cycle");
    wr(h_mode, 32'(MODE_VOTING));
    check(!last_err, "MODE write of voting accepted");
    check(cfg.mode_req_pulse && cfg.mode_req == MODE_VOTING, "voting request pulse");
    wr(h_ckpt_req, hdr("CKPT_REQ_SW"));
    check(cfg.ckpt_sw_req, "software checkpoint pulse");
    wr(h_key, 32'h0);
    expect_read(h_key, 0, "other KEY value closes");
  endtask

  task automatic test_read_only_and_unmapped();
    int unsigned read_only[6];
    int unsigned unmapped [5];
    read_only = '{h_id, h_status, h_slot0, h_slot1, h_cause, h_vote_status};
    unmapped  = '{32'h09C, 32'h0FC, 32'hFFC, 32'h006, 32'h04C};
    foreach (read_only[i]) begin
      int unsigned addr = read_only[i];
      wr(addr, $urandom);
      check(last_err, $sformatf("write to read-only 0x%03x refused", addr));
    end
    foreach (unmapped[i]) begin
      int unsigned addr = unmapped[i];
      rd(addr);
      check(last_err && last_rdata == 0, $sformatf("read of unmapped 0x%03x", addr));
      wr(addr, $urandom);
      check(last_err, $sformatf("write of unmapped 0x%03x", addr));
    end
  endtask

  task automatic test_irq();
    wr(h_irq_enable, hdr("IRQ_FATAL"));
    @(negedge clk);
    stat.irq_event[IRQ_FATAL] = 1;
    @(negedge clk);
    stat.irq_event = '0;
    check(!irq, "irq_o not yet in the cycle after the event");
    @(negedge clk);
    check(irq, "irq_o two cycles after an enabled event");
    stat.irq_event[IRQ_TORN] = 1;
    @(negedge clk);
    stat.irq_event = '0;
    expect_read(h_irq_status, hdr("IRQ_FATAL") | hdr("IRQ_TORN"), "IRQ_STATUS collects events");
    // clear and a new event of the same bit in one cycle
    req.psel = 1;
    req.penable = 0;
    req.pwrite = 1;
    req.paddr = APB_ADDR_W'(h_irq_status);
    req.pwdata = hdr("IRQ_FATAL") | hdr("IRQ_TORN");
    req.pstrb = 4'hF;
    @(negedge clk);
    req.penable = 1;
    stat.irq_event[IRQ_FATAL] = 1;
    @(negedge clk);
    idle();
    stat.irq_event = '0;
    expect_read(h_irq_status, hdr("IRQ_FATAL"), "event wins over W1C in the same cycle");
    check(irq, "irq_o stays with the event");
    wr(h_irq_status, hdr("IRQ_FATAL"));
    check(irq, "irq_o still set in the cycle after the W1C access");
    @(negedge clk);
    check(!irq, "irq_o drops two cycles after the W1C access");
    wr(h_irq_enable, 0);
  endtask

  task automatic test_counters();
    // saturation
    stat.cnt_torn = 1;
    repeat (65_540) @(negedge clk);
    stat.cnt_torn = 0;
    expect_read(h_cnt[2], 32'hFFFF, "counter saturates at 0xFFFF");
    // clear alone
    wr(h_cnt[2], 0);
    expect_read(h_cnt[2], 0, "counter write clears");
    // clear and increment together
    stat.cnt_mismatch = 1;
    repeat (5) @(negedge clk);
    req.psel = 1;
    req.penable = 0;
    req.pwrite = 1;
    req.paddr = APB_ADDR_W'(h_cnt[0]);
    req.pwdata = 32'hFFFF_FFFF;
    req.pstrb = 4'hF;
    @(negedge clk);
    req.penable = 1;
    @(negedge clk);
    idle();
    stat.cnt_mismatch = 0;
    expect_read(h_cnt[0], 0, "clear drops the increment of its own cycle");
    // an event in the write's cycle arrives one cycle later and counts
    req.psel = 1;
    req.penable = 0;
    req.pwrite = 1;
    req.paddr = APB_ADDR_W'(h_cnt[3]);
    req.pwdata = 32'h0;
    req.pstrb = 4'hF;
    stat.cnt_corrected = 1;
    @(negedge clk);
    req.penable = 1;
    @(negedge clk);
    idle();
    @(negedge clk);
    stat.cnt_corrected = 0;
    expect_read(h_cnt[3], 1, "clear keeps the increment of the next cycle");
    stat.cnt_commit = 1;
    @(negedge clk);
    stat.cnt_commit = 0;
    expect_read(h_cnt[4], 1, "single increment");
  endtask

  task automatic test_lock();
    wr(h_key, h_key_open);
    wr(h_ftti, 32'd500);
    wr(h_key, h_key_lock);
    check(!last_err, "KEY_LOCK accepted");
    expect_read(h_key, hdr("KEY_IS_LOCKED"), "KEY reads locked");
    wr(h_ftti, 32'd77);
    check(last_err, "config write while locked refused");
    check(locked_wr, "locked-write event");
    expect_read(h_ftti, 32'd500, "FTTI kept while locked");
    wr(h_key, h_key_open);
    check(last_err, "KEY_OPEN refused while locked");
    expect_read(h_key, hdr("KEY_IS_LOCKED"), "lock holds");
    wr(h_mode, 32'(MODE_SPLIT));
    check(last_err && !cfg.mode_req_pulse, "MODE refused while locked");
    wr(h_irq_enable, hdr("IRQ_ALL"));
    check(!last_err, "IRQ_ENABLE writable while locked");
    wr(h_ckpt_req, 1);
    check(!last_err && cfg.ckpt_sw_req, "CKPT_REQ writable while locked");
    wr(h_cnt[0], 0);
    check(!last_err, "counter clear while locked");
    wr(h_irq_status, hdr("IRQ_ALL"));
    wr(h_irq_enable, 0);
  endtask

  // Setup phase in the first cycle after reset, write checked afterwards.
  task automatic test_first_cycle_after_reset();
    @(negedge clk);
    rst_ni = 0;
    idle();
    @(negedge clk);
    rst_ni = 1;
    wr(h_key, h_key_open);
    check(!last_err, "KEY write in the first cycle after reset");
    expect_read(h_key, hdr("KEY_IS_OPEN"), "first-cycle write took effect");
    // access phase in the first cycle after reset
    @(negedge clk);
    rst_ni = 0;
    idle();
    @(negedge clk);
    req.psel = 1;
    req.penable = 0;
    req.pwrite = 0;
    req.paddr = APB_ADDR_W'(h_ftti);
    req.pstrb = 0;
    @(negedge clk);
    rst_ni = 1;
    req.penable = 1;
    #1;
    check(!rsp.pready, "wait state in the first cycle after reset");
    @(negedge clk);
    #1;
    check(rsp.pready && !rsp.pslverr && rsp.prdata == hdr("FTTI_RESET"),
          "read whose access phase starts in the first cycle after reset");
    @(negedge clk);
    idle();
  endtask

  // Reset asserted in the access phase of a write.
  task automatic test_reset_mid_access();
    wr(h_key, h_key_open);
    req.psel = 1;
    req.penable = 0;
    req.pwrite = 1;
    req.paddr = APB_ADDR_W'(h_ftti);
    req.pwdata = 32'hDEAD;
    req.pstrb = 4'hF;
    @(negedge clk);
    req.penable = 1;
    #2;
    rst_ni = 0;
    @(negedge clk);
    idle();
    @(negedge clk);
    rst_ni = 1;
    expect_read(h_ftti, hdr("FTTI_RESET"), "write cut by reset has no effect");
    expect_read(h_key, 0, "reset closes configuration");
  endtask

  task automatic test_random();
    int unsigned addresses[$];
    addresses = '{
        h_id,
        h_key,
        h_mode,
        h_ckpt_timer,
        h_ckpt_req,
        h_ftti,
        h_rb_limit,
        h_entry_timeout,
        h_se_en,
        h_can_win,
        h_irq_status,
        h_irq_enable,
        h_status,
        h_slot0,
        h_slot1,
        h_cause,
        h_vote_status,
        12'h09C,
        12'h002
    };
    foreach (h_cnt[i]) addresses.push_back(h_cnt[i]);
    foreach (h_se_base[w]) addresses.push_back(h_se_base[w]);
    foreach (h_se_mask[w]) addresses.push_back(h_se_mask[w]);
    foreach (h_can_bt[c]) addresses.push_back(h_can_bt[c]);
    foreach (h_can_dbt[c]) addresses.push_back(h_can_dbt[c]);
    for (int op = 0; op < RandomOps; op++) begin
      int unsigned addr = addresses[$urandom_range(addresses.size()-1)];
      int unsigned data = $urandom;
      logic [3:0] strb = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
      if (addr == h_key && $urandom_range(2) != 0)
        data = ($urandom_range(4) == 0) ? h_key_lock : h_key_open;
      if (addr == h_mode) data = $urandom_range(3);
      randomize_status();
      stat.irq_event = ($urandom_range(7) == 0) ? NUM_IRQ'($urandom) : '0;
      stat.cnt_mismatch = 1'($urandom);
      stat.cnt_rollback = 1'($urandom);
      stat.cnt_torn = 1'($urandom);
      stat.cnt_corrected = 1'($urandom);
      stat.cnt_commit = 1'($urandom);
      stat.cnt_voted = 1'($urandom);
      if ($urandom_range(199) == 0) begin
        reset_dut($urandom_range(1, 3));
      end else begin
        repeat ($urandom_range(0, 2)) @(negedge clk);
        apb($urandom_range(1), addr, data, strb);
      end
    end
    clear_stat_events();
  endtask

  // MAIN
  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("regs: seed %0d", seed);

    h_id = hdr("REG_ID");
    h_key = hdr("REG_KEY");
    h_mode = hdr("REG_MODE");
    h_ckpt_timer = hdr("REG_CKPT_TIMER");
    h_ckpt_req = hdr("REG_CKPT_REQ");
    h_ftti = hdr("REG_FTTI");
    h_rb_limit = hdr("REG_RB_LIMIT");
    h_entry_timeout = hdr("REG_ENTRY_TIMEOUT");
    h_se_en = hdr("REG_SE_EN");
    h_can_win = hdr("REG_CAN_WIN");
    h_irq_status = hdr("REG_IRQ_STATUS");
    h_irq_enable = hdr("REG_IRQ_ENABLE");
    h_status = hdr("REG_STATUS");
    h_slot0 = hdr("REG_SLOT0_SEQ");
    h_slot1 = hdr("REG_SLOT1_SEQ");
    h_cause = hdr("REG_FAULT_CAUSE");
    h_vote_status = hdr("REG_VOTE_STATUS");
    h_cnt = '{
        hdr("REG_CNT_MISMATCH"),
        hdr("REG_CNT_ROLLBACK"),
        hdr("REG_CNT_TORN"),
        hdr("REG_CNT_CORRECTED"),
        hdr("REG_CNT_COMMIT"),
        hdr("REG_CNT_VOTED")
    };
    for (int w = 0; w < SE_WIN; w++) begin
      h_se_base[w] = flm_hdr_se_base(w);
      h_se_mask[w] = flm_hdr_se_mask(w);
    end
    for (int c = 0; c < CAN_CH; c++) h_can_bt[c] = flm_hdr_can_bt(c);
    for (int c = 0; c < CAN_CH; c++) h_can_dbt[c] = flm_hdr_can_dbt(c);
    h_key_open = hdr("KEY_OPEN");
    h_key_lock = hdr("KEY_LOCK");
    h_irq_locked_wr = hdr("IRQ_LOCKED_WR");
    h_count_mask = hdr("COUNT_MASK");

    // storage registers of the model
    reset_value[h_ckpt_timer] = 0;
    reset_value[h_ftti] = hdr("FTTI_RESET");
    reset_value[h_rb_limit] = hdr("RB_LIMIT_RESET");
    reset_value[h_entry_timeout] = hdr("ENTRY_TIMEOUT_RESET");
    reset_value[h_se_en] = 0;
    reset_value[h_can_win] = 0;
    wmask[h_ckpt_timer] = '1;
    wmask[h_ftti] = '1;
    wmask[h_rb_limit] = 32'hFF;
    wmask[h_entry_timeout] = '1;
    wmask[h_se_en] = (1 << hdr("SE_WINDOWS")) - 1;
    wmask[h_can_win] = hdr("CAN_WIN_BASE_MASK") | hdr("CAN_WIN_EN");
    for (int w = 0; w < SE_WIN; w++) begin
      reset_value[h_se_base[w]] = 0;
      reset_value[h_se_mask[w]] = 0;
      wmask[h_se_base[w]] = '1;
      wmask[h_se_mask[w]] = '1;
    end
    for (int c = 0; c < CAN_CH; c++) begin
      reset_value[h_can_bt[c]] = hdr("CAN_BT_RESET");
      wmask[h_can_bt[c]] = hdr("CAN_BT_BRP_MASK") | hdr("CAN_BT_PROP_MASK") |
          hdr("CAN_BT_PHASE1_MASK") | hdr("CAN_BT_PHASE2_MASK") | hdr("CAN_BT_SJW_MASK");
      reset_value[h_can_dbt[c]] = hdr("CAN_DBT_RESET");
      wmask[h_can_dbt[c]] = wmask[h_can_bt[c]];
    end
    foreach (reset_value[addr]) config_addr[addr] = 1;
    config_addr[h_mode] = 1;
    model_reset();

    // The reset must fall after time zero so that every flop sees its edge.
    rst_ni = 1;
    req = '0;
    stat = '0;
    randomize_status();
    clear_stat_events();
    @(negedge clk);
    rst_ni = 0;
    repeat (3) @(negedge clk);
    rst_ni = 1;
    compare_outputs = 1;

    test_header_matches_package();
    test_reset_values();
    test_status_reads();
    test_closed_config();
    test_open_and_write();
    test_read_only_and_unmapped();
    test_irq();
    test_counters();
    test_lock();
    test_first_cycle_after_reset();
    test_reset_mid_access();
    test_random();

    repeat (3) @(negedge clk);
    $display("regs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "regs failed");
    $finish;
  end

endmodule
