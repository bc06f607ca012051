// Testbench helpers and the transaction-level reference model of the scheduler
//
// Helpers
//   map_address(addr, stream, hash) -> dram_addr_t      bank {bg, ba}, row, burst column
//   compose_address(bank, row, col, stream, hash) -> addr_t   inverse of map_address
//   is_decode_error(addr, rows_128k) -> bit
//   ecc_check_byte(data32), ecc_encode_beat(data32) -> beat_t
//   ecc_decode_beat(beat, output data32, output ecc_class_e, output syndrome)
//   ecc_encode_burst(data_t) -> burst_t
//   ecc_decode_burst(beats, output data_t, output corrected[7:0], output uncorrectable[7:0]) -> ecc_class_e
//   mask_bits(mask_t) -> data_t, random_data() -> data_t
//
// Reference model cpt_mcs_tlm (u_host.tlm; the host BFM calls accept, check_read and check_ack)
//   set_map(bit stream, bit hash, bit rows_128k)       as programmed in CTRL (reset 0, 0, 1)
//   set_scrub(bit on)                                   SCRUB_EN or SCRUB_ON_CE may write back
//   flip(addr_t addr, int beat, beat_t bits)            mirror a flip made in the rank model
//   store(addr_t addr, burst_t beats)                   mirror a burst placed in the rank model
//   allow_timeout(addr_t addr, bit allow)               read path broken on purpose for addr
//   allow_timeout_all(bit allow)                        the same for every address
//   inject_next_write(int beat, beat_t bits)            ECC_INJ one-shot on the next write burst
//   inject_every_write(int beat, beat_t bits)           ECC_INJ.CONTINUOUS, until inject_off()
//   tie_bursts(bit on)                                  the bench reports every write burst
//   write_burst(dram_key_t key, burst_t seen) -> string the burst that left on DFI; "" or a mismatch
//   settle(addr_t addr), quiet()                        no write to addr (to anything) is queued
//   reset_seen()                                        the block was reset: queued writes lost,
//                                                       map, scrub and injection back to reset values
//   lose_queued_writes()                                the first part of reset_seen alone
//   predict(addr_t addr, output data_t, output rsp_status_e) -> bit   1 when one outcome
//   stored_beats(addr_t addr, output burst_t) -> bit    1 when the stored burst is known
// Flip and store only a quiescent address. Arm an injection only with no write
// burst pending (fills and scrub write-backs included). With tie_bursts set,
// the injection goes to the burst that leaves first, found by its data among
// the states the queued writes of its address may give; reads of that address
// still owed then take the injected state, and a forward of the clean data
// stays accepted. Without it, the injection goes to the next write accepted,
// and the injected address is written again only after settle or quiet.
// Uncertainty left by allow_timeout stays after the flag clears, until a full
// write, or a read whose response rules states out.

