// Intake and queue unit testbench: stand-ins for the picker, the DFI and ECC
// path and the response unit, and a reference of the ordering rules

module tb_cpt_mcs_queue;

  import cpt_mcs_pkg::*;

  localparam int unsigned NumAddr = 4;
  localparam int unsigned TbSlots = 6;
  localparam int unsigned RdLatency = 12;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned DrainCycles = 4000;

  // ---------------------------------------------------------------------------
  // Clock, reset and configuration
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  cfg_t cfg;

  initial begin
    cfg            = '0;
    cfg.init_done  = 1'b1;
    cfg.rows_128k  = 1'b0;
    cfg.age_limit  = 16'd64;
    cfg.map_stream = 1'b0;
    cfg.map_hash   = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Nets and DUT
  // ---------------------------------------------------------------------------

  logic                      req_valid;
  logic                      req_ready;
  host_req_t                 req;
  logic                      ack_valid;
  logic                      ack_ready;
  wr_ack_t                   ack;
  logic                      scrub_valid;
  addr_t                     scrub_addr;
  logic                      scrub_take;
  logic                      scrub_retry;
  logic      [NumBanks-1:0]  bank_open;
  row_t      [NumBanks-1:0]  bank_row;
  logic      [SlotCntW-1:0]  slot_avail;
  slot_idx_t                 slot_fwd;
  logic                      rsp_port_busy;
  logic                      fwd_valid;
  slot_idx_t                 fwd_slot;
  id_t                       fwd_id;
  rsp_status_e               fwd_status;
  data_t                     fwd_data;
  stamp_t                    fwd_stamp;
  stamp_t                    now;
  ent_vec_t                  wr_cand;
  col_cmd_t                  col_issue;
  logic                      wdata_req;
  logic      [  WrIdxW-1:0]  wdata_entry;
  logic                      wdata_valid;
  data_t                     wdata;
  logic                      wdata_poison;
  dec_burst_t                dec;

  ent_vec_t                  ent_valid;
  ent_vec_t                  ent_rd;
  ent_vec_t                  ent_wr;
  ent_vec_t                  ent_elig;
  ent_vec_t                  ent_urgent;
  rd_kind_e  [NumEntries-1:0] ent_kind;
  bank_t     [NumEntries-1:0] ent_bank;
  row_t      [NumEntries-1:0] ent_row;
  col_t      [NumEntries-1:0] ent_col;
  id_t       [NumEntries-1:0] ent_id;
  addr_t     [NumEntries-1:0] ent_addr;
  stamp_t    [NumEntries-1:0] ent_stamp;
  ent_vec_t  [NumEntries-1:0] ent_older;
  logic      [     QCntW-1:0] wq_count;
  logic      [     QCntW-1:0] rq_count;
  logic                       empty;

  // Between intake and queue
  logic                       alloc;
  logic                       merge;
  ent_idx_t                   entry;
  mask_t                      wmask;
  data_t                      wdata_in;
  addr_t                      waddr;
  dram_addr_t                 wdram;
  id_t                        wid;
  stamp_t                     wstamp;
  logic                       wscrub;
  row_class_e                 wclass;
  logic                       dep_valid;
  ent_idx_t                   dep;
  logic      [  WrIdxW-1:0]   fwd_entry;
  data_t                      fwd_entry_data;
  logic                       intake_busy;
  logic      [ WrEntries-1:0] wr_full;
  logic      [ WrEntries-1:0] wr_picked;
  logic      [ WrEntries-1:0] wr_poison;

  logic ev_decode_err, ev_read, ev_write, ev_forward, ev_scrub;
  logic ev_row_hit, ev_row_miss, ev_row_conflict, ev_poison;

  cpt_mcs_intake u_intake (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .ack_valid_o    (ack_valid),
      .ack_ready_i    (ack_ready),
      .ack_o          (ack),
      .scrub_valid_i  (scrub_valid),
      .scrub_addr_i   (scrub_addr),
      .scrub_take_o   (scrub_take),
      .scrub_retry_o  (scrub_retry),
      .bank_open_i    (bank_open),
      .bank_row_i     (bank_row),
      .slot_avail_i   (slot_avail),
      .slot_fwd_i     (slot_fwd),
      .rsp_port_busy_i(rsp_port_busy),
      .fwd_valid_o    (fwd_valid),
      .fwd_slot_o     (fwd_slot),
      .fwd_id_o       (fwd_id),
      .fwd_status_o   (fwd_status),
      .fwd_data_o     (fwd_data),
      .fwd_stamp_o    (fwd_stamp),
      .now_i          (now),
      .wr_cand_i      (wr_cand),
      .ent_valid_i    (ent_valid),
      .ent_addr_i     (ent_addr),
      .ent_older_i    (ent_older),
      .wr_full_i      (wr_full),
      .wr_picked_i    (wr_picked),
      .wr_poison_i    (wr_poison),
      .alloc_o        (alloc),
      .merge_o        (merge),
      .entry_o        (entry),
      .mask_o         (wmask),
      .data_o         (wdata_in),
      .addr_o         (waddr),
      .dram_o         (wdram),
      .id_o           (wid),
      .stamp_o        (wstamp),
      .scrub_o        (wscrub),
      .class_o        (wclass),
      .dep_valid_o    (dep_valid),
      .dep_o          (dep),
      .fwd_entry_o    (fwd_entry),
      .fwd_data_i     (fwd_entry_data),
      .busy_o         (intake_busy),
      .ev_decode_err_o(ev_decode_err),
      .ev_read_o      (ev_read),
      .ev_write_o     (ev_write),
      .ev_forward_o   (ev_forward),
      .ev_scrub_o     (ev_scrub)
  );

  cpt_mcs_queue u_queue (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .now_i            (now),
      .ent_valid_o      (ent_valid),
      .ent_rd_o         (ent_rd),
      .ent_wr_o         (ent_wr),
      .ent_elig_o       (ent_elig),
      .ent_urgent_o     (ent_urgent),
      .ent_kind_o       (ent_kind),
      .ent_bank_o       (ent_bank),
      .ent_row_o        (ent_row),
      .ent_col_o        (ent_col),
      .ent_id_o         (ent_id),
      .ent_addr_o       (ent_addr),
      .ent_stamp_o      (ent_stamp),
      .ent_older_o      (ent_older),
      .wq_count_o       (wq_count),
      .rq_count_o       (rq_count),
      .empty_o          (empty),
      .wr_cand_i        (wr_cand),
      .col_issue_i      (col_issue),
      .wdata_req_i      (wdata_req),
      .wdata_entry_i    (wdata_entry),
      .wdata_valid_o    (wdata_valid),
      .wdata_o          (wdata),
      .wdata_poison_o   (wdata_poison),
      .dec_i            (dec),
      .alloc_i          (alloc),
      .merge_i          (merge),
      .entry_i          (entry),
      .mask_i           (wmask),
      .data_i           (wdata_in),
      .addr_i           (waddr),
      .dram_i           (wdram),
      .id_i             (wid),
      .stamp_i          (wstamp),
      .scrub_i          (wscrub),
      .class_i          (wclass),
      .dep_valid_i      (dep_valid),
      .dep_i            (dep),
      .fwd_entry_i      (fwd_entry),
      .fwd_data_o       (fwd_entry_data),
      .intake_busy_i    (intake_busy),
      .wr_full_o        (wr_full),
      .wr_picked_o      (wr_picked),
      .wr_poison_o      (wr_poison),
      .ev_row_hit_o     (ev_row_hit),
      .ev_row_miss_o    (ev_row_miss),
      .ev_row_conflict_o(ev_row_conflict),
      .ev_poison_o      (ev_poison)
  );

  // ---------------------------------------------------------------------------
  // Errors and knobs
  // ---------------------------------------------------------------------------

  int errors = 0;
  string test_name = "random";

  task automatic fail(string msg);
    errors++;
    if (errors < 40) $error("[%0d] %s", cycle, msg);
  endtask

  // Test knobs, set by the scenarios
  int  wr_delay = 4;
  int  pick_percent = 60;
  bit  pick_reads = 1'b1;
  bit  pick_fills = 1'b1;
  bit  pick_writes = 1'b1;
  bit  offer_writes = 1'b1;
  bit  hold_fills = 1'b0;
  int  fault_percent = 10;
  int  ack_ready_percent = 70;
  int  rsp_take_percent = 50;
  bit  random_faults = 1'b1;
  ecc_class_e forced_class = EccOkay;
  bit  forced_timeout = 1'b0;
  bit  force_next_fill = 1'b0;

  // ---------------------------------------------------------------------------
  // Addresses and initial DRAM contents
  // ---------------------------------------------------------------------------

  addr_t addrs[NumAddr];
  addr_t bad_addr;

  initial begin
    addrs[0] = 28'h0000123;
    addrs[1] = 28'h0000124;
    addrs[2] = 28'h0012923;
    addrs[3] = 28'h3FFFE05;
    bad_addr = 28'h8000123;
  end

  function automatic data_t initial_data(addr_t a);
    data_t d;
    for (int i = 0; i < 8; i++) d[i*32+:32] = 32'(a) * 32'h9E3779B1 + 32'(i);
    return d;
  endfunction

  function automatic data_t merge_bytes(data_t old, data_t nw, mask_t m);
    data_t d = old;
    for (int b = 0; b < MaskW; b++) if (m[b]) d[b*8+:8] = nw[b*8+:8];
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference of the ordering rules
  // ---------------------------------------------------------------------------

  // A read expects the bytes of the writes accepted before it. lost is set
  // once those bytes are known to be lost to a failed fill, and src names the
  // write entry holding them while it is valid.
  typedef struct {
    bit    valid;
    id_t   id;
    addr_t addr;
    data_t data;
    bit    lost;
    int    src;
  } expect_t;

  data_t   ref_data [addr_t];
  bit      ref_lost [addr_t];
  int      latest   [addr_t];
  int      accepted_writes[addr_t];

  expect_t rd_exp  [RdEntries];
  expect_t slot_exp[TbSlots];
  expect_t fwd_exp;
  bit      fwd_exp_valid = 1'b0;
  bit      fwd_exp_err;

  // Mirror of the write entries
  typedef struct {
    bit    valid;
    addr_t addr;
    mask_t hmask;
    data_t data;
    bit    scrub;
    bit    poison;
    bit    flight;
    int    version;
  } went_t;

  went_t wm[WrEntries];

  // Host requests accepted and not yet through stage 2, in order
  typedef struct {
    bit    write;
    id_t   id;
    addr_t addr;
    data_t data;
    mask_t mask;
  } hreq_t;

  hreq_t accepted[$];
  bit    rd_out[256];
  bit    wr_out[256];

  typedef struct {
    id_t         id;
    ack_status_e status;
  } ack_exp_t;

  ack_exp_t ack_exp[$];

  function automatic bit is_bad(addr_t a);
    return !cfg.rows_128k && a[AddrW-1];
  endfunction

  function automatic void ref_init(addr_t a);
    if (!ref_data.exists(a)) begin
      ref_data[a] = initial_data(a);
      ref_lost[a] = 1'b0;
      latest[a] = -1;
      accepted_writes[a] = 0;
    end
  endfunction

  function automatic expect_t expect_now(id_t id, addr_t a);
    expect_t x;
    ref_init(a);
    x.valid = 1'b1;
    x.id    = id;
    x.addr  = a;
    x.data  = ref_data[a];
    x.lost  = ref_lost[a];
    x.src   = latest[a];
    return x;
  endfunction

  // ---------------------------------------------------------------------------
  // DRAM model: writes land in command order, data arrives later
  // ---------------------------------------------------------------------------

  typedef struct {
    addr_t addr;
    data_t data;
    bit    poison;
    bit    ready;
    int    version;
  } wrec_t;

  wrec_t recs[$];
  int    rec_pend_q[$];
  int    dram_latest[addr_t];
  int    dram_version[addr_t];

  function automatic int dram_rec(addr_t a);
    return dram_latest.exists(a) ? dram_latest[a] : -1;
  endfunction

  // ---------------------------------------------------------------------------
  // DFI and ECC stand-in
  // ---------------------------------------------------------------------------

  typedef struct {
    int        due;
    rd_kind_e  kind;
    ent_idx_t  entry;
    slot_idx_t slot;
    id_t       id;
    addr_t     addr;
    int        rec;
  } flight_t;

  typedef struct {
    int due;
    int w;
  } wsched_t;

  flight_t    reads[$];
  wsched_t    wsched[$];
  int         wdata_rec_q[$];
  data_t      wdata_exp_q[$];
  bit         wdata_pois_q[$];
  dec_burst_t dec_next;
  bit         dec_next_fault;
  bit         dec_fault;
  int         dec_next_rec;
  int         dec_rec;

  // ---------------------------------------------------------------------------
  // Response unit stand-in
  // ---------------------------------------------------------------------------

  typedef enum {SlotFree, SlotReserved, SlotDone} slot_state_e;

  slot_state_e slot_state[TbSlots];
  int          held_slot = -1;
  int          offer_pick;
  int          offer_fwd;
  int          offer_count;

  // ---------------------------------------------------------------------------
  // Picker stand-in: candidates registered from the previous cycle
  // ---------------------------------------------------------------------------

  ent_vec_t cand_host, cand_fill, cand_wr;
  int       last_pick = -1;

  // ---------------------------------------------------------------------------
  // Host stand-in
  // ---------------------------------------------------------------------------

  hreq_t send_q[$];
  bit    sending = 1'b0;
  addr_t scrub_q[$];
  int    scrub_retries = 0;
  bit    scrub_taken_last = 1'b0;
  int    id_next = 0;

  function automatic id_t free_id(bit write);
    for (int k = 0; k < 256; k++) begin
      id_t id = id_t'(id_next + k);
      if (!rd_out[id] && !wr_out[id]) begin
        id_next = id + 1;
        return id;
      end
    end
    return id_t'(id_next);
  endfunction

  function automatic void queue_request(bit write, addr_t a, mask_t m, data_t d);
    hreq_t r;
    r.write = write;
    r.id    = '0;
    r.addr  = a;
    r.mask  = write ? m : '0;
    r.data  = d;
    send_q.push_back(r);
  endfunction

  // Coverage of the scenarios the unit is about
  int n_forward, n_forward_poison, n_merge, n_merge_blocked, n_fill_merge, n_poison;
  int n_retire, n_writeback, n_dep_on_picked, n_scrub, n_retry, n_rd_err, n_wr_err;
  int n_hold, n_ack_full;

  // ---------------------------------------------------------------------------
  // Drive inputs at the falling edge
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    if (rst_n) begin
      drive_host();
      drive_resp_offers();
      drive_picker();
      drive_dfi();
      ack_ready <= ($urandom_range(99) < ack_ready_percent);
      now <= stamp_t'(cycle);
    end
  end

  // A presented request stays until its handshake, which clears req_valid
  task automatic drive_host();
    if (!req_valid && send_q.size() != 0) begin
      hreq_t r = send_q[0];
      r.id = free_id(r.write);
      send_q[0].id = r.id;
      req_valid <= 1'b1;
      req.write <= r.write;
      req.id <= r.id;
      req.addr <= r.addr;
      req.data <= r.data;
      req.mask <= r.mask;
      rd_out[r.id] = !r.write;
      wr_out[r.id] = r.write;
    end
    if (!scrub_valid && scrub_q.size() != 0) begin
      scrub_valid <= 1'b1;
      scrub_addr <= scrub_q.pop_front();
    end
  endtask

  task automatic drive_resp_offers();
    int list[$];
    for (int s = 0; s < TbSlots; s++) if (slot_state[s] == SlotFree && s != held_slot) list.push_back(s);
    offer_count = list.size();
    offer_pick  = list.size() > 0 ? list[0] : 0;
    offer_fwd   = list.size() > 1 ? list[1] : 0;
    slot_avail <= SlotCntW'(offer_count);
    slot_fwd   <= slot_idx_t'(offer_fwd);
  endtask

  task automatic drive_picker();
    ent_vec_t allowed;
    int       choice[$];
    col_cmd_t c;
    c = '0;
    wr_cand <= offer_writes ? cand_wr : '0;
    allowed = '0;
    if (pick_reads && offer_count > 0) allowed |= cand_host;
    if (pick_fills) allowed |= cand_fill;
    if (pick_writes && offer_writes) allowed |= cand_wr;
    if (last_pick >= 0) allowed[last_pick] = 1'b0;
    for (int e = 0; e < NumEntries; e++) if (allowed[e]) choice.push_back(e);
    if (choice.size() != 0 && $urandom_range(99) < pick_percent) begin
      int e = choice[$urandom_range(choice.size() - 1)];
      c.valid = 1'b1;
      c.write = cand_wr[e];
      c.entry = ent_idx_t'(e);
      c.kind  = c.write ? RdHost : ent_kind[e];
      c.bank  = ent_bank[e];
      c.col   = ent_col[e];
      c.id    = ent_id[e];
      c.addr  = ent_addr[e];
      c.stamp = ent_stamp[e];
      c.slot  = slot_idx_t'(offer_pick);
    end
    col_issue <= c;
  endtask

  task automatic drive_dfi();
    // Write data requests on their fixed delay
    wdata_req <= 1'b0;
    if (wsched.size() != 0 && wsched[0].due == cycle) begin
      wdata_req   <= 1'b1;
      wdata_entry <= WrIdxW'(wsched[0].w);
      void'(wsched.pop_front());
    end
    // The burst planned last cycle goes out now; plan the next one
    dec            <= dec_next;
    dec_fault      = dec_next_fault;
    dec_rec        = dec_next_rec;
    dec_next       = '0;
    dec_next_fault = 1'b0;
    dec_next_rec   = -1;
    if (reads.size() != 0 && reads[0].due <= cycle + 1
        && !(hold_fills && reads[0].kind != RdHost)) begin
      flight_t f = reads.pop_front();
      plan_burst(f);
    end
    rsp_port_busy <= dec_next.valid && dec_next.tag.kind == RdHost;
  endtask

  task automatic plan_burst(flight_t f);
    bit    pois;
    data_t d;
    if (f.rec >= 0) begin
      if (!recs[f.rec].ready) fail("read burst due before the data of an earlier write");
      d    = recs[f.rec].data;
      pois = recs[f.rec].poison;
    end else begin
      d    = initial_data(f.addr);
      pois = 1'b0;
    end
    dec_next              = '0;
    dec_next.valid        = 1'b1;
    dec_next.tag.kind     = f.kind;
    dec_next.tag.entry    = f.entry;
    dec_next.tag.slot     = f.slot;
    dec_next.tag.id       = f.id;
    dec_next.tag.addr     = f.addr;
    dec_next.class_       = pois ? EccUncorr : EccOkay;
    dec_next.data         = d;
    dec_next_rec          = f.rec;
    if (f.kind != RdHost && force_next_fill) begin
      force_next_fill       = 1'b0;
      dec_next_fault        = forced_class == EccUncorr || forced_timeout;
      dec_next.class_       = pois ? EccUncorr : forced_class;
      dec_next.timeout      = forced_timeout;
    end else if (random_faults && $urandom_range(99) < fault_percent) begin
      case ($urandom_range(2))
        0: dec_next.class_ = pois ? EccUncorr : EccCorr;
        1: begin
          dec_next.class_ = EccUncorr;
          dec_next_fault  = 1'b1;
        end
        default: begin
          dec_next.timeout = 1'b1;
          dec_next_fault   = 1'b1;
        end
      endcase
    end
    if (dec_next.class_ == EccUncorr && !pois) dec_next.data = ~d;
    if (dec_next.timeout) begin
      dec_next.class_ = EccOkay;
      dec_next.data   = '0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Observe each cycle just before the rising edge
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      observe_forward();
      observe_host();
      observe_stage2();
      observe_fill();
      observe_picks();
      observe_host_burst();
      observe_wdata();
      observe_ack();
      observe_slots();
      update_candidates();
    end
  end

  task automatic observe_host();
    if (req_valid && req_ready) begin
      hreq_t r = send_q.pop_front();
      req_valid <= 1'b0;
      accepted.push_back(r);
      if (ev_read !== !r.write || ev_write !== r.write) fail("accept event wrong");
    end else if (ev_read || ev_write) begin
      fail("accept event without a handshake");
    end
    if (scrub_take) begin
      if (!scrub_valid) fail("scrub taken without an offer");
      scrub_valid <= 1'b0;
    end
    if (scrub_retry) begin
      scrub_retries++;
      if (!scrub_taken_last) fail("scrub retry not in the cycle after the take");
    end
    scrub_taken_last = scrub_take;
    if (scrub_valid && req_ready) fail("host ready while a scrub is offered");
    if (u_intake.hold_q.valid) n_hold++;
  endtask

  // Stage 2 outcomes, in acceptance order
  task automatic observe_stage2();
    bit host_done;
    host_done = (alloc && !wscrub) || merge || ev_forward || ev_decode_err;
    if (alloc && wscrub) begin
      int w = int'(entry) - RdEntries;
      if (entry < RdEntries) fail("scrub entry in the read queue");
      ref_init(waddr);
      wm[w] = '{valid: 1'b1, addr: waddr, hmask: '0, data: 'x, scrub: 1'b1, poison: 1'b0,
                flight: 1'b0, version: accepted_writes[waddr]};
      if (latest[waddr] >= 0 && wm[latest[waddr]].valid) fail("scrub entry beside a write entry");
      n_scrub++;
    end
    if (!host_done) return;
    if (accepted.size() == 0) begin
      fail("stage 2 outcome with no request accepted");
      return;
    end
    begin
      hreq_t r = accepted.pop_front();
      if (wid !== r.id && (alloc || merge)) fail($sformatf("stage 2 id %0h, expected %0h", wid, r.id));
      if (is_bad(r.addr)) begin
        if (!ev_decode_err) fail("decode error not flagged");
        if (r.write) begin
          ack_exp.push_back('{r.id, AckDecodeErr});
          n_wr_err++;
        end else begin
          fwd_exp_valid = 1'b1;
          fwd_exp_err   = 1'b1;
          fwd_exp.id    = r.id;
          n_rd_err++;
        end
        return;
      end
      if (ev_decode_err) fail("decode error on a good address");
      if (!r.write) begin
        if (ev_forward) begin
          fwd_exp       = expect_now(r.id, r.addr);
          fwd_exp_valid = 1'b1;
          fwd_exp_err   = 1'b0;
          n_forward++;
        end else if (alloc && entry < RdEntries) begin
          rd_exp[entry] = expect_now(r.id, r.addr);
        end else begin
          fail("read took a write outcome");
        end
      end else begin
        int w = int'(entry) - RdEntries;
        if (entry < RdEntries) fail("write outcome in the read queue");
        ref_init(r.addr);
        if (alloc) begin
          if (u_intake.young_write && !u_intake.young_picked && u_intake.young_cand) n_merge_blocked++;
          if (u_intake.young_write && u_intake.young_picked) n_dep_on_picked++;
          wm[w] = '{valid: 1'b1, addr: r.addr, hmask: r.mask, data: merge_bytes('x, r.data, r.mask),
                    scrub: 1'b0, poison: 1'b0, flight: 1'b0, version: 0};
        end else begin
          if (!wm[w].valid || wm[w].addr != r.addr) fail("merge into an entry of another address");
          wm[w].hmask |= r.mask;
          wm[w].data = merge_bytes(wm[w].data, r.data, r.mask);
          if (&wm[w].hmask) wm[w].poison = 1'b0;
          n_merge++;
        end
        accepted_writes[r.addr]++;
        wm[w].version = accepted_writes[r.addr];
        ref_data[r.addr] = merge_bytes(ref_data[r.addr], r.data, r.mask);
        if (&wm[w].hmask) ref_lost[r.addr] = 1'b0;
        latest[r.addr] = w;
        ack_exp.push_back('{r.id, AckOkay});
      end
    end
  endtask

  // Fill bursts: same-cycle merges are already in the mirror
  task automatic observe_fill();
    int w;
    bit bad;
    if (!(dec.valid && dec.tag.kind != RdHost)) return;
    w = int'(dec.tag.entry) - RdEntries;
    if (!wm[w].valid || !wm[w].flight) fail("fill burst for an entry not waiting for one");
    wm[w].flight = 1'b0;
    bad = dec.timeout || dec.class_ == EccUncorr;
    if (wm[w].scrub && wm[w].hmask == '0) begin
      if (!bad && dec.class_ == EccCorr) begin
        wm[w].data = dec.data;
        n_writeback++;
      end else begin
        free_write(w);
        n_retire++;
      end
      return;
    end
    wm[w].data = merge_bytes(dec.data, wm[w].data, wm[w].hmask);
    if (&wm[w].hmask && bad) n_fill_merge++;
    if (bad && !(&wm[w].hmask)) begin
      wm[w].poison = 1'b1;
      n_poison++;
      if (!ev_poison) fail("poison event missing");
      for (int r = 0; r < RdEntries; r++) if (rd_exp[r].valid && rd_exp[r].src == w) rd_exp[r].lost = 1'b1;
      if (latest[wm[w].addr] == w) ref_lost[wm[w].addr] = 1'b1;
    end else if (ev_poison) begin
      fail("poison event on a fill that lost no byte");
    end
  endtask

  function automatic void free_write(int w);
    if (latest.exists(wm[w].addr) && latest[wm[w].addr] == w) latest[wm[w].addr] = -1;
    for (int r = 0; r < RdEntries; r++) if (rd_exp[r].src == w) rd_exp[r].src = -1;
    wm[w].valid = 1'b0;
  endfunction

  task automatic observe_picks();
    int e;
    if (!col_issue.valid) begin
      last_pick = -1;
      return;
    end
    e = int'(col_issue.entry);
    last_pick = e;
    if (col_issue.write) begin
      int w = e - RdEntries;
      addr_t a = wm[w].addr;
      int ver = dram_version.exists(a) ? dram_version[a] : 0;
      if (!wm[w].valid || wm[w].flight) fail("write pick of an entry that cannot write");
      if (wm[w].version < ver || (wm[w].version == ver && wm[w].hmask != '0))
        fail($sformatf("write of version %0d after version %0d of its address", wm[w].version, ver));
      recs.push_back('{addr: a, data: 'x, poison: 1'b0, ready: 1'b0, version: wm[w].version});
      dram_latest[a]  = recs.size() - 1;
      rec_pend_q.push_back(recs.size() - 1);
      dram_version[a] = wm[w].version;
      wsched.push_back('{due: cycle + wr_delay - 2, w: w});
    end else begin
      flight_t f;
      f.due   = cycle + RdLatency;
      f.kind  = col_issue.kind;
      f.entry = col_issue.entry;
      f.slot  = col_issue.slot;
      f.id    = col_issue.id;
      f.addr  = col_issue.addr;
      f.rec   = dram_rec(col_issue.addr);
      reads.push_back(f);
      if (col_issue.kind == RdHost) begin
        if (slot_state[col_issue.slot] != SlotFree) fail("host read given a busy slot");
        slot_state[col_issue.slot] = SlotReserved;
        slot_exp[col_issue.slot] = rd_exp[e];
        rd_exp[e].valid = 1'b0;
      end else begin
        wm[e-RdEntries].flight = 1'b1;
      end
    end
  endtask

  task automatic observe_host_burst();
    expect_t x;
    data_t   d;
    bit      pois;
    if (!(dec.valid && dec.tag.kind == RdHost)) return;
    x = slot_exp[dec.tag.slot];
    if (!x.valid || slot_state[dec.tag.slot] != SlotReserved) fail("host burst for a slot not reserved");
    if (dec_rec >= 0) begin
      d    = recs[dec_rec].data;
      pois = recs[dec_rec].poison;
    end else begin
      d    = initial_data(x.addr);
      pois = 1'b0;
    end
    if (pois && !x.lost) fail($sformatf("read id %0h got a poisoned burst, data not lost", x.id));
    if (!pois && x.lost) fail($sformatf("read id %0h got a clean burst, data lost", x.id));
    if (!pois && d !== x.data) fail($sformatf("read id %0h returned other data than the last write", x.id));
    complete_read(x.id, dec.tag.slot);
  endtask

  task automatic complete_read(id_t id, slot_idx_t s);
    if (!rd_out[id]) fail($sformatf("second response for read id %0h", id));
    rd_out[id] = 1'b0;
    slot_state[s] = SlotDone;
    slot_exp[s].valid = 1'b0;
  endtask

  task automatic observe_wdata();
    if (wdata_valid) begin
      int r = wdata_rec_q.pop_front();
      data_t x = wdata_exp_q.pop_front();
      bit p = wdata_pois_q.pop_front();
      if (wdata_poison !== p) fail("write data poison mark wrong");
      if (wdata !== x) fail("write data differs from the entry's bytes");
      recs[r].data   = wdata;
      recs[r].poison = wdata_poison;
      recs[r].ready  = 1'b1;
    end
    if (wdata_req) begin
      int w = int'(wdata_entry);
      int r = rec_pend_q.pop_front();
      if (recs[r].addr != wm[w].addr) fail("write data asked for out of issue order");
      wdata_rec_q.push_back(r);
      wdata_exp_q.push_back(wm[w].data);
      wdata_pois_q.push_back(wm[w].poison);
      free_write(w);
    end
  endtask

  task automatic observe_forward();
    if (!fwd_valid) begin
      if (fwd_exp_valid) fail("forward decided but not written");
      fwd_exp_valid = 1'b0;
      return;
    end
    if (!fwd_exp_valid) begin
      fail("forward nobody decided");
      return;
    end
    fwd_exp_valid = 1'b0;
    if (fwd_id !== fwd_exp.id) fail("forward id wrong");
    if (slot_state[fwd_slot] != SlotFree) fail("forward into a busy slot");
    if (dec.valid && dec.tag.kind == RdHost) fail("forward and host burst write the response array together");
    if (col_issue.valid && !col_issue.write && col_issue.kind == RdHost && col_issue.slot == fwd_slot)
      fail("forward and pick share a slot");
    if (fwd_exp_err) begin
      if (fwd_status !== RspDecodeErr || fwd_data !== '0) fail("read decode error answered wrong");
    end else if (fwd_exp.lost) begin
      if (fwd_status !== RspUncorr) fail("forward of lost data not uncorrectable");
      n_forward_poison++;
    end else if (fwd_status !== RspOkay || fwd_data !== fwd_exp.data) begin
      fail($sformatf("forward id %0h status %0d: data other than the last write", fwd_id, fwd_status));
    end
    if (!rd_out[fwd_id]) fail("second response for a forwarded read");
    rd_out[fwd_id] = 1'b0;
    slot_state[fwd_slot] = SlotDone;
  endtask

  task automatic observe_ack();
    if (u_intake.ack_count_q == 3'd4) n_ack_full++;
    if (!(ack_valid && ack_ready)) return;
    if (ack_exp.size() == 0) begin
      fail("acknowledge with no write through stage 2");
      return;
    end
    begin
      ack_exp_t x = ack_exp.pop_front();
      if (ack.id !== x.id || ack.status !== x.status) fail("acknowledge differs from the write");
      if (!wr_out[ack.id]) fail("second acknowledge for a write");
      wr_out[ack.id] = 1'b0;
    end
  endtask

  task automatic observe_slots();
    held_slot = offer_fwd;
    if (offer_count < 2) held_slot = -1;
    for (int s = 0; s < TbSlots; s++) begin
      if (slot_state[s] == SlotDone && $urandom_range(99) < rsp_take_percent) slot_state[s] = SlotFree;
    end
  endtask

  task automatic update_candidates();
    for (int e = 0; e < NumEntries; e++) begin
      cand_host[e] = ent_valid[e] && ent_rd[e] && ent_elig[e] && ent_kind[e] == RdHost;
      cand_fill[e] = ent_valid[e] && ent_rd[e] && ent_elig[e] && ent_kind[e] != RdHost;
      cand_wr[e]   = ent_valid[e] && ent_wr[e] && ent_elig[e];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks on the registered outputs
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < WrEntries; w++) begin
        if (ent_valid[RdEntries+w] && wm[w].flight && ent_wr[RdEntries+w])
          fail($sformatf("write entry %0d offered for writing with its fill in flight", w));
      end
      if (ent_valid == '0 && !intake_busy && !empty) fail("empty flag low on an idle block");
    end
  end

  // ---------------------------------------------------------------------------
  // Scenario helpers
  // ---------------------------------------------------------------------------

  function automatic data_t pattern(int n);
    data_t d;
    for (int i = 0; i < 8; i++) d[i*32+:32] = 32'(n) * 32'h01000193 + 32'(i * 7 + 1);
    return d;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_sent();
    while (send_q.size() != 0) @(negedge clk);
  endtask

  task automatic wait_write_pick(addr_t a);
    do @(posedge clk); while (!(col_issue.valid && col_issue.write && col_issue.addr == a));
    @(negedge clk);
  endtask

  task automatic wait_fill_pick(addr_t a);
    do @(posedge clk); while (!(col_issue.valid && !col_issue.write && col_issue.kind != RdHost
                                && col_issue.addr == a));
    @(negedge clk);
  endtask

  task automatic wait_candidate(addr_t a);
    bit found;
    do begin
      @(negedge clk);
      found = 1'b0;
      for (int e = RdEntries; e < NumEntries; e++) found |= cand_wr[e] && ent_addr[e] == a;
    end while (!found);
  endtask

  task automatic drain();
    int n = 0;
    pick_reads = 1'b1;
    pick_fills = 1'b1;
    pick_writes = 1'b1;
    offer_writes = 1'b1;
    hold_fills = 1'b0;
    while (n < DrainCycles && (send_q.size() != 0 || scrub_q.size() != 0 || scrub_valid
                               || !empty || reads.size() != 0 || wsched.size() != 0
                               || ack_exp.size() != 0 || outstanding() != 0)) begin
      @(negedge clk);
      n++;
    end
    if (n == DrainCycles) fail("block did not drain: a request was left unanswered");
    wait_cycles(RdLatency + 4);
  endtask

  function automatic int outstanding();
    int n = 0;
    for (int i = 0; i < 256; i++) n += rd_out[i] + wr_out[i];
    return n;
  endfunction

  task automatic check_memory();
    foreach (ref_data[a]) begin
      int r = dram_rec(a);
      data_t d = r >= 0 ? recs[r].data : initial_data(a);
      bit p = r >= 0 ? recs[r].poison : 1'b0;
      if (p !== ref_lost[a]) fail($sformatf("address %07h: poison %0d, reference lost %0d", a, p, ref_lost[a]));
      if (!ref_lost[a] && d !== ref_data[a]) fail($sformatf("address %07h does not hold its last write", a));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // Random traffic on few addresses with backpressure. A few requests go to
  // a wider set of addresses so the queues fill up, and slow phases of the
  // picker fill them further.
  function automatic addr_t random_addr();
    int pick = $urandom_range(99);
    if (pick < 5) return bad_addr;
    if (pick < 20) return addrs[0] + addr_t'(28'h0100000 * (1 + $urandom_range(23)));
    return addrs[$urandom_range(NumAddr - 1)];
  endfunction

  task automatic run_random(int requests);
    for (int i = 0; i < requests; i++) begin
      mask_t m;
      case ($urandom_range(3))
        0: m = '1;
        1: m = mask_t'(32'h0000FFFF);
        2: m = mask_t'($urandom());
        default: m = '1;
      endcase
      if ($urandom_range(99) < 45) queue_request(1'b0, random_addr(), '0, '0);
      else queue_request(1'b1, random_addr(), m, pattern(i));
      if ($urandom_range(11) == 0) scrub_q.push_back(random_addr());
      if (i % 400 == 0) begin
        pick_percent = $urandom_range(3) == 0 ? 5 : 20 + $urandom_range(70);
        ack_ready_percent = 20 + $urandom_range(80);
        rsp_take_percent = 10 + $urandom_range(80);
      end
      while (send_q.size() > 2) @(negedge clk);
    end
  endtask

  // Model case: a write behind an entry whose write command issued in an
  // earlier cycle takes no dependency, and so does not wait for a release
  // that has already happened
  task automatic run_dep_on_issued();
    addr_t a = addrs[0];
    wr_delay = 10;
    random_faults = 1'b0;
    pick_reads = 1'b0;
    pick_fills = 1'b0;
    queue_request(1'b1, a, '1, pattern(1));
    wait_write_pick(a);
    wait_cycles(2);
    pick_writes = 1'b0;
    queue_request(1'b1, a, mask_t'(32'h000000FF), pattern(2));
    do @(posedge clk); while (!(alloc && !wscrub && waddr == a));
    if (dep_valid) fail("write behind an issued write took a dependency");
    if (!u_intake.young_picked) fail("the youngest entry was not the issued write");
    @(negedge clk);
    pick_fills = 1'b1;
    pick_writes = 1'b1;
    queue_request(1'b0, a, '0, '0);
    drain();
  endtask

  // Model case: a merge fills the host mask while the fill is in flight. The
  // write waits for the fill, whose failure then loses no byte.
  task automatic run_write_during_fill(bit timeout);
    addr_t a = addrs[1];
    random_faults = 1'b0;
    pick_reads = 1'b0;
    pick_writes = 1'b0;
    hold_fills = 1'b1;
    queue_request(1'b1, a, mask_t'(32'h0000FFFF), pattern(3));
    wait_fill_pick(a);
    pick_writes = 1'b1;
    queue_request(1'b1, a, '1, pattern(4));
    do @(posedge clk); while (!(merge && waddr == a));
    wait_cycles(30);
    force_next_fill = 1'b1;
    forced_class = timeout ? EccOkay : EccUncorr;
    forced_timeout = timeout;
    hold_fills = 1'b0;
    wait_cycles(RdLatency + 4);
    pick_writes = 1'b0;
    queue_request(1'b0, a, '0, '0);
    wait_sent();
    wait_cycles(6);
    if (wr_poison != '0) fail("an entry with a full host mask was poisoned");
    drain();
  endtask

  // Model case: two writes of one address issue back to back; a read after
  // both is forwarded from the younger while both are valid, and after the
  // older is freed
  task automatic run_free_order();
    addr_t a = addrs[2];
    wr_delay = 6;
    random_faults = 1'b0;
    pick_writes = 1'b0;
    pick_reads = 1'b0;
    queue_request(1'b1, a, '1, pattern(5));
    wait_candidate(a);
    queue_request(1'b1, a, '1, pattern(6));
    do @(posedge clk); while (!((alloc || merge) && waddr == a && wdata_in == pattern(6)));
    if (merge) fail("write merged into a write candidate");
    if (!dep_valid) fail("write behind a candidate took no dependency");
    @(negedge clk);
    pick_writes = 1'b1;
    wait_write_pick(a);
    wait_write_pick(a);
    queue_request(1'b0, a, '0, '0);
    wait_cycles(3);
    queue_request(1'b0, a, '0, '0);
    pick_reads = 1'b1;
    drain();
  endtask

  // Review case A: a full write behind a read behind a partial write
  task automatic run_case_a();
    addr_t a = addrs[0];
    random_faults = 1'b0;
    pick_percent = 30;
    queue_request(1'b1, a, mask_t'(32'hFF00FF00), pattern(7));
    queue_request(1'b0, a, '0, '0);
    queue_request(1'b1, a, '1, pattern(8));
    queue_request(1'b0, a, '0, '0);
    drain();
  endtask

  // Review case B: a read behind a scrub entry, then a partial write
  task automatic run_case_b();
    addr_t a = addrs[3];
    random_faults = 1'b0;
    pick_fills = 1'b0;
    scrub_q.push_back(a);
    do @(posedge clk); while (!(alloc && wscrub));
    queue_request(1'b0, a, '0, '0);
    queue_request(1'b1, a, mask_t'(32'h0F0F0F0F), pattern(9));
    wait_sent();
    wait_cycles(4);
    drain();
  endtask

  // Review case S4: a poisoned entry forwards uncorrectable, and a merge that
  // fills its mask clears the poison
  task automatic run_poison();
    addr_t a = addrs[1];
    random_faults = 1'b0;
    pick_writes = 1'b0;
    offer_writes = 1'b0;
    pick_reads = 1'b0;
    force_next_fill = 1'b1;
    forced_class = EccUncorr;
    forced_timeout = 1'b0;
    queue_request(1'b1, a, mask_t'(32'h000000F0), pattern(10));
    do @(posedge clk); while (!ev_poison);
    @(negedge clk);
    queue_request(1'b0, a, '0, '0);
    queue_request(1'b1, a, mask_t'(32'hFFFFFF0F), pattern(11));
    queue_request(1'b0, a, '0, '0);
    wait_sent();
    wait_cycles(6);
    if (n_forward_poison == 0) fail("no uncorrectable forward from the poisoned entry");
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    automatic int requests = 6000;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("REQUESTS=%d", requests));
    if (!$value$plusargs("WR_DELAY=%d", wr_delay)) wr_delay = 3 + $urandom_range(3);
    req_valid     = 1'b0;
    req           = '0;
    ack_ready     = 1'b0;
    scrub_valid   = 1'b0;
    scrub_addr    = '0;
    slot_avail    = '0;
    slot_fwd      = '0;
    rsp_port_busy = 1'b0;
    wr_cand       = '0;
    col_issue     = '0;
    wdata_req     = 1'b0;
    wdata_entry   = '0;
    dec           = '0;
    dec_next      = '0;
    dec_next_rec  = -1;
    now           = '0;
    cand_host     = '0;
    cand_fill     = '0;
    cand_wr       = '0;
    for (int b = 0; b < NumBanks; b++) begin
      bank_open[b] = b % 3 != 0;
      bank_row[b]  = row_t'(b * 5);
    end
    for (int s = 0; s < TbSlots; s++) slot_state[s] = SlotFree;
    for (int w = 0; w < WrEntries; w++) wm[w].valid = 1'b0;
    for (int r = 0; r < RdEntries; r++) rd_exp[r].valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "random": begin
        run_random(requests);
        drain();
      end
      "dep_on_issued":        run_dep_on_issued();
      "write_during_fill":    run_write_during_fill(1'b0);
      "write_during_fill_to": run_write_during_fill(1'b1);
      "free_order":           run_free_order();
      "case_a":               run_case_a();
      "case_b":               run_case_b();
      "poison":               run_poison();
      default:                fail($sformatf("unknown test %s", test_name));
    endcase

    check_memory();
    if (outstanding() != 0) fail($sformatf("%0d requests never answered", outstanding()));
    $display("tb_cpt_mcs_queue %s: forwards %0d (poisoned %0d), merges %0d (blocked %0d), poison %0d,",
             test_name, n_forward, n_forward_poison, n_merge, n_merge_blocked, n_poison);
    $display("  fill after full merge %0d, scrub entries %0d, retired %0d, written back %0d, retries %0d,",
             n_fill_merge, n_scrub, n_retire, n_writeback, scrub_retries);
    $display("  writes behind an issued write %0d, decode errors %0d/%0d, hold cycles %0d, ack full %0d",
             n_dep_on_picked, n_rd_err, n_wr_err, n_hold, n_ack_full);
    if (errors == 0) $display("TEST tb_cpt_mcs_queue %s PASSED", test_name);
    else $error("tb_cpt_mcs_queue %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    wait (cycle == WatchdogCycles);
    $error("watchdog: %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
