// Shared configuration, types and constants of the Fulmar-DCLS subsystem.
package flm_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned log_depth;       // undo log entries
    int unsigned log_high_water;  // live entries that force a checkpoint
    int unsigned ckpt_words;      // architectural words per checkpoint
    int unsigned cb_writes;       // held write commands
    int unsigned cb_beats;        // held write beats
    int unsigned cb_max_burst;    // longest accepted write burst
    int unsigned can_channels;
    int unsigned stagger;         // checker delay in cycles
    int unsigned se_windows;      // side-effecting address windows
    int unsigned irq_width;       // external interrupt lines
    int unsigned rb_quiesce;      // detection to half reset, cycles
  } flm_cfg_t;

  localparam flm_cfg_t FLM_CFG_DEFAULT = '{
      log_depth: 1024,
      log_high_water: 768,
      ckpt_words: 96,
      cb_writes: 32,
      cb_beats: 128,
      cb_max_burst: 16,
      can_channels: 4,
      stagger: 2,
      se_windows: 4,
      irq_width: 4,
      rb_quiesce: 8
  };

  // FIXED WIDTHS
  localparam int unsigned DATA_W = 64;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned TCM_AW = 15;  // doubleword address, 256 KiB
  localparam int unsigned SEQ_W = 16;  // store sequence number
  localparam int unsigned CKPT_SEQ_W = 32;  // checkpoint sequence number
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned CAN_CH = FLM_CFG_DEFAULT.can_channels;
  localparam int unsigned IRQ_W = FLM_CFG_DEFAULT.irq_width;
  localparam int unsigned SE_WIN = FLM_CFG_DEFAULT.se_windows;
  localparam int unsigned CAN_REG_AW = 12;

  // Log entry payload and its SECDED check bits
  localparam int unsigned LOG_PAYLOAD_W = SEQ_W + TCM_AW + DATA_W;  // 95
  localparam int unsigned LOG_CHECK_W = 8;
  localparam int unsigned LOG_WORD_W = LOG_PAYLOAD_W + LOG_CHECK_W;  // 103

  // Slot words are 64 data bits with 8 SECDED check bits
  localparam int unsigned SLOT_CHECK_W = 8;
  localparam int unsigned SLOT_WORD_W = DATA_W + SLOT_CHECK_W;  // 72
  localparam int unsigned SLOT_DEPTH = 128;
  localparam int unsigned SLOT_AW = $clog2(SLOT_DEPTH);
  localparam int unsigned SLOT_HDR0_ADDR = 96;
  localparam int unsigned SLOT_HDR1_ADDR = 97;

  // Commit buffer beat storage, {strb, data} with SECDED check bits
  localparam int unsigned CB_BEAT_W = DATA_W + STRB_W;  // 72
  localparam int unsigned CB_CHECK_W = 8;
  localparam int unsigned CB_WORD_W = CB_BEAT_W + CB_CHECK_W;  // 80
  localparam int unsigned CB_BASE_W = 7;  // beat RAM word of a held command

  // MODES
  typedef enum logic [1:0] {
    MODE_FAIL_SILENT = 2'd0,
    MODE_ROLLBACK    = 2'd1,
    MODE_SPLIT       = 2'd2,
    MODE_VOTING      = 2'd3
  } flm_mode_e;

  // PAIRS AND HALVES OF VOTING MODE
  typedef enum logic [1:0] {
    PAIR_MAIN_CHK = 2'd0,
    PAIR_MAIN_THD = 2'd1,
    PAIR_CHK_THD  = 2'd2
  } flm_pair_e;

  localparam int unsigned NUM_PAIRS = 3;

  // The main is never outvoted.
  typedef enum logic [1:0] {
    ODD_NONE    = 2'd0,
    ODD_CHECKER = 2'd1,
    ODD_THIRD   = 2'd2
  } flm_odd_e;

  // COMPARATOR SLICES
  typedef enum logic [2:0] {
    SLICE_AW     = 3'd0,
    SLICE_AR     = 3'd1,
    SLICE_W      = 3'd2,
    SLICE_READY  = 3'd3,
    SLICE_TCM    = 3'd4,
    SLICE_RETIRE = 3'd5,
    SLICE_CAN    = 3'd6,
    SLICE_CKPT   = 3'd7
  } flm_slice_e;

  localparam int unsigned NUM_SLICES = 8;
  localparam int unsigned GROUP_W = 16;  // bits per stage-1 group

  // FAULT CAUSES
  // The first fatal cause is latched and shown in FAULT_CAUSE.
  typedef enum logic [3:0] {
    CAUSE_NONE           = 4'd0,
    CAUSE_MISMATCH       = 4'd1,   // mismatch in fail-silent mode
    CAUSE_RB_MISMATCH    = 4'd2,   // mismatch after rollback re-arm
    CAUSE_LOG_UE         = 4'd3,   // uncorrectable or out-of-sequence log entry
    CAUSE_NO_SLOT        = 4'd4,   // no usable checkpoint slot
    CAUSE_FTTI           = 4'd5,   // recovery overran the FTTI
    CAUSE_SELFTEST       = 4'd6,   // latent fault found by the self-test
    CAUSE_CAN_REPEAT     = 4'd7,   // second CAN disagreement within the FTTI
    CAUSE_RB_REPEAT      = 4'd8,   // rollback limit to one checkpoint reached
    CAUSE_CAN_FAILSILENT = 4'd9,   // CAN disagreement in fail-silent mode
    CAUSE_CB_UE          = 4'd10,  // uncorrectable held write beat or command
    CAUSE_SE_REPLAY      = 4'd11   // re-run side-effecting read differs from the record
  } flm_cause_e;

  // INTERRUPT STATUS BITS
  localparam int unsigned IRQ_RECOVERABLE = 0;
  localparam int unsigned IRQ_FATAL = 1;
  localparam int unsigned IRQ_RB_DONE = 2;
  localparam int unsigned IRQ_CORRECTED = 3;
  localparam int unsigned IRQ_TORN = 4;
  localparam int unsigned IRQ_BUS_ERR = 5;
  localparam int unsigned IRQ_LOCKED_WR = 6;
  localparam int unsigned IRQ_CAN = 7;
  localparam int unsigned IRQ_MODE_DONE = 8;
  localparam int unsigned IRQ_COMMIT = 9;
  localparam int unsigned IRQ_VOTED = 10;
  localparam int unsigned NUM_IRQ = 11;

  // AXI4
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
  } axi_ax_t;

  // Held write command, the payload of an (80,72) word like a beat's
  typedef struct packed {
    logic                 reserved;
    logic [CB_BASE_W-1:0] base;         // beat RAM word of the first beat
    logic                 error_burst;  // answered SLVERR, no beats kept
    logic                 can;          // target is the CAN register window
    logic                 interval;     // interval tag at acceptance
    axi_ax_t              aw;
  } cb_cmd_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [DATA_W-1:0]   data;
    logic [1:0]          resp;
    logic                last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // APB4
  typedef struct packed {
    logic [APB_ADDR_W-1:0]   paddr;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [APB_DATA_W-1:0]   pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
    logic [2:0]              pprot;
  } apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } apb_rsp_t;

  // CORE PORT
  // TCM request of a half; a load returns rvalid and rdata one cycle after acceptance
  typedef struct packed {
    logic              valid;
    logic              write;
    logic [TCM_AW-1:0] addr;
    logic [DATA_W-1:0] wdata;
    logic [STRB_W-1:0] strb;
  } tcm_req_t;

  typedef struct packed {
    logic              ready;
    logic              rvalid;
    logic [DATA_W-1:0] rdata;
  } tcm_rsp_t;

  typedef struct packed {
    logic              valid;
    logic [DATA_W-1:0] pc;
    logic [4:0]        rd;
    logic              rd_we;
    logic [DATA_W-1:0] rd_wdata;
  } retire_t;

  // Core status toward the block; this is the checkpoint slice
  typedef struct packed {
    logic              halt_ack;
    logic              snap_ack;
    logic              ckpt_valid;
    logic              ckpt_last;
    logic [DATA_W-1:0] ckpt_data;
    logic              restore_ready;
  } core_stat_t;

  // Core control from the block
  typedef struct packed {
    logic              halt;
    logic              snap_req;
    logic              ckpt_ready;
    logic              restore_valid;
    logic              restore_last;
    logic [DATA_W-1:0] restore_data;
  } core_ctrl_t;

  // TCM macro port: one read and one write per cycle, read data in the next cycle
  typedef struct packed {
    logic              re;
    logic [TCM_AW-1:0] raddr;
    logic              we;
    logic [TCM_AW-1:0] waddr;
    logic [DATA_W-1:0] wdata;
    logic [STRB_W-1:0] wstrb;
  } tcm_mem_req_t;

  typedef struct packed {logic [DATA_W-1:0] rdata;} tcm_mem_rsp_t;

  // CAN CONTROLLER COPIES
  typedef struct packed {
    logic [CAN_CH-1:0] reset;    // full reset, configuration cleared
    logic [CAN_CH-1:0] restart;  // protocol state restart, configuration kept
  } can_ctl_t;

  // Register port of a CAN controller copy; read data one cycle after valid
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [CAN_REG_AW-1:0] addr;
    logic [DATA_W-1:0]     wdata;
    logic [STRB_W-1:0]     strb;
  } can_reg_req_t;

  typedef struct packed {logic [DATA_W-1:0] rdata;} can_reg_rsp_t;

  typedef struct packed {
    logic [7:0] brp;     // time quantum is brp + 1 clocks
    logic [3:0] prop;    // propagation segment is prop + 1 quanta
    logic [3:0] phase1;  // phase segment 1 is phase1 + 1 quanta
    logic [3:0] phase2;  // phase segment 2 is phase2 + 1 quanta
    logic [1:0] sjw;     // resynchronization jump width is sjw + 1 quanta
  } can_timing_t;

  // Field of the bit that a channel's frame tracker samples next
  typedef enum logic [3:0] {
    CAN_FIELD_IDLE          = 4'd0,   // between frames
    CAN_FIELD_SOF           = 4'd1,
    CAN_FIELD_ARBITRATION   = 4'd2,   // identifier, SRR, IDE, RTR or RRS
    CAN_FIELD_CONTROL       = 4'd3,   // FDF and reserved bits
    CAN_FIELD_BRS           = 4'd4,
    CAN_FIELD_ESI           = 4'd5,
    CAN_FIELD_DLC           = 4'd6,
    CAN_FIELD_DATA          = 4'd7,
    CAN_FIELD_STUFF         = 4'd8,   // dynamic stuff bit
    CAN_FIELD_FIXED_STUFF   = 4'd9,
    CAN_FIELD_STUFF_COUNT   = 4'd10,  // stuff count and its parity bit
    CAN_FIELD_CRC           = 4'd11,
    CAN_FIELD_CRC_DELIMITER = 4'd12,
    CAN_FIELD_TAIL          = 4'd13   // after the CRC delimiter or an error, up to the next frame
  } can_field_e;

  // UNDO LOG AND SLOTS
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [TCM_AW-1:0] addr;
    logic [DATA_W-1:0] data;
  } log_entry_t;

  typedef struct packed {
    logic [CKPT_SEQ_W-1:0] seq;
    logic [SEQ_W-1:0]      mark;
    logic [15:0]           count;
  } slot_hdr0_t;

  typedef struct packed {
    logic [31:0]           crc;
    logic [CKPT_SEQ_W-1:0] seq;
  } slot_hdr1_t;

  // Outcome of reading one slot
  typedef struct packed {
    logic                  hdr_agree;  // both sequence copies equal
    logic                  crc_ok;
    logic                  ue;         // an uncorrectable word was read
    logic [CKPT_SEQ_W-1:0] seq;
    logic [SEQ_W-1:0]      mark;
    logic [15:0]           count;
  } slot_status_t;

  // REGISTER MAP (byte offsets)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_KEY = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_MODE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CKPT_TIMER = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_CKPT_REQ = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_FTTI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_RB_LIMIT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_ENTRY_TIMEOUT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_SE_BASE0 = 12'h020;  // base of window i at 0x020 + 8i
  localparam logic [APB_ADDR_W-1:0] REG_SE_MASK0 = 12'h024;  // mask of window i at 0x024 + 8i
  localparam logic [APB_ADDR_W-1:0] REG_SE_EN = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CAN_WIN = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CAN_BT0 = 12'h050;  // channel c at 0x050 + 4c
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT0_SEQ = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT1_SEQ = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_CAUSE = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_MISMATCH = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ROLLBACK = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TORN = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CORRECTED = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_COMMIT = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_VOTED = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_VOTE_STATUS = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_CAN_DBT0 = 12'h0A0;  // channel c at 0x0A0 + 4c

  // "FLM" and the release, major in bits 7:4 and minor in bits 3:0
  localparam logic [APB_DATA_W-1:0] REG_ID_VALUE = 32'h464C_4D12;
  localparam logic [APB_DATA_W-1:0] KEY_OPEN = 32'hA5C3_5A3C;
  localparam logic [APB_DATA_W-1:0] KEY_LOCK = 32'h4C4F_434B;

  // Register reset values
  localparam logic [31:0] FTTI_RESET = 32'd16384;
  localparam logic [7:0] RB_LIMIT_RESET = 8'd3;
  localparam logic [31:0] ENTRY_TIMEOUT_RESET = 32'd131072;
  localparam can_timing_t CAN_TIMING_RESET = '{
      brp: 8'd4,
      prop: 4'd6,
      phase1: 4'd3,
      phase2: 4'd3,
      sjw: 2'd0
  };
  localparam can_timing_t CAN_DATA_TIMING_RESET = CAN_TIMING_RESET;

  // Configuration and commands from the register file
  typedef struct packed {
    flm_mode_e                         mode_req;
    logic                              mode_req_pulse;   // MODE written
    logic [31:0]                       ckpt_timer;       // 0 turns the timer off
    logic                              ckpt_sw_req;      // pulse
    logic [31:0]                       ftti;
    logic [7:0]                        rb_limit;         // 0 turns the limit off
    logic [31:0]                       entry_timeout;
    logic [SE_WIN-1:0][AXI_ADDR_W-1:0] se_base;
    logic [SE_WIN-1:0][AXI_ADDR_W-1:0] se_mask;
    logic [SE_WIN-1:0]                 se_en;
    logic [AXI_ADDR_W-1:0]             can_win_base;     // 64 KiB window of the CAN copies
    logic                              can_win_en;
    can_timing_t [CAN_CH-1:0]          can_timing;
    can_timing_t [CAN_CH-1:0]          can_data_timing;  // data phase of CAN FD frames
  } flm_regcfg_t;

  // Status and events toward the register file
  typedef struct packed {
    flm_mode_e             mode;
    logic                  mode_pending;
    logic                  rb_active;
    logic                  fatal;
    flm_cause_e            cause;
    logic [1:0]            slot_valid;
    logic                  newest_slot;
    logic [CKPT_SEQ_W-1:0] slot0_seq;
    logic [CKPT_SEQ_W-1:0] slot1_seq;
    logic [CAN_CH-1:0]     can_armed;
    logic [NUM_IRQ-1:0]    irq_event;      // pulses, set IRQ_STATUS bits
    logic                  cnt_mismatch;   // pulses, counter increments
    logic                  cnt_rollback;
    logic                  cnt_torn;
    logic                  cnt_corrected;
    logic                  cnt_commit;
    logic                  cnt_voted;
    flm_odd_e              odd_half;       // last outvoted half
    logic                  resync_active;  // resynchronization pending or under way
    logic                  odd_out;        // an odd half is out of the compare
  } flm_regstat_t;

endpackage