package cpt_mcs_dv_pkg;
  import cpt_mcs_pkg::*;

  typedef logic [BeatW-1:0] beat_t;
  typedef logic [BurstBeats-1:0][BeatW-1:0] burst_t;
  typedef logic [AddrW-1:0] dram_key_t;

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------

  function automatic dram_addr_t map_address(addr_t addr, bit stream, bit hash);
    dram_addr_t location;
    logic [1:0] group;
    logic [1:0] bank;

    location.row = addr[27:11];
    if (stream) begin
      group = addr[1:0];
      bank = addr[10:9];
      location.col = addr[8:2];
    end else begin
      group = addr[10:9];
      bank = addr[8:7];
      location.col = addr[6:0];
    end

    if (hash) begin
      group ^= location.row[1:0];
      bank ^= location.row[3:2];
    end
    location.bank = {group, bank};
    return location;
  endfunction

  function automatic addr_t compose_address(bank_t bank, row_t row, col_t col, bit stream, bit hash);
    addr_t addr;
    logic [1:0] group;
    logic [1:0] bank_in_group;

    group = bank[3:2];
    bank_in_group = bank[1:0];
    if (hash) begin
      group ^= row[1:0];
      bank_in_group ^= row[3:2];
    end

    addr = '0;
    addr[27:11] = row;
    if (stream) begin
      addr[1:0] = group;
      addr[10:9] = bank_in_group;
      addr[8:2] = col;
    end else begin
      addr[10:9] = group;
      addr[8:7] = bank_in_group;
      addr[6:0] = col;
    end
    return addr;
  endfunction

  // Capacity is 2^27 bursts, or 2^28 with ROWS_128K
  function automatic bit is_decode_error(addr_t addr, bit rows_128k);
    return !rows_128k && addr[AddrW-1];
  endfunction

  // ---------------------------------------------------------------------------
  // ECC, typed in from the specification's column table
  // ---------------------------------------------------------------------------

  localparam logic [CheckW-1:0] EccColumn[BeatDataW] = '{
    8'h07, 8'h0B, 8'h13, 8'h83, 8'h0D, 8'h15, 8'h25, 8'h45,
    8'h89, 8'h51, 8'hA1, 8'hC1, 8'h0E, 8'h16, 8'h26, 8'h2A,
    8'h4A, 8'h32, 8'hA2, 8'hC2, 8'h1C, 8'h34, 8'h64, 8'hC4,
    8'h38, 8'h58, 8'h98, 8'h68, 8'hC8, 8'hB0, 8'hD0, 8'hE0
  };

  localparam logic [CheckW-1:0] PoisonPattern = 8'h03;

  function automatic logic [CheckW-1:0] ecc_check_byte(logic [BeatDataW-1:0] data);
    logic [CheckW-1:0] check;
    check = '0;
    for (int bit_index = 0; bit_index < BeatDataW; bit_index++) begin
      if (data[bit_index]) check ^= EccColumn[bit_index];
    end
    return check;
  endfunction

  function automatic beat_t ecc_encode_beat(logic [BeatDataW-1:0] data);
    return {ecc_check_byte(data), data};
  endfunction

  // A check-bit error is corrected by leaving the data as it is
  function automatic void ecc_decode_beat(input beat_t beat, output logic [BeatDataW-1:0] data,
                                          output ecc_class_e result,
                                          output logic [CheckW-1:0] syndrome);
    syndrome = beat[BeatW-1:BeatDataW] ^ ecc_check_byte(beat[BeatDataW-1:0]);
    data = beat[BeatDataW-1:0];
    result = EccOkay;
    if (syndrome == '0) return;

    result = EccUncorr;
    for (int check_index = 0; check_index < CheckW; check_index++) begin
      if (syndrome == CheckW'(1) << check_index) result = EccCorr;
    end
    for (int bit_index = 0; bit_index < BeatDataW; bit_index++) begin
      if (syndrome == EccColumn[bit_index]) begin
        result = EccCorr;
        data[bit_index] = ~data[bit_index];
      end
    end
  endfunction

  function automatic burst_t ecc_encode_burst(data_t data);
    burst_t beats;
    for (int beat = 0; beat < BurstBeats; beat++) begin
      beats[beat] = ecc_encode_beat(data[beat*BeatDataW+:BeatDataW]);
    end
    return beats;
  endfunction

  // Uncorrectable beats come back with their data as stored
  function automatic ecc_class_e ecc_decode_burst(input burst_t beats, output data_t data,
                                                  output logic [BurstBeats-1:0] corrected,
                                                  output logic [BurstBeats-1:0] uncorrectable);
    ecc_class_e        beat_result;
    logic [CheckW-1:0] syndrome;

    for (int beat = 0; beat < BurstBeats; beat++) begin
      ecc_decode_beat(beats[beat], data[beat*BeatDataW+:BeatDataW], beat_result, syndrome);
      corrected[beat] = (beat_result == EccCorr);
      uncorrectable[beat] = (beat_result == EccUncorr);
    end

    if (|uncorrectable) return EccUncorr;
    if (|corrected) return EccCorr;
    return EccOkay;
  endfunction

  // ---------------------------------------------------------------------------
  // Small helpers
  // ---------------------------------------------------------------------------

  function automatic data_t mask_bits(mask_t mask);
    data_t bits;
    for (int byte_index = 0; byte_index < MaskW; byte_index++) begin
      bits[byte_index*8+:8] = {8{mask[byte_index]}};
    end
    return bits;
  endfunction

  // Bytes carried by the beats set in beat_mask
  function automatic mask_t beat_bytes(logic [BurstBeats-1:0] beat_mask);
    mask_t bytes;
    for (int beat = 0; beat < BurstBeats; beat++) begin
      bytes[beat*4+:4] = {4{beat_mask[beat]}};
    end
    return bytes;
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int word = 0; word < DataW / 32; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model types
  // ---------------------------------------------------------------------------

  // One state the DRAM may hold for a burst address. Data of unknown bytes is
  // kept at zero before encoding, so the state stays self-consistent.
  typedef struct {
    burst_t beats;
    mask_t  known;
    bit     poisoned;
    // Host bytes of the writes that may still sit merged in the poisoned entry
    mask_t  poison_mask;
  } line_state_t;

  // One response a read may get
  typedef struct {
    rsp_status_e status;
    data_t       data;
    mask_t       known;
    int          state_index;
    bit          cleaned;
  } read_outcome_t;

  typedef class cpt_mcs_txn;

  // A host write accepted whose burst has not been seen on DFI
  class cpt_mcs_queued;
    int unsigned number;
    data_t       data;
    mask_t       mask;
    bit          timeout;
    line_state_t after[$];
  endclass

  // Model state of one DRAM burst location
  class cpt_mcs_line;
    line_state_t states[$];
    // Clean images of an injected write, which a forward from the queue still returns
    line_state_t views[$];
    // States before each write since the last quiet point, for reset_seen
    line_state_t history[$];
    bit          history_trimmed;
    bit          unknown;
    int unsigned version;
    // Writes not yet seen on DFI, oldest first, and the states ahead of them
    int unsigned   writes;
    cpt_mcs_queued queued[$];
    line_state_t   base[$];
    bit            queued_trimmed;
    // Reads owed, predicted at acceptance
    cpt_mcs_txn    readers[$];
  endclass

  // One host request, from the task call to its response
  class cpt_mcs_txn;
    host_req_t       req;
    bit              auto_id;
    longint unsigned accept_cycle;
    longint unsigned valid_cycle;
    bit              done;
    bit              lost;
    rd_rsp_t         rsp;
    wr_ack_t         ack;

    // Prediction made at acceptance
    bit              decode_err;
    ack_status_e     ack_status;
    read_outcome_t   outcomes[$];
    bit              any_ecc;
    bit              timeout_ok;
    dram_key_t       key;
    int unsigned     version;
    int unsigned     writes_before;

    function string describe_expected();
      string text;
      if (req.write) return ack_status.name();
      if (decode_err) return "RspDecodeErr data 0";
      if (any_ecc) text = "any of RspOkay, RspCorrected, RspUncorr (state lost)";
      else if (outcomes.size() == 0) text = "nothing";
      else begin
        text = outcomes[0].status.name();
        if (outcomes[0].status != RspUncorr) begin
          text = {text, $sformatf(" data %h known %h", outcomes[0].data, outcomes[0].known)};
        end
        if (outcomes.size() > 1) text = {text, $sformatf(" or %0d more", outcomes.size() - 1)};
      end
      if (timeout_ok) text = {text, " or RspTimeout"};
      return text;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  class cpt_mcs_tlm;
    // CTRL fields the model follows
    bit          map_stream = 1'b0;
    bit          map_hash = 1'b0;
    bit          map_rows_128k = 1'b1;
    bit          scrub_on = 1'b0;

    bit          timeout_all = 1'b0;
    bit          timeout_keys[dram_key_t];

    bit          inject_armed = 1'b0;
    bit          inject_every = 1'b0;
    int          inject_beat = 0;
    beat_t       inject_bits = '0;
    bit          bursts_tied = 1'b0;
    int unsigned max_queued = 64;

    int unsigned max_states = 16;
    int unsigned max_history = 64;

    cpt_mcs_line lines[dram_key_t];

    // Statistics
    int unsigned n_reads = 0;
    int unsigned n_writes = 0;
    int unsigned n_partial = 0;
    int unsigned n_decode_errors = 0;
    int unsigned n_injected = 0;
    int unsigned n_pruned = 0;
    int unsigned n_bursts = 0;
    int unsigned n_inject_lost = 0;

    function void set_map(bit stream, bit hash, bit rows_128k);
      map_stream = stream;
      map_hash = hash;
      map_rows_128k = rows_128k;
    endfunction

    function void set_scrub(bit on);
      scrub_on = on;
    endfunction

    function dram_key_t key_of(addr_t addr);
      return dram_key_t'(map_address(addr, map_stream, map_hash));
    endfunction

    function cpt_mcs_line line_of(dram_key_t key);
      line_state_t blank;
      if (!lines.exists(key)) begin
        lines[key] = new();
        blank.beats = '0;
        blank.known = '1;
        blank.poisoned = 1'b0;
        blank.poison_mask = '0;
        lines[key].states.push_back(blank);
      end
      return lines[key];
    endfunction

    // States

    function line_state_t clean_state(data_t data, mask_t known);
      line_state_t state;
      state.beats = ecc_encode_burst(data & mask_bits(known));
      state.known = known;
      state.poisoned = 1'b0;
      state.poison_mask = '0;
      return state;
    endfunction

    function line_state_t poisoned_state(data_t data, mask_t known, mask_t poison_mask);
      line_state_t state;
      state.beats = ecc_encode_burst(data & mask_bits(known));
      for (int beat = 0; beat < BurstBeats; beat++) begin
        state.beats[beat][BeatW-1:BeatDataW] ^= PoisonPattern;
      end
      state.known = known;
      state.poisoned = 1'b1;
      state.poison_mask = poison_mask;
      return state;
    endfunction

    function bit same_state(line_state_t a, line_state_t b);
      return a.beats == b.beats && a.known == b.known && a.poisoned == b.poisoned
          && a.poison_mask == b.poison_mask;
    endfunction

    // Drop duplicates; past max_states the line is marked unknown
    function void set_states(cpt_mcs_line line, line_state_t incoming[$]);
      line.states.delete();
      foreach (incoming[i]) begin
        bit seen = 1'b0;
        foreach (line.states[j]) begin
          if (same_state(incoming[i], line.states[j])) seen = 1'b1;
        end
        if (seen) continue;
        if (line.states.size() >= max_states) begin
          line.unknown = 1'b1;
          continue;
        end
        line.states.push_back(incoming[i]);
      end
    endfunction

    // Write-back of a scrub that found a corrected burst
    function line_state_t cleaned_state(line_state_t state);
      data_t                 data;
      logic [BurstBeats-1:0] corrected;
      logic [BurstBeats-1:0] uncorrectable;
      void'(ecc_decode_burst(state.beats, data, corrected, uncorrectable));
      return clean_state(data, state.known);
    endfunction

    function bit is_corrected(line_state_t state);
      data_t                 data;
      logic [BurstBeats-1:0] corrected;
      logic [BurstBeats-1:0] uncorrectable;
      return ecc_decode_burst(state.beats, data, corrected, uncorrectable) == EccCorr;
    endfunction

    // Read-modify-write of one partial write over one stored state. The fill
    // takes the corrected burst; an uncorrectable fill poisons the entry. A
    // later write that completes the mask of a poisoned entry clears the
    // poison only if it merged, which depends on whether the entry was picked
    // by then, so both states are kept.
    function void merge_partial(line_state_t state, data_t data, mask_t mask, bit timeout,
                                ref line_state_t next[$]);
      data_t                 stored;
      data_t                 merged;
      logic [BurstBeats-1:0] corrected;
      logic [BurstBeats-1:0] uncorrectable;
      ecc_class_e            result;
      mask_t                 host_bytes;

      result = ecc_decode_burst(state.beats, stored, corrected, uncorrectable);
      merged = (stored & ~mask_bits(mask)) | (data & mask_bits(mask));
      host_bytes = state.poisoned ? (state.poison_mask | mask) : mask;

      if (result != EccUncorr) begin
        next.push_back(clean_state(merged, state.known | mask));
        if (timeout) begin
          next.push_back(poisoned_state(merged, mask | (state.known & host_bytes), host_bytes));
        end
      end else begin
        next.push_back(poisoned_state(merged, (state.known & (~beat_bytes(uncorrectable) | host_bytes))
                                      | mask, host_bytes));
        if (state.poisoned && &host_bytes) begin
          next.push_back(clean_state(merged, state.known | mask));
        end
      end
    endfunction

    // Requests

    function void accept(cpt_mcs_txn txn);
      cpt_mcs_line line;

      if (txn.req.write) n_writes++;
      else n_reads++;

      txn.decode_err = is_decode_error(txn.req.addr, map_rows_128k);
      txn.ack_status = txn.decode_err ? AckDecodeErr : AckOkay;
      txn.outcomes.delete();
      if (txn.decode_err) begin
        n_decode_errors++;
        return;
      end

      txn.key = key_of(txn.req.addr);
      if (txn.req.write) begin
        write_line(line_of(txn.key), txn.key, txn.req.data, txn.req.mask);
      end else begin
        predict_read(txn);
        if (bursts_tied) register_read(line_of(txn.key), txn);
      end
    endfunction

    function void write_line(cpt_mcs_line line, dram_key_t key, data_t data, mask_t mask);
      line_state_t next[$];
      bit          timeout;

      if (!line.history_trimmed) begin
        if (line.history.size() + line.states.size() > max_history) begin
          line.history_trimmed = 1'b1;
          line.history.delete();
        end else begin
          foreach (line.states[i]) line.history.push_back(line.states[i]);
        end
      end
      line.version++;
      line.views.delete();

      timeout = timeout_all || timeout_keys.exists(key);
      if (bursts_tied) queue_write(line, data, mask, timeout);
      if (&mask) begin
        next.push_back(clean_state(data, '1));
        line.unknown = 1'b0;
      end else begin
        n_partial++;
        foreach (line.states[i]) merge_partial(line.states[i], data, mask, timeout, next);
      end

      if (inject_armed && !bursts_tied) begin
        foreach (next[i]) begin
          line.views.push_back(next[i]);
          next[i].beats[inject_beat] ^= inject_bits;
        end
        inject_armed = inject_every;
        n_injected++;
      end
      set_states(line, next);
      if (bursts_tied) line.queued[$].after = line.states;
    endfunction

    function void queue_write(cpt_mcs_line line, data_t data, mask_t mask, bit timeout);
      cpt_mcs_queued entry;
      if (line.queued.size() == 0) line.base = line.states;
      if (line.queued.size() >= max_queued) begin
        line.base = line.queued[0].after;
        void'(line.queued.pop_front());
        line.queued_trimmed = 1'b1;
      end
      line.writes++;
      entry = new();
      entry.number = line.writes;
      entry.data = data;
      entry.mask = mask;
      entry.timeout = timeout;
      line.queued.push_back(entry);
    endfunction

    // Write bursts seen on DFI

    function void register_read(cpt_mcs_line line, cpt_mcs_txn txn);
      if (line.readers.size() >= 8) begin
        cpt_mcs_txn kept[$];
        foreach (line.readers[r]) if (!line.readers[r].done) kept.push_back(line.readers[r]);
        line.readers = kept;
      end
      line.readers.push_back(txn);
    endfunction

    function void tie_bursts(bit on);
      bursts_tied = on;
    endfunction

    function line_state_t inject_state(line_state_t state);
      state.beats[inject_beat] ^= inject_bits;
      return state;
    endfunction

    // Bytes the state does not know were zero before encoding, so only their
    // data bits are left out, and the check byte of a beat that has any
    function bit burst_matches(line_state_t state, burst_t seen, bit injected);
      burst_t expected;
      data_t  known_bits;
      expected = injected ? inject_state(state).beats : state.beats;
      known_bits = mask_bits(state.known);
      for (int beat = 0; beat < BurstBeats; beat++) begin
        beat_t care;
        care = {{CheckW{&state.known[beat*4+:4]}}, known_bits[beat*BeatDataW+:BeatDataW]};
        if (((expected[beat] ^ seen[beat]) & care) != '0) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Index of the oldest queued write whose states hold the burst, -1 for
    // a scrub write-back of the stored burst, -2 for none and -3 when
    // several writes match
    function int find_burst(cpt_mcs_line line, burst_t seen, bit injected, output line_state_t state);
      int          found;
      line_state_t base[$];
      found = -2;
      base = line.queued.size() != 0 ? line.base : line.states;
      if (scrub_on) begin
        foreach (base[i]) begin
          if (is_corrected(base[i]) && burst_matches(cleaned_state(base[i]), seen, injected)) begin
            state = cleaned_state(base[i]);
            found = -1;
          end
        end
      end
      foreach (line.queued[j]) begin
        foreach (line.queued[j].after[i]) begin
          if (burst_matches(line.queued[j].after[i], seen, injected)) begin
            if (found != -2 && found != j) return -3;
            state = line.queued[j].after[i];
            found = j;
          end
        end
      end
      return found;
    endfunction

    // Queued writes behind the injected burst, taken again over its state
    function void replay(cpt_mcs_line line, line_state_t start);
      line_state_t current[$];
      current.push_back(start);
      foreach (line.queued[j]) begin
        line_state_t next[$];
        if (&line.queued[j].mask) begin
          next.push_back(clean_state(line.queued[j].data, '1));
        end else begin
          foreach (current[i]) begin
            merge_partial(current[i], line.queued[j].data, line.queued[j].mask,
                          line.queued[j].timeout, next);
          end
        end
        line.queued[j].after = next;
        current = next;
      end
      set_states(line, current);
    endfunction

    // Owed reads accepted behind the injected write read the DRAM after its
    // burst, or take the clean data from the queue, so both stay accepted
    function void repredict(cpt_mcs_line line, int unsigned first_number, line_state_t start);
      cpt_mcs_txn kept[$];
      foreach (line.readers[r]) begin
        cpt_mcs_txn  txn;
        line_state_t states[$];
        txn = line.readers[r];
        if (txn.done) continue;
        kept.push_back(txn);
        if (txn.writes_before < first_number || txn.any_ecc) continue;
        states.push_back(start);
        foreach (line.queued[j]) if (line.queued[j].number <= txn.writes_before) states = line.queued[j].after;
        foreach (txn.outcomes[i]) txn.outcomes[i].state_index = -1;
        foreach (states[i]) add_outcomes(txn, states[i], -1);
      end
      line.readers = kept;
    endfunction

    function string write_burst(dram_key_t key, burst_t seen);
      cpt_mcs_line line;
      line_state_t state;
      int          found;
      int unsigned first_number;

      if (!bursts_tied) return "";
      n_bursts++;
      line = line_of(key);
      found = find_burst(line, seen, inject_armed, state);

      if (!inject_armed) begin
        if (found >= 0) repeat (found + 1) void'(line.queued.pop_front());
        if (line.queued.size() == 0) begin
          line.base.delete();
          line.queued_trimmed = 1'b0;
          if (found >= 0) line.views.delete();
        end
        return "";
      end

      inject_armed = inject_every;
      n_injected++;
      line.version++;
      if (found < -1) begin
        n_inject_lost++;
        line.queued.delete();
        line.base.delete();
        if (found == -3 || line.queued_trimmed || line.unknown) begin
          line.unknown = 1'b1;
          return "";
        end
        line.unknown = 1'b1;
        return $sformatf("injected burst to bank %0d row %05h column %02h matches no write the model holds for it",
                         key[AddrW-1-:BankW], key[ColW+:RowW], key[ColW-1:0]);
      end

      // Reads accepted later may still take the clean data of a write
      // queued behind the burst from the queue
      first_number = found >= 0 ? line.queued[found].number : 0;
      line.views.delete();
      foreach (line.queued[j]) begin
        if (j > found) foreach (line.queued[j].after[i]) line.views.push_back(line.queued[j].after[i]);
      end
      repeat (found + 1) void'(line.queued.pop_front());
      state = inject_state(state);
      replay(line, state);
      line.base.delete();
      if (line.queued.size() != 0) line.base.push_back(state);
      repredict(line, first_number, state);
      return "";
    endfunction

    function void add_outcomes(cpt_mcs_txn txn, line_state_t state, int state_index);
      read_outcome_t         outcome;
      logic [BurstBeats-1:0] corrected;
      logic [BurstBeats-1:0] uncorrectable;
      ecc_class_e            result;

      result = ecc_decode_burst(state.beats, outcome.data, corrected, uncorrectable);
      outcome.known = state.known;
      outcome.state_index = state_index;
      outcome.cleaned = 1'b0;
      case (result)
        EccOkay: outcome.status = RspOkay;
        EccCorr: outcome.status = RspCorrected;
        default: begin
          outcome.status = RspUncorr;
          outcome.known = '0;
        end
      endcase
      txn.outcomes.push_back(outcome);

      if (result == EccCorr && scrub_on) begin
        outcome.status = RspOkay;
        outcome.cleaned = 1'b1;
        txn.outcomes.push_back(outcome);
      end
    endfunction

    function void predict_read(cpt_mcs_txn txn);
      cpt_mcs_line line;
      line_state_t blank;

      txn.timeout_ok = timeout_all || timeout_keys.exists(txn.key);
      if (!lines.exists(txn.key)) begin
        blank.beats = '0;
        blank.known = '1;
        blank.poisoned = 1'b0;
        blank.poison_mask = '0;
        add_outcomes(txn, blank, -1);
        return;
      end

      line = lines[txn.key];
      txn.version = line.version;
      txn.writes_before = line.writes;
      txn.any_ecc = line.unknown;
      foreach (line.states[i]) add_outcomes(txn, line.states[i], i);
      foreach (line.views[i]) add_outcomes(txn, line.views[i], -1);
    endfunction

    function bit outcome_matches(read_outcome_t outcome, rd_rsp_t rsp);
      data_t known_bits;
      if (rsp.status !== outcome.status) return 1'b0;
      if (outcome.status == RspUncorr) return 1'b1;
      known_bits = mask_bits(outcome.known);
      return (rsp.data & known_bits) === (outcome.data & known_bits);
    endfunction

    // Checks one read response against the prediction of txn. With may_prune
    // set (only one read of that id is owed) and no write or flip to the
    // address since acceptance, states the response rules out are dropped.
    function bit check_read(cpt_mcs_txn txn, rd_rsp_t rsp, bit may_prune);
      bit          matched[int];
      bit          cleaned[int];
      bit          view_matched;
      bit          any_match;
      cpt_mcs_line line;
      line_state_t kept[$];

      if (txn.decode_err) return rsp.status === RspDecodeErr && rsp.data === '0;

      if (rsp.status === RspTimeout) begin
        return (txn.timeout_ok || timeout_all || timeout_keys.exists(txn.key)) && rsp.data === '0;
      end

      if (txn.any_ecc) return rsp.status inside {RspOkay, RspCorrected, RspUncorr};

      any_match = 1'b0;
      view_matched = 1'b0;
      foreach (txn.outcomes[i]) begin
        if (!outcome_matches(txn.outcomes[i], rsp)) continue;
        any_match = 1'b1;
        if (txn.outcomes[i].state_index < 0) view_matched = 1'b1;
        else if (txn.outcomes[i].cleaned) cleaned[txn.outcomes[i].state_index] = 1'b1;
        else matched[txn.outcomes[i].state_index] = 1'b1;
      end
      if (!any_match || !may_prune || view_matched) return any_match;

      line = lines.exists(txn.key) ? lines[txn.key] : null;
      if (line == null || line.version != txn.version || line.unknown) return 1'b1;

      foreach (line.states[i]) begin
        if (matched.exists(i)) kept.push_back(line.states[i]);
        if (cleaned.exists(i)) kept.push_back(cleaned_state(line.states[i]));
      end
      // Other reads predicted at this version index the old list, so they must not prune
      if (kept.size() != 0 && (kept.size() != line.states.size() || cleaned.size() != 0)) begin
        n_pruned++;
        line.version++;
        set_states(line, kept);
      end
      return 1'b1;
    endfunction

    function bit check_ack(cpt_mcs_txn txn, wr_ack_t ack);
      return ack.status === txn.ack_status;
    endfunction

    // Test controls

    // The test flips on a quiescent address, so nothing of it is queued
    function void flip(addr_t addr, int beat, beat_t bits);
      cpt_mcs_line line;
      line_state_t next[$];

      line = line_of(key_of(addr));
      line.version++;
      line.views.delete();
      line.history.delete();
      line.history_trimmed = 1'b0;
      forget_queue(line);
      foreach (line.states[i]) begin
        next.push_back(line.states[i]);
        if (scrub_on && is_corrected(line.states[i])) next.push_back(cleaned_state(line.states[i]));
      end
      foreach (next[i]) begin
        next[i].beats[beat] ^= bits;
        next[i].poison_mask = '0;
      end
      set_states(line, next);
    endfunction

    function void store(addr_t addr, burst_t beats);
      cpt_mcs_line line;
      line_state_t state;
      line_state_t next[$];

      line = line_of(key_of(addr));
      line.version++;
      line.views.delete();
      line.history.delete();
      line.history_trimmed = 1'b0;
      forget_queue(line);
      line.unknown = 1'b0;
      state.beats = beats;
      state.known = '1;
      state.poisoned = 1'b0;
      state.poison_mask = '0;
      next.push_back(state);
      set_states(line, next);
    endfunction

    function void allow_timeout(addr_t addr, bit allow);
      if (allow) timeout_keys[key_of(addr)] = 1'b1;
      else timeout_keys.delete(key_of(addr));
    endfunction

    function void allow_timeout_all(bit allow);
      timeout_all = allow;
      if (!allow) timeout_keys.delete();
    endfunction

    function void inject_next_write(int beat, beat_t bits);
      inject_armed = 1'b1;
      inject_every = 1'b0;
      inject_beat = beat;
      inject_bits = bits;
    endfunction

    function void inject_every_write(int beat, beat_t bits);
      inject_armed = 1'b1;
      inject_every = 1'b1;
      inject_beat = beat;
      inject_bits = bits;
    endfunction

    function void inject_off();
      inject_armed = 1'b0;
      inject_every = 1'b0;
    endfunction

    function void forget_queue(cpt_mcs_line line);
      line.queued.delete();
      line.base.delete();
      line.queued_trimmed = 1'b0;
      line.readers.delete();
    endfunction

    function void settle(addr_t addr);
      dram_key_t key;
      key = key_of(addr);
      if (!lines.exists(key)) return;
      forget_queue(lines[key]);
      lines[key].views.delete();
      foreach (lines[key].states[i]) lines[key].states[i].poison_mask = '0;
    endfunction

    function void quiet();
      foreach (lines[key]) begin
        forget_queue(lines[key]);
        lines[key].views.delete();
        lines[key].history.delete();
        lines[key].history_trimmed = 1'b0;
        foreach (lines[key].states[i]) lines[key].states[i].poison_mask = '0;
      end
    endfunction

    // Writes still queued at the reset are lost, so an address may hold the
    // state before any of its writes since the last quiet point
    function void lose_queued_writes();
      foreach (lines[key]) begin
        cpt_mcs_line line;
        line_state_t incoming[$];

        line = lines[key];
        line.version++;
        line.views.delete();
        forget_queue(line);
        if (line.history_trimmed) line.unknown = 1'b1;
        incoming = line.history;
        foreach (line.states[i]) incoming.push_back(line.states[i]);
        foreach (incoming[i]) incoming[i].poison_mask = '0;
        set_states(line, incoming);
        line.history.delete();
        line.history_trimmed = 1'b0;
      end
    endfunction

    // CTRL and ECC_INJ take their reset values too
    function void reset_seen();
      lose_queued_writes();
      set_map(1'b0, 1'b0, 1'b1);
      scrub_on = 1'b0;
      inject_off();
    endfunction

    // Queries

    function bit predict(addr_t addr, output data_t data, output rsp_status_e status);
      cpt_mcs_txn txn;
      if (is_decode_error(addr, map_rows_128k)) begin
        data = '0;
        status = RspDecodeErr;
        return 1'b1;
      end
      txn = new();
      txn.req = '0;
      txn.req.addr = addr;
      txn.key = key_of(addr);
      predict_read(txn);
      data = txn.outcomes[0].data;
      status = txn.outcomes[0].status;
      return !txn.any_ecc && txn.outcomes.size() == 1;
    endfunction

    function bit stored_beats(addr_t addr, output burst_t beats);
      dram_key_t key;
      key = key_of(addr);
      if (!lines.exists(key)) begin
        beats = '0;
        return 1'b1;
      end
      beats = lines[key].states[0].beats;
      return !lines[key].unknown && lines[key].states.size() == 1 && lines[key].views.size() == 0
          && &lines[key].states[0].known;
    endfunction
  endclass

endpackage
