// Response unit check: slot credits, completion order, data,
// bypass latency, backpressure and the longest latency
module tb_cpt_mcs_resp;
  import cpt_mcs_pkg::*;

  logic clk = 0, rst_n = 0;
  always #1 clk = ~clk;
  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  col_cmd_t col_issue;
  logic fwd_valid; slot_idx_t fwd_slot; id_t fwd_id; rsp_status_e fwd_status; data_t fwd_data; stamp_t fwd_stamp;
  dec_burst_t dec;
  logic [SlotCntW-1:0] slot_avail; slot_idx_t slot_pick, slot_fwd;
  logic rsp_valid, rsp_ready; rd_rsp_t rsp; stamp_t now; logic perf_clear; logic [CountW-1:0] max_latency;

  cpt_mcs_resp u_dut (.clk_i(clk), .rst_ni(rst_n), .col_issue_i(col_issue), .fwd_valid_i(fwd_valid),
    .fwd_slot_i(fwd_slot), .fwd_id_i(fwd_id), .fwd_status_i(fwd_status), .fwd_data_i(fwd_data),
    .fwd_stamp_i(fwd_stamp), .dec_i(dec), .slot_avail_o(slot_avail), .slot_pick_o(slot_pick),
    .slot_fwd_o(slot_fwd), .rsp_valid_o(rsp_valid), .rsp_ready_i(rsp_ready), .rsp_o(rsp), .now_o(now),
    .perf_clear_i(perf_clear), .max_latency_o(max_latency));

  int errors = 0;
  task automatic fail(string m); errors++; if (errors < 30) $error("[%0d] %s", cyc, m); endtask

  bit free_m[NumSlots];
  typedef struct { id_t id; stamp_t stamp; int seq; } res_t;
  res_t reserved[int];          // slot -> reservation awaiting its burst
  int   reserved_at[int];
  typedef struct { slot_idx_t slot; id_t id; rsp_status_e status; data_t data; stamp_t stamp; int ready_cycle; } rsp_m_t;
  rsp_m_t order[$];             // completion order
  int seq = 0;
  int max_m = 0;
  int outstanding_first = -1;   // cycle the current response became valid
  int bypass_hits = 0, held = 0, full_hits = 0;
  int dec_next_slot = -1;       // a decoded burst planned for the next cycle

  function automatic data_t mkdata(int s);
    data_t d; for (int i = 0; i < 8; i++) d[i*32 +: 32] = 32'(s * 32'h9E3779B1 + i); return d;
  endfunction

  // The slot offered for a forward in the previous cycle is held out of the
  // offers and the count of this cycle
  int held_m = -1;
  int offered_fwd = -1;

  function automatic int popcount_free();
    int c = 0; for (int i = 0; i < NumSlots; i++) c += free_m[i] && i != held_m; return c;
  endfunction
  function automatic int nth_free(int k);
    for (int i = 0; i < NumSlots; i++) if (free_m[i] && i != held_m) begin if (k == 0) return i; k--; end
    return -1;
  endfunction

  int pending_release = -1;
  int freed_release = -1;   // the slot frees a cycle after the handshake

  initial begin
    col_issue = '0; fwd_valid = 0; dec = '0; rsp_ready = 0; perf_clear = 0;
    fwd_slot = '0; fwd_id = '0; fwd_status = RspOkay; fwd_data = '0; fwd_stamp = '0;
    for (int i = 0; i < NumSlots; i++) free_m[i] = 1;
    repeat (3) @(negedge clk);
    rst_n = 1;
    held_m = int'(slot_fwd);
    for (int t = 0; t < 20000; t++) begin
      int phase_mode;
      @(negedge clk);
      phase_mode = (t / 2000) % 4;   // 0 random, 1 host stalls (fill slots), 2 always ready, 3 sparse
      // Check credits against the model
      if (slot_avail != popcount_free()) fail($sformatf("avail %0d model %0d", slot_avail, popcount_free()));
      if (popcount_free() >= 1 && slot_pick != nth_free(0)) fail($sformatf("pick %0d model %0d", slot_pick, nth_free(0)));
      if (popcount_free() >= 2 && slot_fwd != nth_free(1)) fail($sformatf("fwd %0d model %0d", slot_fwd, nth_free(1)));
      if (slot_avail == 0) full_hits++;
      offered_fwd = int'(slot_fwd);
      if (t == 10000) max_m = 0;
      // Check the channel
      if (rsp_valid) begin
        if (order.size() == 0) fail("response with nothing completed");
        else begin
          if (rsp.id !== order[0].id || rsp.status !== order[0].status || rsp.data !== order[0].data)
            fail($sformatf("response mismatch slot %0d id %0h/%0h st %0d/%0d", order[0].slot, rsp.id, order[0].id, rsp.status, order[0].status));
          if (outstanding_first < 0) begin
            outstanding_first = t;
            if (t == order[0].ready_cycle + 1) bypass_hits++;
            if (t < order[0].ready_cycle + 1) fail("response before completion");
            if (int'(stamp_t'(now - order[0].stamp)) > max_m) max_m = int'(stamp_t'(now - order[0].stamp));
          end else held++;
        end
      end else if (order.size() != 0 && order[0].ready_cycle < t - 3 && outstanding_first < 0) begin
        fail("completed response not presented");
      end
      // The longest latency lags the first valid cycle by two cycles
      // Handshake of this cycle
      rsp_ready = (phase_mode == 1) ? ($urandom_range(9) == 0) : (phase_mode == 2) ? 1 : $urandom_range(1);
      pending_release = -1;
      if (rsp_valid && rsp_ready) begin
        pending_release = order[0].slot;
        order.pop_front();
        outstanding_first = -1;
      end
      // Decoded burst planned last cycle
      dec = '0;
      if (dec_next_slot >= 0) begin
        automatic int s = dec_next_slot;
        dec.valid = 1; dec.tag.kind = RdHost; dec.tag.slot = slot_idx_t'(s);
        dec.tag.id = reserved[s].id; dec.tag.stamp = reserved[s].stamp;
        dec.timeout = $urandom_range(7) == 0; dec.class_ = ecc_class_e'($urandom_range(2));
        dec.data = mkdata(reserved[s].seq);
        order.push_back('{slot_idx_t'(s), reserved[s].id,
          dec.timeout ? RspTimeout : (dec.class_ == EccOkay ? RspOkay : dec.class_ == EccCorr ? RspCorrected : RspUncorr),
          dec.timeout ? '0 : mkdata(reserved[s].seq), reserved[s].stamp, t});
        reserved.delete(s);
      end else if ($urandom_range(5) == 0) begin
        // A fill burst: ignored by the response unit
        dec.valid = 1; dec.tag.kind = RdFill; dec.data = '1;
      end
      // Plan the next decoded burst (a host burst in decoder stage 1 now)
      dec_next_slot = -1;
      if (reserved.num() != 0 && $urandom_range(2) != 0) begin
        automatic int keys[$]; foreach (reserved[k]) if (reserved_at[k] < t - 2) keys.push_back(k);
        if (keys.size() != 0) dec_next_slot = keys[$urandom_range(keys.size() - 1)];
      end
      // Forward (two free slots, and the array's port free this cycle)
      fwd_valid = 0;
      if (!dec.valid || dec.tag.kind != RdHost) begin
        if (popcount_free() >= 2 && $urandom_range(phase_mode == 3 ? 9 : 3) == 0) begin
          automatic int s = nth_free(1);
          seq++;
          fwd_valid = 1; fwd_slot = slot_idx_t'(s); fwd_id = id_t'($urandom);
          fwd_status = rsp_status_e'($urandom_range(3)); fwd_data = mkdata(seq); fwd_stamp = now - stamp_t'($urandom_range(5));
          free_m[s] = 0;
          order.push_back('{slot_idx_t'(s), fwd_id, fwd_status, fwd_data, fwd_stamp, t});
        end
      end
      // Host read pick
      col_issue = '0;
      if (nth_free(0) >= 0 && $urandom_range(phase_mode == 3 ? 9 : 1) == 0) begin
        automatic int s = nth_free(0);
        seq++;
        col_issue.valid = 1; col_issue.kind = RdHost; col_issue.slot = slot_idx_t'(s);
        col_issue.id = id_t'($urandom); col_issue.stamp = now - stamp_t'($urandom_range(20));
        reserved[s] = '{col_issue.id, col_issue.stamp, seq};
        reserved_at[s] = t;
        free_m[s] = 0;
      end else if ($urandom_range(3) == 0) begin
        col_issue.valid = 1; col_issue.write = $urandom_range(1); col_issue.kind = RdFill;
      end
      if (freed_release >= 0) free_m[freed_release] = 1;
      freed_release = pending_release;
      held_m = offered_fwd;
      perf_clear = (t == 10000);
      if (t > 10 && (t < 10000 || t > 10002) && max_latency > 32'(max_m)) fail($sformatf("max latency %0d above model %0d", max_latency, max_m));
    end
    @(negedge clk);
    col_issue = '0; fwd_valid = 0; dec = '0; rsp_ready = 0;
    repeat (5) @(negedge clk);
    if (max_latency != 32'(max_m)) fail($sformatf("max latency %0d model %0d", max_latency, max_m));
    $display("bypass %0d held %0d full %0d max %0d", bypass_hits, held, full_hits, max_m);
    if (errors == 0) $display("TEST tb_cpt_mcs_resp PASSED"); else $error("tb_cpt_mcs_resp: %0d errors", errors);
    $finish;
  end
endmodule
