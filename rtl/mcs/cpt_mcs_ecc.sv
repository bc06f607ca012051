// ECC unit of the scheduler
//
// Eight beat encoders protect the write data on its way from the queue to the
// DFI unit, and add the poison pattern and the firmware's injected flips after
// the check byte. Eight beat decoders take each realigned read burst through a
// syndrome stage and a correction stage, where the burst is classified. The
// error log and counts sit one register stage further on, off the decode path.

module cpt_mcs_ecc
  import cpt_mcs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Write path
    input  logic                              wdata_valid_i,
    input  data_t                             wdata_i,
    input  logic                              wdata_poison_i,
    output logic                              enc_valid_o,
    output logic  [BurstBeats-1:0][BeatW-1:0] enc_beats_o,
    output logic                              inj_done_o,

    // Read path
    input  rd_burst_t  rd_burst_i,
    output dec_burst_t dec_o,
    output logic       rsp_port_busy_o,

    // Scrub request for a corrected host read
    output logic  ce_valid_o,
    output addr_t ce_addr_o,

    // Log
    input  logic        ecc_clear_i,
    output ecc_status_t ecc_status_o,
    output logic        ev_ce_o,
    output logic        ev_ue_o
);

  `include "cpt_mcs_assert.svh"

  localparam int unsigned BeatIdxW = $clog2(BurstBeats);

  typedef logic [BeatIdxW-1:0] beat_idx_t;

  // Lowest set beat of a flag vector
  function automatic beat_idx_t lowest_beat(logic [BurstBeats-1:0] flags);
    beat_idx_t index;
    index = '0;
    for (int beat = BurstBeats - 1; beat >= 0; beat--) begin
      if (flags[beat]) index = beat_idx_t'(beat);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Encoders
  // ---------------------------------------------------------------------------

  logic                             inject;
  logic [BurstBeats-1:0][BeatW-1:0] inj_flip;
  logic                             enc_valid_q;
  logic                             inj_done_q;

  // The register block clears ENABLE on inj_done_o, so cfg_i.inj_en still
  // reads set for one cycle after a one-shot injection. We mask that cycle to
  // keep a burst right behind from being injected a second time.
  assign inject = wdata_valid_i && cfg_i.inj_en && !inj_done_q;

  for (genvar beat = 0; beat < BurstBeats; beat++) begin : g_enc
    assign inj_flip[beat] = inject && cfg_i.inj_beat == beat_idx_t'(beat) ? cfg_i.inj_bits : '0;

    cpt_mcs_ecc_enc u_enc (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (wdata_valid_i),
        .data_i  (wdata_i[beat*BeatDataW+:BeatDataW]),
        .poison_i(wdata_poison_i),
        .flip_i  (inj_flip[beat]),
        .beat_o  (enc_beats_o[beat])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_valid_q <= 1'b0;
      inj_done_q  <= 1'b0;
    end else begin
      enc_valid_q <= wdata_valid_i;
      inj_done_q  <= inject && !cfg_i.inj_continuous;
    end
  end

  assign enc_valid_o = enc_valid_q;
  assign inj_done_o  = inj_done_q;

  // ---------------------------------------------------------------------------
  // Decoder stage 1: syndromes
  // ---------------------------------------------------------------------------

  logic                                s1_valid_q;
  logic                                s1_timeout_q;
  rd_tag_t                             s1_tag_q;
  logic    [BurstBeats-1:0][BeatW-1:0] dec_beats;

  // A time-out answer carries no data. A zero beat is a clean codeword, so
  // it leaves stage 2 as an okay burst of zero data.
  assign dec_beats = rd_burst_i.timeout ? '0 : rd_burst_i.beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_timeout_q <= 1'b0;
      s1_tag_q     <= '0;
    end else begin
      s1_valid_q <= rd_burst_i.valid;
      if (rd_burst_i.valid) begin
        s1_timeout_q <= rd_burst_i.timeout;
        s1_tag_q     <= rd_burst_i.tag;
      end
    end
  end

  assign rsp_port_busy_o = s1_valid_q && s1_tag_q.kind == RdHost;

  // ---------------------------------------------------------------------------
  // Decoder stage 2: correction and class
  // ---------------------------------------------------------------------------

  logic       [BurstBeats-1:0][CheckW-1:0] beat_syndrome;
  data_t                                   beat_data;
  logic       [BurstBeats-1:0]             beat_corr;
  logic       [BurstBeats-1:0]             beat_uncorr;
  ecc_class_e                              burst_class;
  dec_burst_t                              dec_q;

  for (genvar beat = 0; beat < BurstBeats; beat++) begin : g_dec
    cpt_mcs_ecc_dec u_dec (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .load_i    (rd_burst_i.valid),
        .beat_i    (dec_beats[beat]),
        .syndrome_o(beat_syndrome[beat]),
        .data_o    (beat_data[beat*BeatDataW+:BeatDataW]),
        .corr_o    (beat_corr[beat]),
        .uncorr_o  (beat_uncorr[beat])
    );
  end

  always_comb begin
    if (|beat_uncorr) begin
      burst_class = EccUncorr;
    end else if (|beat_corr) begin
      burst_class = EccCorr;
    end else begin
      burst_class = EccOkay;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q <= '0;
    end else begin
      dec_q.valid <= s1_valid_q;
      if (s1_valid_q) begin
        dec_q.timeout     <= s1_timeout_q;
        dec_q.tag         <= s1_tag_q;
        dec_q.data        <= beat_data;
        dec_q.class_      <= burst_class;
        dec_q.syndrome    <= beat_syndrome;
        dec_q.beat_corr   <= beat_corr;
        dec_q.beat_uncorr <= beat_uncorr;
      end
    end
  end

  assign dec_o = dec_q;

  // ---------------------------------------------------------------------------
  // Log, counts and events
  // ---------------------------------------------------------------------------

  logic        log_ce;
  logic        log_ue;
  beat_idx_t   ce_beat;
  beat_idx_t   ue_beat;
  ecc_log_t    ce_record;
  ecc_log_t    ue_record;
  ecc_status_t status_d;
  ecc_status_t status_q;
  logic        ev_ce_q;
  logic        ev_ue_q;
  logic        ce_valid_q;
  addr_t       ce_addr_q;

  assign log_ce  = dec_q.valid && !dec_q.timeout && dec_q.class_ == EccCorr;
  assign log_ue  = dec_q.valid && !dec_q.timeout && dec_q.class_ == EccUncorr;
  assign ce_beat = lowest_beat(dec_q.beat_corr);
  assign ue_beat = lowest_beat(dec_q.beat_uncorr);

  always_comb begin
    ce_record          = '0;
    ce_record.valid    = 1'b1;
    ce_record.addr     = dec_q.tag.addr;
    ce_record.beat     = ce_beat;
    ce_record.syndrome = dec_q.syndrome[ce_beat];
    ue_record          = '0;
    ue_record.valid    = 1'b1;
    ue_record.addr     = dec_q.tag.addr;
    ue_record.beat     = ue_beat;
    ue_record.syndrome = dec_q.syndrome[ue_beat];
  end

  // An error in the cycle of ECC_CLEAR is kept, as the first of the new log
  always_comb begin
    status_d = status_q;
    if (ecc_clear_i) begin
      status_d.ce_first = '0;
      status_d.ce_last  = '0;
      status_d.ue_first = '0;
      status_d.ue_last  = '0;
    end

    if (log_ce) begin
      if (!status_d.ce_first.valid) status_d.ce_first = ce_record;
      status_d.ce_last = ce_record;
      if (status_q.ce_count != '1) status_d.ce_count = status_q.ce_count + 1'b1;
    end

    if (log_ue) begin
      if (!status_d.ue_first.valid) status_d.ue_first = ue_record;
      status_d.ue_last = ue_record;
      if (status_q.ue_count != '1) status_d.ue_count = status_q.ue_count + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q   <= '0;
      ev_ce_q    <= 1'b0;
      ev_ue_q    <= 1'b0;
      ce_valid_q <= 1'b0;
      ce_addr_q  <= '0;
    end else begin
      status_q   <= status_d;
      ev_ce_q    <= log_ce;
      ev_ue_q    <= log_ue;
      ce_valid_q <= log_ce && dec_q.tag.kind == RdHost && cfg_i.scrub_on_ce;
      if (log_ce) ce_addr_q <= dec_q.tag.addr;
    end
  end

  assign ecc_status_o = status_q;
  assign ev_ce_o      = ev_ce_q;
  assign ev_ue_o      = ev_ue_q;
  assign ce_valid_o   = ce_valid_q;
  assign ce_addr_o    = ce_addr_q;

  // The unit reads only the injection fields and SCRUB_ON_CE
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Write path timing
  `CPT_MCS_ASSERT(EncValidFollows, wdata_valid_i |=> enc_valid_o)
  `CPT_MCS_ASSERT(EncIdleFollows, !wdata_valid_i |=> !enc_valid_o)
  `CPT_MCS_ASSERT(InjDoneIsOneShot, inj_done_o |-> $past
                                    (cfg_i.inj_en && !cfg_i.inj_continuous && wdata_valid_i))
  `CPT_MCS_ASSERT(InjDoneNotTwice, inj_done_o |=> !inj_done_o)

  // Decoder pipeline
  `CPT_MCS_ASSERT(DecTwoStages, rd_burst_i.valid |=> ##1 dec_o.valid)
  `CPT_MCS_ASSERT(DecNothingInvented, !rd_burst_i.valid |=> ##1 !dec_o.valid)
  `CPT_MCS_ASSERT(RspPortBusyAhead, rsp_port_busy_o |=> dec_o.valid && dec_o.tag.kind == RdHost)
  `CPT_MCS_ASSERT(
      DecTimeoutUnclassified,
      dec_o.valid && dec_o.timeout |-> dec_o.class_ == EccOkay && dec_o.data == '0 && dec_o.beat_corr == '0 && dec_o.beat_uncorr == '0)
  `CPT_MCS_ASSERT(
      DecClassMatchesBeats,
      dec_o.valid |-> (dec_o.class_ == EccUncorr) == (dec_o.beat_uncorr != '0) && (dec_o.class_ == EccOkay) == (dec_o.beat_corr == '0 && dec_o.beat_uncorr == '0))

  // Log
  `CPT_MCS_ASSERT(CeRequestNeedsCe, ce_valid_o |-> ev_ce_o)
  `CPT_MCS_ASSERT(OneClassPerBurst, !(ev_ce_o && ev_ue_o))
  `CPT_MCS_ASSERT(CeCountNeverFalls, ecc_status_o.ce_count >= $past(ecc_status_o.ce_count))
  `CPT_MCS_ASSERT(UeCountNeverFalls, ecc_status_o.ue_count >= $past(ecc_status_o.ue_count))

  `CPT_MCS_ASSERT_KNOWN(EncValidKnown, enc_valid_o)
  `CPT_MCS_ASSERT_KNOWN(DecValidKnown, dec_o.valid)
  `CPT_MCS_ASSERT_KNOWN(RspPortBusyKnown, rsp_port_busy_o)
  `CPT_MCS_ASSERT_KNOWN(EccEventsKnown, {ev_ce_o, ev_ue_o, ce_valid_o, inj_done_o})

  `CPT_MCS_COVER(CoverCorrected, ev_ce_o)
  `CPT_MCS_COVER(CoverUncorrectable, ev_ue_o)
  `CPT_MCS_COVER(CoverTimeoutAnswer, dec_o.valid && dec_o.timeout)
  `CPT_MCS_COVER(CoverBackToBackBursts, dec_o.valid && $past(dec_o.valid))

endmodule
