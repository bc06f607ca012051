// Scheduler types, encodings and the interfaces between its units

package cpt_mcs_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned AddrW = 28;
  localparam int unsigned IdW = 8;
  localparam int unsigned DataW = 256;
  localparam int unsigned MaskW = DataW / 8;
  localparam int unsigned BurstBeats = 8;
  localparam int unsigned BeatDataW = 32;
  localparam int unsigned CheckW = 8;
  localparam int unsigned BeatW = BeatDataW + CheckW;
  localparam int unsigned BurstW = BurstBeats * BeatW;
  localparam int unsigned NumPhases = 4;
  localparam int unsigned PhaseDataW = 2 * BeatW;

  localparam int unsigned NumBankGroups = 4;
  localparam int unsigned BanksPerGroup = 4;
  localparam int unsigned NumBanks = NumBankGroups * BanksPerGroup;
  localparam int unsigned BankW = 4;
  localparam int unsigned RowW = 17;
  localparam int unsigned ColW = 7;
  localparam int unsigned DfiAddrW = 18;

  localparam int unsigned RdEntries = 16;
  localparam int unsigned WrEntries = 16;
  localparam int unsigned NumEntries = RdEntries + WrEntries;
  localparam int unsigned EntIdxW = 5;
  localparam int unsigned WrIdxW = 4;
  localparam int unsigned NumSlots = 32;
  localparam int unsigned SlotIdxW = 5;
  localparam int unsigned SlotCntW = 6;
  localparam int unsigned InflightDepth = 32;
  localparam int unsigned InflightCntW = 6;
  localparam int unsigned CmdqDepth = 8;
  localparam int unsigned CmdqCntW = 4;
  localparam int unsigned QCntW = 5;
  localparam int unsigned CreditW = 5;
  localparam int unsigned CountW = 32;
  localparam int unsigned StampW = 16;

  localparam int unsigned ApbAw = 12;
  localparam int unsigned ApbDw = 32;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [IdW-1:0] id_t;
  typedef logic [DataW-1:0] data_t;
  typedef logic [MaskW-1:0] mask_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [ColW-1:0] col_t;
  typedef logic [EntIdxW-1:0] ent_idx_t;
  typedef logic [SlotIdxW-1:0] slot_idx_t;
  typedef logic [StampW-1:0] stamp_t;
  typedef logic [NumEntries-1:0] ent_vec_t;

  // Entry numbering: 0 to 15 read queue, 16 to 31 write queue
  function automatic logic ent_is_write(ent_idx_t idx);
    return idx[EntIdxW-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Host port
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic  write;
    id_t   id;
    addr_t addr;
    data_t data;
    mask_t mask;
  } host_req_t;

  typedef enum logic [2:0] {
    RspOkay      = 3'd0,
    RspCorrected = 3'd1,
    RspUncorr    = 3'd2,
    RspDecodeErr = 3'd3,
    RspTimeout   = 3'd4
  } rsp_status_e;

  typedef struct packed {
    id_t         id;
    data_t       data;
    rsp_status_e status;
  } rd_rsp_t;

  typedef enum logic {
    AckOkay      = 1'b0,
    AckDecodeErr = 1'b1
  } ack_status_e;

  typedef struct packed {
    id_t         id;
    ack_status_e status;
  } wr_ack_t;

  // ---------------------------------------------------------------------------
  // DFI
  // ---------------------------------------------------------------------------

  // One DFI command phase, laid out as on the controller port of Catalpa-PTS
  typedef struct packed {
    logic                cs_n;
    logic                act_n;
    logic [DfiAddrW-1:0] address;
    logic [1:0]          bg;
    logic [1:0]          ba;
    logic                cke;
    logic                odt;
    logic                reset_n;
  } dfi_cmd_t;

  localparam int unsigned AddrRasN = 16;
  localparam int unsigned AddrCasN = 15;
  localparam int unsigned AddrWeN = 14;
  localparam int unsigned AddrBcN = 12;
  localparam int unsigned AddrAp = 10;

  typedef logic [NumPhases-1:0][PhaseDataW-1:0] dfi_data_t;

  // ---------------------------------------------------------------------------
  // Commands between units
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    CmdNone = 4'd0,
    CmdAct  = 4'd1,
    CmdPre  = 4'd2,
    CmdPrea = 4'd3,
    CmdRef  = 4'd4,
    CmdMrs  = 4'd5,
    CmdZqcs = 4'd6,
    CmdZqcl = 4'd7,
    CmdRd   = 4'd8,
    CmdWr   = 4'd9
  } cmd_e;

  // What a read burst is for
  typedef enum logic [1:0] {
    RdHost  = 2'd0,
    RdFill  = 2'd1,
    RdScrub = 2'd2
  } rd_kind_e;

  // Row command slot: ACT, PRE, PREA, REF, MRS, ZQCS, ZQCL. MRS carries the
  // mode register number on bank[2:0] and its value on arg; ACT the row.
  typedef struct packed {
    logic                valid;
    cmd_e                cmd;
    bank_t               bank;
    logic [DfiAddrW-1:0] arg;
  } row_cmd_t;

  // Column command slot: RD or WR with the entry it serves
  typedef struct packed {
    logic      valid;
    logic      write;
    bank_t     bank;
    col_t      col;
    rd_kind_e  kind;
    ent_idx_t  entry;
    slot_idx_t slot;
    id_t       id;
    addr_t     addr;
    stamp_t    stamp;
  } col_cmd_t;

  // In-flight read tag, one per read command, in issue order
  typedef struct packed {
    rd_kind_e  kind;
    ent_idx_t  entry;
    slot_idx_t slot;
    id_t       id;
    addr_t     addr;
    stamp_t    stamp;
  } rd_tag_t;

  // Realigned read burst toward the decoders; timeout marks a read answered
  // by the resynchronization with no data
  typedef struct packed {
    logic                                valid;
    logic                                timeout;
    rd_tag_t                             tag;
    logic [BurstBeats-1:0][BeatW-1:0]    beats;
  } rd_burst_t;

  typedef enum logic [1:0] {
    EccOkay   = 2'd0,
    EccCorr   = 2'd1,
    EccUncorr = 2'd2
  } ecc_class_e;

  // Decoded read burst out of the second decoder stage
  typedef struct packed {
    logic                                 valid;
    logic                                 timeout;
    rd_tag_t                              tag;
    data_t                                data;
    ecc_class_e                           class_;
    logic [BurstBeats-1:0][CheckW-1:0]    syndrome;
    logic [BurstBeats-1:0]                beat_corr;
    logic [BurstBeats-1:0]                beat_uncorr;
  } dec_burst_t;

  // ---------------------------------------------------------------------------
  // ECC code: (40,32) SEC-DED, odd-weight columns. Column j of the data part
  // is EccDataCol[j]; check bit k has column 1 << k.
  // ---------------------------------------------------------------------------

  localparam logic [BeatDataW-1:0][CheckW-1:0] EccDataCol = {
    8'hE0, 8'hD0, 8'hB0, 8'hC8, 8'h68, 8'h98, 8'h58, 8'h38,
    8'hC4, 8'h64, 8'h34, 8'h1C, 8'hC2, 8'hA2, 8'h32, 8'h4A,
    8'h2A, 8'h26, 8'h16, 8'h0E, 8'hC1, 8'hA1, 8'h51, 8'h89,
    8'h45, 8'h25, 8'h15, 8'h0D, 8'h83, 8'h13, 8'h0B, 8'h07
  };

  // Every beat of a poisoned burst has its check byte XORed with this even-weight pattern
  localparam logic [CheckW-1:0] PoisonCheck = 8'h03;

  function automatic logic [CheckW-1:0] ecc_check(logic [BeatDataW-1:0] data);
    logic [CheckW-1:0] check;
    check = '0;
    for (int unsigned bit_idx = 0; bit_idx < BeatDataW; bit_idx++) begin
      if (data[bit_idx]) check ^= EccDataCol[bit_idx];
    end
    return check;
  endfunction

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------

  typedef struct packed {
    bank_t bank;
    row_t  row;
    col_t  col;
  } dram_addr_t;

  // Per-entry row class at acceptance, for the performance counters
  typedef enum logic [1:0] {
    RowHit      = 2'd0,
    RowMiss     = 2'd1,
    RowConflict = 2'd2
  } row_class_e;

  // ---------------------------------------------------------------------------
  // Firmware DRAM command queue
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    FwNop    = 4'd0,
    FwMrs    = 4'd1,
    FwZqcl   = 4'd2,
    FwPrea   = 4'd3,
    FwRef    = 4'd4,
    FwWait   = 4'd5,
    FwResetN = 4'd6,
    FwCke    = 4'd7
  } fw_op_e;

  typedef struct packed {
    fw_op_e      op;
    logic [2:0]  mr;
    logic [23:0] arg;
  } fw_cmd_t;

  // ---------------------------------------------------------------------------
  // Configuration from the registers
  // ---------------------------------------------------------------------------

  typedef struct packed {
    // CTRL
    logic        init_done;
    logic        ref_en;
    logic        zq_en;
    logic        scrub_en;
    logic        scrub_on_ce;
    logic        page_closed;
    logic        map_stream;
    logic        map_hash;
    logic        rows_128k;
    // Timings in controller cycles
    logic [5:0]  t_rcd;
    logic [5:0]  t_rp;
    logic [6:0]  t_ras;
    logic [6:0]  t_rc;
    logic [3:0]  t_rrd_s;
    logic [3:0]  t_rrd_l;
    logic [5:0]  t_faw;
    logic [2:0]  t_ccd_s;
    logic [2:0]  t_ccd_l;
    logic [3:0]  t_rtp;
    logic [5:0]  t_wr;
    logic [4:0]  t_wtr_s;
    logic [4:0]  t_wtr_l;
    logic [4:0]  t_rtw;
    logic [9:0]  t_rfc;
    logic [3:0]  t_mrd;
    logic [5:0]  t_mod;
    logic [6:0]  t_zqcs;
    logic [9:0]  t_zqcl;
    logic [15:0] t_refi;
    // Phases and DFI timing
    logic [1:0]  row_phase;
    logic [1:0]  rd_phase;
    logic [1:0]  wr_phase;
    logic [4:0]  wr_delay;
    logic [4:0]  rden_delay;
    logic [5:0]  rd_latency;
    logic [2:0]  rd_slack;
    logic [7:0]  rd_timeout;
    // Policy
    logic [4:0]  wr_high;
    logic [4:0]  wr_low;
    logic [7:0]  page_idle;
    logic [15:0] age_limit;
    // Refresh, ZQ, windows, scrub
    logic [3:0]  ref_urgent;
    logic [23:0] zq_interval;
    logic [23:0] win_limit;
    logic [23:0] scrub_interval;
    addr_t       scrub_start;
    addr_t       scrub_end;
    // Error injection
    logic              inj_en;
    logic              inj_continuous;
    logic [2:0]        inj_beat;
    logic [BeatW-1:0]  inj_bits;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Interrupt causes
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    IrqDecodeErr   = 4'd0,
    IrqEccCorr     = 4'd1,
    IrqEccUncorr   = 4'd2,
    IrqPoison      = 4'd3,
    IrqRdTimeout   = 4'd4,
    IrqRdSpurious  = 4'd5,
    IrqRefreshLate = 4'd6,
    IrqWinLimit    = 4'd7,
    IrqCmdqDone    = 4'd8,
    IrqCmdqErr     = 4'd9,
    IrqScrubPass   = 4'd10
  } irq_e;

  localparam int unsigned NumIrq = 11;

  // Event pulses toward the registers, one cycle each
  typedef struct packed {
    logic decode_err;
    logic read_accepted;
    logic write_accepted;
    logic forward;
    logic row_hit;
    logic row_miss;
    logic row_conflict;
    logic scrub;
    logic poison;
    logic ecc_ce;
    logic ecc_ue;
    logic rd_timeout;
    logic rd_spurious;
    logic refresh;
    logic ref_tick;
    logic refresh_late;
    logic window;
    logic win_limit;
    logic cmdq_done;
    logic scrub_pass;
  } events_t;

  // Live status toward the registers
  typedef struct packed {
    logic                idle;
    logic                phymstr_ack;
    logic                phyupd_ack;
    logic                cmdq_busy;
    logic                resync;
    logic                dir_write;
    logic                hold;
    logic [QCntW-1:0]    rd_entries;
    logic [QCntW-1:0]    wr_entries;
    logic [CreditW-1:0]  ref_credit;
    logic [CmdqCntW-1:0] cmdq_count;
    logic                cke;
    logic                reset_n;
    logic [CountW-1:0]   max_latency;
  } status_t;

  // One ECC log record
  typedef struct packed {
    logic              valid;
    addr_t             addr;
    logic [2:0]        beat;
    logic [CheckW-1:0] syndrome;
  } ecc_log_t;

  // ECC log and counts toward the registers
  typedef struct packed {
    logic [CountW-1:0] ce_count;
    logic [CountW-1:0] ue_count;
    ecc_log_t          ce_first;
    ecc_log_t          ce_last;
    ecc_log_t          ue_first;
    ecc_log_t          ue_last;
  } ecc_status_t;

endpackage
