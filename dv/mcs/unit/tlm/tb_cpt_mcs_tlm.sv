// Self-test of the reference model: ECC code, merge rules and test controls

module tb_cpt_mcs_tlm;
  import cpt_mcs_pkg::*;
  import cpt_mcs_dv_pkg::*;

  int unsigned errors = 0;
  int unsigned checks = 0;
  cpt_mcs_tlm  tlm;

  function automatic void expect_that(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic int weight(logic [CheckW-1:0] value);
    return $countones(value);
  endfunction

  // ---------------------------------------------------------------------------
  // ECC code
  // ---------------------------------------------------------------------------

  task automatic check_table();
    int row_weight[CheckW];

    for (int bit_index = 0; bit_index < BeatDataW; bit_index++) begin
      expect_that(weight(EccColumn[bit_index]) % 2 == 1 && weight(EccColumn[bit_index]) >= 3,
                  $sformatf("column of bit %0d (%h) is not odd weight of three or more", bit_index,
                            EccColumn[bit_index]));
      for (int other = bit_index + 1; other < BeatDataW; other++) begin
        expect_that(EccColumn[bit_index] != EccColumn[other],
                    $sformatf("bits %0d and %0d share a column", bit_index, other));
      end
      for (int check_index = 0; check_index < CheckW; check_index++) begin
        row_weight[check_index] += EccColumn[bit_index][check_index];
      end
    end
    for (int check_index = 0; check_index < CheckW; check_index++) begin
      expect_that(row_weight[check_index] == 12,
                  $sformatf("row %0d has weight %0d", check_index, row_weight[check_index]));
    end

    // Check bit k is the XOR of the data bits whose column has bit k set
    expect_that(ecc_check_byte(32'h0000_0001) == 8'h07, "encode of bit 0");
    expect_that(ecc_check_byte(32'h8000_0000) == 8'hE0, "encode of bit 31");
    expect_that(ecc_check_byte(32'h0000_0003) == 8'h0C, "encode of bits 0 and 1");
    expect_that(ecc_check_byte('0) == '0, "zero data has a zero check byte");
  endtask

  // Every single-bit error of every beat position is corrected
  task automatic check_single_bits();
    for (int round = 0; round < 3; round++) begin
      data_t data;
      burst_t clean;

      data = (round == 0) ? '0 : (round == 1) ? '1 : random_data();
      clean = ecc_encode_burst(data);
      for (int beat = 0; beat < BurstBeats; beat++) begin
        for (int bit_index = 0; bit_index < BeatW; bit_index++) begin
          burst_t                beats;
          data_t                 decoded;
          logic [BurstBeats-1:0] corrected;
          logic [BurstBeats-1:0] uncorrectable;
          ecc_class_e            result;
          logic [BeatDataW-1:0]  beat_data;
          ecc_class_e            beat_result;
          logic [CheckW-1:0]     syndrome;

          beats = clean;
          beats[beat][bit_index] = ~beats[beat][bit_index];
          result = ecc_decode_burst(beats, decoded, corrected, uncorrectable);
          expect_that(result == EccCorr && decoded == data && corrected == (1 << beat) && uncorrectable == '0,
                      $sformatf("single-bit error beat %0d bit %0d: %s", beat, bit_index, result.name()));

          ecc_decode_beat(beats[beat], beat_data, beat_result, syndrome);
          expect_that(syndrome == ((bit_index < BeatDataW) ? EccColumn[bit_index]
                                                           : CheckW'(1) << (bit_index - BeatDataW)),
                      $sformatf("syndrome of beat %0d bit %0d is %h", beat, bit_index, syndrome));
        end
      end
    end
  endtask

  // Every double-bit error of every beat position is detected
  task automatic check_double_bits();
    int pairs = 0;
    for (int beat = 0; beat < BurstBeats; beat++) begin
      beat_t clean;
      clean = ecc_encode_beat($urandom());
      for (int first = 0; first < BeatW; first++) begin
        for (int second = first + 1; second < BeatW; second++) begin
          beat_t                 beat_bits;
          logic [BeatDataW-1:0]  data;
          ecc_class_e            result;
          logic [CheckW-1:0]     syndrome;

          beat_bits = clean;
          beat_bits[first] = ~beat_bits[first];
          beat_bits[second] = ~beat_bits[second];
          ecc_decode_beat(beat_bits, data, result, syndrome);
          pairs++;
          expect_that(result == EccUncorr,
                      $sformatf("double-bit error beat %0d bits %0d, %0d: %s", beat, first, second,
                                result.name()));
        end
      end
    end
    expect_that(pairs == 8 * 780, $sformatf("%0d double-bit pairs checked", pairs));

    // A burst with one double-bit beat is uncorrectable even with corrected beats beside it
    begin
      burst_t                beats;
      data_t                 decoded;
      logic [BurstBeats-1:0] corrected;
      logic [BurstBeats-1:0] uncorrectable;
      beats = ecc_encode_burst(random_data());
      beats[2][0] ^= 1'b1;
      beats[5][3] ^= 1'b1;
      beats[5][38] ^= 1'b1;
      expect_that(ecc_decode_burst(beats, decoded, corrected, uncorrectable) == EccUncorr
                  && corrected == 8'h04 && uncorrectable == 8'h20, "mixed burst class");
    end
  endtask

  // The poison pattern decodes as uncorrectable on every beat
  task automatic check_poison();
    int looks_corrected = 0;
    for (int beat = 0; beat < BurstBeats; beat++) begin
      beat_t                 poisoned;
      logic [BeatDataW-1:0]  data;
      ecc_class_e            result;
      logic [CheckW-1:0]     syndrome;

      poisoned = ecc_encode_beat($urandom());
      poisoned[BeatW-1:BeatDataW] ^= 8'h03;
      ecc_decode_beat(poisoned, data, result, syndrome);
      expect_that(result == EccUncorr && syndrome == 8'h03, $sformatf("poisoned beat %0d", beat));
      for (int bit_index = 0; bit_index < BeatW; bit_index++) begin
        beat_t flipped;
        flipped = poisoned;
        flipped[bit_index] = ~flipped[bit_index];
        ecc_decode_beat(flipped, data, result, syndrome);
        if (result == EccCorr) looks_corrected++;
      end
    end
    $display("poisoned beats with one more flipped bit that look corrected: %0d of %0d", looks_corrected,
             BurstBeats * BeatW);
  endtask

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  function automatic cpt_mcs_txn do_write(addr_t addr, data_t data, mask_t mask);
    cpt_mcs_txn txn;
    txn = new();
    txn.req.write = 1'b1;
    txn.req.id = '0;
    txn.req.addr = addr;
    txn.req.data = data;
    txn.req.mask = mask;
    tlm.accept(txn);
    return txn;
  endfunction

  function automatic cpt_mcs_txn do_read(addr_t addr);
    cpt_mcs_txn txn;
    txn = new();
    txn.req = '0;
    txn.req.addr = addr;
    tlm.accept(txn);
    return txn;
  endfunction

  function automatic bit answer(cpt_mcs_txn txn, rsp_status_e status, data_t data, bit prune = 1'b0);
    rd_rsp_t rsp;
    rsp.id = txn.req.id;
    rsp.status = status;
    rsp.data = data;
    return tlm.check_read(txn, rsp, prune);
  endfunction

  function automatic data_t merge(data_t old, data_t data, mask_t mask);
    return (old & ~mask_bits(mask)) | (data & mask_bits(mask));
  endfunction

  task automatic check_plain();
    cpt_mcs_txn txn;
    data_t      first;
    data_t      second;
    addr_t      addr;
    wr_ack_t    ack;

    tlm = new();
    addr = 28'h0123_456;
    first = random_data();
    second = random_data();

    txn = do_read(addr);
    expect_that(answer(txn, RspOkay, '0), "unwritten burst reads zero");
    expect_that(!answer(txn, RspCorrected, '0), "unwritten burst is not corrected");
    expect_that(!answer(txn, RspOkay, 256'h1), "unwritten burst data checked");
    expect_that(!answer(txn, RspTimeout, '0), "time-out refused without allow_timeout");

    txn = do_write(addr, first, '1);
    ack.id = '0;
    ack.status = AckOkay;
    expect_that(tlm.check_ack(txn, ack), "full write acknowledged okay");
    txn = do_read(addr);
    expect_that(answer(txn, RspOkay, first), "full write read back");
    expect_that(!answer(txn, RspUncorr, '0), "clean burst is not uncorrectable");

    txn = do_write(addr, second, 32'h0000_FF0F);
    txn = do_read(addr);
    expect_that(answer(txn, RspOkay, merge(first, second, 32'h0000_FF0F)), "partial write merges");
    expect_that(!answer(txn, RspOkay, second), "partial write does not replace unmasked bytes");

    // A read made before a write sees the old data
    txn = do_read(addr);
    void'(do_write(addr, first, '1));
    expect_that(answer(txn, RspOkay, merge(first, second, 32'h0000_FF0F)), "read sees writes before it only");
  endtask

  task automatic check_errors();
    cpt_mcs_txn txn;
    data_t      data;
    data_t      patch;
    addr_t      addr;

    tlm = new();
    addr = 28'h0000_777;
    data = random_data();
    patch = random_data();
    void'(do_write(addr, data, '1));

    // One flipped bit reads as corrected, and a partial write cleans it
    tlm.flip(addr, 3, 40'h00_0000_0020);
    txn = do_read(addr);
    expect_that(answer(txn, RspCorrected, data), "flipped data bit reads corrected");
    expect_that(!answer(txn, RspOkay, data), "flipped data bit is not okay");
    tlm.flip(addr, 3, 40'h00_0000_0020);
    tlm.flip(addr, 6, 40'h80_0000_0000);
    txn = do_read(addr);
    expect_that(answer(txn, RspCorrected, data), "flipped check bit reads corrected");
    void'(do_write(addr, patch, 32'hF000_0000));
    data = merge(data, patch, 32'hF000_0000);
    txn = do_read(addr);
    expect_that(answer(txn, RspOkay, data), "fill takes corrected data and writes it clean");

    // Two flipped bits: uncorrectable, and a partial write over it is poisoned
    tlm.flip(addr, 1, 40'h00_0001_0001);
    txn = do_read(addr);
    expect_that(answer(txn, RspUncorr, random_data()), "double-bit error reads uncorrectable");
    expect_that(!answer(txn, RspOkay, data), "double-bit error is not okay");
    void'(do_write(addr, patch, 32'h0000_FFFF));
    txn = do_read(addr);
    expect_that(answer(txn, RspUncorr, '0), "partial write over uncorrectable is poisoned");
    expect_that(!answer(txn, RspOkay, merge(data, patch, 32'h0000_FFFF)), "poisoned burst is not okay");

    // A second partial write completing the mask may have merged, which clears the poison
    void'(do_write(addr, ~patch, 32'hFFFF_0000));
    txn = do_read(addr);
    expect_that(answer(txn, RspUncorr, '0), "completed mask may stay poisoned");
    expect_that(answer(txn, RspOkay, merge(patch, ~patch, 32'hFFFF_0000)), "completed mask may be clean");
    expect_that(!answer(txn, RspOkay, data), "completed mask data checked");
    expect_that(answer(txn, RspOkay, merge(patch, ~patch, 32'hFFFF_0000), 1'b1), "okay answer prunes");
    txn = do_read(addr);
    expect_that(!answer(txn, RspUncorr, '0), "pruned state no longer uncorrectable");

    // Partial writes that do not complete the mask stay poisoned
    tlm.flip(addr, 0, 40'h00_0000_0003);
    void'(do_write(addr, patch, 32'h0000_00FF));
    void'(do_write(addr, patch, 32'h0000_FF00));
    txn = do_read(addr);
    expect_that(answer(txn, RspUncorr, '0) && !answer(txn, RspOkay, merge(data, patch, 32'h0000_FFFF)),
                "poison kept under partial masks");

    // A full write clears the poison
    void'(do_write(addr, data, '1));
    txn = do_read(addr);
    expect_that(answer(txn, RspOkay, data) && !answer(txn, RspUncorr, '0), "full write clears poison");

    // A flip on a quiescent poisoned address ends the merge possibility
    tlm.flip(addr, 2, 40'h00_0000_0300);
    void'(do_write(addr, patch, 32'h0000_00FF));
    tlm.flip(addr, 7, 40'h00_0000_0000);
    void'(do_write(addr, patch, 32'hFFFF_FF00));
    txn = do_read(addr);
    expect_that(answer(txn, RspUncorr, '0) && !answer(txn, RspOkay, patch),
                "no merge into an entry written before a flip");
  endtask

  task automatic check_decode();
    cpt_mcs_txn txn;
    wr_ack_t    ack;
    data_t      data;

    tlm = new();
    tlm.set_map(1'b0, 1'b0, 1'b0);
    data = random_data();
    txn = do_write(28'h800_0000, data, '1);
    ack.id = '0;
    ack.status = AckDecodeErr;
    expect_that(tlm.check_ack(txn, ack), "write beyond 2^27 bursts is a decode error");
    ack.status = AckOkay;
    expect_that(!tlm.check_ack(txn, ack), "decode error is not acknowledged okay");
    txn = do_read(28'hFFF_FFFF);
    expect_that(answer(txn, RspDecodeErr, '0), "read beyond capacity is a decode error");
    expect_that(!answer(txn, RspDecodeErr, data), "decode error carries zero data");
    expect_that(!answer(txn, RspOkay, '0), "decode error is not okay");
    txn = do_read(28'h000_0000);
    expect_that(answer(txn, RspOkay, '0), "decode error wrote nothing");
    txn = do_read(28'h7FF_FFFF);
    expect_that(answer(txn, RspOkay, '0), "last burst in capacity");

    tlm.set_map(1'b0, 1'b0, 1'b1);
    txn = do_read(28'hFFF_FFFF);
    expect_that(answer(txn, RspOkay, '0), "ROWS_128K covers the whole address");
    expect_that(tlm.n_decode_errors == 2, $sformatf("decode errors counted: %0d", tlm.n_decode_errors));
  endtask

  task automatic check_map();
    cpt_mcs_txn txn;
    data_t      data;

    for (int round = 0; round < 2000; round++) begin
      addr_t      addr;
      dram_addr_t location;
      bit         stream;
      bit         hash;

      addr = addr_t'($urandom());
      stream = round[0];
      hash = round[1];
      location = map_address(addr, stream, hash);
      expect_that(compose_address(location.bank, location.row, location.col, stream, hash) == addr,
                  $sformatf("map round trip of %07h (stream %0d hash %0d)", addr, stream, hash));
    end

    // Layout fields from the specification's table
    expect_that(map_address(28'h000_0600, 1'b0, 1'b0).bank == 4'hC, "row-bank-column bank group");
    expect_that(map_address(28'h000_0003, 1'b1, 1'b0).bank == 4'hC, "streaming bank group");
    expect_that(map_address(28'h000_01FC, 1'b1, 1'b0).col == 7'h7F, "streaming column");
    expect_that(map_address(28'h000_7800, 1'b0, 1'b1).bank == 4'hF, "hash of row bits 3:0");

    // The model keys the memory by DRAM location, so a map change moves addresses
    tlm = new();
    data = random_data();
    void'(do_write(compose_address(4'h4, '0, '0, 1'b0, 1'b0), data, '1));
    tlm.set_map(1'b1, 1'b0, 1'b1);
    txn = do_read(28'h000_0001);
    expect_that(answer(txn, RspOkay, data), "streaming address 1 is bank group 1, column 0");
    txn = do_read(28'h000_0200);
    expect_that(answer(txn, RspOkay, '0), "row-bank-column address of that burst moved");
  endtask

  task automatic check_timeout();
    cpt_mcs_txn txn;
    data_t      data;
    data_t      patch;
    addr_t      addr;

    tlm = new();
    addr = 28'h0000_042;
    data = random_data();
    patch = random_data();
    void'(do_write(addr, data, '1));

    tlm.allow_timeout(addr, 1'b1);
    txn = do_read(addr);
    expect_that(answer(txn, RspTimeout, '0), "time-out allowed for the address");
    expect_that(!answer(txn, RspTimeout, data), "time-out carries zero data");
    expect_that(answer(txn, RspOkay, data), "normal answer still allowed");
    txn = do_read(addr + 1);
    expect_that(!answer(txn, RspTimeout, '0), "time-out allowed for that address only");

    void'(do_write(addr, patch, 32'h00FF_00FF));
    tlm.allow_timeout(addr, 1'b0);
    txn = do_read(addr);
    expect_that(answer(txn, RspOkay, merge(data, patch, 32'h00FF_00FF)), "fill may succeed");
    expect_that(answer(txn, RspUncorr, '0), "fill may time out and poison");
    expect_that(!answer(txn, RspTimeout, '0), "flag cleared");
    void'(do_write(addr, data, '1));
    txn = do_read(addr);
    expect_that(!answer(txn, RspUncorr, '0), "full write ends the uncertainty");

    tlm.allow_timeout_all(1'b1);
    txn = do_read(28'h0ABC_DEF);
    expect_that(answer(txn, RspTimeout, '0), "time-out allowed everywhere");
    tlm.allow_timeout_all(1'b0);
    txn = do_read(28'h0ABC_DEF);
    expect_that(!answer(txn, RspTimeout, '0), "time-out refused again");
  endtask

  task automatic check_inject();
    cpt_mcs_txn txn;
    data_t      data;
    addr_t      addr;
    burst_t     beats;

    tlm = new();
    addr = 28'h0000_900;
    data = random_data();

    // One-shot, single bit: the DRAM holds a corrected burst, a forward is still clean
    tlm.inject_next_write(2, 40'h00_0400_0000);
    void'(do_write(addr, data, '1));
    txn = do_read(addr);
    expect_that(answer(txn, RspCorrected, data), "injected single bit reads corrected");
    expect_that(answer(txn, RspOkay, data), "forward from the queue reads okay");
    expect_that(!answer(txn, RspUncorr, '0), "single bit is not uncorrectable");
    tlm.settle(addr);
    txn = do_read(addr);
    expect_that(!answer(txn, RspOkay, data), "settled address reads the DRAM only");
    expect_that(answer(txn, RspOkay, data, 1'b0) == 1'b0 && answer(txn, RspCorrected, data), "settled");
    void'(do_write(addr + 1, data, '1));
    txn = do_read(addr + 1);
    expect_that(answer(txn, RspOkay, data) && !answer(txn, RspCorrected, data), "one-shot injection used up");

    // Double bit on the check byte, read back through stored_beats
    tlm.inject_next_write(7, 40'h11_0000_0000);
    void'(do_write(addr, data, '1));
    tlm.quiet();
    txn = do_read(addr);
    expect_that(answer(txn, RspUncorr, '0) && !answer(txn, RspOkay, data), "injected double bit");
    expect_that(tlm.stored_beats(addr, beats), "stored burst known");
    expect_that(beats == (ecc_encode_burst(data) ^ {40'h11_0000_0000, {7{40'h0}}}), "stored beats");

    // Continuous injection until inject_off
    tlm.inject_every_write(0, 40'h00_0000_0001);
    void'(do_write(addr, data, '1));
    void'(do_write(addr + 2, data, '1));
    tlm.inject_off();
    void'(do_write(addr + 3, data, '1));
    tlm.quiet();
    txn = do_read(addr + 2);
    expect_that(answer(txn, RspCorrected, data), "continuous injection on the second write");
    txn = do_read(addr + 3);
    expect_that(answer(txn, RspOkay, data), "no injection after inject_off");
    expect_that(tlm.n_injected == 4, $sformatf("injected writes counted: %0d", tlm.n_injected));
  endtask

  task automatic check_scrub();
    cpt_mcs_txn txn;
    data_t      data;
    addr_t      addr;

    tlm = new();
    tlm.set_scrub(1'b1);
    addr = 28'h0001_000;
    data = random_data();
    void'(do_write(addr, data, '1));
    tlm.flip(addr, 4, 40'h00_0000_1000);
    txn = do_read(addr);
    expect_that(answer(txn, RspCorrected, data) && answer(txn, RspOkay, data), "scrub may clean");

    // A second flip in the same beat is corrected if the scrub ran first
    tlm.flip(addr, 4, 40'h00_0000_0001);
    txn = do_read(addr);
    expect_that(answer(txn, RspUncorr, '0) && answer(txn, RspCorrected, data), "flip after scrub");
    expect_that(answer(txn, RspCorrected, data, 1'b1), "corrected answer prunes");
    txn = do_read(addr);
    expect_that(!answer(txn, RspUncorr, '0) && answer(txn, RspOkay, data), "scrub still may clean");
    expect_that(answer(txn, RspOkay, data, 1'b1), "okay answer keeps the cleaned state");
    txn = do_read(addr);
    expect_that(!answer(txn, RspCorrected, data), "cleaned state is clean");
  endtask

  task automatic check_reset_and_prune();
    cpt_mcs_txn txn;
    cpt_mcs_txn early;
    data_t      first;
    data_t      second;
    data_t      third;
    data_t      predicted;
    rsp_status_e status;
    addr_t      addr;

    tlm = new();
    addr = 28'h0002_345;
    first = random_data();
    second = random_data();
    third = random_data();
    void'(do_write(addr, first, '1));
    tlm.quiet();
    void'(do_write(addr, second, '1));
    void'(do_write(addr, third, 32'h0F0F_0F0F));
    tlm.set_map(1'b1, 1'b1, 1'b0);
    tlm.reset_seen();
    expect_that(!tlm.map_stream && !tlm.map_hash && tlm.map_rows_128k, "reset returns the map to its reset values");
    expect_that(!tlm.predict(addr, predicted, status), "state not certain after a reset");
    txn = do_read(addr);
    expect_that(answer(txn, RspOkay, first), "queued writes may be lost");
    expect_that(answer(txn, RspOkay, second), "partial write may be lost");
    expect_that(answer(txn, RspOkay, merge(second, third, 32'h0F0F_0F0F)), "or everything written");
    expect_that(!answer(txn, RspOkay, third), "no other data");

    // Two reads predicted at one version both prune without emptying the line
    early = do_read(addr);
    txn = do_read(addr);
    expect_that(answer(early, RspOkay, second, 1'b1) && answer(txn, RspOkay, second, 1'b1), "two pruning reads");
    txn = do_read(addr);
    expect_that(answer(txn, RspOkay, second) && !answer(txn, RspOkay, first), "state left after two prunes");
    tlm.quiet();
    tlm.reset_seen();
    void'(do_write(addr, second, '1));

    // No pruning across a write accepted after the read
    early = do_read(addr);
    void'(do_write(addr, first, '1));
    expect_that(answer(early, RspOkay, second, 1'b1), "early read answered");
    txn = do_read(addr);
    expect_that(answer(txn, RspOkay, first), "later read sees the later write");

    // Pruning to one state makes predict certain again
    tlm.quiet();
    void'(do_write(addr, ~first, 32'h0000_0001));
    tlm.reset_seen();
    expect_that(!tlm.predict(addr, predicted, status), "two states");
    txn = do_read(addr);
    expect_that(answer(txn, RspOkay, first, 1'b1), "answer prunes");
    expect_that(tlm.predict(addr, predicted, status) && predicted == first && status == RspOkay,
                "one state after pruning");
  endtask

  initial begin
    check_table();
    check_single_bits();
    check_double_bits();
    check_poison();
    check_plain();
    check_errors();
    check_decode();
    check_map();
    check_timeout();
    check_inject();
    check_scrub();
    check_reset_and_prune();

    $display("%0d checks, %0d failed", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
