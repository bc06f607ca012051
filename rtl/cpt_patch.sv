// Patch manager. Firmware fills the shadow overlay bank, the shadow CAM bank
// and the header through the register window, then sets ACTIVATE. We lock the
// shadow, verify it, and when it passes wait for a sequencer safe point to
// flip both banks in one cycle. A control-flow fault in patched code turns the
// redirects off until the next swap.

`include "cpt_assert.svh"

module cpt_patch
  import cpt_pkg::*;
  import cpt_patch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register window
    input  sub_req_t sub_req_i,
    output sub_rsp_t sub_rsp_o,

    // Overlay bank ports
    output logic [1:0]            bank_en_o,
    output logic [1:0]            bank_we_o,
    output logic [1:0][OvlAw-1:0] bank_addr_o,
    output logic [1:0][     31:0] bank_wdata_o,
    input  logic [1:0][     31:0] bank_rdata_i,

    // Fetch from the active bank
    input  logic             fetch_en_i,
    input  logic [OvlAw-1:0] fetch_addr_i,
    output logic [WordW-1:0] fetch_data_o,

    // Redirect lookup
    input  logic        [NumCand-1:0][RomAw-1:0] cam_key_i,
    output cam_result_t [NumCand-1:0]            cam_result_o,

    // Safe point and swap
    input  logic seq_safe_i,
    input  logic win_idle_i,
    input  logic wb_empty_i,
    output logic swap_o,

    // Fallback
    input err_t err_i,
    input logic in_patched_i,

    output logic [PatchEvFallback:0] evt_o
);

  localparam int unsigned OvlBanks = 2;
  localparam int unsigned EvtW = PatchEvFallback + 1;

  // Bank state
  logic                           active_q;
  logic                           active_d;
  logic                           shadow;
  logic                           loaded_q;
  logic                           loaded_d;
  logic          [          31:0] active_version_q;
  logic          [          31:0] active_version_d;
  logic                           redirect_q;
  logic                           redirect_d;
  logic                           fallback_q;
  logic                           fallback_d;

  // Lifecycle
  patch_state_e                   state_q;
  patch_state_e                   state_d;
  patch_state_e                   base_state;
  patch_reject_e                  cause_q;
  patch_reject_e                  cause_d;
  logic                           locked;
  logic          [          31:0] crc_seen_q;
  logic          [          31:0] crc_seen_d;
  logic          [      EvtW-1:0] evt_q;
  logic          [      EvtW-1:0] evt_d;

  // Shadow header
  patch_header_t                  header_q;

  // Register window
  logic                           access;
  logic                           aligned;
  logic                           sel_image;
  logic                           sel_cam;
  logic          [     SubAw-1:0] reg_offset;
  logic                           reg_known;
  logic                           reg_writable;
  logic                           shadow_reg;
  logic                           write_ok;
  logic                           refuse;
  logic          [          31:0] reg_rdata;
  logic                           ctrl_write;
  logic                           activate;
  logic                           cancel;
  logic                           fw_disable;
  logic                           rsp_ready_q;
  logic                           rsp_err_q;
  logic                           rsp_ram_q;
  logic                           rsp_bank_q;
  logic          [          31:0] rsp_rdata_q;

  // Shadow RAM port
  logic                           apb_image_en;
  logic                           apb_image_we;
  logic          [     OvlAw-1:0] image_index;
  logic                           shadow_en;
  logic                           shadow_we;
  logic          [     OvlAw-1:0] shadow_addr;
  logic                           fetch_bank_q;

  // CAM
  logic                           cam_wr_en;
  cam_entry_t    [CamEntries-1:0] shadow_entries;
  logic          [   CamIdxW-1:0] cam_index;
  cam_entry_t                     cam_read_entry;

  // Verification
  logic                           verify_start;
  logic                           verify_cancel;
  logic                           verify_ram_en;
  logic          [     OvlAw-1:0] verify_ram_addr;
  logic                           verify_busy;
  logic                           verify_done;
  logic                           verify_pass;
  patch_reject_e                  verify_cause;
  logic          [          31:0] verify_crc;

  // Swap and fallback
  logic                           fault;

  patch_status_t                  status;

  assign shadow = !active_q;
  assign locked = (state_q == PatchVerify) || (state_q == PatchPending);

  // ---------------------------------------------------------------------------
  // Register window decode
  // ---------------------------------------------------------------------------

  // Every access is answered in the cycle after it is first seen. A held
  // request is not taken again while its response is out.
  assign access = sub_req_i.valid && !rsp_ready_q;
  assign aligned = (sub_req_i.addr[1:0] == 2'b00);
  assign sel_image = (sub_req_i.addr[SubAw-1:OvlAw+2] == PatchImageOffset[SubAw-1:OvlAw+2]);
  assign sel_cam = (sub_req_i.addr[SubAw-1:CamWindowAw] == PatchCamOffset[SubAw-1:CamWindowAw]);
  assign reg_offset = sub_req_i.addr;
  assign image_index = sub_req_i.addr[OvlAw+1:2];
  assign cam_index = sub_req_i.addr[CamWindowAw-1:3];

  always_comb begin
    reg_known = 1'b1;
    reg_writable = 1'b1;
    shadow_reg = 1'b1;
    case (reg_offset)
      PatchCtrlOffset: begin
        shadow_reg = 1'b0;
      end
      PatchStatusOffset, PatchActiveVersionOffset, PatchCrcSeenOffset: begin
        reg_writable = 1'b0;
        shadow_reg   = 1'b0;
      end
      PatchVersionOffset, PatchRomIdOffset, PatchWordsOffset, PatchCrcOffset: ;
      default: begin
        reg_known = sel_image || sel_cam;
        reg_writable = sel_image || sel_cam;
      end
    endcase
  end

  assign ctrl_write = (reg_offset == PatchCtrlOffset);

  // Unused offsets, writes to read-only offsets, shadow writes while locked
  // and ACTIVATE while locked are refused
  always_comb begin
    refuse = !aligned || !reg_known;
    if (sub_req_i.write) begin
      if (!reg_writable || (shadow_reg && locked)) begin
        refuse = 1'b1;
      end
      if (ctrl_write && locked && sub_req_i.wdata[CtrlActivate]) begin
        refuse = 1'b1;
      end
    end
  end

  assign write_ok = access && sub_req_i.write && !refuse;
  assign activate = write_ok && ctrl_write && sub_req_i.wdata[CtrlActivate];
  assign cancel = write_ok && ctrl_write && sub_req_i.wdata[CtrlCancel];
  assign fw_disable = write_ok && ctrl_write && sub_req_i.wdata[CtrlRedirectOff];

  // Read data of the registers and the CAM
  assign cam_read_entry = shadow_entries[cam_index];

  always_comb begin
    status = '0;
    status.state = state_q;
    status.cause = cause_q;
    status.bank = active_q;
    status.redirect = redirect_q;
    status.fallback = fallback_q;
    status.locked = locked;

    reg_rdata = '0;
    if (sel_cam) begin
      reg_rdata = sub_req_i.addr[2] ? cam_hi_word(cam_read_entry) : cam_lo_word(cam_read_entry);
    end else begin
      case (reg_offset)
        PatchCtrlOffset: reg_rdata[CtrlRedirectOff] = !redirect_q;
        PatchStatusOffset: reg_rdata = status;
        PatchVersionOffset: reg_rdata = header_q.version;
        PatchRomIdOffset: reg_rdata = header_q.rom_id;
        PatchWordsOffset: reg_rdata = header_q.words;
        PatchCrcOffset: reg_rdata = header_q.crc;
        PatchActiveVersionOffset: reg_rdata = active_version_q;
        PatchCrcSeenOffset: reg_rdata = crc_seen_q;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_ram_q   <= 1'b0;
      rsp_bank_q  <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_ready_q <= access;
      if (access) begin
        rsp_err_q   <= refuse;
        rsp_ram_q   <= apb_image_en && !sub_req_i.write;
        rsp_bank_q  <= shadow;
        rsp_rdata_q <= (sub_req_i.write || refuse || !reg_known) ? '0 : reg_rdata;
      end
    end
  end

  assign sub_rsp_o.ready = rsp_ready_q;
  assign sub_rsp_o.err   = rsp_ready_q && rsp_err_q;
  assign sub_rsp_o.rdata = rsp_ram_q ? bank_rdata_i[rsp_bank_q] : rsp_rdata_q;

  // Shadow header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q <= '0;
    end else if (write_ok) begin
      case (reg_offset)
        PatchVersionOffset: header_q.version <= sub_req_i.wdata;
        PatchRomIdOffset: header_q.rom_id <= sub_req_i.wdata;
        PatchWordsOffset: header_q.words <= sub_req_i.wdata;
        PatchCrcOffset: header_q.crc <= sub_req_i.wdata;
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Overlay banks
  // ---------------------------------------------------------------------------

  // The register window takes the shadow port ahead of verification. An APB
  // access lasts at least two cycles, so verification still gets every other
  // cycle at worst.
  assign apb_image_en = access && sel_image && aligned && (!sub_req_i.write || write_ok);
  assign apb_image_we = apb_image_en && sub_req_i.write;

  assign shadow_en = apb_image_en || verify_ram_en;
  assign shadow_we = apb_image_we;
  assign shadow_addr = apb_image_en ? image_index : verify_ram_addr;

  always_comb begin
    for (int unsigned k = 0; k < OvlBanks; k++) begin
      if (k == 32'(active_q)) begin
        bank_en_o[k] = fetch_en_i;
        bank_we_o[k] = 1'b0;
        bank_addr_o[k] = fetch_addr_i;
        bank_wdata_o[k] = '0;
      end else begin
        bank_en_o[k] = shadow_en;
        bank_we_o[k] = shadow_we;
        bank_addr_o[k] = shadow_addr;
        bank_wdata_o[k] = sub_req_i.wdata;
      end
    end
  end

  // A fetch returns the bank that was active when it was issued, so a fetch in
  // the swap cycle still reads the old bank.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_bank_q <= 1'b0;
    end else if (fetch_en_i) begin
      fetch_bank_q <= active_q;
    end
  end

  assign fetch_data_o = bank_rdata_i[fetch_bank_q];

  // ---------------------------------------------------------------------------
  // CAM and verification
  // ---------------------------------------------------------------------------

  assign cam_wr_en = write_ok && sel_cam;

  cpt_patch_cam u_cam (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_i     (active_q),
      .redirect_en_i(redirect_q),
      .wr_en_i      (cam_wr_en),
      .wr_index_i   (cam_index),
      .wr_high_i    (sub_req_i.addr[2]),
      .wr_data_i    (sub_req_i.wdata),
      .shadow_o     (shadow_entries),
      .key_i        (cam_key_i),
      .result_o     (cam_result_o)
  );

  assign verify_start  = activate;
  assign verify_cancel = cancel && (state_q == PatchVerify);

  cpt_patch_verify u_verify (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (verify_start),
      .cancel_i        (verify_cancel),
      .header_i        (header_q),
      .active_version_i(active_version_q),
      .entries_i       (shadow_entries),
      .port_free_i     (!apb_image_en),
      .ram_en_o        (verify_ram_en),
      .ram_addr_o      (verify_ram_addr),
      .ram_rdata_i     (bank_rdata_i[shadow]),
      .busy_o          (verify_busy),
      .done_o          (verify_done),
      .pass_o          (verify_pass),
      .cause_o         (verify_cause),
      .crc_o           (verify_crc)
  );

  // ---------------------------------------------------------------------------
  // Lifecycle, swap and fallback
  // ---------------------------------------------------------------------------

  assign swap_o = (state_q == PatchPending) && seq_safe_i && win_idle_i && wb_empty_i;
  assign fault  = err_i.valid && in_patched_i && is_cf_fault(err_i.cls);

  always_comb begin
    if (!loaded_q) begin
      base_state = PatchIdle;
    end else if (redirect_q) begin
      base_state = PatchActive;
    end else begin
      base_state = PatchFallback;
    end
  end

  // A cancel in the swap cycle comes too late and the swap stands. A fault or
  // a firmware disable in the swap cycle wins over the swap's enable, because
  // disabled redirects are always safe.
  always_comb begin
    state_d = state_q;
    cause_d = cause_q;
    crc_seen_d = crc_seen_q;
    active_d = active_q;
    loaded_d = loaded_q;
    active_version_d = active_version_q;
    redirect_d = redirect_q;
    fallback_d = fallback_q;
    evt_d = '0;

    // Verification result
    if (verify_done && !verify_cancel) begin
      crc_seen_d = verify_crc;
      if (verify_pass) begin
        state_d = PatchPending;
        evt_d[PatchEvVerified] = 1'b1;
      end else begin
        state_d = PatchRejected;
        cause_d = verify_cause;
        evt_d[PatchEvRejected] = 1'b1;
      end
    end

    // Firmware control
    if (activate) begin
      state_d = PatchVerify;
    end else if (cancel && !swap_o && (locked || (state_q == PatchRejected))) begin
      state_d = base_state;
    end

    // Swap
    if (swap_o) begin
      active_d = !active_q;
      loaded_d = 1'b1;
      active_version_d = header_q.version;
      redirect_d = 1'b1;
      fallback_d = 1'b0;
      state_d = PatchActive;
      evt_d[PatchEvSwapped] = 1'b1;
    end

    // Fallback
    if (fault) begin
      fallback_d = 1'b1;
      evt_d[PatchEvFallback] = 1'b1;
    end
    if (fw_disable && redirect_q) begin
      fallback_d = 1'b1;
    end
    if (fault || fw_disable) begin
      redirect_d = 1'b0;
      if (loaded_d && (state_d inside {PatchActive, PatchRejected})) begin
        state_d = PatchFallback;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PatchIdle;
      cause_q <= RejNone;
      crc_seen_q <= '0;
      active_q <= 1'b0;
      loaded_q <= 1'b0;
      active_version_q <= '0;
      redirect_q <= 1'b0;
      fallback_q <= 1'b0;
      evt_q <= '0;
    end else begin
      state_q <= state_d;
      cause_q <= cause_d;
      crc_seen_q <= crc_seen_d;
      active_q <= active_d;
      loaded_q <= loaded_d;
      active_version_q <= active_version_d;
      redirect_q <= redirect_d;
      fallback_q <= fallback_d;
      evt_q <= evt_d;
    end
  end

  assign evt_o = evt_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `CPT_ASSUME(ReqHeld, sub_req_i.valid && !sub_rsp_o.ready |=> $stable(sub_req_i))
  `CPT_ASSERT(RspOnlyForReq, sub_rsp_o.ready |-> sub_req_i.valid)
  `CPT_ASSERT(ActiveBankNeverWritten, !bank_we_o[active_q])
  `CPT_ASSERT(ShadowWriteUnlocked, bank_we_o[shadow] |-> !locked)
  `CPT_ASSERT(CamWriteUnlocked, cam_wr_en |-> !locked)
  `CPT_ASSERT(NoBankWriteLocked, locked |-> bank_we_o == '0)
  `CPT_ASSERT(HeaderFrozenLocked, locked |=> $stable(header_q))
  `CPT_ASSERT(SwapAtSafePoint, swap_o |-> seq_safe_i && win_idle_i && wb_empty_i)
  `CPT_ASSERT(SwapOnlyPending, swap_o |-> (state_q == PatchPending) && !verify_busy)
  `CPT_ASSERT(VerifyOnlyInVerify, verify_busy |-> (state_q == PatchVerify))
  `CPT_ASSERT(ShadowPortOneUser, !(apb_image_en && verify_ram_en))
  `CPT_ASSERT(VerdictExclusive, !(evt_o[PatchEvVerified] && evt_o[PatchEvRejected]))
  `CPT_ASSERT(ActiveVersionGrows, swap_o |-> header_q.version > active_version_q)
  `CPT_ASSERT_KNOWN(ReadyKnown, sub_rsp_o.ready)
  `CPT_ASSERT_KNOWN(SwapKnown, swap_o)
  `CPT_ASSERT_KNOWN(EvtKnown, evt_o)
  `CPT_ASSERT_KNOWN(BankCtrlKnown, {bank_en_o, bank_we_o})
  `CPT_COVER(SwapWithFetch, swap_o && fetch_en_i)
  `CPT_COVER(ImageReadDuringVerify, verify_busy && apb_image_en)

endmodule
