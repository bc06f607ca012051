// ECC unit testbench: encoder, decoder, poison, injection and the log

module tb_cpt_mcs_ecc;
  import cpt_mcs_pkg::*;

  localparam int unsigned Watchdog = 200_000;
  localparam int unsigned SampledPairs = 48;
  localparam int unsigned RandomBursts = 3000;
  localparam int unsigned MaxReports = 20;

  // Data columns as printed in the specification, bit 0 first
  localparam logic [7:0] SpecColumn[32] = '{
      8'h07, 8'h0B, 8'h13, 8'h83, 8'h0D, 8'h15, 8'h25, 8'h45,
      8'h89, 8'h51, 8'hA1, 8'hC1, 8'h0E, 8'h16, 8'h26, 8'h2A,
      8'h4A, 8'h32, 8'hA2, 8'hC2, 8'h1C, 8'h34, 8'h64, 8'hC4,
      8'h38, 8'h58, 8'h98, 8'h68, 8'hC8, 8'hB0, 8'hD0, 8'hE0
  };
  localparam logic [7:0] SpecPoison = 8'h03;

  typedef logic [BurstBeats-1:0][BeatW-1:0] burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  // DUT ports
  cfg_t        cfg;
  logic        wdata_valid;
  data_t       wdata;
  logic        wdata_poison;
  logic        enc_valid;
  burst_t      enc_beats;
  logic        inj_done;
  rd_burst_t   rd_burst;
  dec_burst_t  dec;
  logic        rsp_port_busy;
  logic        ce_valid;
  addr_t       ce_addr;
  logic        ecc_clear;
  ecc_status_t ecc_status;
  logic        ev_ce;
  logic        ev_ue;

  cpt_mcs_ecc dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .wdata_valid_i  (wdata_valid),
      .wdata_i        (wdata),
      .wdata_poison_i (wdata_poison),
      .enc_valid_o    (enc_valid),
      .enc_beats_o    (enc_beats),
      .inj_done_o     (inj_done),
      .rd_burst_i     (rd_burst),
      .dec_o          (dec),
      .rsp_port_busy_o(rsp_port_busy),
      .ce_valid_o     (ce_valid),
      .ce_addr_o      (ce_addr),
      .ecc_clear_i    (ecc_clear),
      .ecc_status_o   (ecc_status),
      .ev_ce_o        (ev_ce),
      .ev_ue_o        (ev_ue)
  );

  // ---------------------------------------------------------------------------
  // Reference code, from the specification's table
  // ---------------------------------------------------------------------------

  function automatic logic [7:0] ref_check(logic [31:0] data);
    /*verilator no_inline_task*/
    logic [7:0] check;
    check = '0;
    for (int k = 0; k < 8; k++) begin
      for (int i = 0; i < 32; i++) begin
        if (SpecColumn[i][k]) check[k] ^= data[i];
      end
    end
    return check;
  endfunction

  function automatic logic [7:0] ref_column(int position);
    if (position < 32) return SpecColumn[position];
    return 8'(1 << (position - 32));
  endfunction

  // Beat of the burst, stored as it is on the bus: check byte over data
  function automatic logic [39:0] ref_encode(logic [31:0] data, logic poison);
    return {ref_check(data) ^ (poison ? SpecPoison : 8'h00), data};
  endfunction

  function automatic void ref_decode(input logic [39:0] beat, output logic [7:0] syndrome,
                                     output logic [31:0] data, output logic corr,
                                     output logic uncorr);
    syndrome = ref_check(beat[31:0]) ^ beat[39:32];
    data = beat[31:0];
    corr = 1'b0;
    for (int position = 0; position < 40; position++) begin
      if (syndrome == ref_column(position)) begin
        corr = 1'b1;
        if (position < 32) data[position] = ~data[position];
      end
    end
    uncorr = syndrome != '0 && !corr;
  endfunction

  function automatic dec_burst_t ref_burst(rd_burst_t burst);
    dec_burst_t result;
    result         = '0;
    result.valid   = 1'b1;
    result.timeout = burst.timeout;
    result.tag     = burst.tag;
    if (burst.timeout) return result;
    for (int beat = 0; beat < BurstBeats; beat++) begin
      logic [7:0] syndrome;
      logic [31:0] data;
      logic corr;
      logic uncorr;
      ref_decode(burst.beats[beat], syndrome, data, corr, uncorr);
      result.syndrome[beat]        = syndrome;
      result.data[beat*32+:32]     = data;
      result.beat_corr[beat]       = corr;
      result.beat_uncorr[beat]     = uncorr;
    end
    if (result.beat_uncorr != '0) result.class_ = EccUncorr;
    else if (result.beat_corr != '0) result.class_ = EccCorr;
    else result.class_ = EccOkay;
    return result;
  endfunction

  function automatic burst_t encode_burst(data_t data, logic poison);
    burst_t beats;
    for (int beat = 0; beat < BurstBeats; beat++) begin
      beats[beat] = ref_encode(data[beat*32+:32], poison);
    end
    return beats;
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int word = 0; word < BurstBeats; word++) data[word*32+:32] = $urandom();
    return data;
  endfunction

  function automatic rd_tag_t random_tag(rd_kind_e kind);
    rd_tag_t tag;
    tag.kind  = kind;
    tag.entry = ent_idx_t'($urandom());
    tag.slot  = slot_idx_t'($urandom());
    tag.id    = id_t'($urandom());
    tag.addr  = addr_t'($urandom());
    tag.stamp = stamp_t'($urandom());
    return tag;
  endfunction

  function automatic rd_kind_e random_kind();
    case ($urandom_range(0, 2))
      0: return RdHost;
      1: return RdFill;
      default: return RdScrub;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Expected state and checks
  // ---------------------------------------------------------------------------

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;

  // Write path
  logic        exp_enc_valid = 1'b0;
  burst_t      exp_enc_beats;
  logic        exp_inj_done = 1'b0;
  logic        clear_enable_next = 1'b0;
  int unsigned injected_bursts = 0;
  burst_t      last_enc;
  ecc_status_t forced_status;

  // Read path
  dec_burst_t  exp_s1 = '0;
  dec_burst_t  exp_s2 = '0;
  logic        exp_busy = 1'b0;

  // Log
  ecc_status_t exp_status = '0;
  logic        exp_ev_ce = 1'b0;
  logic        exp_ev_ue = 1'b0;
  logic        exp_ce_valid = 1'b0;
  addr_t       exp_ce_addr = '0;

  function automatic void fail(string what);
    errors++;
    if (errors <= MaxReports) $error("cycle %0d: %s", cycles, what);
  endfunction

  function automatic void expect_equal(string what, logic [1023:0] seen, logic [1023:0] expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s: seen %0h, expected %0h", what, seen, expected));
  endfunction

  function automatic ecc_log_t record_of(dec_burst_t burst, logic [BurstBeats-1:0] flags);
    ecc_log_t record;
    record.valid = 1'b1;
    record.addr  = burst.tag.addr;
    record.beat  = '0;
    for (int beat = BurstBeats - 1; beat >= 0; beat--) begin
      if (flags[beat]) record.beat = 3'(beat);
    end
    record.syndrome = burst.syndrome[record.beat];
    return record;
  endfunction

  // Expected results of the coming clock edge, from the inputs now applied
  task automatic model_edge();
    logic inject;
    logic ce;
    logic ue;

    // Encoder, with the one-shot guard of the register side
    inject = wdata_valid && cfg.inj_en && !exp_inj_done;
    exp_enc_valid = wdata_valid;
    if (wdata_valid) begin
      exp_enc_beats = encode_burst(wdata, wdata_poison);
      if (inject) begin
        exp_enc_beats[cfg.inj_beat] ^= cfg.inj_bits;
        injected_bursts++;
      end
    end
    exp_inj_done = inject && !cfg.inj_continuous;

    // Log stage reads the burst now on dec_o
    ce = exp_s2.valid && !exp_s2.timeout && exp_s2.class_ == EccCorr;
    ue = exp_s2.valid && !exp_s2.timeout && exp_s2.class_ == EccUncorr;
    if (ecc_clear) begin
      exp_status.ce_first = '0;
      exp_status.ce_last  = '0;
      exp_status.ue_first = '0;
      exp_status.ue_last  = '0;
    end
    if (ce) begin
      if (!exp_status.ce_first.valid) exp_status.ce_first = record_of(exp_s2, exp_s2.beat_corr);
      exp_status.ce_last = record_of(exp_s2, exp_s2.beat_corr);
      if (exp_status.ce_count != '1) exp_status.ce_count++;
    end
    if (ue) begin
      if (!exp_status.ue_first.valid) exp_status.ue_first = record_of(exp_s2, exp_s2.beat_uncorr);
      exp_status.ue_last = record_of(exp_s2, exp_s2.beat_uncorr);
      if (exp_status.ue_count != '1) exp_status.ue_count++;
    end
    exp_ev_ce = ce;
    exp_ev_ue = ue;
    exp_ce_valid = ce && exp_s2.tag.kind == RdHost && cfg.scrub_on_ce;
    if (ce) exp_ce_addr = exp_s2.tag.addr;

    // Decoder pipeline
    if (exp_s1.valid) exp_s2 = exp_s1;
    exp_s2.valid = exp_s1.valid;
    exp_busy = rd_burst.valid && rd_burst.tag.kind == RdHost;
    if (rd_burst.valid) exp_s1 = ref_burst(rd_burst);
    exp_s1.valid = rd_burst.valid;
  endtask

  task automatic check_outputs();
    expect_equal("enc_valid_o", enc_valid, exp_enc_valid);
    if (exp_enc_valid) expect_equal("enc_beats_o", enc_beats, exp_enc_beats);
    expect_equal("inj_done_o", inj_done, exp_inj_done);
    expect_equal("rsp_port_busy_o", rsp_port_busy, exp_busy);
    expect_equal("dec_o.valid", dec.valid, exp_s2.valid);
    if (exp_s2.valid) begin
      expect_equal("dec_o.timeout", dec.timeout, exp_s2.timeout);
      expect_equal("dec_o.tag", dec.tag, exp_s2.tag);
      expect_equal("dec_o.data", dec.data, exp_s2.data);
      expect_equal("dec_o.class_", dec.class_, exp_s2.class_);
      expect_equal("dec_o.syndrome", dec.syndrome, exp_s2.syndrome);
      expect_equal("dec_o.beat_corr", dec.beat_corr, exp_s2.beat_corr);
      expect_equal("dec_o.beat_uncorr", dec.beat_uncorr, exp_s2.beat_uncorr);
    end
    expect_equal("ecc_status_o", ecc_status, exp_status);
    expect_equal("ev_ce_o", ev_ce, exp_ev_ce);
    expect_equal("ev_ue_o", ev_ue, exp_ev_ue);
    expect_equal("ce_valid_o", ce_valid, exp_ce_valid);
    if (exp_ce_valid) expect_equal("ce_addr_o", ce_addr, exp_ce_addr);
  endtask

  // Reset values, checked while the reset is low and in the cycle after it
  // rises, before the first edge loads anything
  task automatic check_reset_values(string when);
    expect_equal({"enc_valid_o ", when}, enc_valid, 1'b0);
    expect_equal({"inj_done_o ", when}, inj_done, 1'b0);
    expect_equal({"dec_o.valid ", when}, dec.valid, 1'b0);
    expect_equal({"rsp_port_busy_o ", when}, rsp_port_busy, 1'b0);
    expect_equal({"ce_valid_o ", when}, ce_valid, 1'b0);
    expect_equal({"ev_ce_o ", when}, ev_ce, 1'b0);
    expect_equal({"ev_ue_o ", when}, ev_ue, 1'b0);
    expect_equal({"ecc_status_o ", when}, ecc_status, '0);
  endtask

  task automatic model_reset();
    exp_enc_valid     = 1'b0;
    exp_inj_done      = 1'b0;
    clear_enable_next = 1'b0;
    exp_s1            = '0;
    exp_s2            = '0;
    exp_busy          = 1'b0;
    exp_status        = '0;
    exp_ev_ce         = 1'b0;
    exp_ev_ue         = 1'b0;
    exp_ce_valid      = 1'b0;
    exp_ce_addr       = '0;
  endtask

  // One clock: model the edge, take it, check, and return the inputs to idle
  task automatic tick();
    model_edge();
    @(negedge clk);
    cycles++;
    if (cycles > Watchdog) $fatal(1, "watchdog: %0d cycles", cycles);

    // The register block clears ENABLE in the cycle inj_done_o is high
    if (clear_enable_next) cfg.inj_en = 1'b0;
    clear_enable_next = inj_done;

    check_outputs();
    if (enc_valid) last_enc = enc_beats;
    wdata_valid    = 1'b0;
    wdata_poison   = 1'b0;
    rd_burst.valid = 1'b0;
    ecc_clear      = 1'b0;
  endtask

  task automatic idle(int unsigned count);
    repeat (count) tick();
  endtask

  task automatic write_burst(data_t data, logic poison);
    wdata_valid  = 1'b1;
    wdata        = data;
    wdata_poison = poison;
    tick();
  endtask

  task automatic read_burst(burst_t beats, rd_tag_t tag, logic timeout);
    rd_burst.valid   = 1'b1;
    rd_burst.timeout = timeout;
    rd_burst.tag     = tag;
    rd_burst.beats   = beats;
    tick();
  endtask

  // Reads one burst and checks the reference's verdict against the known error
  task automatic read_with_errors(data_t data, burst_t errors_mask, rd_kind_e kind,
                                  ecc_class_e expected_class, logic [BurstBeats-1:0] corr_beats,
                                  logic [BurstBeats-1:0] uncorr_beats);
    burst_t beats;
    rd_burst_t burst;
    dec_burst_t expected;
    beats = encode_burst(data, 1'b0) ^ errors_mask;
    burst = '0;
    burst.valid = 1'b1;
    burst.tag = random_tag(kind);
    burst.beats = beats;
    expected = ref_burst(burst);
    expect_equal("reference class", expected.class_, expected_class);
    expect_equal("reference corrected beats", expected.beat_corr, corr_beats);
    expect_equal("reference uncorrectable beats", expected.beat_uncorr, uncorr_beats);
    if (expected_class != EccUncorr) expect_equal("reference data", expected.data, data);
    read_burst(beats, burst.tag, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_table();
    // Every row of the specification's matrix has weight 12
    for (int k = 0; k < 8; k++) begin
      int weight;
      weight = 0;
      for (int i = 0; i < 32; i++) weight += SpecColumn[i][k];
      expect_equal($sformatf("row %0d weight", k), weight, 12);
    end
  endtask

  task automatic test_encoder();
    for (int n = 0; n < 300; n++) begin
      write_burst(random_data(), $urandom_range(0, 9) == 0);
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
    end
    write_burst('0, 1'b0);
    write_burst('1, 1'b0);
    write_burst('0, 1'b1);
    idle(2);
  endtask

  task automatic test_injection();
    data_t data;
    burst_t mask;
    int unsigned start_count;

    // One-shot into each beat: the burst behind it is not injected
    for (int beat = 0; beat < BurstBeats; beat++) begin
      int position;
      position           = $urandom_range(0, 39);
      cfg.inj_en         = 1'b1;
      cfg.inj_continuous = 1'b0;
      cfg.inj_beat       = 3'(beat);
      cfg.inj_bits       = 40'(1) << position;
      start_count        = injected_bursts;
      data               = random_data();
      mask               = '0;
      mask[beat]         = cfg.inj_bits;
      write_burst(data, 1'b0);
      expect_equal("injected burst", last_enc, encode_burst(data, 1'b0) ^ mask);
      write_burst(random_data(), 1'b0);
      write_burst(random_data(), 1'b0);
      idle(1);
      expect_equal("one-shot injections", injected_bursts - start_count, 1);
      expect_equal("ENABLE cleared", cfg.inj_en, 1'b0);

      // The injected burst decodes as a corrected single-bit error
      read_with_errors(data, mask, RdHost, EccCorr, 8'(1) << beat, '0);
      idle(3);
    end

    // Two flipped bits on top of poison
    cfg.inj_en         = 1'b1;
    cfg.inj_continuous = 1'b0;
    cfg.inj_beat       = 3'd5;
    cfg.inj_bits       = 40'h00_0000_0011;
    write_burst(random_data(), 1'b1);
    idle(2);

    // Continuous: every burst, no inj_done_o, until ENABLE is cleared
    cfg.inj_en         = 1'b1;
    cfg.inj_continuous = 1'b1;
    cfg.inj_beat       = 3'd2;
    cfg.inj_bits       = 40'hFF_0000_0001;
    start_count        = injected_bursts;
    repeat (5) write_burst(random_data(), 1'b0);
    idle(1);
    write_burst(random_data(), 1'b0);
    expect_equal("continuous injections", injected_bursts - start_count, 6);
    cfg.inj_en = 1'b0;
    write_burst(random_data(), 1'b0);
    expect_equal("no injection after ENABLE clear", injected_bursts - start_count, 6);
    cfg.inj_continuous = 1'b0;
    idle(3);
  endtask

  task automatic test_single_bit();
    for (int beat = 0; beat < BurstBeats; beat++) begin
      for (int position = 0; position < BeatW; position++) begin
        burst_t mask;
        mask = '0;
        mask[beat][position] = 1'b1;
        read_with_errors(random_data(), mask, random_kind(), EccCorr, 8'(1) << beat, '0);
      end
    end

    // One single-bit error in every beat of one burst
    for (int n = 0; n < 50; n++) begin
      burst_t mask;
      mask = '0;
      for (int beat = 0; beat < BurstBeats; beat++) mask[beat][$urandom_range(0, 39)] = 1'b1;
      read_with_errors(random_data(), mask, random_kind(), EccCorr, '1, '0);
    end
    idle(3);
  endtask

  task automatic test_double_bit(int unsigned exhaustive_beat);
    for (int beat = 0; beat < BurstBeats; beat++) begin
      if (beat == int'(exhaustive_beat)) begin
        for (int first = 0; first < BeatW; first++) begin
          for (int second = first + 1; second < BeatW; second++) begin
            burst_t mask;
            mask = '0;
            mask[beat][first] = 1'b1;
            mask[beat][second] = 1'b1;
            read_with_errors(random_data(), mask, random_kind(), EccUncorr, '0, 8'(1) << beat);
          end
        end
      end else begin
        for (int n = 0; n < SampledPairs; n++) begin
          burst_t mask;
          int first;
          int second;
          first  = $urandom_range(0, BeatW - 1);
          second = (first + $urandom_range(1, BeatW - 1)) % BeatW;
          mask   = '0;
          mask[beat][first] = 1'b1;
          mask[beat][second] = 1'b1;
          read_with_errors(random_data(), mask, random_kind(), EccUncorr, '0, 8'(1) << beat);
        end
      end
    end
    idle(3);
  endtask

  task automatic test_poison();
    for (int n = 0; n < 40; n++) begin
      data_t data;
      burst_t beats;
      rd_tag_t tag;
      data = random_data();
      write_burst(data, 1'b1);
      idle(1);
      beats = last_enc;
      for (int beat = 0; beat < BurstBeats; beat++) begin
        expect_equal("poison check byte", beats[beat][39:32], ref_check(data[beat*32+:32]) ^ 8'h03);
      end
      tag = random_tag(random_kind());
      read_burst(beats, tag, 1'b0);
      idle(1);
      expect_equal("poisoned burst class", dec.class_, EccUncorr);
      expect_equal("poisoned beats", dec.beat_uncorr, 8'hFF);
      for (int beat = 0; beat < BurstBeats; beat++) begin
        expect_equal("poison syndrome", dec.syndrome[beat], 8'h03);
      end
    end

    // A further single-bit error in a poisoned beat, against the reference
    for (int n = 0; n < 40; n++) begin
      burst_t beats;
      beats = encode_burst(random_data(), 1'b1);
      beats[$urandom_range(0, 7)][$urandom_range(0, 39)] ^= 1'b1;
      read_burst(beats, random_tag(random_kind()), 1'b0);
    end
    idle(3);
  endtask

  task automatic test_timeout();
    for (int n = 0; n < 30; n++) begin
      burst_t beats;
      for (int beat = 0; beat < BurstBeats; beat++) beats[beat] = 40'({$urandom(), $urandom()});
      read_burst(beats, random_tag(random_kind()), 1'b1);
      if ($urandom_range(0, 1) == 0) begin
        read_burst(encode_burst(random_data(), 1'b1), random_tag(random_kind()), 1'b0);
      end
    end
    idle(3);
  endtask

  task automatic test_log();
    data_t data;
    burst_t mask;

    // Clear, then a corrected and an uncorrectable burst, each FIRST and LAST
    ecc_clear = 1'b1;
    idle(3);
    expect_equal("log cleared", {ecc_status.ce_first, ecc_status.ce_last,
                                 ecc_status.ue_first, ecc_status.ue_last}, '0);
    cfg.scrub_on_ce = 1'b1;
    mask = '0;
    mask[6][3] = 1'b1;
    mask[3][35] = 1'b1;
    read_with_errors(random_data(), mask, RdHost, EccCorr, 8'b0100_1000, '0);
    mask = '0;
    mask[7][0] = 1'b1;
    mask[7][1] = 1'b1;
    mask[2][9] = 1'b1;
    read_with_errors(random_data(), mask, RdScrub, EccUncorr, 8'b0000_0100, 8'b1000_0000);
    idle(3);
    expect_equal("CE first beat", ecc_status.ce_first.beat, 3'd3);
    expect_equal("CE first syndrome", ecc_status.ce_first.syndrome, 8'h08);
    expect_equal("UE first beat", ecc_status.ue_first.beat, 3'd7);

    // FIRST stays, LAST follows
    mask = '0;
    mask[1][31] = 1'b1;
    read_with_errors(random_data(), mask, RdFill, EccCorr, 8'b0000_0010, '0);
    idle(3);
    expect_equal("CE first kept", ecc_status.ce_first.beat, 3'd3);
    expect_equal("CE last beat", ecc_status.ce_last.beat, 3'd1);
    expect_equal("CE last syndrome", ecc_status.ce_last.syndrome, 8'hE0);

    // An error in the cycle of ECC_CLEAR starts the new log
    mask = '0;
    mask[4][20] = 1'b1;
    read_with_errors(random_data(), mask, RdHost, EccCorr, 8'b0001_0000, '0);
    tick();
    ecc_clear = 1'b1;
    tick();
    idle(1);
    expect_equal("CE first after clear", ecc_status.ce_first.beat, 3'd4);
    expect_equal("UE first after clear", ecc_status.ue_first.valid, 1'b0);

    // SCRUB_ON_CE clear: no scrub request
    cfg.scrub_on_ce = 1'b0;
    read_with_errors(random_data(), mask, RdHost, EccCorr, 8'b0001_0000, '0);
    idle(3);

    // Counts saturate
    forced_status = dut.status_q;
    forced_status.ce_count = 32'hFFFF_FFFE;
    forced_status.ue_count = 32'hFFFF_FFFF;
    force dut.status_q = forced_status;
    #1;
    release dut.status_q;
    exp_status.ce_count = 32'hFFFF_FFFE;
    exp_status.ue_count = 32'hFFFF_FFFF;
    data = random_data();
    mask = '0;
    mask[0][0] = 1'b1;
    repeat (3) read_with_errors(data, mask, RdFill, EccCorr, 8'b0000_0001, '0);
    mask[0][1] = 1'b1;
    repeat (2) read_with_errors(data, mask, RdFill, EccUncorr, '0, 8'b0000_0001);
    idle(3);
    expect_equal("CE count saturated", ecc_status.ce_count, 32'hFFFF_FFFF);
    expect_equal("UE count saturated", ecc_status.ue_count, 32'hFFFF_FFFF);
  endtask

  // Random bursts with zero to three flipped bits per beat, random gaps, clears
  task automatic test_random(int unsigned bursts);
    for (int n = 0; n < bursts; n++) begin
      burst_t beats;
      beats = encode_burst(random_data(), $urandom_range(0, 15) == 0);
      for (int beat = 0; beat < BurstBeats; beat++) begin
        int flips;
        flips = $urandom_range(0, 9) < 6 ? 0 : $urandom_range(1, 3);
        repeat (flips) beats[beat][$urandom_range(0, 39)] ^= 1'b1;
      end
      cfg.scrub_on_ce = $urandom_range(0, 1);
      ecc_clear = $urandom_range(0, 63) == 0;
      if ($urandom_range(0, 3) == 0) begin
        wdata_valid  = 1'b1;
        wdata        = random_data();
        wdata_poison = $urandom_range(0, 7) == 0;
      end
      read_burst(beats, random_tag(random_kind()), $urandom_range(0, 31) == 0);
      if ($urandom_range(0, 4) == 0) idle($urandom_range(1, 2));
    end
    idle(4);
  endtask

  // Reset falls between two edges with both paths busy
  task automatic test_reset();
    burst_t mask;
    mask = '0;
    mask[2][7] = 1'b1;
    cfg.scrub_on_ce = 1'b1;
    write_burst(random_data(), 1'b0);
    read_with_errors(random_data(), mask, RdHost, EccCorr, 8'b0000_0100, '0);
    wdata_valid = 1'b1;
    wdata = random_data();
    read_with_errors(random_data(), mask, RdHost, EccCorr, 8'b0000_0100, '0);
    expect_equal("busy before the reset", {enc_valid, rsp_port_busy, dec.valid}, 3'b111);
    expect_equal("counts before the reset", ecc_status.ce_count != '0, 1'b1);

    wdata_valid = 1'b1;
    wdata = random_data();
    rd_burst.valid = 1'b1;
    rd_burst.timeout = 1'b0;
    rd_burst.tag = random_tag(RdHost);
    rd_burst.beats = encode_burst(random_data(), 1'b0) ^ mask;
    #2 rst_n = 1'b0;
    #1 check_reset_values("as the reset falls");
    repeat (2) @(negedge clk);
    check_reset_values("in a reset under traffic");

    wdata_valid = 1'b0;
    rd_burst.valid = 1'b0;
    model_reset();
    rst_n = 1'b1;
    #1 check_reset_values("after a reset under traffic");
    @(negedge clk);
    check_outputs();
    test_random(300);
  endtask

  initial begin
    int unsigned exhaustive_beat;

    cfg            = '0;
    wdata_valid    = 1'b0;
    wdata          = '0;
    wdata_poison   = 1'b0;
    rd_burst       = '0;
    ecc_clear      = 1'b0;
    last_enc       = '0;
    exp_enc_beats  = '0;

    repeat (3) @(negedge clk);
    check_reset_values("in reset");
    rst_n = 1'b1;
    #1 check_reset_values("before the first edge");
    @(negedge clk);
    check_outputs();

    if (!$value$plusargs("EXHAUSTIVE_BEAT=%d", exhaustive_beat)) begin
      exhaustive_beat = $urandom_range(0, BurstBeats - 1);
    end
    $display("tb_cpt_mcs_ecc: double-bit errors exhaustive in beat %0d", exhaustive_beat);

    test_table();
    test_encoder();
    test_injection();
    test_single_bit();
    test_double_bit(exhaustive_beat);
    test_poison();
    test_timeout();
    test_log();
    test_random(RandomBursts);
    test_reset();

    $display("tb_cpt_mcs_ecc: %0d checks in %0d cycles", checks, cycles);
    if (errors == 0) begin
      $display("TEST tb_cpt_mcs_ecc PASSED");
    end else begin
      $display("TEST tb_cpt_mcs_ecc FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
