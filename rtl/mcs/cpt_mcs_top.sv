// DDR4 controller scheduler top
//
// Host requests enter through intake into the read and write queues, the
// picker issues one row and one column command per cycle against the bank
// table, and the DFI unit places them on phases and moves the data through
// the ECC unit. The response unit returns read data from its slot array, and
// the maintenance unit borrows the bus for refresh, ZQ, firmware commands and
// PHY windows.

module cpt_mcs_top
  import cpt_mcs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  logic [ApbAw-1:0] paddr_i,
    input  logic [ApbDw-1:0] pwdata_i,
    input  logic [      3:0] pstrb_i,
    input  logic [      2:0] pprot_i,
    output logic [ApbDw-1:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,

    output logic irq_o,

    // Host requests and responses
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  host_req_t req_i,
    output logic      rsp_valid_o,
    input  logic      rsp_ready_i,
    output rd_rsp_t   rsp_o,
    output logic      ack_valid_o,
    input  logic      ack_ready_i,
    output wr_ack_t   ack_o,

    // DFI command and data
    output dfi_cmd_t  [NumPhases-1:0] dfi_cmd_o,
    output logic      [NumPhases-1:0] dfi_wrdata_en_o,
    output dfi_data_t                 dfi_wrdata_o,
    output logic      [NumPhases-1:0] dfi_rddata_en_o,
    input  logic      [NumPhases-1:0] dfi_rddata_valid_i,
    input  dfi_data_t                 dfi_rddata_i,

    // DFI PHY-master and update
    input  logic       dfi_phymstr_req_i,
    input  logic [1:0] dfi_phymstr_type_i,
    input  logic       dfi_phymstr_state_sel_i,
    input  logic       dfi_phymstr_cs_state_i,
    output logic       dfi_phymstr_ack_o,
    input  logic       dfi_phyupd_req_i,
    input  logic [1:0] dfi_phyupd_type_i,
    output logic       dfi_phyupd_ack_o
);

  `include "cpt_mcs_assert.svh"

  // ---------------------------------------------------------------------------
  // Nets between units
  // ---------------------------------------------------------------------------

  logic        rst_n;
  cfg_t        cfg;
  status_t     status;
  events_t     events;
  ecc_status_t ecc_status;

  // Picker commands of this cycle
  row_cmd_t row_issue;
  col_cmd_t col_issue;
  ent_vec_t wr_cand;
  logic     dir_write;

  // Entries toward the picker
  ent_vec_t                   ent_valid;
  ent_vec_t                   ent_rd;
  ent_vec_t                   ent_wr;
  ent_vec_t                   ent_elig;
  ent_vec_t                   ent_urgent;
  rd_kind_e [NumEntries-1:0]  ent_kind;
  bank_t    [NumEntries-1:0]  ent_bank;
  row_t     [NumEntries-1:0]  ent_row;
  col_t     [NumEntries-1:0]  ent_col;
  id_t      [NumEntries-1:0]  ent_id;
  addr_t    [NumEntries-1:0]  ent_addr;
  stamp_t   [NumEntries-1:0]  ent_stamp;
  ent_vec_t [NumEntries-1:0]  ent_older;
  logic     [     QCntW-1:0]  wq_count;
  logic     [     QCntW-1:0]  rq_count;
  logic                       queue_empty;

  // Bank table and timers
  logic [NumBanks-1:0]       bank_open;
  row_t [NumBanks-1:0]       bank_row;
  logic                      bank_unknown;
  logic                      bank_any_open;
  logic [NumBanks-1:0]       act_ok;
  logic [NumBanks-1:0]       pre_ok;
  logic [NumBanks-1:0]       rd_ok;
  logic [NumBanks-1:0]       wr_ok;
  logic [NumBanks-1:0]       bank_idle;
  logic                      faw_last;
  logic                      prea_ok;
  logic                      ref_ok;
  logic                      mrs_ok;
  logic                      zq_ok;
  logic                      bank_quiet;

  // Maintenance
  logic                hold;
  row_cmd_t            maint_cmd;
  logic                window;
  logic                banks_closed;
  logic                dram_cke;
  logic                dram_reset_n;
  logic [CreditW-1:0]  ref_credit;
  logic                maint_busy;
  logic                cmdq_push;
  fw_cmd_t             cmdq_cmd;
  logic                cmdq_full;
  logic [CmdqCntW-1:0] cmdq_count;

  // Scrubber
  logic  scrub_valid;
  addr_t scrub_addr;
  logic  scrub_take;
  logic  scrub_retry;

  // Response slots and forwards
  logic [SlotCntW-1:0] slot_avail;
  slot_idx_t           slot_pick;
  slot_idx_t           slot_fwd;
  logic                fwd_valid;
  slot_idx_t           fwd_slot;
  id_t                 fwd_id;
  rsp_status_e         fwd_status;
  data_t               fwd_data;
  stamp_t              fwd_stamp;
  stamp_t              now;
  logic [CountW-1:0]   max_latency;

  // Write data path
  logic                                wdata_req;
  logic [WrIdxW-1:0]                   wdata_entry;
  logic                                wdata_valid;
  data_t                               wdata;
  logic                                wdata_poison;
  logic                                enc_valid;
  logic [BurstBeats-1:0][BeatW-1:0]    enc_beats;
  logic                                inj_done;

  // Read data path
  rd_burst_t  rd_burst;
  dec_burst_t dec_burst;
  logic       rsp_port_busy;
  logic       rd_stop;
  logic       inflight_full;
  logic       dfi_idle;
  logic       resync;
  logic       ce_valid;
  addr_t      ce_addr;

  // Control from the registers
  logic ecc_clear;
  logic perf_clear;

  // ---------------------------------------------------------------------------
  // Reset synchronizer
  // ---------------------------------------------------------------------------

  cpt_mcs_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Intake and queues
  // ---------------------------------------------------------------------------

  // Intake to queues
  logic                      iq_alloc;
  logic                      iq_merge;
  ent_idx_t                  iq_entry;
  mask_t                     iq_mask;
  data_t                     iq_data;
  addr_t                     iq_addr;
  dram_addr_t                iq_dram;
  id_t                       iq_id;
  stamp_t                    iq_stamp;
  logic                      iq_scrub;
  row_class_e                iq_class;
  logic                      iq_dep_valid;
  ent_idx_t                  iq_dep;
  logic     [   WrIdxW-1:0]  iq_fwd_entry;
  data_t                     iq_fwd_data;
  logic                      iq_busy;
  logic     [WrEntries-1:0]  iq_wr_full;
  logic     [WrEntries-1:0]  iq_wr_picked;
  logic     [WrEntries-1:0]  iq_wr_poison;

  cpt_mcs_intake u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (req_ready_o),
      .req_i           (req_i),
      .ack_valid_o     (ack_valid_o),
      .ack_ready_i     (ack_ready_i),
      .ack_o           (ack_o),
      .scrub_valid_i   (scrub_valid),
      .scrub_addr_i    (scrub_addr),
      .scrub_take_o    (scrub_take),
      .scrub_retry_o   (scrub_retry),
      .bank_open_i     (bank_open),
      .bank_row_i      (bank_row),
      .slot_avail_i    (slot_avail),
      .slot_fwd_i      (slot_fwd),
      .rsp_port_busy_i (rsp_port_busy),
      .fwd_valid_o     (fwd_valid),
      .fwd_slot_o      (fwd_slot),
      .fwd_id_o        (fwd_id),
      .fwd_status_o    (fwd_status),
      .fwd_data_o      (fwd_data),
      .fwd_stamp_o     (fwd_stamp),
      .now_i           (now),
      .ev_decode_err_o (events.decode_err),
      .ev_read_o       (events.read_accepted),
      .ev_write_o      (events.write_accepted),
      .ev_forward_o    (events.forward),
      .ev_scrub_o      (events.scrub),
      .wr_cand_i       (wr_cand),
      .ent_valid_i     (ent_valid),
      .ent_addr_i      (ent_addr),
      .ent_older_i     (ent_older),
      .wr_full_i       (iq_wr_full),
      .wr_picked_i     (iq_wr_picked),
      .wr_poison_i     (iq_wr_poison),
      .alloc_o         (iq_alloc),
      .merge_o         (iq_merge),
      .entry_o         (iq_entry),
      .mask_o          (iq_mask),
      .data_o          (iq_data),
      .addr_o          (iq_addr),
      .dram_o          (iq_dram),
      .id_o            (iq_id),
      .stamp_o         (iq_stamp),
      .scrub_o         (iq_scrub),
      .class_o         (iq_class),
      .dep_valid_o     (iq_dep_valid),
      .dep_o           (iq_dep),
      .fwd_entry_o     (iq_fwd_entry),
      .fwd_data_i      (iq_fwd_data),
      .busy_o          (iq_busy)
  );

  cpt_mcs_queue u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .now_i           (now),
      .ent_valid_o     (ent_valid),
      .ent_rd_o        (ent_rd),
      .ent_wr_o        (ent_wr),
      .ent_elig_o      (ent_elig),
      .ent_urgent_o    (ent_urgent),
      .ent_kind_o      (ent_kind),
      .ent_bank_o      (ent_bank),
      .ent_row_o       (ent_row),
      .ent_col_o       (ent_col),
      .ent_id_o        (ent_id),
      .ent_addr_o      (ent_addr),
      .ent_stamp_o     (ent_stamp),
      .ent_older_o     (ent_older),
      .wq_count_o      (wq_count),
      .rq_count_o      (rq_count),
      .empty_o         (queue_empty),
      .wr_cand_i       (wr_cand),
      .col_issue_i     (col_issue),
      .wdata_req_i     (wdata_req),
      .wdata_entry_i   (wdata_entry),
      .wdata_valid_o   (wdata_valid),
      .wdata_o         (wdata),
      .wdata_poison_o  (wdata_poison),
      .dec_i           (dec_burst),
      .ev_row_hit_o    (events.row_hit),
      .ev_row_miss_o   (events.row_miss),
      .ev_row_conflict_o(events.row_conflict),
      .ev_poison_o     (events.poison),
      .alloc_i         (iq_alloc),
      .merge_i         (iq_merge),
      .entry_i         (iq_entry),
      .mask_i          (iq_mask),
      .data_i          (iq_data),
      .addr_i          (iq_addr),
      .dram_i          (iq_dram),
      .id_i            (iq_id),
      .stamp_i         (iq_stamp),
      .scrub_i         (iq_scrub),
      .class_i         (iq_class),
      .dep_valid_i     (iq_dep_valid),
      .dep_i           (iq_dep),
      .fwd_entry_i     (iq_fwd_entry),
      .fwd_data_o      (iq_fwd_data),
      .intake_busy_i   (iq_busy),
      .wr_full_o       (iq_wr_full),
      .wr_picked_o     (iq_wr_picked),
      .wr_poison_o     (iq_wr_poison)
  );

  // ---------------------------------------------------------------------------
  // Bank table and picker
  // ---------------------------------------------------------------------------

  cpt_mcs_bank u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .row_issue_i   (row_issue),
      .col_issue_i   (col_issue),
      .banks_closed_i(banks_closed),
      .bank_open_o   (bank_open),
      .bank_row_o    (bank_row),
      .bank_unknown_o(bank_unknown),
      .any_open_o    (bank_any_open),
      .act_ok_o      (act_ok),
      .pre_ok_o      (pre_ok),
      .rd_ok_o       (rd_ok),
      .wr_ok_o       (wr_ok),
      .bank_idle_o   (bank_idle),
      .faw_last_o    (faw_last),
      .prea_ok_o     (prea_ok),
      .ref_ok_o      (ref_ok),
      .mrs_ok_o      (mrs_ok),
      .zq_ok_o       (zq_ok),
      .quiet_o       (bank_quiet)
  );

  cpt_mcs_pick u_pick (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .ent_valid_i    (ent_valid),
      .ent_rd_i       (ent_rd),
      .ent_wr_i       (ent_wr),
      .ent_elig_i     (ent_elig),
      .ent_urgent_i   (ent_urgent),
      .ent_kind_i     (ent_kind),
      .ent_bank_i     (ent_bank),
      .ent_row_i      (ent_row),
      .ent_col_i      (ent_col),
      .ent_id_i       (ent_id),
      .ent_addr_i     (ent_addr),
      .ent_stamp_i    (ent_stamp),
      .ent_older_i    (ent_older),
      .wq_count_i     (wq_count),
      .bank_open_i    (bank_open),
      .bank_row_i     (bank_row),
      .act_ok_i       (act_ok),
      .pre_ok_i       (pre_ok),
      .rd_ok_i        (rd_ok),
      .wr_ok_i        (wr_ok),
      .bank_idle_i    (bank_idle),
      .faw_last_i     (faw_last),
      .bank_unknown_i (bank_unknown),
      .hold_i         (hold),
      .maint_cmd_i    (maint_cmd),
      .slot_avail_i   (slot_avail),
      .slot_pick_i    (slot_pick),
      .rd_stop_i      (rd_stop),
      .inflight_full_i(inflight_full),
      .row_issue_o    (row_issue),
      .col_issue_o    (col_issue),
      .wr_cand_o      (wr_cand),
      .dir_write_o    (dir_write)
  );

  // ---------------------------------------------------------------------------
  // Maintenance and scrubber
  // ---------------------------------------------------------------------------

  cpt_mcs_ref u_ref (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .dfi_phymstr_req_i (dfi_phymstr_req_i),
      .dfi_phymstr_type_i(dfi_phymstr_type_i),
      .dfi_phymstr_ack_o (dfi_phymstr_ack_o),
      .dfi_phyupd_req_i  (dfi_phyupd_req_i),
      .dfi_phyupd_ack_o  (dfi_phyupd_ack_o),
      .queue_empty_i     (queue_empty),
      .dfi_idle_i        (dfi_idle),
      .bank_unknown_i    (bank_unknown),
      .any_open_i        (bank_any_open),
      .prea_ok_i         (prea_ok),
      .ref_ok_i          (ref_ok),
      .mrs_ok_i          (mrs_ok),
      .zq_ok_i           (zq_ok),
      .quiet_i           (bank_quiet),
      .row_issue_i       (row_issue),
      .cmdq_push_i       (cmdq_push),
      .cmdq_cmd_i        (cmdq_cmd),
      .cmdq_full_o       (cmdq_full),
      .cmdq_count_o      (cmdq_count),
      .hold_o            (hold),
      .maint_cmd_o       (maint_cmd),
      .window_o          (window),
      .banks_closed_o    (banks_closed),
      .cke_o             (dram_cke),
      .reset_n_o         (dram_reset_n),
      .ref_credit_o      (ref_credit),
      .busy_o            (maint_busy),
      .ev_refresh_o      (events.refresh),
      .ev_ref_tick_o     (events.ref_tick),
      .ev_refresh_late_o (events.refresh_late),
      .ev_window_o       (events.window),
      .ev_win_limit_o    (events.win_limit),
      .ev_cmdq_done_o    (events.cmdq_done)
  );

  cpt_mcs_scrub u_scrub (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .ce_valid_i     (ce_valid),
      .ce_addr_i      (ce_addr),
      .scrub_valid_o  (scrub_valid),
      .scrub_addr_o   (scrub_addr),
      .scrub_take_i   (scrub_take),
      .scrub_retry_i  (scrub_retry),
      .ev_scrub_pass_o(events.scrub_pass)
  );

  // ---------------------------------------------------------------------------
  // DFI, ECC and responses
  // ---------------------------------------------------------------------------

  cpt_mcs_dfi u_dfi (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .row_issue_i       (row_issue),
      .col_issue_i       (col_issue),
      .window_i          (window),
      .cke_i             (dram_cke),
      .reset_n_i         (dram_reset_n),
      .dfi_cmd_o         (dfi_cmd_o),
      .dfi_wrdata_en_o   (dfi_wrdata_en_o),
      .dfi_wrdata_o      (dfi_wrdata_o),
      .dfi_rddata_en_o   (dfi_rddata_en_o),
      .dfi_rddata_valid_i(dfi_rddata_valid_i),
      .dfi_rddata_i      (dfi_rddata_i),
      .wdata_req_o       (wdata_req),
      .wdata_entry_o     (wdata_entry),
      .enc_valid_i       (enc_valid),
      .enc_beats_i       (enc_beats),
      .rd_burst_o        (rd_burst),
      .rd_stop_o         (rd_stop),
      .inflight_full_o   (inflight_full),
      .idle_o            (dfi_idle),
      .resync_o          (resync),
      .ev_rd_timeout_o   (events.rd_timeout),
      .ev_rd_spurious_o  (events.rd_spurious)
  );

  cpt_mcs_ecc u_ecc (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .wdata_valid_i   (wdata_valid),
      .wdata_i         (wdata),
      .wdata_poison_i  (wdata_poison),
      .enc_valid_o     (enc_valid),
      .enc_beats_o     (enc_beats),
      .inj_done_o      (inj_done),
      .rd_burst_i      (rd_burst),
      .dec_o           (dec_burst),
      .rsp_port_busy_o (rsp_port_busy),
      .ce_valid_o      (ce_valid),
      .ce_addr_o       (ce_addr),
      .ecc_clear_i     (ecc_clear),
      .ecc_status_o    (ecc_status),
      .ev_ce_o         (events.ecc_ce),
      .ev_ue_o         (events.ecc_ue)
  );

  cpt_mcs_resp u_resp (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .col_issue_i  (col_issue),
      .fwd_valid_i  (fwd_valid),
      .fwd_slot_i   (fwd_slot),
      .fwd_id_i     (fwd_id),
      .fwd_status_i (fwd_status),
      .fwd_data_i   (fwd_data),
      .fwd_stamp_i  (fwd_stamp),
      .dec_i        (dec_burst),
      .slot_avail_o (slot_avail),
      .slot_pick_o  (slot_pick),
      .slot_fwd_o   (slot_fwd),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_ready_i  (rsp_ready_i),
      .rsp_o        (rsp_o),
      .now_o        (now),
      .perf_clear_i (perf_clear),
      .max_latency_o(max_latency)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_comb begin
    status             = '0;
    status.idle        = queue_empty && dfi_idle && !maint_busy;
    status.phymstr_ack = dfi_phymstr_ack_o;
    status.phyupd_ack  = dfi_phyupd_ack_o;
    status.cmdq_busy   = cmdq_count != '0;
    status.resync      = resync;
    status.dir_write   = dir_write;
    status.hold        = hold;
    status.rd_entries  = rq_count;
    status.wr_entries  = wq_count;
    status.ref_credit  = ref_credit;
    status.cmdq_count  = cmdq_count;
    status.cke         = dram_cke;
    status.reset_n     = dram_reset_n;
    status.max_latency = max_latency;
  end

  cpt_mcs_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .irq_o       (irq_o),
      .cfg_o       (cfg),
      .status_i    (status),
      .events_i    (events),
      .ecc_status_i(ecc_status),
      .inj_done_i  (inj_done),
      .cmdq_push_o (cmdq_push),
      .cmdq_cmd_o  (cmdq_cmd),
      .cmdq_full_i (cmdq_full),
      .ecc_clear_o (ecc_clear),
      .perf_clear_o(perf_clear)
  );

  // Window requests carry bank and rank state the block does not use
  logic unused_window_fields;
  assign unused_window_fields = ^{dfi_phymstr_state_sel_i, dfi_phymstr_cs_state_i, dfi_phyupd_type_i};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Never two commands to one bank in one cycle
  `CPT_MCS_ASSERT(OneCommandPerBank,
                  !(row_issue.valid && row_issue.cmd inside {CmdAct, CmdPre} && col_issue.valid
                    && row_issue.bank == col_issue.bank), clk_i, rst_n)

  // Only deselect while a window is acknowledged
  `CPT_MCS_ASSERT(NoCommandInWindow, !(window && (row_issue.valid || col_issue.valid)), clk_i, rst_n)

  `CPT_MCS_ASSERT_KNOWN(ReqReadyKnown, req_ready_o, clk_i, rst_n)
  `CPT_MCS_ASSERT_KNOWN(RspValidKnown, rsp_valid_o, clk_i, rst_n)
  `CPT_MCS_ASSERT_KNOWN(AckValidKnown, ack_valid_o, clk_i, rst_n)
  `CPT_MCS_ASSERT_KNOWN(DfiCmdKnown, dfi_cmd_o, clk_i, rst_n)

endmodule
