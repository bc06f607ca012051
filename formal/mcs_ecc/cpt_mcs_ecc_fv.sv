// ECC unit: write path encoders into the read path decoders, up to two flipped bits a beat

module cpt_mcs_ecc_fv
  import cpt_mcs_pkg::*;
(
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input cfg_t                                  cfg_i,
  input logic                                  wdata_valid_i,
  input data_t                                 wdata_i,
  input logic                                  wdata_poison_i,
  input logic                                  timeout_i,
  input rd_tag_t                               tag_i,
  input logic                                  ecc_clear_i,
  input logic [BurstBeats-1:0][1:0]            flips_i,
  input logic [BurstBeats-1:0][5:0]            first_i,
  input logic [BurstBeats-1:0][5:0]            second_i
);

  typedef logic [BurstBeats-1:0][BeatW-1:0] beats_t;
  typedef logic [BurstBeats-1:0][1:0]       counts_t;

  logic        enc_valid;
  beats_t      enc_beats;
  logic        inj_done;
  rd_burst_t   rd_burst;
  dec_burst_t  dec;
  logic        rsp_port_busy;
  logic        ce_valid;
  addr_t       ce_addr;
  ecc_status_t ecc_status;
  logic        ev_ce;
  logic        ev_ue;

  cpt_mcs_ecc u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .wdata_valid_i  (wdata_valid_i),
    .wdata_i        (wdata_i),
    .wdata_poison_i (wdata_poison_i),
    .enc_valid_o    (enc_valid),
    .enc_beats_o    (enc_beats),
    .inj_done_o     (inj_done),
    .rd_burst_i     (rd_burst),
    .dec_o          (dec),
    .rsp_port_busy_o(rsp_port_busy),
    .ce_valid_o     (ce_valid),
    .ce_addr_o      (ce_addr),
    .ecc_clear_i    (ecc_clear_i),
    .ecc_status_o   (ecc_status),
    .ev_ce_o        (ev_ce),
    .ev_ue_o        (ev_ue)
  );

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Errors come from the harness between the encoders and the decoders, so
  // the firmware injection is kept off
  always_comb begin
    assume (!cfg_i.inj_en);
  end

  // Error pattern of each beat: none, one or two distinct bits
  beats_t errors;

  always_comb begin
    for (int unsigned b = 0; b < BurstBeats; b++) begin
      assume (flips_i[b] <= 2'd2);
      assume (first_i[b] < 6'(BeatW));
      assume (second_i[b] < 6'(BeatW));
      assume (first_i[b] != second_i[b]);
      errors[b] = '0;
      if (flips_i[b] != 2'd0) begin
        errors[b][first_i[b]] = 1'b1;
      end
      if (flips_i[b] == 2'd2) begin
        errors[b][second_i[b]] = 1'b1;
      end
    end
  end

  // Every encoded burst goes straight back through the read path
  always_comb begin
    rd_burst         = '0;
    rd_burst.valid   = enc_valid;
    rd_burst.timeout = timeout_i;
    rd_burst.tag     = tag_i;
    rd_burst.beats   = enc_beats ^ errors;
  end

  // Expected values, one stage per register of the unit
  logic    enc_valid_q;
  data_t   enc_data_q;
  logic    enc_poison_q;
  logic    s1_valid_q;
  data_t   s1_data_q;
  logic    s1_poison_q;
  logic    s1_timeout_q;
  counts_t s1_flips_q;
  logic    s2_valid_q;
  data_t   s2_data_q;
  logic    s2_poison_q;
  logic    s2_timeout_q;
  counts_t s2_flips_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_valid_q <= 1'b0;
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
    end else begin
      enc_valid_q <= wdata_valid_i;
      s1_valid_q  <= enc_valid_q;
      s2_valid_q  <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    enc_data_q   <= wdata_i;
    enc_poison_q <= wdata_poison_i;
    s1_data_q    <= enc_data_q;
    s1_poison_q  <= enc_poison_q;
    s1_timeout_q <= timeout_i;
    s1_flips_q   <= flips_i;
    s2_data_q    <= s1_data_q;
    s2_poison_q  <= s1_poison_q;
    s2_timeout_q <= s1_timeout_q;
    s2_flips_q   <= s1_flips_q;
  end

  // Expected class of the burst
  logic       any_corr;
  logic       any_uncorr;
  ecc_class_e exp_class;

  always_comb begin
    any_corr   = 1'b0;
    any_uncorr = 1'b0;
    for (int unsigned b = 0; b < BurstBeats; b++) begin
      if (s2_poison_q || s2_flips_q[b] == 2'd2) begin
        any_uncorr = 1'b1;
      end else if (s2_flips_q[b] == 2'd1) begin
        any_corr = 1'b1;
      end
    end
    if (any_uncorr) begin
      exp_class = EccUncorr;
    end else if (any_corr) begin
      exp_class = EccCorr;
    end else begin
      exp_class = EccOkay;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni && !init_q) begin
      // Encoder against the code table, poison pattern on the check byte
      assert (enc_valid == enc_valid_q);
      if (enc_valid) begin
        for (int unsigned b = 0; b < BurstBeats; b++) begin
          assert (enc_beats[b][BeatDataW-1:0] == enc_data_q[b*BeatDataW+:BeatDataW]);
          assert (enc_beats[b][BeatW-1:BeatDataW] ==
                  (ecc_check(enc_data_q[b*BeatDataW+:BeatDataW]) ^
                   (enc_poison_q ? PoisonCheck : '0)));
        end
      end

      // Two stages to the decoded burst
      assert (dec.valid == s2_valid_q);

      if (dec.valid && dec.timeout) begin
        assert (dec.data == '0);
        assert (dec.class_ == EccOkay);
        assert (dec.beat_corr == '0);
        assert (dec.beat_uncorr == '0);
      end

      if (dec.valid && !dec.timeout) begin
        // Poison with flips on top is more than two errors, so no class is promised
        if (!s2_poison_q || s2_flips_q == '0) begin
          assert (dec.class_ == exp_class);
        end
        for (int unsigned b = 0; b < BurstBeats; b++) begin
          if (!s2_poison_q && s2_flips_q[b] == 2'd0) begin
            // Clean beat passes unchanged
            assert (dec.data[b*BeatDataW+:BeatDataW] == s2_data_q[b*BeatDataW+:BeatDataW]);
            assert (dec.syndrome[b] == '0);
            assert (!dec.beat_corr[b]);
            assert (!dec.beat_uncorr[b]);
          end
          if (!s2_poison_q && s2_flips_q[b] == 2'd1) begin
            // Single error corrected to the encoded data
            assert (dec.data[b*BeatDataW+:BeatDataW] == s2_data_q[b*BeatDataW+:BeatDataW]);
            assert (dec.beat_corr[b]);
            assert (!dec.beat_uncorr[b]);
          end
          if (!s2_poison_q && s2_flips_q[b] == 2'd2) begin
            // Double error flagged
            assert (dec.beat_uncorr[b]);
            assert (!dec.beat_corr[b]);
          end
          if (s2_poison_q && s2_flips_q[b] == 2'd0) begin
            // Poisoned beat reads uncorrectable
            assert (dec.beat_uncorr[b]);
            assert (!dec.beat_corr[b]);
          end
        end
      end
    end
  end

  // The decoder on its own: clean beats pass, a correction gives a codeword,
  // an even syndrome is uncorrectable. Checked on beat 0 only, since every
  // beat has the same decoder and the proof grows with each copy.
  for (genvar b = 0; b < 1; b++) begin : g_beat
    logic [CheckW-1:0]    syndrome;
    logic [BeatDataW-1:0] data_in;
    logic [BeatDataW-1:0] data_out;
    logic [CheckW-1:0]    check_fix;

    assign syndrome  = u_dut.g_dec[b].u_dec.syndrome_q;
    assign data_in   = u_dut.g_dec[b].u_dec.data_q;
    assign data_out  = u_dut.g_dec[b].u_dec.data_o;
    assign check_fix = u_dut.g_dec[b].u_dec.check_match;

    always_comb begin
      if (rst_ni && !init_q) begin
        if (syndrome == '0) begin
          assert (data_out == data_in);
        end
        if (u_dut.g_dec[b].u_dec.corr_o) begin
          assert (ecc_check(data_out) == (ecc_check(data_in) ^ syndrome ^ check_fix));
        end
        if (syndrome != '0 && !(^syndrome)) begin
          assert (u_dut.g_dec[b].u_dec.uncorr_o);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni && !init_q) begin
      cover (dec.valid && !dec.timeout && dec.class_ == EccCorr && !s2_poison_q);
      cover (dec.valid && !dec.timeout && dec.class_ == EccUncorr && !s2_poison_q);
      cover (dec.valid && !dec.timeout && dec.class_ == EccUncorr && s2_poison_q &&
             s2_flips_q == '0);
      cover (dec.valid && !dec.timeout && dec.beat_corr == '1);
      cover (ev_ce && ce_valid);
      cover (ev_ue);
    end
  end

endmodule
