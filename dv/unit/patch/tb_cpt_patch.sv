// Unit testbench of the patch manager

module tb_cpt_patch;

  import cpt_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned VerdictCycles = 2000;
  localparam int unsigned RandomPatches = 24;

  // Register window, from the register table
  localparam logic [11:0] Ctrl = 12'h000;
  localparam logic [11:0] Status = 12'h004;
  localparam logic [11:0] Version = 12'h008;
  localparam logic [11:0] RomIdReg = 12'h00C;
  localparam logic [11:0] Words = 12'h010;
  localparam logic [11:0] Crc = 12'h014;
  localparam logic [11:0] ActiveVersion = 12'h018;
  localparam logic [11:0] CrcSeen = 12'h01C;
  localparam logic [11:0] CamBase = 12'h100;
  localparam logic [11:0] ImageBase = 12'h800;

  localparam logic [31:0] CtrlActivate = 32'h1;
  localparam logic [31:0] CtrlCancel = 32'h2;
  localparam logic [31:0] CtrlKeep = 32'h0;
  localparam logic [31:0] CtrlDisable = 32'h4;

  logic clk;
  logic rst_n = 1'b1;

  sub_req_t req;
  sub_rsp_t rsp;

  logic [1:0]            bank_en;
  logic [1:0]            bank_we;
  logic [1:0][OvlAw-1:0] bank_addr;
  logic [1:0][31:0]      bank_wdata;
  logic [1:0][31:0]      bank_rdata;

  logic             fetch_en;
  logic [OvlAw-1:0] fetch_addr;
  logic [WordW-1:0] fetch_data;

  logic [NumCand-1:0][RomAw-1:0] cam_key;
  cam_result_t [NumCand-1:0]     cam_result;

  logic seq_safe;
  logic win_idle;
  logic wb_empty;
  logic swap;
  err_t err;
  logic in_patched;
  logic [3:0] evt;

  cpt_patch u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .sub_req_i    (req),
    .sub_rsp_o    (rsp),
    .bank_en_o    (bank_en),
    .bank_we_o    (bank_we),
    .bank_addr_o  (bank_addr),
    .bank_wdata_o (bank_wdata),
    .bank_rdata_i (bank_rdata),
    .fetch_en_i   (fetch_en),
    .fetch_addr_i (fetch_addr),
    .fetch_data_o (fetch_data),
    .cam_key_i    (cam_key),
    .cam_result_o (cam_result),
    .seq_safe_i   (seq_safe),
    .win_idle_i   (win_idle),
    .wb_empty_i   (wb_empty),
    .swap_o       (swap),
    .err_i        (err),
    .in_patched_i (in_patched),
    .evt_o        (evt)
  );

  for (genvar k = 0; k < 2; k++) begin : g_bank
    cpt_ram_1p #(
      .Depth (OvlWords),
      .Width (32)
    ) u_ram (
      .clk_i   (clk),
      .en_i    (bank_en[k]),
      .we_i    (bank_we[k]),
      .addr_i  (bank_addr[k]),
      .wdata_i (bank_wdata[k]),
      .rdata_o (bank_rdata[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Clock, watchdog and monitors
  // ---------------------------------------------------------------------------

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: no end after %0d cycles", WatchdogCycles);
      $finish;
    end
  end

  // Our own view of the active bank: it flips at every swap
  logic tb_active;
  int unsigned evt_count[4];
  int unsigned swap_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_active <= 1'b0;
    end else if (swap) begin
      tb_active <= !tb_active;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 4; b++) begin
        if (evt[b]) evt_count[b]++;
      end
      if (swap) swap_count++;
    end
  end

  ActiveBankNeverWritten :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_en[tb_active] && bank_we[tb_active]))
  else $error("active bank %0d written", tb_active);

  SwapOnlyWhenSafe :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> seq_safe && win_idle && wb_empty)
  else $error("swap without a safe point");

  SwapEventFollows :
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> evt[PatchEvSwapped])
  else $error("swap without its event");

  NoResponseInReset :
  assert property (@(posedge clk) !rst_n |-> !rsp.ready)
  else $error("response while in reset");

  // ---------------------------------------------------------------------------
  // Reference CRC-32, bit by bit over bytes
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] crc_bytes(logic [31:0] crc, logic [7:0] data);
    crc = crc ^ {24'h0, data};
    for (int k = 0; k < 8; k++) begin
      if (crc[0]) crc = (crc >> 1) ^ 32'hEDB88320;
      else crc = crc >> 1;
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc_word(logic [31:0] crc, logic [31:0] word);
    for (int b = 0; b < 4; b++) crc = crc_bytes(crc, word[8*b+:8]);
    return crc;
  endfunction

  // ---------------------------------------------------------------------------
  // Patch under construction
  // ---------------------------------------------------------------------------

  logic [31:0] p_image[OvlWords];
  logic [31:0] p_lo[CamEntries];
  logic [31:0] p_hi[CamEntries];
  logic [31:0] p_words;
  logic [31:0] p_version;
  logic [31:0] p_rom_id;
  logic [31:0] p_crc;
  logic [31:0] model_active_version;

  // What the active bank and CAM should hold
  logic [31:0] act_image[OvlWords];
  logic [31:0] act_lo[CamEntries];
  logic [31:0] act_hi[CamEntries];
  logic        model_redirect;
  logic        act_known;
  int unsigned act_words = 1;

  function automatic logic [31:0] lo_word(logic valid, logic [10:0] rom, logic [8:0] ovl);
    return {11'h0, ovl, rom, valid};
  endfunction

  function automatic logic [31:0] hi_word(logic [7:0] blk, logic [15:0] sig);
    return {8'h0, sig, blk};
  endfunction

  function automatic logic [31:0] patch_crc();
    logic [31:0] crc;
    int n;
    crc = 32'hFFFFFFFF;
    n = (p_words >= 1 && p_words <= OvlWords) ? int'(p_words) : 0;
    for (int k = 0; k < n; k++) crc = crc_word(crc, p_image[k]);
    for (int e = 0; e < CamEntries; e++) begin
      crc = crc_word(crc, p_lo[e]);
      crc = crc_word(crc, p_hi[e]);
    end
    return ~crc;
  endfunction

  function automatic logic in_protected(logic [10:0] rom);
    return rom >= cpt_ucode_pkg::ProtLo && rom <= cpt_ucode_pkg::ProtHi;
  endfunction

  // A ROM address outside the protected range, counted down from the top
  function automatic logic [10:0] free_addr(int unsigned n);
    logic [10:0] a;
    a = 11'h7FF;
    for (int unsigned k = 0; k <= n; k++) begin
      if (k != 0) a = a - 1;
      while (in_protected(a)) a = a - 1;
    end
    return a;
  endfunction

  // The rules, in their order of priority
  function automatic patch_reject_e expected_cause();
    logic offset_bad;
    logic dup;
    logic prot;
    offset_bad = 1'b0;
    dup = 1'b0;
    prot = 1'b0;
    for (int e = 0; e < CamEntries; e++) begin
      if (p_lo[e][0]) begin
        if (p_lo[e][20:12] >= p_words) offset_bad = 1'b1;
        if (in_protected(p_lo[e][11:1])) prot = 1'b1;
        for (int f = 0; f < CamEntries; f++) begin
          if (f != e && p_lo[f][0] && p_lo[f][11:1] == p_lo[e][11:1]) dup = 1'b1;
        end
      end
    end
    if (p_words < 1 || p_words > OvlWords) return RejSize;
    if (p_rom_id != cpt_ucode_pkg::RomId) return RejRomId;
    if (p_version <= model_active_version) return RejVersion;
    if (offset_bad) return RejOffset;
    if (dup) return RejDupAddr;
    if (prot) return RejProtected;
    if (p_crc != patch_crc()) return RejCrc;
    return RejNone;
  endfunction

  // A good patch with a given number of words and entries
  task automatic make_patch(int unsigned words, int unsigned entries, logic [31:0] version);
    p_words = words;
    p_version = version;
    p_rom_id = cpt_ucode_pkg::RomId;
    for (int k = 0; k < OvlWords; k++) p_image[k] = $urandom();
    for (int e = 0; e < CamEntries; e++) begin
      if (e < entries) begin
        p_lo[e] = lo_word(1'b1, free_addr(3 * e + ($urandom() % 3)), 9'($urandom() % words));
      end else begin
        // Invalid entries may hold anything; they count only in the CRC
        p_lo[e] = lo_word(1'b0, 11'($urandom()), 9'($urandom()));
      end
      p_hi[e] = hi_word(8'($urandom()), 16'($urandom()));
    end
    p_crc = patch_crc();
  endtask

  // ---------------------------------------------------------------------------
  // Bus tasks
  // ---------------------------------------------------------------------------

  task automatic bus(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic error);
    int unsigned wait_cycles;
    @(negedge clk);
    req.valid = 1'b1;
    req.write = write;
    req.addr = addr;
    req.wdata = wdata;
    wait_cycles = 0;
    do begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 64) begin
        $error("no response at 0x%03h", addr);
        break;
      end
    end while (!rsp.ready);
    rdata = rsp.rdata;
    error = rsp.err;
    @(posedge clk);
    #1;
    req = '0;
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic error;
    bus(1'b1, addr, data, rdata, error);
    if (error !== expect_err) begin
      $error("write 0x%03h: err %b, expected %b", addr, error, expect_err);
      errors++;
    end
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] data);
    logic error;
    bus(1'b0, addr, '0, data, error);
    if (error !== 1'b0) begin
      $error("read 0x%03h refused", addr);
      errors++;
    end
  endtask

  task automatic rd_check(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    rd(addr, data);
    if (data !== expected) begin
      $error("%s: read 0x%08h, expected 0x%08h", what, data, expected);
      errors++;
    end
  endtask

  task automatic check_status(patch_state_e state, logic locked, logic redirect, logic fallback,
                              string what);
    logic [31:0] data;
    rd(Status, data);
    if (data[3:0] !== state || data[11] !== locked || data[9] !== redirect ||
        data[10] !== fallback || data[8] !== tb_active || data[31:12] !== '0) begin
      $error("%s: status 0x%03h, expected state %0d locked %b redirect %b fallback %b bank %b",
             what, data, state, locked, redirect, fallback, tb_active);
      errors++;
    end
  endtask

  task automatic load_patch(int unsigned image_words);
    wr(Version, p_version);
    wr(RomIdReg, p_rom_id);
    wr(Words, p_words);
    wr(Crc, p_crc);
    for (int e = 0; e < CamEntries; e++) wr_entry(e);
    for (int k = 0; k < int'(image_words); k++) begin
      wr(ImageBase + 12'(4 * k), p_image[k]);
    end
  endtask

  task automatic wr_entry(int e);
    wr(CamBase + 12'(8 * e), p_lo[e]);
    wr(CamBase + 12'(8 * e + 4), p_hi[e]);
  endtask

  task automatic wr_bad_crc();
    p_crc = patch_crc() ^ 32'h8000_0000;
    wr(Crc, p_crc);
  endtask

  // ACTIVATE and wait for the verdict; returns the cause (RejNone on a pass)
  task automatic activate_and_wait(output patch_reject_e cause);
    int unsigned verified;
    int unsigned rejected;
    logic [31:0] data;
    verified = evt_count[PatchEvVerified];
    rejected = evt_count[PatchEvRejected];
    wr(Ctrl, CtrlActivate);
    for (int c = 0; c < VerdictCycles; c++) begin
      @(negedge clk);
      if (evt_count[PatchEvVerified] != verified || evt_count[PatchEvRejected] != rejected) break;
    end
    repeat (2) @(negedge clk);
    if (evt_count[PatchEvVerified] + evt_count[PatchEvRejected] != verified + rejected + 1) begin
      $error("verdict: %0d verified and %0d rejected events, expected one",
             evt_count[PatchEvVerified] - verified, evt_count[PatchEvRejected] - rejected);
      errors++;
    end
    rd(Status, data);
    cause = (evt_count[PatchEvVerified] != verified) ? RejNone : patch_reject_e'(data[7:4]);
    rd_check(CrcSeen, patch_crc(), "CRC seen");
  endtask

  task automatic expect_verdict(patch_reject_e expected, string what);
    patch_reject_e cause;
    activate_and_wait(cause);
    if (cause !== expected) begin
      $error("%s: cause %s, expected %s", what, cause.name(), expected.name());
      errors++;
    end
  endtask

  task automatic set_safe(logic safe, logic idle, logic empty);
    @(negedge clk);
    seq_safe = safe;
    win_idle = idle;
    wb_empty = empty;
  endtask

  // Swap with the three inputs raised one by one, in random order
  task automatic do_swap();
    int unsigned swaps;
    int unsigned order;
    logic [OvlAw-1:0] fetch_word;
    logic [31:0] old_word;
    swaps = swap_count;
    order = $urandom() % 3;
    set_safe(order == 0, order == 1, order == 2);
    repeat (3) @(negedge clk);
    set_safe(order != 1, order != 2, order != 0);
    repeat (3) @(negedge clk);
    if (swap_count != swaps) begin
      $error("swap with a safe input low");
      errors++;
    end

    // A fetch in the swap cycle still reads the old bank
    fetch_word = 9'($urandom() % act_words);
    old_word = act_image[fetch_word];
    @(negedge clk);
    seq_safe = 1'b1;
    win_idle = 1'b1;
    wb_empty = 1'b1;
    fetch_en = 1'b1;
    fetch_addr = fetch_word;
    @(negedge clk);
    fetch_en = 1'b0;
    if (act_known && fetch_data !== old_word) begin
      $error("fetch in the swap cycle read 0x%08h, expected 0x%08h", fetch_data, old_word);
      errors++;
    end
    set_safe(1'b0, 1'b0, 1'b0);
    if (swap_count != swaps + 1) begin
      $error("%0d swaps, expected one", swap_count - swaps);
      errors++;
    end
    commit_model();
  endtask

  task automatic commit_model();
    act_image = p_image;
    act_lo = p_lo;
    act_hi = p_hi;
    model_active_version = p_version;
    model_redirect = 1'b1;
    act_known = 1'b1;
    act_words = p_words;
  endtask

  // Lookups of every active entry and of a few misses
  task automatic check_cam(string what);
    for (int e = 0; e < CamEntries + 8; e += NumCand) begin
      @(negedge clk);
      for (int c = 0; c < NumCand; c++) begin
        cam_key[c] = (e + c < CamEntries) ? act_lo[e+c][11:1] : 11'($urandom());
      end
      #1;
      for (int c = 0; c < NumCand; c++) begin
        logic hit;
        logic [31:0] lo;
        logic [31:0] hi;
        hit = 1'b0;
        lo = '0;
        hi = '0;
        for (int f = 0; f < CamEntries; f++) begin
          if (act_lo[f][0] && act_lo[f][11:1] == cam_key[c]) begin
            hit = model_redirect;
            lo = act_lo[f];
            hi = act_hi[f];
          end
        end
        if (cam_result[c].hit !== hit ||
            (hit && (cam_result[c].ovl_offset !== lo[20:12] ||
                     cam_result[c].blk_offset !== hi[7:0] ||
                     cam_result[c].src_sig !== hi[23:8]))) begin
          $error("%s: key 0x%03h hit %b offset 0x%03h, expected hit %b offset 0x%03h", what,
                 cam_key[c], cam_result[c].hit, cam_result[c].ovl_offset, hit, lo[20:12]);
          errors++;
        end
      end
    end
  endtask

  // Fetch words from the active bank
  task automatic check_fetch(int unsigned words, string what);
    for (int k = 0; k < int'(words); k++) begin
      @(negedge clk);
      fetch_en = 1'b1;
      fetch_addr = 9'(k);
      @(negedge clk);
      fetch_en = 1'b0;
      if (fetch_data !== act_image[k]) begin
        $error("%s: fetch %0d read 0x%08h, expected 0x%08h", what, k, fetch_data, act_image[k]);
        errors++;
      end
    end
  endtask

  task automatic pulse_err(err_class_e cls, logic patched);
    @(negedge clk);
    err.valid = 1'b1;
    err.cls = cls;
    in_patched = patched;
    @(negedge clk);
    err = '0;
    in_patched = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    req = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_active_version = '0;
    model_redirect = 1'b0;
    act_known = 1'b0;
    for (int e = 0; e < CamEntries; e++) begin
      act_lo[e] = '0;
      act_hi[e] = '0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_registers();
    logic [31:0] data;
    logic error;
    check_status(PatchIdle, 1'b0, 1'b0, 1'b0, "after reset");
    rd_check(Ctrl, CtrlDisable, "CTRL after reset");
    rd_check(ActiveVersion, '0, "active version after reset");
    bus(1'b0, 12'h020, '0, data, error);
    if (error !== 1'b1) begin
      $error("read of unused offset 0x020 not refused");
      errors++;
    end
    bus(1'b0, 12'h400, '0, data, error);
    if (error !== 1'b1) begin
      $error("read of unused offset 0x400 not refused");
      errors++;
    end
    wr(Status, '1, 1'b1);
    wr(ActiveVersion, '1, 1'b1);
    wr(CrcSeen, '1, 1'b1);
    wr(12'h020, '1, 1'b1);
    wr(12'h180, '1, 1'b1);
    wr(Version, 32'h1234_5678);
    rd_check(Version, 32'h1234_5678, "version");
    wr(CamBase + 12'h18, '1);
    rd_check(CamBase + 12'h18, 32'h001F_FFFF, "CAM_LO field mask");
    wr(CamBase + 12'h1C, '1);
    rd_check(CamBase + 12'h1C, 32'h00FF_FFFF, "CAM_HI field mask");
    wr(CamBase + 12'h18, '0);
    wr(CamBase + 12'h1C, '0);
    wr(ImageBase + 12'h7FC, 32'hCAFE_F00D);
    rd_check(ImageBase + 12'h7FC, 32'hCAFE_F00D, "image word 511");
    bus(1'b0, Version + 12'h2, '0, data, error);
    if (!error) begin
      $error("unaligned read not refused");
      errors++;
    end
  endtask

  // A good patch, refused writes in every locked phase and in the swap cycle
  task automatic test_good_patch();
    logic [31:0] image5;
    int unsigned verified;

    make_patch(40, 4, 32'd1);
    load_patch(40);

    // Writes right after ACTIVATE fall into the verification
    verified = evt_count[PatchEvVerified];
    wr(Ctrl, CtrlActivate);
    check_status(PatchVerify, 1'b1, 1'b0, 1'b0, "verifying");
    wr(ImageBase + 12'h014, 32'hDEAD_BEEF, 1'b1);
    wr(CamBase, 32'h1, 1'b1);
    wr(Crc, 32'h0, 1'b1);
    wr(Ctrl, CtrlActivate, 1'b1);
    rd_check(ImageBase + 12'h014, p_image[5], "image read while verifying");
    for (int c = 0; c < VerdictCycles && evt_count[PatchEvVerified] == verified; c++) begin
      @(negedge clk);
    end
    if (evt_count[PatchEvVerified] != verified + 1) begin
      $error("good patch not verified");
      errors++;
    end
    rd_check(CrcSeen, p_crc, "CRC seen");

    // Pending
    check_status(PatchPending, 1'b1, 1'b0, 1'b0, "pending");
    wr(ImageBase + 12'h014, 32'hDEAD_BEEF, 1'b1);
    wr(CamBase + 12'h004, 32'h1, 1'b1);
    wr(Version, 32'h9, 1'b1);
    wr(Ctrl, CtrlActivate, 1'b1);
    rd_check(ImageBase + 12'h014, p_image[5], "image after refused write");
    rd_check(CamBase + 12'h004, p_hi[0], "CAM after refused write");
    rd_check(Version, p_version, "header after refused write");

    // Two of three safe inputs never swap
    set_safe(1'b1, 1'b1, 1'b0);
    repeat (4) @(negedge clk);
    set_safe(1'b1, 1'b0, 1'b1);
    repeat (4) @(negedge clk);
    set_safe(1'b0, 1'b1, 1'b1);
    repeat (4) @(negedge clk);
    if (swap_count != 0) begin
      $error("swap before the safe point");
      errors++;
    end

    // An image write in the swap cycle: win_idle rises with the request
    set_safe(1'b1, 1'b0, 1'b1);
    @(negedge clk);
    req.valid = 1'b1;
    req.write = 1'b1;
    req.addr = ImageBase + 12'h014;
    req.wdata = 32'hDEAD_BEEF;
    win_idle = 1'b1;
    #1;
    if (!swap) begin
      $error("no swap with the safe point");
      errors++;
    end
    @(negedge clk);
    if (!rsp.ready || !rsp.err) begin
      $error("write in the swap cycle not refused");
      errors++;
    end
    @(posedge clk);
    #1;
    req = '0;
    set_safe(1'b0, 1'b0, 1'b0);
    commit_model();
    image5 = act_image[5];
    if (swap_count != 1 || evt_count[PatchEvSwapped] != 1) begin
      $error("swap count %0d, swapped events %0d", swap_count, evt_count[PatchEvSwapped]);
      errors++;
    end

    check_status(PatchActive, 1'b0, 1'b1, 1'b0, "active");
    rd_check(ActiveVersion, 32'd1, "active version");
    rd_check(Ctrl, CtrlKeep, "CTRL redirect bit");
    check_fetch(40, "patch A");
    if (act_image[5] !== image5) begin
      $error("image word changed");
      errors++;
    end
    check_cam("patch A");

    // The shadow is writable again
    wr(ImageBase, 32'h0);
    wr(Version, 32'h2);
  endtask

  // One fault at a time on top of a good patch with version 2
  task automatic test_rejections();
    make_patch(64, 6, 32'd2);
    load_patch(64);

    p_crc = p_crc ^ 32'h0000_0100;
    wr(Crc, p_crc);
    expect_verdict(RejCrc, "bad CRC");
    check_status(PatchRejected, 1'b0, 1'b1, 1'b0, "rejected");
    p_crc = patch_crc();
    wr(Crc, p_crc);

    p_rom_id = cpt_ucode_pkg::RomId ^ 32'h1;
    wr(RomIdReg, p_rom_id);
    expect_verdict(RejRomId, "wrong ROM id");
    p_rom_id = cpt_ucode_pkg::RomId;
    wr(RomIdReg, p_rom_id);

    p_version = 32'd1;
    wr(Version, p_version);
    expect_verdict(RejVersion, "same version");
    p_version = 32'd0;
    wr(Version, p_version);
    expect_verdict(RejVersion, "older version");
    p_version = 32'd2;
    wr(Version, p_version);

    p_lo[3][20:12] = 9'(p_words);
    p_crc = patch_crc();
    wr(CamBase + 12'h18, p_lo[3]);
    wr(Crc, p_crc);
    expect_verdict(RejOffset, "offset at the image end");

    p_lo[3] = lo_word(1'b1, p_lo[1][11:1], 9'd7);
    p_crc = patch_crc();
    wr(CamBase + 12'h18, p_lo[3]);
    wr(Crc, p_crc);
    expect_verdict(RejDupAddr, "duplicate ROM address");

    p_lo[3] = lo_word(1'b1, cpt_ucode_pkg::ProtHi, 9'd7);
    p_crc = patch_crc();
    wr(CamBase + 12'h18, p_lo[3]);
    wr(Crc, p_crc);
    expect_verdict(RejProtected, "protected ROM address");
    p_lo[3] = lo_word(1'b1, cpt_ucode_pkg::ProtLo, 9'd7);
    p_crc = patch_crc();
    wr(CamBase + 12'h18, p_lo[3]);
    wr(Crc, p_crc);
    expect_verdict(RejProtected, "protected ROM address, low end");

    // A duplicate of an invalid entry does not count
    p_lo[3] = lo_word(1'b0, p_lo[1][11:1], 9'd7);
    p_crc = patch_crc();
    wr(CamBase + 12'h18, p_lo[3]);
    wr(Crc, p_crc);
    expect_verdict(RejNone, "invalid duplicate");
    wr(Ctrl, CtrlCancel);

    p_words = 0;
    wr(Words, p_words);
    expect_verdict(RejSize, "size 0");
    p_words = OvlWords + 1;
    wr(Words, p_words);
    expect_verdict(RejSize, "size 513");
    p_words = 32'h8000_0040;
    wr(Words, p_words);
    expect_verdict(RejSize, "size with high bits");

    // Priority: size before ROM id, ROM id before CRC
    p_words = 0;
    p_rom_id = 32'h0;
    wr(Words, p_words);
    wr(RomIdReg, p_rom_id);
    expect_verdict(RejSize, "size and ROM id");
    p_words = 64;
    wr(Words, p_words);
    wr(Crc, ~p_crc);
    expect_verdict(RejRomId, "ROM id and CRC");
    p_rom_id = cpt_ucode_pkg::RomId;
    wr(RomIdReg, p_rom_id);
    p_crc = patch_crc();
    wr(Crc, p_crc);

    // Every fault at once, then removed one at a time in priority order
    p_words = 0;
    p_rom_id = ~cpt_ucode_pkg::RomId;
    p_version = 32'd1;
    p_lo[3] = lo_word(1'b1, free_addr(100), 9'd64);
    p_lo[4] = lo_word(1'b1, cpt_ucode_pkg::ProtLo, 9'd1);
    p_lo[5] = lo_word(1'b1, cpt_ucode_pkg::ProtLo, 9'd2);
    wr(Words, p_words);
    wr(RomIdReg, p_rom_id);
    wr(Version, p_version);
    for (int e = 3; e < 6; e++) wr_entry(e);
    wr_bad_crc();
    expect_verdict(RejSize, "all faults");
    p_words = 64;
    wr(Words, p_words);
    wr_bad_crc();
    expect_verdict(RejRomId, "all but size");
    p_rom_id = cpt_ucode_pkg::RomId;
    wr(RomIdReg, p_rom_id);
    expect_verdict(RejVersion, "from version on");
    p_version = 32'd2;
    wr(Version, p_version);
    expect_verdict(RejOffset, "from offset on");
    p_lo[3] = lo_word(1'b1, free_addr(100), 9'd63);
    wr_entry(3);
    wr_bad_crc();
    expect_verdict(RejDupAddr, "duplicate and protected");
    p_lo[5] = lo_word(1'b1, free_addr(101), 9'd2);
    wr_entry(5);
    wr_bad_crc();
    expect_verdict(RejProtected, "protected and CRC");
    p_lo[4] = lo_word(1'b1, free_addr(102), 9'd1);
    wr_entry(4);
    wr_bad_crc();
    expect_verdict(RejCrc, "CRC alone");
    p_crc = patch_crc();
    wr(Crc, p_crc);
    expect_verdict(RejNone, "no fault left");
    wr(Ctrl, CtrlCancel);

    // A rejected patch leaves the active one alone
    p_crc = ~p_crc;
    wr(Crc, p_crc);
    expect_verdict(RejCrc, "CRC before cancel");
    check_status(PatchRejected, 1'b0, 1'b1, 1'b0, "after rejections");
    check_cam("after rejections");
    wr(Ctrl, CtrlCancel);
    check_status(PatchActive, 1'b0, 1'b1, 1'b0, "cancel after reject");
  endtask

  task automatic test_cancel();
    int unsigned verified;
    int unsigned rejected;
    make_patch(200, 8, 32'd2);
    load_patch(200);

    // Cancel while verifying
    verified = evt_count[PatchEvVerified];
    rejected = evt_count[PatchEvRejected];
    wr(Ctrl, CtrlActivate);
    wr(Ctrl, CtrlCancel);
    check_status(PatchActive, 1'b0, 1'b1, 1'b0, "cancel while verifying");
    repeat (300) @(negedge clk);
    if (evt_count[PatchEvVerified] != verified || evt_count[PatchEvRejected] != rejected) begin
      $error("verdict after cancel");
      errors++;
    end
    wr(ImageBase + 12'h010, p_image[4]);

    // Cancel while pending, then the safe point must not swap
    expect_verdict(RejNone, "patch B");
    wr(Ctrl, CtrlCancel);
    check_status(PatchActive, 1'b0, 1'b1, 1'b0, "cancel while pending");
    set_safe(1'b1, 1'b1, 1'b1);
    repeat (4) @(negedge clk);
    set_safe(1'b0, 1'b0, 1'b0);
    if (swap_count != 1) begin
      $error("swap after cancel");
      errors++;
    end
    wr(ImageBase + 12'h010, p_image[4]);
    check_cam("after cancel");
  endtask

  task automatic test_fallback();
    int unsigned fallbacks;
    fallbacks = evt_count[PatchEvFallback];

    // Never a fallback for these
    pulse_err(ErrAbort, 1'b1);
    pulse_err(ErrCapture, 1'b1);
    pulse_err(ErrDfi, 1'b1);
    pulse_err(ErrRefresh, 1'b1);
    pulse_err(ErrSignature, 1'b0);
    if (evt_count[PatchEvFallback] != fallbacks) begin
      $error("fallback without a control-flow fault in patched code");
      errors++;
    end
    check_status(PatchActive, 1'b0, 1'b1, 1'b0, "no fallback");
    check_cam("no fallback");

    pulse_err(ErrSignature, 1'b1);
    if (evt_count[PatchEvFallback] != fallbacks + 1) begin
      $error("no fallback on a signature fault in patched code");
      errors++;
    end
    model_redirect = 1'b0;
    check_status(PatchFallback, 1'b0, 1'b0, 1'b1, "fallback");
    rd_check(Ctrl, CtrlDisable, "CTRL after fallback");
    check_cam("fallback");

    // A later swap enables the redirects again
    make_patch(100, 16, 32'd3);
    load_patch(100);
    expect_verdict(RejNone, "patch C");
    check_status(PatchPending, 1'b1, 1'b0, 1'b1, "pending after fallback");
    do_swap();
    check_status(PatchActive, 1'b0, 1'b1, 1'b0, "swap after fallback");
    rd_check(ActiveVersion, 32'd3, "active version C");
    check_cam("patch C");
    check_fetch(100, "patch C");

    // Firmware fallback
    wr(Ctrl, CtrlDisable);
    model_redirect = 1'b0;
    check_status(PatchFallback, 1'b0, 1'b0, 1'b1, "firmware fallback");
    check_cam("firmware fallback");
    for (err_class_e cls = ErrSignature; cls <= ErrWindow; cls = err_class_e'(cls + 1)) begin
      fallbacks = evt_count[PatchEvFallback];
      pulse_err(cls, 1'b1);
      if (evt_count[PatchEvFallback] != fallbacks + 1) begin
        $error("no fallback event for %s", cls.name());
        errors++;
      end
    end
  endtask

  // Reset in the middle of a load, then an access in the first cycle after it
  task automatic test_reset_mid_load();
    make_patch(30, 3, 32'd1);
    wr(Version, p_version);
    wr(CamBase, p_lo[0]);
    for (int k = 0; k < 10; k++) wr(ImageBase + 12'(4 * k), p_image[k]);
    @(negedge clk);
    req.valid = 1'b1;
    req.write = 1'b1;
    req.addr = ImageBase + 12'h028;
    req.wdata = p_image[10];
    #2;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    req = '0;
    @(negedge clk);
    rst_n = 1'b1;
    model_active_version = '0;
    model_redirect = 1'b0;
    act_known = 1'b0;
    for (int e = 0; e < CamEntries; e++) begin
      act_lo[e] = '0;
      act_hi[e] = '0;
    end

    // First cycle after reset: the request is up at the release edge
    req.valid = 1'b1;
    req.write = 1'b0;
    req.addr = Status;
    @(negedge clk);
    if (!rsp.ready || rsp.err || rsp.rdata !== 32'(PatchIdle)) begin
      $error("first access after reset: ready %b err %b data 0x%08h", rsp.ready, rsp.err,
             rsp.rdata);
      errors++;
    end
    @(posedge clk);
    #1;
    req = '0;
    rd_check(ActiveVersion, '0, "active version after reset");
    rd_check(Version, '0, "header after reset");
    rd_check(CamBase, '0, "CAM after reset");
    check_cam("after reset");

    // A full load after reset
    load_patch(30);
    expect_verdict(RejNone, "patch after reset");
    do_swap();
    check_status(PatchActive, 1'b0, 1'b1, 1'b0, "active after reset");
    check_cam("after reset");
    check_fetch(30, "after reset");
  endtask

  // Random patches, each with at most one planted fault
  task automatic test_random();
    patch_reject_e expected;
    for (int n = 0; n < RandomPatches; n++) begin
      int unsigned words;
      int unsigned fault;
      words = ($urandom() % 8 == 0) ? OvlWords : 1 + ($urandom() % OvlWords);
      make_patch(words, $urandom() % (CamEntries + 1), model_active_version + 1 + ($urandom() % 3));
      fault = $urandom() % 10;
      case (fault)
        0: p_crc = p_crc ^ (32'h1 << ($urandom() % 32));
        1: p_rom_id = $urandom();
        2: p_version = (model_active_version == 0) ? 0 : model_active_version - ($urandom() % 2);
        3: p_lo[$urandom() % CamEntries][20:12] = 9'(p_words + ($urandom() % 4));
        4: p_lo[$urandom() % CamEntries] = lo_word(1'b1, p_lo[$urandom() % CamEntries][11:1], 9'd0);
        5: p_lo[$urandom() % CamEntries] = lo_word(1'b1, cpt_ucode_pkg::ProtLo +
             11'($urandom() % (cpt_ucode_pkg::ProtHi - cpt_ucode_pkg::ProtLo + 1)), 9'd0);
        6: p_words = ($urandom() % 2 == 0) ? 32'h0 : OvlWords + 1 + ($urandom() % 100);
        default: ;
      endcase
      if (fault inside {3, 4, 5}) p_crc = patch_crc();
      load_patch(p_words > OvlWords ? OvlWords : p_words);
      expected = expected_cause();
      expect_verdict(expected, $sformatf("random patch %0d, fault %0d", n, fault));
      if (expected == RejNone) begin
        if ($urandom() % 4 == 0) begin
          wr(Ctrl, CtrlCancel);
        end else begin
          do_swap();
          check_status(PatchActive, 1'b0, 1'b1, 1'b0, "random swap");
          check_cam("random");
          check_fetch((p_words < 8) ? p_words : 8, "random");
        end
      end
    end
  endtask

  initial begin
    logic [31:0] crc;
    string check;

    // Released resets fall in the update region of time zero, so every flop sees the edge
    rst_n <= 1'b0;
    req = '0;
    fetch_en = 1'b0;
    fetch_addr = '0;
    cam_key = '0;
    seq_safe = 1'b0;
    win_idle = 1'b0;
    wb_empty = 1'b0;
    err = '0;
    in_patched = 1'b0;
    errors = 0;
    swap_count = 0;
    model_active_version = '0;
    model_redirect = 1'b0;
    act_known = 1'b0;
    for (int e = 0; e < CamEntries; e++) begin
      act_lo[e] = '0;
      act_hi[e] = '0;
    end

    // Reference CRC against the standard check value
    check = "123456789";
    crc = 32'hFFFFFFFF;
    for (int k = 0; k < check.len(); k++) crc = crc_bytes(crc, check[k]);
    if (~crc !== 32'hCBF43926) begin
      $error("reference CRC-32 is 0x%08h", ~crc);
      errors++;
    end

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_registers();
    test_good_patch();
    test_rejections();
    test_cancel();
    test_fallback();
    test_reset_mid_load();
    test_random();

    repeat (5) @(negedge clk);
    $display("%0d cycles: %0d verified, %0d rejected, %0d swaps, %0d fallbacks", cycle,
             evt_count[PatchEvVerified], evt_count[PatchEvRejected], evt_count[PatchEvSwapped],
             evt_count[PatchEvFallback]);
    if (errors == 0) begin
      $display("TEST tb_cpt_patch PASSED");
    end else begin
      $error("TEST tb_cpt_patch FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
